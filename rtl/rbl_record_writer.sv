// Record writer and AXI write manager

module rbl_record_writer
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = rbl_pkg::axi_req_t,
    parameter type axi_rsp_t = rbl_pkg::axi_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        clear_i,
    input  logic                                        drain_i,
    output logic                                        drained_o,
    input  logic                                        beat_valid_i,
    input  beat_t                                       beat_i,
    input  logic                                        event_valid_i,
    input  event_t                                      event_i,
    input  logic     [NumRings-1:0]                     ring_enable_i,
    input  logic     [NumRings-1:0][              31:0] ring_base_i,
    input  logic     [NumRings-1:0][RingIndexWidth-1:0] ring_size_i,
    input  logic     [NumRings-1:0][RingIndexWidth-1:0] ring_tail_i,
    input  logic     [NumRings-1:0]                     drops_clear_i,
    input  logic     [NumRings-1:0]                     failed_clear_i,
    input  logic     [NumRings-1:0]                     error_clear_i,
    input  logic     [         3:0]                     write_bursts_i,
    output logic     [NumRings-1:0][RingIndexWidth-1:0] ring_head_o,
    output logic     [NumRings-1:0][              31:0] ring_drops_o,
    output logic     [NumRings-1:0][              31:0] ring_failed_o,
    output logic     [NumRings-1:0]                     ring_error_valid_o,
    output logic     [NumRings-1:0][RingIndexWidth-1:0] ring_error_index_o,
    output logic     [NumRings-1:0]                     ring_record_o,
    output logic                                        ring_drop_o,
    output logic                                        ring_error_o,
    output axi_req_t                                    axi_req_o,
    input  axi_rsp_t                                    axi_rsp_i
);

  localparam int unsigned RingBeats = 0;
  localparam int unsigned RingEvents = 1;
  localparam int unsigned RingSnippets = 2;

  localparam int unsigned RingSelectWidth = 2;
  localparam int unsigned WordIndexWidth = $clog2(SnippetRecordWords + 1);
  localparam int unsigned MaxBurstWords = 16;
  localparam int unsigned BurstLenWidth = 4;
  localparam int unsigned PageWords = 1024;
  localparam int unsigned PageWordWidth = 11;
  localparam int unsigned MaxFifoDepth = (Cfg.BeatFifoDepth > Cfg.EventFifoDepth) ?
      Cfg.BeatFifoDepth : Cfg.EventFifoDepth;
  localparam int unsigned FlushWidth = $clog2(MaxFifoDepth + 1);
  localparam int unsigned FailedDepth = Cfg.WriteBursts + 1;
  localparam int unsigned BurstCountWidth = $clog2(Cfg.WriteBursts + 1);

  localparam logic [7:0] BeatRecordType = 8'd1;
  localparam logic [7:0] EventRecordType = 8'd2;

  localparam int unsigned RecordWords[NumRings] = '{
      BeatRecordWords,
      EventRecordWords,
      SnippetRecordWords
  };

  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [RingSelectWidth-1:0] ring_select_t;
  typedef logic [RingIndexWidth-1:0] index_t;

  typedef struct packed {
    logic epoch;
    index_t slot;
    logic [BeatRecordWords-1:0][31:0] words;
  } beat_entry_t;

  typedef struct packed {
    logic epoch;
    index_t slot;
    logic [EventRecordWords-1:0][31:0] words;
  } event_entry_t;

  typedef struct packed {
    ring_select_t ring;
    logic epoch;
    logic last;
  } burst_t;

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

  // Ring bookkeeping
  logic [NumRings-1:0] arrival;
  logic [NumRings-1:0] fifo_ready;
  logic [NumRings-1:0] accept;
  logic [NumRings-1:0][15:0] sequence_number;
  index_t [NumRings-1:0] slot;
  logic [NumRings-1:0] epoch;
  logic [NumRings-1:0] start_ready;
  logic [NumRings-1:0] start;
  logic [NumRings-1:0] discard;
  logic [NumRings-1:0][FlushWidth-1:0] flush_count;
  logic [NumRings-1:0] complete;
  logic [NumRings-1:0] drop;
  logic [NumRings-1:0] error;

  // Record FIFOs
  logic [NumRings-1:0] fifo_valid;
  logic [NumRings-1:0] fifo_pop;
  logic [NumRings-1:0] fifo_epoch;
  index_t [NumRings-1:0] fifo_slot;
  beat_entry_t beat_in;
  beat_entry_t beat_out;
  event_entry_t event_in;
  event_entry_t event_out;
  logic [$clog2(Cfg.BeatFifoDepth+1)-1:0] beat_count;
  logic [$clog2(Cfg.EventFifoDepth+1)-1:0] event_count;

  // Record being issued
  logic start_valid;
  ring_select_t start_ring;
  ring_select_t last_ring_q;
  logic [31:0] candidate;
  logic [31:0] start_address;
  logic current_valid_q;
  ring_select_t current_ring_q;
  logic current_epoch_q;
  word_index_t current_total_q;
  word_index_t aw_words_q;
  word_index_t w_words_q;
  logic [31:0] aw_address_q;

  // Address channel
  logic [BurstCountWidth-1:0] burst_limit;
  word_index_t aw_remaining;
  logic [PageWordWidth-1:0] page_room;
  word_index_t aw_burst_words;
  logic aw_load;
  logic aw_valid_q;
  axi_addr_t aw_address_out_q;
  logic [7:0] aw_len_q;

  // Data channel
  logic w_queue_ready;
  logic w_queue_valid;
  logic [BurstLenWidth-1:0] w_queue_len;
  logic [BurstLenWidth-1:0] w_beat_q;
  logic w_fire;
  logic w_last;
  logic w_record_done;
  axi_data_t w_data;

  // Response channel
  logic tracker_ready;
  logic tracker_valid;
  burst_t tracker_in;
  burst_t tracker_out;
  logic [BurstCountWidth-1:0] outstanding;
  logic b_fire;
  logic burst_failed;
  logic record_failed_q;

  // Ignore the read channel and the response ID
  logic [BurstCountWidth-1:0] unused_w_queue_count;
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.b.id, axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid};

  // Producers
  assign arrival[RingBeats] = beat_valid_i;
  assign arrival[RingEvents] = event_valid_i;
  assign arrival[RingSnippets] = 1'b0;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    rbl_ring_state #(
        .FailedDepth(FailedDepth),
        .FlushWidth (FlushWidth)
    ) u_ring_state (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (clear_i),
        .drain_i          (drain_i),
        .enable_i         (ring_enable_i[ring]),
        .size_i           (ring_size_i[ring]),
        .tail_i           (ring_tail_i[ring]),
        .arrival_i        (arrival[ring]),
        .fifo_ready_i     (fifo_ready[ring]),
        .accept_o         (accept[ring]),
        .sequence_o       (sequence_number[ring]),
        .slot_o           (slot[ring]),
        .epoch_o          (epoch[ring]),
        .start_ready_o    (start_ready[ring]),
        .start_i          (start[ring]),
        .discard_i        (discard[ring]),
        .flush_count_i    (flush_count[ring]),
        .complete_i       (complete[ring]),
        .complete_epoch_i (tracker_out.epoch),
        .complete_failed_i(burst_failed),
        .drops_clear_i    (drops_clear_i[ring]),
        .failed_clear_i   (failed_clear_i[ring]),
        .error_clear_i    (error_clear_i[ring]),
        .head_o           (ring_head_o[ring]),
        .drops_o          (ring_drops_o[ring]),
        .failed_o         (ring_failed_o[ring]),
        .error_valid_o    (ring_error_valid_o[ring]),
        .error_index_o    (ring_error_index_o[ring]),
        .record_o         (ring_record_o[ring]),
        .drop_o           (drop[ring]),
        .error_o          (error[ring])
    );
  end

  assign ring_drop_o  = |drop;
  assign ring_error_o = |error;

  // Format records on arrival
  always_comb begin
    beat_in.epoch  = epoch[RingBeats];
    beat_in.slot   = slot[RingBeats];
    beat_in.words  = beat_words(beat_i, sequence_number[RingBeats]);
    event_in.epoch = epoch[RingEvents];
    event_in.slot  = slot[RingEvents];
    event_in.words = event_words(event_i, sequence_number[RingEvents]);
  end

  rbl_fifo #(
      .data_t(beat_entry_t),
      .Depth (Cfg.BeatFifoDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (accept[RingBeats]),
      .in_ready_o (fifo_ready[RingBeats]),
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
      .in_valid_i (accept[RingEvents]),
      .in_ready_o (fifo_ready[RingEvents]),
      .in_data_i  (event_in),
      .out_valid_o(fifo_valid[RingEvents]),
      .out_ready_i(fifo_pop[RingEvents]),
      .out_data_o (event_out),
      .count_o    (event_count)
  );

  // Snippet production is not built, so its ring never holds a record
  assign fifo_ready[RingSnippets] = 1'b0;
  assign fifo_valid[RingSnippets] = 1'b0;
  assign fifo_epoch[RingSnippets] = 1'b0;
  assign fifo_slot[RingSnippets] = '0;

  assign fifo_epoch[RingBeats] = beat_out.epoch;
  assign fifo_slot[RingBeats] = beat_out.slot;
  assign fifo_epoch[RingEvents] = event_out.epoch;
  assign fifo_slot[RingEvents] = event_out.slot;

  assign flush_count[RingBeats] = FlushWidth'(beat_count);
  assign flush_count[RingEvents] = FlushWidth'(event_count);
  assign flush_count[RingSnippets] = '0;

  // Pick the next record round robin, discarding one left over from an earlier enable
  always_comb begin
    start_valid = 1'b0;
    start_ring = '0;
    discard = '0;
    start = '0;
    candidate = '0;
    if (!current_valid_q && !drain_i && !clear_i) begin
      for (int offset = 1; offset <= NumRings; offset++) begin
        candidate = 32'(last_ring_q) + 32'(offset);
        if (candidate >= NumRings) begin
          candidate = candidate - NumRings;
        end
        if (!start_valid && discard == '0 && fifo_valid[candidate]) begin
          if (fifo_epoch[candidate] != epoch[candidate]) begin
            discard[candidate] = 1'b1;
          end else if (start_ready[candidate]) begin
            start_valid = 1'b1;
            start_ring = ring_select_t'(candidate);
            start[candidate] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ring_q <= ring_select_t'(NumRings - 1);
    end else if (start_valid) begin
      last_ring_q <= start_ring;
    end
  end

  always_comb begin
    start_address = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (start_ring == ring_select_t'(ring)) begin
        start_address = ring_base_i[ring] + 32'(fifo_slot[ring]) * (RecordWords[ring] * 4);
      end
    end
  end

  // Current record and its progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_ring_q <= '0;
      current_epoch_q <= 1'b0;
      current_total_q <= '0;
      aw_words_q <= '0;
      w_words_q <= '0;
      aw_address_q <= '0;
    end else if (clear_i) begin
      current_valid_q <= 1'b0;
      aw_words_q <= '0;
      w_words_q <= '0;
    end else begin
      if (start_valid) begin
        current_valid_q <= 1'b1;
        current_ring_q <= start_ring;
        current_epoch_q <= fifo_epoch[start_ring];
        current_total_q <= word_index_t'(RecordWords[start_ring]);
        aw_words_q <= '0;
        w_words_q <= '0;
        aw_address_q <= start_address;
      end else begin
        if (aw_load) begin
          aw_words_q   <= aw_words_q + aw_burst_words;
          aw_address_q <= aw_address_q + (32'(aw_burst_words) << 2);
        end
        if (w_fire) begin
          w_words_q <= w_words_q + 1'b1;
        end
        if (w_record_done) begin
          current_valid_q <= 1'b0;
        end
      end
    end
  end

  // Split the record into bursts of at most 16 words inside one 4 KB page
  always_comb begin
    burst_limit = BurstCountWidth'(Cfg.WriteBursts);
    if (write_bursts_i == '0) begin
      burst_limit = BurstCountWidth'(1);
    end else if (32'(write_bursts_i) < Cfg.WriteBursts) begin
      burst_limit = BurstCountWidth'(write_bursts_i);
    end

    aw_remaining = current_total_q - aw_words_q;
    page_room = PageWordWidth'(PageWords) - PageWordWidth'(aw_address_q[11:2]);
    aw_burst_words = aw_remaining;
    if (aw_burst_words > word_index_t'(MaxBurstWords)) begin
      aw_burst_words = word_index_t'(MaxBurstWords);
    end
    if (32'(aw_burst_words) > 32'(page_room)) begin
      aw_burst_words = word_index_t'(page_room);
    end
  end

  assign aw_load = current_valid_q && (aw_words_q != current_total_q) && !aw_valid_q && !drain_i
      && !clear_i && (outstanding < burst_limit) && tracker_ready && w_queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_address_out_q <= '0;
      aw_len_q <= '0;
    end else if (clear_i) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_address_out_q <= aw_address_q;
      aw_len_q <= 8'(aw_burst_words - 1'b1);
    end else if (axi_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Queue each burst for the data and response channels
  assign tracker_in.ring  = current_ring_q;
  assign tracker_in.epoch = current_epoch_q;
  assign tracker_in.last  = (aw_words_q + aw_burst_words == current_total_q);

  rbl_fifo #(
      .data_t(logic [BurstLenWidth-1:0]),
      .Depth (Cfg.WriteBursts)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_load),
      .in_ready_o (w_queue_ready),
      .in_data_i  (BurstLenWidth'(aw_burst_words - 1'b1)),
      .out_valid_o(w_queue_valid),
      .out_ready_i(w_fire & w_last),
      .out_data_o (w_queue_len),
      .count_o    (unused_w_queue_count)
  );

  rbl_fifo #(
      .data_t(burst_t),
      .Depth (Cfg.WriteBursts)
  ) u_tracker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_load),
      .in_ready_o (tracker_ready),
      .in_data_i  (tracker_in),
      .out_valid_o(tracker_valid),
      .out_ready_i(b_fire),
      .out_data_o (tracker_out),
      .count_o    (outstanding)
  );

  // Send the words of the current record in order
  always_comb begin
    w_data = '0;
    unique case (current_ring_q)
      ring_select_t'(RingBeats): w_data = beat_out.words[w_words_q[$clog2(BeatRecordWords)-1:0]];
      ring_select_t'(RingEvents): w_data = event_out.words[w_words_q[$clog2(EventRecordWords)-1:0]];
      default: w_data = '0;
    endcase
  end

  assign w_fire = w_queue_valid & axi_rsp_i.w_ready;
  assign w_last = (w_beat_q == w_queue_len);
  assign w_record_done = w_fire && (w_words_q + 1'b1 == current_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (clear_i) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
    end
  end

  // Release the record once its last word is sent
  always_comb begin
    fifo_pop = discard;
    if (w_record_done) begin
      fifo_pop[current_ring_q] = 1'b1;
    end
  end

  // Collect responses into record completions
  assign b_fire = tracker_valid & axi_rsp_i.b_valid;
  assign burst_failed = record_failed_q | (axi_rsp_i.b.resp != AxiRespOkay);

  always_comb begin
    complete = '0;
    if (b_fire && tracker_out.last) begin
      complete[tracker_out.ring] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_failed_q <= 1'b0;
    end else if (clear_i) begin
      record_failed_q <= 1'b0;
    end else if (b_fire) begin
      record_failed_q <= tracker_out.last ? 1'b0 : burst_failed;
    end
  end

  assign drained_o = drain_i && !aw_valid_q && !w_queue_valid && !tracker_valid;

  // AXI manager outputs
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw.id = '0;
    axi_req_o.aw.addr = aw_address_out_q;
    axi_req_o.aw.len = aw_len_q;
    axi_req_o.aw.size = 3'b010;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data = w_data;
    axi_req_o.w.strb = '1;
    axi_req_o.w.last = w_last;
    axi_req_o.w_valid = w_queue_valid;
    axi_req_o.b_ready = tracker_valid;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = 1'b0;
  end

  // Assertions
`ifndef SYNTHESIS
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));

  a_burst_inside_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> 32'(axi_req_o.aw.addr[11:0]) + ((32'(axi_req_o.aw.len) + 1) << 2) <= 4096);

  a_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.len < 8'(MaxBurstWords));

  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding) <= Cfg.WriteBursts);

  a_no_address_while_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      axi_req_o.aw_valid
  ) |-> !$past(
      drain_i
  ));

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_i.b_valid |-> tracker_valid);

  a_clear_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !aw_valid_q && !w_queue_valid && !tracker_valid);

  a_current_ring_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(current_ring_q) < NumRings);

  a_read_channel_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !axi_req_o.ar_valid && !axi_req_o.r_ready);

  a_words_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    current_valid_q |-> w_words_q <= aw_words_q && aw_words_q <= current_total_q);

  a_one_record_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start | discard));
`endif

endmodule
