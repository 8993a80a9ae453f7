// Burst issue on the AW and W channels

module rbl_record_issue
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    localparam int unsigned RingSelectWidth = 2,
    localparam int unsigned WordIndexWidth = $clog2(SnippetRecordWords + 1),
    localparam int unsigned RecordWordWidth = $clog2(BeatRecordWords),
    localparam int unsigned BurstCountWidth = $clog2(Cfg.WriteBursts + 1),
    localparam int unsigned SnippetCountWidth = $clog2(SnippetFifoDepth + 1),
    localparam int unsigned StrobeWidth = AxiDataWidth / 8
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              drain_i,
    input  logic      [                  3:0] write_bursts_i,
    input  logic      [                 31:0] snippet_base_i,
    input  logic                              pick_valid_i,
    input  logic                              pick_ring_i,
    input  logic      [   WordIndexWidth-1:0] pick_total_i,
    input  logic      [                 31:0] pick_address_i,
    output logic                              record_busy_o,
    output logic      [  RingSelectWidth-1:0] record_ring_o,
    output logic      [  RecordWordWidth-1:0] record_word_index_o,
    output logic                              record_done_o,
    input  axi_data_t                         record_word_i,
    input  logic                              snippet_accept_i,
    input  logic                              snippet_restart_i,
    input  logic      [   RingIndexWidth-1:0] snippet_slot_i,
    input  logic                              snippet_start_ready_i,
    output logic                              snippet_start_o,
    output logic                              snippet_discard_o,
    output logic                              snippet_held_o,
    output logic                              snippet_dropping_o,
    input  logic                              snippet_valid_i,
    input  logic      [                 31:0] snippet_word_i,
    input  logic      [SnippetCountWidth-1:0] snippet_count_i,
    output logic                              snippet_pop_o,
    input  logic      [  BurstCountWidth-1:0] outstanding_i,
    input  logic                              tracker_ready_i,
    output logic                              burst_push_o,
    output logic      [  RingSelectWidth-1:0] burst_ring_o,
    output logic                              burst_last_o,
    output logic                              aw_valid_o,
    output axi_addr_t                         aw_address_o,
    output logic      [                  7:0] aw_len_o,
    input  logic                              aw_ready_i,
    output logic                              w_valid_o,
    output axi_data_t                         w_data_o,
    output logic      [      StrobeWidth-1:0] w_strobe_o,
    output logic                              w_last_o,
    input  logic                              w_ready_i
);

  localparam int unsigned RingSnippets = 2;
  localparam int unsigned RecordRings = 2;

  localparam int unsigned MaxBurstWords = 16;
  localparam int unsigned BurstLenWidth = 4;
  localparam int unsigned PageWords = 1024;
  localparam int unsigned PageWordWidth = 11;

  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [RingSelectWidth-1:0] ring_select_t;
  typedef logic [RingIndexWidth-1:0] index_t;

  // Beat or event record being written
  typedef struct packed {
    logic valid;
    ring_select_t ring;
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
    logic stale;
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
  logic [StrobeWidth-1:0] w_strobe;
  logic [StrobeWidth-1:0] w_strobe_q;
  logic snippet_pop;
  logic snippet_done;

  // Ignore the queue count
  logic [BurstCountWidth-1:0] unused_w_queue_count;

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
  assign aw_free = !aw_q.valid && !drain_i && !clear_i && (outstanding_i < burst_limit)
      && tracker_ready_i && w_queue_ready;
  assign record_wants = record_q.valid && (record_q.aw_words != record_q.total);
  assign record_burst = burst_words(record_q.total - record_q.aw_words, record_q.address[11:2]);

  // A snippet burst goes only with all its words at hand and one response slot to spare
  assign snippet_address = snippet_q.started ? snippet_q.address :
      snippet_base_i + 32'(snippet_q.slot) * (SnippetRecordWords * 4);
  assign snippet_burst = burst_words(
      word_index_t'(SnippetRecordWords) - snippet_q.aw_words, snippet_address[11:2]
  );
  assign snippet_owed = (snippet_q.aw_words != snippet_q.w_words);
  assign snippet_room = (outstanding_i == '0) || (32'(outstanding_i) + 1 < 32'(burst_limit));
  assign snippet_ready = snippet_q.held && !snippet_q.discard
      && (snippet_q.aw_words != word_index_t'(SnippetRecordWords)) && !snippet_owed
      && (32'(snippet_count_i) >= 32'(snippet_burst));
  assign snippet_turn = aw_free && !record_wants && snippet_room && snippet_ready;
  assign snippet_stale = !snippet_q.started && (snippet_q.stale || snippet_restart_i);

  assign aw_load_record = aw_free && record_wants;
  assign aw_load_snippet = snippet_turn && !snippet_stale
      && (snippet_q.started || snippet_start_ready_i);
  assign aw_load = aw_load_record || aw_load_snippet;
  assign snippet_start_o = aw_load_snippet && !snippet_q.started;
  assign snippet_discard_o = snippet_turn && snippet_stale;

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
    end else if (aw_ready_i) begin
      aw_d.valid = 1'b0;
    end
  end

  // Queue each burst for the data and response channels
  always_comb begin
    w_queue_in.snippet = !aw_load_record;
    w_queue_in.len = BurstLenWidth'((aw_load_record ? record_burst : snippet_burst) - 1'b1);
    if (aw_load_record) begin
      burst_ring_o = record_q.ring;
      burst_last_o = (record_q.aw_words + record_burst == record_q.total);
    end else begin
      burst_ring_o = ring_select_t'(RingSnippets);
      burst_last_o = (snippet_q.aw_words + snippet_burst == word_index_t'(SnippetRecordWords));
    end
  end

  assign burst_push_o = aw_load;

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

  // Send the words of the burst at the front
  assign w_fire = w_queue_valid & w_ready_i;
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
  assign snippet_pop = w_snippet_fire || (snippet_q.discard && snippet_valid_i);
  assign snippet_done = snippet_pop && (snippet_q.w_words + 1'b1 == word_index_t'(SnippetRecordWords));

  // Step the current beat or event record
  always_comb begin
    record_d = record_q;
    if (clear_i) begin
      record_d.valid = 1'b0;
      record_d.aw_words = '0;
      record_d.w_words = '0;
    end else if (pick_valid_i) begin
      record_d.valid = 1'b1;
      record_d.ring = ring_select_t'(pick_ring_i);
      record_d.total = pick_total_i;
      record_d.aw_words = '0;
      record_d.w_words = '0;
      record_d.address = pick_address_i;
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
    end else if (snippet_accept_i) begin
      snippet_d = '0;
      snippet_d.held = 1'b1;
      snippet_d.slot = snippet_slot_i;
    end else begin
      if (snippet_restart_i && snippet_q.held && !snippet_q.started) begin
        snippet_d.stale = 1'b1;
      end
      if (aw_load_snippet) begin
        snippet_d.started  = 1'b1;
        snippet_d.aw_words = snippet_q.aw_words + snippet_burst;
        snippet_d.address  = snippet_address + (32'(snippet_burst) << 2);
      end
      if (snippet_discard_o) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      snippet_q <= '0;
      aw_q <= '0;
      w_beat_q <= '0;
      w_hold_q <= 1'b0;
      w_strobe_q <= '0;
    end else begin
      record_q <= record_d;
      snippet_q <= snippet_d;
      aw_q <= aw_d;
      w_beat_q <= w_beat_d;
      w_hold_q <= w_queue_valid && !w_ready_i && !clear_i;
      w_strobe_q <= w_strobe;
    end
  end

  // Drive the record side and the channels
  assign record_busy_o = record_q.valid;
  assign record_ring_o = record_q.ring;
  assign record_word_index_o = record_q.w_words[RecordWordWidth-1:0];
  assign record_done_o = w_record_done;
  assign snippet_held_o = snippet_q.held;
  assign snippet_dropping_o = snippet_q.discard;
  assign snippet_pop_o = snippet_pop;

  assign aw_valid_o = aw_q.valid;
  assign aw_address_o = aw_q.address;
  assign aw_len_o = aw_q.len;
  assign w_valid_o = w_queue_valid;
  assign w_data_o = w_front.snippet ? snippet_word_i : record_word_i;
  assign w_strobe_o = w_strobe;
  assign w_last_o = w_last;

  // Assertions
`ifndef SYNTHESIS
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      {aw_address_o, aw_len_o}
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      {w_data_o, w_strobe_o, w_last_o}
  ));

  a_burst_inside_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> 32'(aw_address_o[11:0]) + ((32'(aw_len_o) + 1) << 2) <= 4096);

  a_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o |-> aw_len_o < 8'(MaxBurstWords));

  a_no_address_while_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(aw_valid_o) |-> !$past(drain_i));

  a_current_ring_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(record_q.ring) < RecordRings);

  a_words_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    record_q.valid |-> record_q.w_words <= record_q.aw_words
      && record_q.aw_words <= record_q.total);

  a_snippet_data_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_queue_valid && w_front.snippet |-> snippet_valid_i);

  a_one_snippet_burst_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_q.discard || ((snippet_q.w_words <= snippet_q.aw_words)
      && (32'(snippet_q.aw_words - snippet_q.w_words) <= MaxBurstWords)));

  a_record_burst_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_wants && aw_free |-> !aw_load_snippet);

  a_snippet_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    snippet_q.held && !snippet_done |=> snippet_q.held);

  a_stale_snippet_not_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_stale |-> !aw_load_snippet && !snippet_start_o);

  a_snippet_not_started_in_discard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_q.discard |-> !snippet_q.started && !aw_load_snippet);

  // A snippet leaves the writer whole: every word taken, and every word addressed unless discarded
  a_snippet_released_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_q.held && !snippet_d.held && !clear_i
    |-> (32'(snippet_q.w_words) + 1 == SnippetRecordWords)
        && (snippet_q.discard || (32'(snippet_q.aw_words) == SnippetRecordWords)));

  a_record_released_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_record_done |-> record_q.aw_words == record_q.total);
`endif

endmodule
