// Snippet reader on the lifting engine testbench

`timescale 1ns / 1ps

module tb_snippet_reader;
  import rbl_pkg::*;

  localparam rbl_cfg_t Cfg = DefaultCfg;
  localparam int unsigned TickSpacing = 200;
  localparam int unsigned RrTicks = 240;
  localparam int unsigned Beats = 40;
  localparam int unsigned SnippetWords = 389;
  localparam int unsigned FifoWords = 32;
  localparam longint unsigned FirstTick = 64'h0001_2345_0000;

  logic clk;
  logic rst_n;
  logic clear;
  logic tick_valid;
  tick_bus_t tick;
  logic done_valid;
  tick_t done_tick;
  logic feature_req;
  logic [1:0] feature_lead;
  logic [HistoryAddrWidth-1:0] feature_addr;
  logic feature_gnt;
  logic feature_rvalid;
  logic [HistoryWordWidth-1:0] feature_rdata;
  logic snippet_req;
  logic [1:0] snippet_lead;
  logic [HistoryAddrWidth-1:0] snippet_addr;
  logic snippet_gnt;
  logic snippet_rvalid;
  logic [HistoryWordWidth-1:0] snippet_rdata;

  logic [NumClasses-1:0] class_mask;
  logic [7:0] every;
  logic request;
  logic [7:0] pre_fiducial;
  logic beat_valid;
  beat_t beat;
  logic [15:0] beat_sequence;
  logic snippet_valid;
  logic snippet_accept;
  logic [15:0] snippet_sequence;
  logic word_valid;
  logic [31:0] word;
  logic word_taken;
  logic [15:0] truncated_count;

  rbl_lifting_engine #(
      .Cfg(Cfg)
  ) u_lifting (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .tick_valid_i    (tick_valid),
      .tick_i          (tick),
      .done_valid_o    (done_valid),
      .done_tick_o     (done_tick),
      .feature_req_i   (feature_req),
      .feature_lead_i  (feature_lead),
      .feature_addr_i  (feature_addr),
      .feature_gnt_o   (feature_gnt),
      .feature_rvalid_o(feature_rvalid),
      .feature_rdata_o (feature_rdata),
      .snippet_req_i   (snippet_req),
      .snippet_lead_i  (snippet_lead),
      .snippet_addr_i  (snippet_addr),
      .snippet_gnt_o   (snippet_gnt),
      .snippet_rvalid_o(snippet_rvalid),
      .snippet_rdata_o (snippet_rdata)
  );

  rbl_snippet_reader u_reader (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .class_mask_i      (class_mask),
      .every_i           (every),
      .request_i         (request),
      .pre_fiducial_i    (pre_fiducial),
      .tick_valid_i      (tick_valid),
      .tick_index_i      (tick.index),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .beat_sequence_i   (beat_sequence),
      .snippet_valid_o   (snippet_valid),
      .snippet_accept_i  (snippet_accept),
      .snippet_sequence_i(snippet_sequence),
      .read_req_o        (snippet_req),
      .read_lead_o       (snippet_lead),
      .read_addr_o       (snippet_addr),
      .read_gnt_i        (snippet_gnt),
      .read_rvalid_i     (snippet_rvalid),
      .read_rdata_i      (snippet_rdata),
      .word_valid_o      (word_valid),
      .word_o            (word),
      .word_taken_i      (word_taken),
      .truncated_count_o (truncated_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Expected contents of one snippet
  typedef struct {
    longint unsigned fiducial;
    int unsigned pre_fiducial;
    int unsigned beat_sequence;
    int unsigned sequence_number;
    logic [11:0] quality;
    logic [2:0] class_id;
  } snippet_t;

  int errors;
  longint unsigned cycle;
  longint unsigned strobe_cycle;
  longint unsigned busy_until;
  logic [15:0] samples[longint unsigned][NumLeads];
  snippet_t pending[$];
  logic [31:0] fifo[$];
  bit held;
  int unsigned received;
  int unsigned snippets_done;
  int unsigned snippet_sequence_count;
  int unsigned feature_reads;
  int unsigned feature_waits;
  int unsigned feature_wait_max;
  int unsigned snippet_reads;
  int unsigned snippet_blocked_by_feature;
  int unsigned snippet_blocked_by_lifting;
  int unsigned done_latency_max;
  bit feature_on;
  int take_rate;

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("%0d ERROR %s", cycle, message);
  endfunction

  // Levels lifted for a tick: trailing zeros of n + 2, at most five
  function automatic int unsigned levels_of(longint unsigned index);
    longint unsigned next;
    next = index + 2;
    for (int unsigned level = 0; level < 5; level++) begin
      if (next[level]) return level;
    end
    return 5;
  endfunction

  // Check the arbiter against the sequence's own busy window
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !clear) begin
      bit busy;
      busy = (cycle <= busy_until) && (cycle > strobe_cycle);
      if (feature_req && !busy && !feature_gnt) begin
        fail("feature read held back outside the lifting sequence");
      end
      if (feature_req && !feature_gnt) feature_waits++;
      if (snippet_gnt && (busy || feature_req)) fail("snippet read granted over a higher priority");
      if (snippet_req && !snippet_gnt) begin
        if (busy) snippet_blocked_by_lifting++;
        else if (feature_req) snippet_blocked_by_feature++;
        else fail("snippet read refused with the port free");
      end
      if (snippet_gnt) snippet_reads++;
    end
  end

  // Drive ticks at a fixed spacing and time their done strobes
  task automatic drive_ticks(input int unsigned count, input longint unsigned first);
    for (int unsigned index = 0; index < count; index++) begin
      longint unsigned tick_index;
      int unsigned latency;
      tick_index = first + index;
      @(negedge clk);
      tick_valid = 1'b1;
      tick = '0;
      tick.index = tick_t'(tick_index);
      for (int lead = 0; lead < NumLeads; lead++) begin
        samples[tick_index][lead] = 16'($urandom);
        tick.beat_sample[lead] = beat_sample_t'(samples[tick_index][lead]);
        tick.quality[lead] = quality_t'($urandom);
        tick.sample[lead] = sample_t'($urandom);
      end
      strobe_cycle = cycle;
      busy_until   = cycle + 1 + 6 * levels_of(tick_index);
      @(negedge clk);
      tick_valid = 1'b0;
      latency = 1;
      while (!done_valid && latency < 100) begin
        @(negedge clk);
        latency++;
      end
      if (latency != 32) fail($sformatf("done %0d cycles after tick %0d, not 32", latency, index));
      if (latency > done_latency_max) done_latency_max = latency;
      repeat (TickSpacing - latency - 1) @(negedge clk);
    end
  endtask

  // Feature reads after every done strobe, like the beat tracker's sweep, and at random times
  initial begin
    feature_req  = 1'b0;
    feature_lead = '0;
    feature_addr = '0;
    forever begin
      @(negedge clk);
      if (!feature_on || !(done_valid || $urandom_range(0, 999) < 3)) continue;
      repeat ($urandom_range(0, 3)) @(negedge clk);
      for (int read = $urandom_range(10, 90); read > 0; read--) begin
        feature_req  = 1'b1;
        feature_lead = 2'($urandom_range(0, NumLeads - 1));
        feature_addr = HistoryAddrWidth'($urandom);
        @(posedge clk);
        while (!feature_gnt) @(posedge clk);
        feature_reads++;
        @(negedge clk);
        feature_req = 1'b0;
        if ($urandom_range(0, 3) == 0) @(negedge clk);
      end
    end
  end

  // Writer side: admit every offer while no snippet is held, take words at a random rate
  assign snippet_accept   = snippet_valid && !held;
  assign snippet_sequence = 16'(snippet_sequence_count);

  always @(posedge clk) begin
    word_taken <= 1'b0;
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      if (snippet_valid) snippet_sequence_count <= snippet_sequence_count + 1;
      if (snippet_accept) begin
        held <= 1'b1;
        received = 0;
      end
      if (fifo.size() != 0 && $urandom_range(0, 99) < take_rate) begin
        check_word(fifo.pop_front());
        word_taken <= 1'b1;
      end
      if (word_valid) begin
        fifo.push_back(word);
        if (fifo.size() > FifoWords)
          fail($sformatf("%0d words in a %0d-word FIFO", fifo.size(), FifoWords));
      end
    end
  end

  // Beat-path sample of a tick, zero before the first tick as the history returns it
  function automatic logic [15:0] sample_at(longint unsigned tick_index, int unsigned lead);
    return samples.exists(tick_index) ? samples[tick_index][lead] : 16'h0000;
  endfunction

  // Compare one word of the oldest snippet with the driven samples
  task automatic check_word(logic [31:0] value);
    snippet_t snippet;
    logic [31:0] expected;
    longint unsigned start;
    if (pending.size() == 0) begin
      fail("snippet word with no snippet admitted");
      return;
    end
    snippet = pending[0];
    start   = snippet.fiducial - snippet.pre_fiducial;
    if (received == 0) expected = {8'(snippet.pre_fiducial), 8'd3, 16'(snippet.sequence_number)};
    else if (received == 1) expected = snippet.fiducial[31:0];
    else if (received == 2) expected = {16'(snippet.beat_sequence), snippet.fiducial[47:32]};
    else if (received == 3) expected = {13'd0, snippet.class_id, 4'd0, snippet.quality};
    else if (received < SnippetWords - 1) begin
      int unsigned index;
      int unsigned lead;
      int unsigned sample;
      index = received - 4;
      lead = index / 128;
      sample = 2 * (index % 128);
      expected = {sample_at(start + sample + 1, lead), sample_at(start + sample, lead)};
    end else begin
      expected = {1'b0, 6'd0, 9'd384, 16'(snippet.sequence_number)};
    end
    if (value != expected) begin
      fail($sformatf(
           "snippet %0d word %0d is 0x%08h, expected 0x%08h",
           snippet.sequence_number,
           received,
           value,
           expected
           ));
    end
    received++;
    if (received == SnippetWords) begin
      void'(pending.pop_front());
      snippets_done++;
      held <= 1'b0;
    end
  endtask

  // Beat records every RR, each one picked by the class mask
  task automatic run_beats(input longint unsigned first_tick);
    for (int unsigned index = 0; index < Beats; index++) begin
      snippet_t snippet;
      int unsigned pre;
      while (!tick_valid || tick.index < tick_t'(first_tick + 300 + index * RrTicks)) begin
        @(negedge clk);
      end
      repeat (40) @(negedge clk);
      beat = '0;
      beat.tick = tick.index - 264;
      beat.class_id = class_t'($urandom_range(0, 4));
      beat.quality = 12'($urandom);
      pre_fiducial = 8'($urandom_range(90, 135));
      pre = (pre_fiducial < 96) ? 96 : (pre_fiducial > 128) ? 128 : pre_fiducial;
      beat_sequence = 16'($urandom);
      snippet.fiducial = beat.tick;
      snippet.pre_fiducial = pre;
      snippet.beat_sequence = beat_sequence;
      snippet.sequence_number = snippet_sequence_count;
      snippet.quality = beat.quality;
      snippet.class_id = beat.class_id;
      if (held) fail("beat record while the previous snippet is still held");
      pending.push_back(snippet);
      beat_valid = 1'b1;
      @(negedge clk);
      beat_valid = 1'b0;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    strobe_cycle = 0;
    busy_until = 0;
    snippets_done = 0;
    snippet_sequence_count = 0;
    feature_reads = 0;
    feature_waits = 0;
    snippet_reads = 0;
    snippet_blocked_by_feature = 0;
    snippet_blocked_by_lifting = 0;
    done_latency_max = 0;
    feature_on = 0;
    take_rate = 60;

    // Give the asynchronous reset a real falling edge before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    tick_valid = 1'b0;
    tick = '0;
    class_mask = '1;
    every = '0;
    request = 1'b0;
    pre_fiducial = 8'd100;
    beat_valid = 1'b0;
    beat = '0;
    beat_sequence = '0;
    $display("tb_snippet_reader: a beat every %0d ticks, ticks %0d cycles apart", RrTicks,
             TickSpacing);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    feature_on = 1;
    fork
      begin
        forever begin
          repeat (20000) @(negedge clk);
          $display("%0d cycles: %0d snippets, %0d snippet reads, %0d feature reads", cycle,
                   snippets_done, snippet_reads, feature_reads);
        end
      end
      begin
        forever begin
          @(negedge clk);
          if (take_rate == 0) take_rate = ($urandom_range(0, 99) < 2) ? 60 : 0;
          else if ($urandom_range(0, 999) < 2) take_rate = 0;
        end
      end
    join_none
    fork
      drive_ticks(300 + Beats * RrTicks + 300, FirstTick);
      run_beats(FirstTick);
    join
    disable fork;
    take_rate = 60;
    repeat (2000) @(negedge clk);

    $display(
        "%0d snippets of %0d words checked, %0d reads, %0d refused for lifting, %0d for features",
        snippets_done, SnippetWords, snippet_reads, snippet_blocked_by_lifting,
        snippet_blocked_by_feature);
    $display(
        "%0d feature reads, %0d cycles waiting for the lifting sequence, done %0d cycles after every tick",
        feature_reads, feature_waits, done_latency_max);
    if (feature_waits == 0) fail("no feature read ever met the lifting sequence");
    if (snippets_done != Beats)
      fail($sformatf("%0d snippets completed of %0d", snippets_done, Beats));
    if (truncated_count != 0) fail($sformatf("%0d snippets truncated at this RR", truncated_count));
    if (snippet_blocked_by_feature == 0) fail("no snippet read ever met a feature read");
    if (snippet_blocked_by_lifting == 0) fail("no snippet read ever met the lifting sequence");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
