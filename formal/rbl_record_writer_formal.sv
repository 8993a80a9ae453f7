// Record writer proof harness

module rbl_record_writer_formal
  import rbl_pkg::*;
  import rbl_formal_pkg::*;
(
    input logic                    clk_i,
    input logic                    clear_i,
    input logic                    drain_i,
    input logic                    beat_valid_i,
    input logic                    event_valid_i,
    input logic                    snippet_valid_i,
    input logic                    snippet_word_valid_i,
    input logic     [NumRings-1:0] ring_enable_i,
    input logic     [NumRings-1:0] tail_step_i,
    input logic     [NumRings-1:0] failed_clear_i,
    input logic     [NumRings-1:0] error_clear_i,
    input logic     [         3:0] write_bursts_i,
    input axi_rsp_t                axi_rsp_i
);

  localparam rbl_cfg_t Cfg = FormalCfg;
  localparam int unsigned BalanceWidth = 8;
  localparam int unsigned SnippetWordWidth = 10;

  typedef logic signed [BalanceWidth-1:0] balance_t;
  typedef logic [RingIndexWidth-1:0] index_t;

  logic [1:0] cycle_q = '0;
  logic rst_ni;

  // Ring registers, fixed for the whole run
  logic [NumRings-1:0][31:0] ring_base_q;
  index_t [NumRings-1:0] ring_size_q;

  // Software tail, which follows the head one record at a time
  index_t [NumRings-1:0] ring_tail_q;

  logic drained;
  logic snippet_accept;
  logic snippet_word_taken;
  index_t [NumRings-1:0] ring_head;
  logic [NumRings-1:0] ring_record;
  axi_req_t axi_req;

  logic [NumRings-1:0] arrival;
  logic [NumRings-1:0][31:0] drop_increment;
  logic [NumRings-1:0] enable_seen_q;
  logic [NumRings-1:0] enable_last;
  logic [NumRings-1:0] enable_rise;
  logic [NumRings-1:0] publish;

  // Records produced and neither published nor dropped yet, counted here and in the writer
  balance_t [NumRings-1:0] open_q;
  balance_t [NumRings-1:0] held;

  // AXI write channel balance
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  balance_t w_owed_q;
  balance_t b_owed_q;
  balance_t b_ready_q;

  // Snippet words supplied and taken since the admission
  logic snippet_open_q;
  logic [SnippetWordWidth-1:0] supplied_q;
  logic [SnippetWordWidth-1:0] taken_q;

  // Hold reset for the first cycle
  always_ff @(posedge clk_i) begin
    if (cycle_q != 2'd3) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_ni = (cycle_q != '0);

  // Keep the ring bases and sizes constant
  always_ff @(posedge clk_i) begin
    ring_base_q <= ring_base_q;
    ring_size_q <= ring_size_q;
  end

  rbl_record_writer #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .drain_i             (drain_i),
      .drained_o           (drained),
      .beat_valid_i        (beat_valid_i),
      .beat_i              ('0),
      .beat_sequence_o     (),
      .event_valid_i       (event_valid_i),
      .event_i             ('0),
      .snippet_valid_i     (snippet_valid_i),
      .snippet_accept_o    (snippet_accept),
      .snippet_sequence_o  (),
      .snippet_word_valid_i(snippet_word_valid_i),
      .snippet_word_i      ('0),
      .snippet_word_taken_o(snippet_word_taken),
      .ring_enable_i       (ring_enable_i),
      .ring_base_i         (ring_base_q),
      .ring_size_i         (ring_size_q),
      .ring_tail_i         (ring_tail_q),
      .drops_clear_i       ('0),
      .failed_clear_i      (failed_clear_i),
      .error_clear_i       (error_clear_i),
      .write_bursts_i      (write_bursts_i),
      .ring_head_o         (ring_head),
      .ring_drops_o        (),
      .ring_failed_o       (),
      .ring_error_valid_o  (),
      .ring_error_index_o  (),
      .ring_busy_o         (),
      .ring_record_o       (ring_record),
      .ring_drop_o         (),
      .ring_error_o        (),
      .axi_req_o           (axi_req),
      .axi_rsp_i           (axi_rsp_i)
  );

  assign arrival = {snippet_valid_i, event_valid_i, beat_valid_i};
  assign aw_fire = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req.w_valid && axi_rsp_i.w_ready;
  assign b_fire  = axi_rsp_i.b_valid && axi_req.b_ready;

  // Count what each ring holds: queued, in flight and completed ahead of the head
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    index_t pending;
    logic   current;

    assign drop_increment[ring] = dut.g_ring[ring].u_ring_state.drop_increment;
    assign enable_last[ring] = dut.g_ring[ring].u_ring_state.enable_q;
    assign enable_rise[ring] = dut.g_ring[ring].u_ring_state.enable_rise;
    assign publish[ring] = dut.g_ring[ring].u_ring_state.publish;
    assign pending = (dut.g_ring[ring].u_ring_state.complete_q >= dut.g_ring[ring].u_ring_state.head_q)
        ? dut.g_ring[ring].u_ring_state.complete_q - dut.g_ring[ring].u_ring_state.head_q
        : dut.g_ring[ring].u_ring_state.complete_q + ring_size_q[ring]
          - dut.g_ring[ring].u_ring_state.head_q;

    if (ring == 0) begin : g_beats
      assign current = dut.u_issue.record_q.valid && (dut.u_issue.record_q.ring == 2'd0);
      assign held[ring] = balance_t'(dut.u_stage.beat_count) - balance_t'(current);
    end else if (ring == 1) begin : g_events
      assign current = dut.u_issue.record_q.valid && (dut.u_issue.record_q.ring == 2'd1);
      assign held[ring] = balance_t'(dut.u_stage.event_count) - balance_t'(current);
    end else begin : g_snippets
      assign current = dut.u_issue.snippet_q.held && !dut.u_issue.snippet_q.discard
                     && !dut.u_issue.snippet_q.started;
      assign held[ring] = balance_t'(current);
    end

`ifdef CHECK_RECORDS
    // Check the count of the ring
    always_comb begin
      if (rst_ni) begin
        assert (open_q[ring] == held[ring] + balance_t'(dut.g_ring[ring].u_ring_state.inflight_q)
                                + balance_t'(pending));
      end
    end
`endif
  end

  // Constrain the register block, the snippet reader and the AXI subordinate
  always_comb begin
    assume (ring_size_q[0] < 16'd6 && ring_size_q[1] < 16'd6 && ring_size_q[2] < 16'd4);
    if (rst_ni) begin
      assume (!clear_i || (drain_i && drained));
      for (int ring = 0; ring < NumRings; ring++) begin
        assume (!(ring_enable_i[ring] && enable_seen_q[ring] && !enable_last[ring]));
      end
      assume (!snippet_word_valid_i
              || (snippet_open_q && (32'(supplied_q) < SnippetRecordWords)
                  && (32'(supplied_q - taken_q) < SnippetFifoDepth)));
      assume (!axi_rsp_i.b_valid || ((b_ready_q > 0) && (b_owed_q > 0)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_seen_q <= '0;
      ring_tail_q <= '0;
      open_q <= '0;
      w_owed_q <= '0;
      b_owed_q <= '0;
      b_ready_q <= '0;
      snippet_open_q <= 1'b0;
    end else begin
      enable_seen_q <= enable_seen_q | ring_enable_i;

      // Let software free the record under the tail once it is published
      for (int ring = 0; ring < NumRings; ring++) begin
        if (tail_step_i[ring] && (ring_tail_q[ring] != ring_head[ring])) begin
          ring_tail_q[ring] <= (32'(ring_tail_q[ring]) + 1 >= 32'(ring_size_q[ring])) ? '0
                                                                                  : ring_tail_q[ring] + 1'b1;
        end
      end

      // Count records in and out of each ring
      for (int ring = 0; ring < NumRings; ring++) begin
        open_q[ring] <= open_q[ring] + balance_t'(arrival[ring]) - balance_t'(drop_increment[ring])
                      - balance_t'(ring_record[ring]);
      end

      // Balance the write channels
      w_owed_q <= w_owed_q + balance_t'(aw_fire ? 32'(axi_req.aw.len) + 1 : 0) - balance_t'(w_fire);
      b_owed_q <= b_owed_q + balance_t'(aw_fire) - balance_t'(b_fire);
      b_ready_q <= b_ready_q + balance_t'(w_fire && axi_req.w.last) - balance_t'(b_fire);

      // Follow the snippet from its admission
      if (clear_i) begin
        snippet_open_q <= 1'b0;
      end else if (snippet_accept) begin
        snippet_open_q <= 1'b1;
        supplied_q <= '0;
        taken_q <= '0;
      end else begin
        supplied_q <= supplied_q + SnippetWordWidth'(snippet_word_valid_i);
        taken_q <= taken_q + SnippetWordWidth'(snippet_word_taken);
        if (dut.u_issue.snippet_q.held && !dut.u_issue.snippet_d.held) begin
          snippet_open_q <= 1'b0;
        end
      end
    end
  end

`ifdef CHECK_WRITES
  // Bursts queued for W and awaiting responses, as the induction needs them
  localparam int unsigned QueueDepth = Cfg.WriteBursts;

  typedef struct packed {
    logic snippet;
    logic [3:0] len;
  } w_entry_t;

  w_entry_t [QueueDepth-1:0] w_entry;
  logic [1:0] w_count;
  logic w_read;
  logic w_write;
  logic [1:0] t_count;
  logic t_read;
  logic t_write;
  logic [3:0] w_beat;
  balance_t queued_words;
  balance_t queued_snippet_words;
  balance_t queued_record_words;

  assign w_count = dut.u_issue.u_w_queue.count_q;
  assign w_read  = dut.u_issue.u_w_queue.read_pointer_q;
  assign w_write = dut.u_issue.u_w_queue.write_pointer_q;
  assign t_count = dut.u_response.u_tracker.count_q;
  assign t_read  = dut.u_response.u_tracker.read_pointer_q;
  assign t_write = dut.u_response.u_tracker.write_pointer_q;
  assign w_beat  = dut.u_issue.w_beat_q;

  for (genvar index = 0; index < QueueDepth; index++) begin : g_entry
    assign w_entry[index] = dut.u_issue.u_w_queue.storage_q[index];
  end

  // Add up the words still owed on W for each kind of burst
  always_comb begin
    queued_words = '0;
    queued_snippet_words = '0;
    queued_record_words = '0;
    for (int position = 0; position < QueueDepth; position++) begin
      w_entry_t entry;
      balance_t words;
      entry = w_entry[(32'(w_read)+position)%QueueDepth];
      words = balance_t'(entry.len) + balance_t'(1);
      if (position == 0) begin
        words = words - balance_t'(w_beat);
      end
      if (position < int'(w_count)) begin
        queued_words = queued_words + words;
        if (entry.snippet) begin
          queued_snippet_words = queued_snippet_words + words;
        end else begin
          queued_record_words = queued_record_words + words;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(w_count) <= QueueDepth && 32'(t_count) <= QueueDepth);
      assert ((32'(w_write) + QueueDepth - 32'(w_read)) % QueueDepth == 32'(w_count) % QueueDepth);
      assert ((32'(t_write) + QueueDepth - 32'(t_read)) % QueueDepth == 32'(t_count) % QueueDepth);
      assert (w_count <= t_count);
      assert (b_ready_q == balance_t'(t_count) - balance_t'(w_count));
      assert (b_owed_q == balance_t'(t_count) - balance_t'(axi_req.aw_valid));
      assert (w_owed_q == queued_words
                          - (axi_req.aw_valid ? balance_t'(axi_req.aw.len) + balance_t'(1) : '0));
      if (w_count == '0) begin
        assert (w_beat == '0);
      end else begin
        assert (w_beat <= w_entry[w_read].len);
      end
      // The address still waiting is the newest burst, and its W beats may already be gone
      if (axi_req.aw_valid) begin
        assert (t_count != '0);
        assert (axi_req.aw.len < 8'd16);
        assert ((w_count == '0) || (8'(w_entry[w_write^1'b1].len) == axi_req.aw.len));
      end
      if (dut.u_issue.record_q.valid) begin
        assert (((dut.u_issue.record_q.ring == 2'd0) && (32'(dut.u_issue.record_q.total) == BeatRecordWords))
                || ((dut.u_issue.record_q.ring == 2'd1)
                    && (32'(dut.u_issue.record_q.total) == EventRecordWords)));
        assert (dut.u_issue.record_q.w_words <= dut.u_issue.record_q.aw_words);
        assert (dut.u_issue.record_q.aw_words <= dut.u_issue.record_q.total);
        assert (32'(dut.u_issue.record_q.aw_words - dut.u_issue.record_q.w_words)
                == 32'(queued_record_words));
      end else begin
        assert (queued_record_words == '0);
      end
      if (!dut.u_issue.snippet_q.discard) begin
        assert (32'(dut.u_issue.snippet_q.aw_words) <= SnippetRecordWords);
        assert (dut.u_issue.snippet_q.w_words <= dut.u_issue.snippet_q.aw_words);
        assert (32'(dut.u_issue.snippet_q.aw_words - dut.u_issue.snippet_q.w_words)
                == 32'(queued_snippet_words));
      end else begin
        assert (queued_snippet_words == '0);
        assert (!dut.u_issue.snippet_q.started);
      end
      if (!dut.u_issue.snippet_q.held) begin
        assert (queued_snippet_words == '0);
      end
      if (!dut.u_issue.snippet_q.started) begin
        assert (dut.u_issue.snippet_q.aw_words == '0);
      end
    end
  end
`endif

`ifdef CHECK_RECORD_ORDER
  // Ring pointers and the records between them, as the induction needs them
  typedef struct packed {
    logic [1:0] ring;
    logic last;
  } burst_t;

  burst_t [QueueDepth-1:0] t_entry;
  logic   [  NumRings-1:0] ring_earlier;

  for (genvar index = 0; index < QueueDepth; index++) begin : g_burst
    assign t_entry[index] = dut.u_response.u_tracker.storage_q[index];
  end

  // Step from one index to another in ring order
  function automatic index_t distance(index_t from, index_t to, index_t size);
    return (to >= from) ? to - from : to + size - from;
  endfunction

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_order
    index_t size;
    index_t tail;
    index_t head;
    index_t completed;
    index_t reserve;
    logic [2:0] inflight;
    logic [2:0] queued;
    logic [2:0] awaiting;
    logic [2:0] started;
    logic [2:0] fifo_count;

    assign size = ring_size_q[ring];
    assign tail = ring_tail_q[ring];
    assign head = dut.g_ring[ring].u_ring_state.head_q;
    assign completed = dut.g_ring[ring].u_ring_state.complete_q;
    assign reserve = dut.g_ring[ring].u_ring_state.reserve_q;
    assign inflight = 3'(dut.g_ring[ring].u_ring_state.inflight_q);
    assign ring_earlier[ring] = (dut.g_ring[ring].u_ring_state.earlier_q != '0);

    if (ring == 0) begin : g_beats
      assign fifo_count = 3'(dut.u_stage.beat_count);
      assign queued = fifo_count;
      assign started = 3'(dut.u_issue.record_q.valid && (dut.u_issue.record_q.ring == 2'd0));
    end else if (ring == 1) begin : g_events
      assign fifo_count = 3'(dut.u_stage.event_count);
      assign queued = fifo_count;
      assign started = 3'(dut.u_issue.record_q.valid && (dut.u_issue.record_q.ring == 2'd1));
    end else begin : g_snippets
      assign fifo_count = '0;
      assign queued = 3'(dut.u_issue.snippet_q.held && !dut.u_issue.snippet_q.discard);
      assign started = 3'(dut.u_issue.snippet_q.held && dut.u_issue.snippet_q.started);
    end

    // Count the last bursts whose W beats are all sent and whose response is owed
    always_comb begin
      awaiting = '0;
      for (int position = 0; position < QueueDepth; position++) begin
        burst_t entry;
        entry = t_entry[(32'(t_read)+position)%QueueDepth];
        if ((position < int'(t_count) - int'(w_count)) && (entry.ring == 2'(ring)) && entry.last) begin
          awaiting = awaiting + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        if (size < 16'd2) begin
          assert (tail == '0 && head == '0 && completed == '0 && reserve == '0);
        end else begin
          assert (tail < size && head < size && completed < size && reserve < size);
          assert (32'(distance(
              tail, head, size
          )) + 32'(distance(
              head, completed, size
          )) + 32'(distance(
              completed, reserve, size
          )) == 32'(distance(
              tail, reserve, size
          )));
        end
        assert (32'(distance(completed, reserve, size)) == 32'(queued) + 32'(awaiting));
        assert (inflight == started + awaiting);

        // Busy covers every record between the head and the reserve index, and a held error
        assert (32'(dut.g_ring[ring].u_ring_state.held_q) == 32'(distance(
            completed, reserve, size
        )));
        assert (dut.g_ring[ring].u_ring_state.busy_q
                == ((reserve != head) || dut.g_ring[ring].u_ring_state.error_valid_q));
        if (!dut.g_ring[ring].u_ring_state.busy_q) begin
          assert ((queued == '0) && (inflight == '0) && (head == completed));
        end
        if (!enable_seen_q[ring]) begin
          assert (!enable_last[ring] && (queued == '0) && (inflight == '0));
          assert (tail == '0 && head == '0 && completed == '0 && reserve == '0);
          assert (open_q[ring] == '0);
        end
      end
    end
  end

  // With one enable per ring nothing is left from an earlier enable
  always_comb begin
    if (rst_ni) begin
      assert (ring_earlier == '0);
      assert (dut.u_stage.stale_q == '0);
      assert (!dut.u_issue.snippet_q.stale);
    end
  end

  // Every record, burst and snippet belongs to an enabled ring
  always_comb begin
    if (rst_ni) begin
      // Match the bursts still owed on W with their response entries
      for (int position = 0; position < QueueDepth; position++) begin
        burst_t entry;
        w_entry_t beats;
        logic later_same;
        entry = t_entry[(32'(t_read)+int'(t_count)-int'(w_count)+position)%QueueDepth];
        beats = w_entry[(32'(w_read)+position)%QueueDepth];
        later_same = 1'b0;
        for (int later = position + 1; later < QueueDepth; later++) begin
          if ((later < int'(w_count))
              && (w_entry[(32'(w_read) + later) % QueueDepth].snippet == beats.snippet)) begin
            later_same = 1'b1;
          end
        end
        if (position < int'(w_count)) begin
          assert (beats.snippet == (entry.ring == 2'd2));
          if (!beats.snippet) begin
            assert (dut.u_issue.record_q.valid && (entry.ring == dut.u_issue.record_q.ring));
            assert (entry.last
                    == (!later_same && (dut.u_issue.record_q.aw_words == dut.u_issue.record_q.total)));
          end else begin
            assert (dut.u_issue.snippet_q.held && dut.u_issue.snippet_q.started);
            assert (entry.last
                    == (!later_same && (32'(dut.u_issue.snippet_q.aw_words) == SnippetRecordWords)));
          end
        end
      end

      for (int position = 0; position < QueueDepth; position++) begin
        burst_t entry;
        entry = t_entry[(32'(t_read)+position)%QueueDepth];
        if (position < int'(t_count)) begin
          assert (entry.ring != 2'd3);
          assert (enable_seen_q[entry.ring]);
        end
      end
      assert ((32'(dut.u_stage.u_beat_fifo.write_pointer_q) + 2 - 32'(dut.u_stage.u_beat_fifo.read_pointer_q)) % 2
              == 32'(dut.u_stage.beat_count) % 2);
      assert ((32'(dut.u_stage.u_event_fifo.write_pointer_q) + 2 - 32'(dut.u_stage.u_event_fifo.read_pointer_q)) % 2
              == 32'(dut.u_stage.event_count) % 2);
      assert (32'(dut.u_stage.beat_count) <= 2 && 32'(dut.u_stage.event_count) <= 2);
      if (dut.u_issue.record_q.valid) begin
        assert (enable_seen_q[dut.u_issue.record_q.ring]);
        if (dut.u_issue.record_q.ring == 2'd0) begin
          assert (dut.u_stage.beat_count != '0);
        end else begin
          assert (dut.u_stage.event_count != '0);
        end
      end
      if (dut.u_issue.snippet_q.held) begin
        assert (enable_seen_q[2]);
      end
    end
  end
`endif

`ifdef CHECK_DRAIN
  // Check the drain and the channel balance
  always_comb begin
    if (rst_ni) begin
      assert (w_owed_q >= -16);
      assert (b_owed_q >= 0 && b_owed_q <= balance_t'(Cfg.WriteBursts));
      if (drained) begin
        assert (!axi_req.aw_valid && !axi_req.w_valid);
        assert (w_owed_q == 0);
        assert (b_owed_q == 0);
      end
    end
  end
`endif

`ifdef CHECK_SNIPPETS
  // Check that snippets are admitted, dropped and written whole
  always_comb begin
    if (rst_ni) begin
      if (snippet_valid_i) begin
        assert (snippet_accept == (drop_increment[2] == '0));
      end
      if (dut.u_issue.snippet_q.held && !dut.u_issue.snippet_d.held && !clear_i) begin
        assert (32'(dut.u_issue.snippet_q.w_words) + 1 == SnippetRecordWords);
        assert (dut.u_issue.snippet_q.discard
                || (32'(dut.u_issue.snippet_q.aw_words) == SnippetRecordWords));
      end
    end
  end
`endif

`ifdef CHECK_RECORDS
  // Check the head step in the next cycle
  index_t [NumRings-1:0] head_q;
  logic [NumRings-1:0] record_q;
  logic [NumRings-1:0] rise_q;
  logic past_q;

  always_ff @(posedge clk_i) begin
    past_q   <= rst_ni;
    head_q   <= ring_head;
    record_q <= ring_record;
    rise_q   <= enable_rise;
  end

  always_comb begin
    if (rst_ni && past_q) begin
      for (int ring = 0; ring < NumRings; ring++) begin
        if (rise_q[ring]) begin
          assert (ring_head[ring] == '0);
        end else if (record_q[ring]) begin
          assert (ring_head[ring] == ((32'(head_q[ring]) + 1 >= 32'(ring_size_q[ring])) ? '0 : head_q[ring] + 1'b1));
        end else begin
          assert (ring_head[ring] == head_q[ring]);
        end
        assert (ring_record[ring] == publish[ring]);
      end
    end
  end
`endif

endmodule
