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
    output logic     [NumRings-1:0]                     ring_busy_o,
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
  localparam int unsigned RecordWordWidth = $clog2(BeatRecordWords);
  localparam int unsigned MaxFifoDepth = (Cfg.BeatFifoDepth > Cfg.EventFifoDepth) ?
      Cfg.BeatFifoDepth : Cfg.EventFifoDepth;
  localparam int unsigned FlushWidth = $clog2(MaxFifoDepth + 1);
  localparam int unsigned FailedDepth = Cfg.WriteBursts + 1;
  localparam int unsigned HeldDepth = MaxFifoDepth + FailedDepth;
  localparam int unsigned BurstCountWidth = $clog2(Cfg.WriteBursts + 1);
  localparam int unsigned SnippetCountWidth = $clog2(SnippetFifoDepth + 1);

  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [RingSelectWidth-1:0] ring_select_t;
  typedef logic [RingIndexWidth-1:0] index_t;

  // Ring bookkeeping
  logic [NumRings-1:0] arrival;
  logic [NumRings-1:0] fifo_ready;
  logic [NumRings-1:0] accept;
  logic [NumRings-1:0][15:0] sequence_number;
  index_t [NumRings-1:0] slot;
  logic [NumRings-1:0] restart;
  logic [NumRings-1:0] start_ready;
  logic [NumRings-1:0] start;
  logic [NumRings-1:0] discard;
  logic [RecordRings-1:0] record_start;
  logic [RecordRings-1:0] record_discard;
  logic [NumRings-1:0][FlushWidth-1:0] flush_count;
  logic [NumRings-1:0] complete;
  logic complete_failed;
  logic [NumRings-1:0] drop;
  logic [NumRings-1:0] error;

  // Record picked for writing
  logic pick_valid;
  logic pick_ring;
  word_index_t pick_total;
  logic [31:0] pick_address;
  logic record_busy;
  ring_select_t record_ring;
  logic [RecordWordWidth-1:0] record_word_index;
  logic record_done;
  axi_data_t record_word;

  // Held snippet and its FIFO
  logic snippet_start;
  logic snippet_discard;
  logic snippet_held;
  logic snippet_dropping;
  logic snippet_fifo_valid;
  logic [31:0] snippet_fifo_word;
  logic [SnippetCountWidth-1:0] snippet_count;
  logic snippet_pop;

  // Bursts and their responses
  logic [BurstCountWidth-1:0] outstanding;
  logic tracker_ready;
  logic burst_push;
  ring_select_t burst_ring;
  logic burst_last;

  // AXI channels
  logic aw_valid;
  axi_addr_t aw_address;
  logic [7:0] aw_len;
  logic w_valid;
  axi_data_t w_data;
  logic [AxiDataWidth/8-1:0] w_strobe;
  logic w_last;
  logic b_ready;

  // Ignore the read channel and the response ID
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.b.id, axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid};

  // Producers
  assign arrival[RingBeats] = beat_valid_i;
  assign arrival[RingEvents] = event_valid_i;
  assign arrival[RingSnippets] = snippet_valid_i;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    rbl_ring_state #(
        .FailedDepth(FailedDepth),
        .FlushWidth (FlushWidth),
        .HeldDepth  (HeldDepth)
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
        .restart_o        (restart[ring]),
        .start_ready_o    (start_ready[ring]),
        .start_i          (start[ring]),
        .discard_i        (discard[ring]),
        .flush_count_i    (flush_count[ring]),
        .complete_i       (complete[ring]),
        .complete_failed_i(complete_failed),
        .drops_clear_i    (drops_clear_i[ring]),
        .failed_clear_i   (failed_clear_i[ring]),
        .error_clear_i    (error_clear_i[ring]),
        .head_o           (ring_head_o[ring]),
        .drops_o          (ring_drops_o[ring]),
        .failed_o         (ring_failed_o[ring]),
        .error_valid_o    (ring_error_valid_o[ring]),
        .error_index_o    (ring_error_index_o[ring]),
        .busy_o           (ring_busy_o[ring]),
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

  // Stage records and snippet words
  rbl_record_stage #(
      .Cfg       (Cfg),
      .FlushWidth(FlushWidth)
  ) u_stage (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .drain_i             (drain_i),
      .beat_i              (beat_i),
      .event_i             (event_i),
      .accept_i            (accept[RecordRings-1:0]),
      .sequence_i          (sequence_number[RecordRings-1:0]),
      .slot_i              (slot[RecordRings-1:0]),
      .restart_i           (restart[RecordRings-1:0]),
      .start_ready_i       (start_ready[RecordRings-1:0]),
      .ring_base_i         (ring_base_i[RecordRings-1:0]),
      .fifo_ready_o        (fifo_ready),
      .flush_count_o       (flush_count),
      .busy_i              (record_busy),
      .pick_valid_o        (pick_valid),
      .pick_ring_o         (pick_ring),
      .pick_total_o        (pick_total),
      .pick_address_o      (pick_address),
      .start_o             (record_start),
      .discard_o           (record_discard),
      .current_ring_i      (record_ring),
      .word_index_i        (record_word_index),
      .done_i              (record_done),
      .record_word_o       (record_word),
      .snippet_word_valid_i(snippet_word_valid_i),
      .snippet_word_i      (snippet_word_i),
      .snippet_pop_i       (snippet_pop),
      .snippet_held_i      (snippet_held),
      .snippet_dropping_i  (snippet_dropping),
      .snippet_valid_o     (snippet_fifo_valid),
      .snippet_word_o      (snippet_fifo_word),
      .snippet_count_o     (snippet_count)
  );

  // Issue bursts on AW and W
  rbl_record_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .drain_i              (drain_i),
      .write_bursts_i       (write_bursts_i),
      .snippet_base_i       (ring_base_i[RingSnippets]),
      .pick_valid_i         (pick_valid),
      .pick_ring_i          (pick_ring),
      .pick_total_i         (pick_total),
      .pick_address_i       (pick_address),
      .record_busy_o        (record_busy),
      .record_ring_o        (record_ring),
      .record_word_index_o  (record_word_index),
      .record_done_o        (record_done),
      .record_word_i        (record_word),
      .snippet_accept_i     (accept[RingSnippets]),
      .snippet_restart_i    (restart[RingSnippets]),
      .snippet_slot_i       (slot[RingSnippets]),
      .snippet_start_ready_i(start_ready[RingSnippets]),
      .snippet_start_o      (snippet_start),
      .snippet_discard_o    (snippet_discard),
      .snippet_held_o       (snippet_held),
      .snippet_dropping_o   (snippet_dropping),
      .snippet_valid_i      (snippet_fifo_valid),
      .snippet_word_i       (snippet_fifo_word),
      .snippet_count_i      (snippet_count),
      .snippet_pop_o        (snippet_pop),
      .outstanding_i        (outstanding),
      .tracker_ready_i      (tracker_ready),
      .burst_push_o         (burst_push),
      .burst_ring_o         (burst_ring),
      .burst_last_o         (burst_last),
      .aw_valid_o           (aw_valid),
      .aw_address_o         (aw_address),
      .aw_len_o             (aw_len),
      .aw_ready_i           (axi_rsp_i.aw_ready),
      .w_valid_o            (w_valid),
      .w_data_o             (w_data),
      .w_strobe_o           (w_strobe),
      .w_last_o             (w_last),
      .w_ready_i            (axi_rsp_i.w_ready)
  );

  assign start = {snippet_start, record_start};
  assign discard = {snippet_discard, record_discard};
  assign snippet_word_taken_o = snippet_pop;

  // Track responses and complete records
  rbl_record_response #(
      .Cfg(Cfg)
  ) u_response (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .push_i           (burst_push),
      .ring_i           (burst_ring),
      .last_i           (burst_last),
      .ready_o          (tracker_ready),
      .outstanding_o    (outstanding),
      .b_valid_i        (axi_rsp_i.b_valid),
      .b_resp_i         (axi_rsp_i.b.resp),
      .b_ready_o        (b_ready),
      .complete_o       (complete),
      .complete_failed_o(complete_failed)
  );

  assign drained_o = drain_i && !aw_valid && !w_valid && !b_ready;

  // AXI manager outputs
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw.id = '0;
    axi_req_o.aw.addr = aw_address;
    axi_req_o.aw.len = aw_len;
    axi_req_o.aw.size = 3'b010;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data = w_data;
    axi_req_o.w.strb = w_strobe;
    axi_req_o.w.last = w_last;
    axi_req_o.w_valid = w_valid;
    axi_req_o.b_ready = b_ready;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = 1'b0;
  end

  // Assertions
