// Record staging and ring FIFOs

module rbl_record_stage
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter int unsigned FlushWidth = 3,
    localparam int unsigned RecordRings = 2,
    localparam int unsigned RingSelectWidth = 2,
    localparam int unsigned WordIndexWidth = $clog2(SnippetRecordWords + 1),
    localparam int unsigned RecordWordWidth = $clog2(BeatRecordWords),
    localparam int unsigned SnippetCountWidth = $clog2(SnippetFifoDepth + 1),
    localparam int unsigned MaxFifoDepth = (Cfg.BeatFifoDepth > Cfg.EventFifoDepth) ?
        Cfg.BeatFifoDepth : Cfg.EventFifoDepth,
    localparam int unsigned FifoCountWidth = $clog2(MaxFifoDepth + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  clear_i,
    input  logic                                                  drain_i,
    input  beat_t                                                 beat_i,
    input  event_t                                                event_i,
    input  logic      [      RecordRings-1:0]                     accept_i,
    input  logic      [      RecordRings-1:0][              15:0] sequence_i,
    input  logic      [      RecordRings-1:0][RingIndexWidth-1:0] slot_i,
    input  logic      [      RecordRings-1:0]                     restart_i,
    input  logic      [      RecordRings-1:0]                     start_ready_i,
    input  logic      [      RecordRings-1:0][              31:0] ring_base_i,
    output logic      [         NumRings-1:0]                     fifo_ready_o,
    output logic      [         NumRings-1:0][    FlushWidth-1:0] flush_count_o,
    input  logic                                                  busy_i,
    output logic                                                  pick_valid_o,
    output logic                                                  pick_ring_o,
    output logic      [   WordIndexWidth-1:0]                     pick_total_o,
    output logic      [                 31:0]                     pick_address_o,
    output logic      [      RecordRings-1:0]                     start_o,
    output logic      [      RecordRings-1:0]                     discard_o,
    input  logic      [  RingSelectWidth-1:0]                     current_ring_i,
    input  logic      [  RecordWordWidth-1:0]                     word_index_i,
    input  logic                                                  done_i,
    output axi_data_t                                             record_word_o,
    input  logic                                                  snippet_word_valid_i,
    input  logic      [                 31:0]                     snippet_word_i,
    input  logic                                                  snippet_pop_i,
    input  logic                                                  snippet_held_i,
    input  logic                                                  snippet_dropping_i,
    output logic                                                  snippet_valid_o,
    output logic      [                 31:0]                     snippet_word_o,
    output logic      [SnippetCountWidth-1:0]                     snippet_count_o
);

  localparam int unsigned RingBeats = 0;
  localparam int unsigned RingEvents = 1;
  localparam int unsigned RingSnippets = 2;

  localparam logic [7:0] BeatRecordType = 8'd1;
  localparam logic [7:0] EventRecordType = 8'd2;

  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [RingSelectWidth-1:0] ring_select_t;
  typedef logic [RingIndexWidth-1:0] index_t;

  typedef logic [FifoCountWidth-1:0] fifo_count_t;

  typedef struct packed {
    index_t slot;
    logic [BeatRecordWords-1:0][31:0] words;
  } beat_entry_t;

  typedef struct packed {
    index_t slot;
    logic [EventRecordWords-1:0][31:0] words;
  } event_entry_t;

  // Lay out a beat record
  function automatic logic [BeatRecordWords-1:0][31:0] beat_words(beat_t beat,
                                                                  logic [15:0] sequence_number);
    logic [BeatRecordWords-1:0][31:0] words;
    words[0] = {
      2'b00,
      beat.settling,
      beat.pause,
      beat.no_model,
      beat.pacer,
      beat.late,
      beat.search_back,
      BeatRecordType,
      sequence_number
    };
    words[1] = beat.tick[31:0];
    words[2] = {beat.quality, 1'b0, beat.class_id, beat.tick[47:32]};
    words[3] = {beat.score[1], beat.score[0]};
    words[4] = {beat.score[3], beat.score[2]};
    words[5] = {beat.margin, beat.score[4]};
    words[6] = {beat.pre_rr, beat.version};
    words[7] = {beat.average_rr, beat.post_rr};
    words[8] = 32'(beat.fraction);
    return words;
  endfunction

  // Lay out an event record
  function automatic logic [EventRecordWords-1:0][31:0] event_words(event_t record,
                                                                    logic [15:0] sequence_number);
    logic [EventRecordWords-1:0][31:0] words;
    words[0] = {record.kind, EventRecordType, sequence_number};
    words[1] = record.tick[31:0];
    words[2] = {16'h0000, record.tick[47:32]};
    words[3] = record.value;
    return words;
  endfunction

  // Beat and event FIFOs
  logic [RecordRings-1:0] fifo_valid;
  logic [RecordRings-1:0] fifo_pop;
  index_t [RecordRings-1:0] fifo_slot;
  fifo_count_t [RecordRings-1:0] fifo_count;
  fifo_count_t [RecordRings-1:0] stale_q;
  fifo_count_t [RecordRings-1:0] stale_d;
  logic [RecordRings-1:0] stale_front;
  beat_entry_t beat_in;
  beat_entry_t beat_out;
  event_entry_t event_in;
  event_entry_t event_out;
  logic [$clog2(Cfg.BeatFifoDepth+1)-1:0] beat_count;
  logic [$clog2(Cfg.EventFifoDepth+1)-1:0] event_count;

  // Snippet FIFO
  logic snippet_fifo_ready;

  // Round robin pick
  logic candidate;
  logic last_ring_q;
  logic last_ring_d;

  // Format records on arrival
  always_comb begin
    beat_in.slot   = slot_i[RingBeats];
    beat_in.words  = beat_words(beat_i, sequence_i[RingBeats]);
    event_in.slot  = slot_i[RingEvents];
    event_in.words = event_words(event_i, sequence_i[RingEvents]);
  end

  rbl_fifo #(
      .data_t(beat_entry_t),
      .Depth (Cfg.BeatFifoDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (accept_i[RingBeats]),
      .in_ready_o (fifo_ready_o[RingBeats]),
      .in_data_i  (beat_in),
      .out_valid_o(fifo_valid[RingBeats]),
      .out_ready_i(fifo_pop[RingBeats]),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  rbl_fifo #(
      .data_t(event_entry_t),
      .Depth (Cfg.EventFifoDepth)
  ) u_event_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (accept_i[RingEvents]),
      .in_ready_o (fifo_ready_o[RingEvents]),
      .in_data_i  (event_in),
      .out_valid_o(fifo_valid[RingEvents]),
      .out_ready_i(fifo_pop[RingEvents]),
      .out_data_o (event_out),
      .count_o    (event_count)
  );

  // Only one snippet is held at a time, so its ring takes no offer until the last word leaves
  assign fifo_ready_o[RingSnippets] = !snippet_held_i;

  rbl_fifo #(
      .data_t(logic [31:0]),
      .Depth (SnippetFifoDepth)
  ) u_snippet_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (snippet_word_valid_i),
      .in_ready_o (snippet_fifo_ready),
      .in_data_i  (snippet_word_i),
      .out_valid_o(snippet_valid_o),
      .out_ready_i(snippet_pop_i),
      .out_data_o (snippet_word_o),
      .count_o    (snippet_count_o)
  );

  assign fifo_slot[RingBeats]   = beat_out.slot;
  assign fifo_slot[RingEvents]  = event_out.slot;
  assign fifo_count[RingBeats]  = fifo_count_t'(beat_count);
  assign fifo_count[RingEvents] = fifo_count_t'(event_count);

  // Count the entries queued before the last rising enable, which sit at the front of the FIFO
  always_comb begin
    for (int ring = 0; ring < RecordRings; ring++) begin
      stale_front[ring] = restart_i[ring] || (stale_q[ring] != '0);
      stale_d[ring] = stale_q[ring] - fifo_count_t'(fifo_pop[ring] && (stale_q[ring] != '0));
      if (clear_i) begin
        stale_d[ring] = '0;
      end else if (restart_i[ring]) begin
        stale_d[ring] = fifo_count[ring] - fifo_count_t'(fifo_pop[ring]);
      end
    end
  end

  // Count what a soft reset drops
  assign flush_count_o[RingBeats] = FlushWidth'(beat_count);
  assign flush_count_o[RingEvents] = FlushWidth'(event_count);
  assign flush_count_o[RingSnippets] = FlushWidth'(snippet_held_i && !snippet_dropping_i);

  // Pick the next beat or event record round robin, discarding one left from an earlier enable
  always_comb begin
    pick_valid_o = 1'b0;
    pick_ring_o = 1'b0;
    discard_o = '0;
    start_o = '0;
    candidate = 1'b0;
    if (!busy_i && !drain_i && !clear_i) begin
      for (int offset = 1; offset <= RecordRings; offset++) begin
        candidate = last_ring_q ^ offset[0];
        if (!pick_valid_o && discard_o == '0 && fifo_valid[candidate]) begin
          if (stale_front[candidate]) begin
            discard_o[candidate] = 1'b1;
          end else if (start_ready_i[candidate]) begin
            pick_valid_o = 1'b1;
            pick_ring_o = candidate;
            start_o[candidate] = 1'b1;
          end
        end
      end
    end
  end

  assign last_ring_d = pick_valid_o ? pick_ring_o : last_ring_q;
  assign pick_total_o = pick_ring_o ? word_index_t'(EventRecordWords) :
      word_index_t'(BeatRecordWords);
  assign pick_address_o = ring_base_i[pick_ring_o] + (pick_ring_o ?
      32'(fifo_slot[pick_ring_o]) * (EventRecordWords * 4) :
      32'(fifo_slot[pick_ring_o]) * (BeatRecordWords * 4));

  // Release a record once its last word is sent or it is discarded
  always_comb begin
    fifo_pop = discard_o;
    if (done_i) begin
      fifo_pop[current_ring_i[0]] = 1'b1;
    end
  end

  // Select the word on its way to W
  always_comb begin
    record_word_o = '0;
    unique case (current_ring_i)
      ring_select_t'(RingBeats): begin
        record_word_o = beat_out.words[word_index_i[$clog2(BeatRecordWords)-1:0]];
      end
      ring_select_t'(RingEvents): begin
        record_word_o = event_out.words[word_index_i[$clog2(EventRecordWords)-1:0]];
      end
      default: record_word_o = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ring_q <= 1'b1;
      stale_q <= '0;
    end else begin
      last_ring_q <= last_ring_d;
      stale_q <= stale_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_one_record_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start_o | discard_o));

  a_snippet_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_word_valid_i |-> snippet_fifo_ready);

  a_stale_within_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stale_q[RingBeats] <= fifo_count[RingBeats] && stale_q[RingEvents] <= fifo_count[RingEvents]);

  a_no_stale_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_o & stale_front) == '0);

  a_snippet_words_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    snippet_word_valid_i |-> snippet_held_i);
`endif

endmodule
