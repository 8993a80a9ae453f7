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
    output logic     [        15:0]                     beat_sequence_o,
    input  logic                                        event_valid_i,
    input  event_t                                      event_i,
    input  logic                                        snippet_valid_i,
    output logic                                        snippet_accept_o,
    output logic     [        15:0]                     snippet_sequence_o,
    input  logic                                        snippet_word_valid_i,
    input  logic     [        31:0]                     snippet_word_i,
    output logic                                        snippet_word_taken_o,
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
  localparam int unsigned RecordRings = 2;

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
  localparam int unsigned SnippetCountWidth = $clog2(SnippetFifoDepth + 1);

  localparam logic [7:0] BeatRecordType = 8'd1;
  localparam logic [7:0] EventRecordType = 8'd2;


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

  // Beat or event record being written
  typedef struct packed {
    logic valid;
    ring_select_t ring;
    logic epoch;
    word_index_t total;
    word_index_t aw_words;
    word_index_t w_words;
    logic [31:0] address;
  } record_t;

  // Snippet held by the writer
  typedef struct packed {
    logic held;
    logic started;
    logic discard;
    logic epoch;
    index_t slot;
    word_index_t aw_words;
    word_index_t w_words;
    logic [31:0] address;
  } snippet_t;

  // Address burst on its way
  typedef struct packed {
    logic valid;
    axi_addr_t address;
    logic [7:0] len;
  } aw_t;

  typedef struct packed {
    logic snippet;
    logic [BurstLenWidth-1:0] len;
  } w_entry_t;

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

  // Cut a burst at 16 words, the end of the record or a 4 KB boundary
  function automatic word_index_t burst_words(word_index_t remaining,
                                              logic [PageWordWidth-2:0] page_word);
    logic [PageWordWidth-1:0] page_room;
    word_index_t words;
    page_room = PageWordWidth'(PageWords) - PageWordWidth'(page_word);
    words = remaining;
    if (words > word_index_t'(MaxBurstWords)) begin
      words = word_index_t'(MaxBurstWords);
    end
    if (32'(words) > 32'(page_room)) begin
      words = word_index_t'(page_room);
    end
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
  logic [RecordRings-1:0] record_start;
  logic [RecordRings-1:0] record_ready;
  logic [RecordRings-1:0] record_epoch;
  logic candidate;
  logic [RecordRings-1:0] record_discard;
  logic [NumRings-1:0][FlushWidth-1:0] flush_count;
  logic [NumRings-1:0] complete;
  logic [NumRings-1:0] drop;
  logic [NumRings-1:0] error;

  // Beat and event FIFOs
  logic [RecordRings-1:0] fifo_valid;
  logic [RecordRings-1:0] fifo_pop;
  logic [RecordRings-1:0] fifo_epoch;
  index_t [RecordRings-1:0] fifo_slot;
  beat_entry_t beat_in;
  beat_entry_t beat_out;
  event_entry_t event_in;
  event_entry_t event_out;
  logic [$clog2(Cfg.BeatFifoDepth+1)-1:0] beat_count;
  logic [$clog2(Cfg.EventFifoDepth+1)-1:0] event_count;

  // Snippet FIFO
  logic snippet_fifo_ready;
  logic snippet_fifo_valid;
  logic snippet_pop;
  logic [31:0] snippet_fifo_word;
  logic [SnippetCountWidth-1:0] snippet_count;

  // Record picked for writing
  logic pick_valid;
  logic pick_ring;
  logic last_ring_q;
  logic last_ring_d;
  logic [31:0] pick_address;
  word_index_t pick_total;

  record_t record_q;
  record_t record_d;
  snippet_t snippet_q;
  snippet_t snippet_d;

  // Address channel
  logic [BurstCountWidth-1:0] burst_limit;
  logic aw_free;
  logic record_wants;
  word_index_t record_burst;
  logic [31:0] snippet_address;
  word_index_t snippet_burst;
  logic snippet_owed;
  logic snippet_room;
  logic snippet_ready;
  logic snippet_stale;
  logic snippet_turn;
  logic aw_load_record;
  logic aw_load_snippet;
  logic aw_load;
  aw_t aw_q;
  aw_t aw_d;

  // Data channel
  logic w_queue_ready;
  logic w_queue_valid;
  w_entry_t w_queue_in;
  w_entry_t w_front;
  logic [BurstLenWidth-1:0] w_beat_q;
  logic [BurstLenWidth-1:0] w_beat_d;
  logic w_fire;
  logic w_last;
  logic w_record_fire;
  logic w_snippet_fire;
  logic w_record_done;
  logic w_doomed;
  logic w_hold_q;
  logic [AxiDataWidth/8-1:0] w_strobe;
  logic [AxiDataWidth/8-1:0] w_strobe_q;
  axi_data_t w_data;
  axi_data_t record_word;
  logic snippet_done;

  // Response channel
  logic tracker_ready;
  logic tracker_valid;
  burst_t tracker_in;
  burst_t tracker_out;
  logic [BurstCountWidth-1:0] outstanding;
  logic b_fire;
  logic burst_failed;
  logic snippet_response;
  logic record_failed_q;
  logic record_failed_d;
  logic snippet_failed_q;
  logic snippet_failed_d;

  // Ignore the read channel and the response ID
  logic [BurstCountWidth-1:0] unused_w_queue_count;
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.b.id, axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid};

  // Producers
  assign arrival[RingBeats] = beat_valid_i;
  assign arrival[RingEvents] = event_valid_i;
  assign arrival[RingSnippets] = snippet_valid_i;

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

  assign ring_drop_o = |drop;
  assign ring_error_o = |error;
  assign beat_sequence_o = sequence_number[RingBeats];
  assign snippet_accept_o = accept[RingSnippets];
  assign snippet_sequence_o = sequence_number[RingSnippets];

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

  // Only one snippet is held at a time, so its ring takes no offer until the last word leaves
  assign fifo_ready[RingSnippets] = !snippet_q.held;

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
      .out_valid_o(snippet_fifo_valid),
      .out_ready_i(snippet_pop),
      .out_data_o (snippet_fifo_word),
      .count_o    (snippet_count)
  );

  assign fifo_epoch[RingBeats] = beat_out.epoch;
  assign fifo_slot[RingBeats] = beat_out.slot;
  assign fifo_epoch[RingEvents] = event_out.epoch;
  assign fifo_slot[RingEvents] = event_out.slot;

  assign flush_count[RingBeats] = FlushWidth'(beat_count);
  assign flush_count[RingEvents] = FlushWidth'(event_count);
  assign flush_count[RingSnippets] = FlushWidth'(snippet_q.held && !snippet_q.discard);

  // Pick the next beat or event record round robin, discarding one left from an earlier enable
  assign record_ready = start_ready[RecordRings-1:0];
  assign record_epoch = epoch[RecordRings-1:0];

  always_comb begin
    pick_valid = 1'b0;
    pick_ring = 1'b0;
    record_discard = '0;
    record_start = '0;
    candidate = 1'b0;
    if (!record_q.valid && !drain_i && !clear_i) begin
      for (int offset = 1; offset <= RecordRings; offset++) begin
        candidate = last_ring_q ^ offset[0];
        if (!pick_valid && record_discard == '0 && fifo_valid[candidate]) begin
          if (fifo_epoch[candidate] != record_epoch[candidate]) begin
            record_discard[candidate] = 1'b1;
          end else if (record_ready[candidate]) begin
            pick_valid = 1'b1;
            pick_ring = candidate;
            record_start[candidate] = 1'b1;
          end
        end
      end
    end
  end

  assign last_ring_d = pick_valid ? pick_ring : last_ring_q;
  assign pick_total = pick_ring ? word_index_t'(EventRecordWords) : word_index_t'(BeatRecordWords);
  assign pick_address = ring_base_i[pick_ring] + (pick_ring ?
      32'(fifo_slot[pick_ring]) * (EventRecordWords * 4) :
      32'(fifo_slot[pick_ring]) * (BeatRecordWords * 4));

  // Clamp the bursts outstanding
  always_comb begin
    burst_limit = BurstCountWidth'(Cfg.WriteBursts);
    if (write_bursts_i == '0) begin
      burst_limit = BurstCountWidth'(1);
    end else if (32'(write_bursts_i) < Cfg.WriteBursts) begin
      burst_limit = BurstCountWidth'(write_bursts_i);
    end
  end

  // Give every address slot to a beat or event burst first
  assign aw_free = !aw_q.valid && !drain_i && !clear_i && (outstanding < burst_limit)
      && tracker_ready && w_queue_ready;
  assign record_wants = record_q.valid && (record_q.aw_words != record_q.total);
  assign record_burst = burst_words(record_q.total - record_q.aw_words, record_q.address[11:2]);

  // A snippet burst goes only with all its words at hand and one response slot to spare
  assign snippet_address = snippet_q.started ? snippet_q.address :
      ring_base_i[RingSnippets] + 32'(snippet_q.slot) * (SnippetRecordWords * 4);
  assign snippet_burst = burst_words(
      word_index_t'(SnippetRecordWords) - snippet_q.aw_words, snippet_address[11:2]
  );
  assign snippet_owed = (snippet_q.aw_words != snippet_q.w_words);
  assign snippet_room = (outstanding == '0) || (32'(outstanding) + 1 < 32'(burst_limit));
  assign snippet_ready = snippet_q.held && !snippet_q.discard
      && (snippet_q.aw_words != word_index_t'(SnippetRecordWords)) && !snippet_owed
      && (32'(snippet_count) >= 32'(snippet_burst));
  assign snippet_turn = aw_free && !record_wants && snippet_room && snippet_ready;
  assign snippet_stale = !snippet_q.started && (snippet_q.epoch != epoch[RingSnippets]);

  assign aw_load_record = aw_free && record_wants;
  assign aw_load_snippet = snippet_turn && !snippet_stale
      && (snippet_q.started || start_ready[RingSnippets]);
  assign aw_load = aw_load_record || aw_load_snippet;
  assign start = {aw_load_snippet && !snippet_q.started, record_start};
  assign discard = {snippet_turn && snippet_stale, record_discard};

  always_comb begin
    aw_d = aw_q;
    if (clear_i) begin
      aw_d.valid = 1'b0;
    end else if (aw_load_record) begin
      aw_d.valid = 1'b1;
      aw_d.address = record_q.address;
      aw_d.len = 8'(record_burst - 1'b1);
    end else if (aw_load_snippet) begin
      aw_d.valid = 1'b1;
      aw_d.address = snippet_address;
      aw_d.len = 8'(snippet_burst - 1'b1);
    end else if (axi_rsp_i.aw_ready) begin
      aw_d.valid = 1'b0;
    end
  end

  // Queue each burst for the data and response channels
  always_comb begin
    w_queue_in.snippet = !aw_load_record;
    w_queue_in.len = BurstLenWidth'((aw_load_record ? record_burst : snippet_burst) - 1'b1);
    if (aw_load_record) begin
      tracker_in.ring  = record_q.ring;
      tracker_in.epoch = record_q.epoch;
      tracker_in.last  = (record_q.aw_words + record_burst == record_q.total);
    end else begin
      tracker_in.ring  = ring_select_t'(RingSnippets);
      tracker_in.epoch = snippet_q.epoch;
      tracker_in.last  = (snippet_q.aw_words + snippet_burst == word_index_t'(SnippetRecordWords));
    end
  end

  rbl_fifo #(
      .data_t(w_entry_t),
      .Depth (Cfg.WriteBursts)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_load),
      .in_ready_o (w_queue_ready),
      .in_data_i  (w_queue_in),
      .out_valid_o(w_queue_valid),
      .out_ready_i(w_fire & w_last),
      .out_data_o (w_front),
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

  // Send the words of the burst at the front
  always_comb begin
    record_word = '0;
    unique case (record_q.ring)
      ring_select_t'(RingBeats): begin
        record_word = beat_out.words[record_q.w_words[$clog2(BeatRecordWords)-1:0]];
      end
      ring_select_t'(RingEvents): begin
        record_word = event_out.words[record_q.w_words[$clog2(EventRecordWords)-1:0]];
      end
      default: record_word = '0;
    endcase
  end

  assign w_data = w_front.snippet ? snippet_fifo_word : record_word;
  assign w_fire = w_queue_valid & axi_rsp_i.w_ready;
  assign w_last = (w_beat_q == w_front.len);
  assign w_record_fire = w_fire && !w_front.snippet;
  assign w_snippet_fire = w_fire && w_front.snippet;
  assign w_record_done = w_record_fire && (record_q.w_words + 1'b1 == record_q.total);

  // A record that can no longer complete writes nothing while draining
  assign w_doomed = drain_i && (w_front.snippet ?
      (snippet_q.aw_words != word_index_t'(SnippetRecordWords)) :
      (record_q.aw_words != record_q.total));
  assign w_strobe = w_hold_q ? w_strobe_q : (w_doomed ? '0 : '1);

  assign w_beat_d = clear_i ? '0 : (w_fire ? (w_last ? '0 : w_beat_q + 1'b1) : w_beat_q);

  // Release each word of a snippet as it is sent, or throw it away after an enable
  assign snippet_pop = w_snippet_fire || (snippet_q.discard && snippet_fifo_valid);
  assign snippet_done = snippet_pop && (snippet_q.w_words + 1'b1 == word_index_t'(SnippetRecordWords));
  assign snippet_word_taken_o = snippet_pop;

  // Release a beat or event record once its last word is sent
  always_comb begin
    fifo_pop = record_discard;
    if (w_record_done) begin
      fifo_pop[record_q.ring[0]] = 1'b1;
    end
  end

  // Step the current beat or event record
  always_comb begin
    record_d = record_q;
    if (clear_i) begin
      record_d.valid = 1'b0;
      record_d.aw_words = '0;
      record_d.w_words = '0;
    end else if (pick_valid) begin
      record_d.valid = 1'b1;
      record_d.ring = ring_select_t'(pick_ring);
      record_d.epoch = fifo_epoch[pick_ring];
      record_d.total = pick_total;
      record_d.aw_words = '0;
      record_d.w_words = '0;
      record_d.address = pick_address;
    end else begin
      if (aw_load_record) begin
        record_d.aw_words = record_q.aw_words + record_burst;
        record_d.address  = record_q.address + (32'(record_burst) << 2);
      end
      if (w_record_fire) begin
        record_d.w_words = record_q.w_words + 1'b1;
      end
      if (w_record_done) begin
        record_d.valid = 1'b0;
      end
    end
  end

  // Step the held snippet
  always_comb begin
    snippet_d = snippet_q;
    if (clear_i) begin
      snippet_d = '0;
    end else if (accept[RingSnippets]) begin
      snippet_d = '0;
      snippet_d.held = 1'b1;
      snippet_d.epoch = epoch[RingSnippets];
      snippet_d.slot = slot[RingSnippets];
    end else begin
      if (aw_load_snippet) begin
        snippet_d.started  = 1'b1;
        snippet_d.aw_words = snippet_q.aw_words + snippet_burst;
        snippet_d.address  = snippet_address + (32'(snippet_burst) << 2);
      end
      if (discard[RingSnippets]) begin
        snippet_d.discard = 1'b1;
      end
      if (snippet_pop) begin
        snippet_d.w_words = snippet_q.w_words + 1'b1;
      end
      if (snippet_done) begin
        snippet_d.held = 1'b0;
      end
    end
  end

  // Collect responses into record completions
  assign b_fire = tracker_valid & axi_rsp_i.b_valid;
  assign snippet_response = (tracker_out.ring == ring_select_t'(RingSnippets));
  assign burst_failed = (snippet_response ? snippet_failed_q : record_failed_q)
      | (axi_rsp_i.b.resp != AxiRespOkay);

  always_comb begin
    complete = '0;
    if (b_fire && tracker_out.last) begin
      complete[tracker_out.ring] = 1'b1;
    end
  end

  // Snippet bursts sit between other records' bursts, so each kind keeps its own failure
  always_comb begin
    record_failed_d  = record_failed_q;
    snippet_failed_d = snippet_failed_q;
    if (clear_i) begin
      record_failed_d  = 1'b0;
      snippet_failed_d = 1'b0;
    end else if (b_fire && snippet_response) begin
      snippet_failed_d = tracker_out.last ? 1'b0 : burst_failed;
    end else if (b_fire) begin
      record_failed_d = tracker_out.last ? 1'b0 : burst_failed;
    end
  end

  // State
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ring_q <= 1'b1;
      record_q <= '0;
      snippet_q <= '0;
      aw_q <= '0;
      w_beat_q <= '0;
      w_hold_q <= 1'b0;
      w_strobe_q <= '0;
      record_failed_q <= 1'b0;
      snippet_failed_q <= 1'b0;
    end else begin
      last_ring_q <= last_ring_d;
      record_q <= record_d;
      snippet_q <= snippet_d;
      aw_q <= aw_d;
      w_beat_q <= w_beat_d;
      w_hold_q <= w_queue_valid && !axi_rsp_i.w_ready && !clear_i;
      w_strobe_q <= w_strobe;
      record_failed_q <= record_failed_d;
      snippet_failed_q <= snippet_failed_d;
    end
  end

  assign drained_o = drain_i && !aw_q.valid && !w_queue_valid && !tracker_valid;

  // AXI manager outputs
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw.id = '0;
    axi_req_o.aw.addr = aw_q.address;
    axi_req_o.aw.len = aw_q.len;
    axi_req_o.aw.size = 3'b010;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw_valid = aw_q.valid;
    axi_req_o.w.data = w_data;
    axi_req_o.w.strb = w_strobe;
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
    clear_i |-> !aw_q.valid && !w_queue_valid && !tracker_valid);

  a_current_ring_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(record_q.ring) < RecordRings);

  a_read_channel_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !axi_req_o.ar_valid && !axi_req_o.r_ready);

  a_words_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_q.valid |-> record_q.w_words <= record_q.aw_words
      && record_q.aw_words <= record_q.total);

  a_one_record_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(record_start | record_discard));

  a_snippet_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_word_valid_i |-> snippet_fifo_ready);

  a_snippet_words_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    snippet_word_valid_i |-> snippet_q.held);

  a_snippet_data_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_queue_valid && w_front.snippet |-> snippet_fifo_valid);

  a_one_snippet_burst_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_q.discard || ((snippet_q.w_words <= snippet_q.aw_words)
      && (32'(snippet_q.aw_words - snippet_q.w_words) <= MaxBurstWords)));

  a_record_burst_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_wants && aw_free |-> !aw_load_snippet);

  a_snippet_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    snippet_q.held && !snippet_done |=> snippet_q.held);

  a_snippet_not_started_in_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_q.discard |-> !snippet_q.started && !aw_load_snippet);
`endif

endmodule