`ifndef SYNTHESIS
  a_clear_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !aw_valid && !w_valid && !b_ready);

  a_read_channel_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !axi_req_o.ar_valid && !axi_req_o.r_ready);

  // W beats owed for accepted addresses and responses owed for them
  localparam int unsigned BalanceWidth = 8;

  logic signed [BalanceWidth-1:0] w_owed_q;
  logic signed [BalanceWidth-1:0] b_owed_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire  = axi_rsp_i.b_valid && axi_req_o.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= '0;
      b_owed_q <= '0;
    end else begin
      w_owed_q <= w_owed_q + BalanceWidth'(aw_fire ? 32'(axi_req_o.aw.len) + 1 : 0)
                - BalanceWidth'(w_fire);
      b_owed_q <= b_owed_q + BalanceWidth'(aw_fire) - BalanceWidth'(b_fire);
    end
  end

  a_drained_nothing_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drained_o |-> (w_owed_q == '0) && (b_owed_q == '0));

  a_w_within_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_owed_q >= -16);

  // Records produced that are neither published nor dropped, against what the rings hold
  logic signed [NumRings-1:0][BalanceWidth-1:0] open_q;
  logic signed [NumRings-1:0][BalanceWidth-1:0] held;
  logic signed [NumRings-1:0][BalanceWidth-1:0] published_later;
  logic [NumRings-1:0] open_known_q;
  logic [NumRings-1:0] open_wrong;
  logic [NumRings-1:0][31:0] drop_increment;
  logic [NumRings-1:0] publish;
  logic [NumRings-1:0] enable_rise;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_held
    logic signed [BalanceWidth-1:0] pending;
    index_t head;
    index_t completed;
    logic signed [BalanceWidth-1:0] queued;

    assign drop_increment[ring] = g_ring[ring].u_ring_state.drop_increment;
    assign publish[ring] = g_ring[ring].u_ring_state.publish;
    assign enable_rise[ring] = g_ring[ring].u_ring_state.enable_rise;
    assign head = g_ring[ring].u_ring_state.head_q;
    assign completed = g_ring[ring].u_ring_state.complete_q;
    assign pending = BalanceWidth'((completed >= head) ? completed - head
                                                       : completed + ring_size_i[ring] - head);

    if (ring == RingBeats) begin : g_beats
      assign queued = BalanceWidth'(u_stage.beat_count)
                    - BalanceWidth'(u_issue.record_q.valid && (32'(record_ring) == RingBeats));
    end else if (ring == RingEvents) begin : g_events
      assign queued = BalanceWidth'(u_stage.event_count)
                    - BalanceWidth'(u_issue.record_q.valid && (32'(record_ring) == RingEvents));
    end else begin : g_snippets
      assign queued = BalanceWidth'(snippet_held && !snippet_dropping
                                    && !u_issue.snippet_q.started);
    end

    assign held[ring] = queued + BalanceWidth'(g_ring[ring].u_ring_state.inflight_q) + pending;
    assign published_later[ring] = enable_rise[ring] ? '0 : pending - BalanceWidth'(publish[ring]);
    assign open_wrong[ring] = open_known_q[ring] && (open_q[ring] != held[ring]);
  end

  // A re-enable abandons the records in flight unpublished, so stop comparing until the next
  // clear, which leaves only completed records behind the head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_known_q <= '1;
    end else begin
      for (int ring = 0; ring < NumRings; ring++) begin
        if (clear_i) begin
          open_q[ring] <= published_later[ring];
          open_known_q[ring] <= 1'b1;
        end else begin
          open_q[ring] <= open_q[ring] + BalanceWidth'(arrival[ring])
                        - BalanceWidth'(drop_increment[ring]) - BalanceWidth'(publish[ring]);
          if (enable_rise[ring] && (open_q[ring] != '0)) begin
            open_known_q[ring] <= 1'b0;
          end
        end
      end
    end
  end

  a_records_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_wrong == '0);

  a_snippet_admitted_or_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snippet_valid_i |-> accept[RingSnippets] != (drop_increment[RingSnippets] != '0));

  cp_beat_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop[RingBeats]);

  cp_event_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop[RingEvents]);

  cp_snippet_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop[RingSnippets]);

  cp_beat_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error[RingBeats]);

  cp_event_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error[RingEvents]);

  cp_snippet_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error[RingSnippets]);
`endif

endmodule
