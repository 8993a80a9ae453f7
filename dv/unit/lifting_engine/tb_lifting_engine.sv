// Lifting engine testbench

`timescale 1ns / 1ps

module tb_lifting_engine;
  import rbl_pkg::*;
  import lifting_model_pkg::*;

  localparam rbl_cfg_t Cfg = DefaultCfg;
  localparam int Depth = 4096;
  localparam int FullScale = 32767;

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

  string test_name;
  int errors;
  int checks;
  int max_latency;
  longint max_magnitude[6];
  lifting_model model;
  logic [3:0] flags[][];
  longint last_done;
  bit background_on;
  longint cycle;
  longint last_strobe;

  rbl_lifting_engine #(
      .Cfg(Cfg)
  ) dut (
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

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Count cycles and check the arbiter when requests meet
  int both_requests;
  int held_by_lifting;
  int rest_checks;
  bit quiet;
  initial begin
    cycle = 0;
    both_requests = 0;
    held_by_lifting = 0;
    rest_checks = 0;
    quiet = 1'b1;
    forever begin
      @(posedge clk);
      cycle++;

      // Outputs read zero in the first cycle after a reset or clear
      if (rst_n && !clear && quiet) begin
        if (done_valid || done_tick != '0 || feature_rvalid || snippet_rvalid) begin
          fail("outputs not at rest after reset or clear");
        end
        rest_checks++;
      end
      quiet = !rst_n || clear;

      if (rst_n && !clear) begin
        if (feature_req && snippet_req) begin
          both_requests++;
          if (snippet_gnt) fail("snippet granted over a feature request");
        end
        if ((feature_req || snippet_req) && dut.step_q != 3'd0) begin
          held_by_lifting++;
          if (feature_gnt || snippet_gnt) fail("read granted while the tick sequence runs");
        end
      end
    end
  end

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("%t ERROR %s", $time, message);
  endfunction

  // Split a history word
  function automatic longint word_coef(logic [HistoryWordWidth-1:0] word);
    return longint'($signed(word[BeatSampleWidth+:CoefWidth]));
  endfunction

  function automatic longint word_sample(logic [HistoryWordWidth-1:0] word);
    return longint'($signed(word[BeatSampleWidth-1:0]));
  endfunction

  // Read one word through the feature port
  task automatic feature_read(input int lead, input longint position,
                              output logic [HistoryWordWidth-1:0] word);
    @(negedge clk);
    feature_req  = 1'b1;
    feature_lead = 2'(lead);
    feature_addr = HistoryAddrWidth'(position);
    #1;
    while (!feature_gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    feature_req = 1'b0;
    if (!feature_rvalid) fail("feature rvalid missing one cycle after the grant");
    word = feature_rdata;
  endtask

  // Read one word through the snippet port
  task automatic snippet_read(input int lead, input longint position,
                              output logic [HistoryWordWidth-1:0] word);
    @(negedge clk);
    snippet_req  = 1'b1;
    snippet_lead = 2'(lead);
    snippet_addr = HistoryAddrWidth'(position);
    #1;
    while (!snippet_gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    snippet_req = 1'b0;
    if (!snippet_rvalid) fail("snippet rvalid missing one cycle after the grant");
    word = snippet_rdata;
  endtask

  // Compare one word against the model at a position
  task automatic check_word(input int lead, input longint position,
                            input logic [HistoryWordWidth-1:0] word, input bit coef_final);
    longint expect_coef;
    checks++;
    if (position < model.first) begin
      if (word != '0)
        fail($sformatf("lead %0d position %0d before the first tick reads %h", lead, position, word
             ));
      return;
    end
    if (word_sample(word) != model.sample_at(lead, position)) begin
      fail($sformatf(
           "lead %0d position %0d sample %0d expected %0d",
           lead,
           position,
           word_sample(
               word
           ),
           model.sample_at(
               lead, position
           )
           ));
    end
    if (word[HistoryWordWidth-1-:4] != flags[lead][position-model.first]) begin
      fail($sformatf(
           "lead %0d position %0d flags %h expected %h",
           lead,
           position,
           word[HistoryWordWidth-1-:4],
           flags[lead][position-model.first]
           ));
    end
    if (coef_final) begin
      expect_coef = model.coefficient(lead, position);
      if (word_coef(word) != expect_coef) begin
        fail($sformatf(
             "lead %0d position %0d level %0d coefficient %0d expected %0d",
             lead,
             position,
             trailing_zeros(
                 position
             ) + 1,
             word_coef(
                 word
             ),
             expect_coef
             ));
      end
    end
  endtask

  // Build a segment of samples and its reference transform
  function automatic void new_segment(longint first, int count, string kind);
    model = new(NumLeads, first, count);
    flags = new[NumLeads];
    for (int lead = 0; lead < NumLeads; lead++) begin
      flags[lead] = new[count];
      for (int index = 0; index < count; index++) begin
        longint value;
        case (kind)
          "alternate": value = (index % 2 == 0) ? FullScale : -FullScale - 1;
          "smooth": value = longint'(12000.0 * $sin(real'(index) * 0.05 * (lead + 1)));
          default: begin
            if ($urandom_range(3) == 0) value = $signed(16'($urandom));
            else value = longint'($urandom_range(4000)) - 2000;
          end
        endcase
        model.sample[lead][index] = value;
        flags[lead][index] = 4'($urandom);
      end
    end
  endfunction

  // Drive one tick and wait for its done strobe
  task automatic drive_tick(input longint index);
    int latency;
    @(negedge clk);
    while (cycle - last_strobe < 40) @(negedge clk);
    last_strobe = cycle;
    tick_valid = 1'b1;
    tick = '0;
    tick.index = tick_t'(index);
    for (int lead = 0; lead < NumLeads; lead++) begin
      tick.beat_sample[lead] = beat_sample_t'(model.sample[lead][index-model.first]);
      tick.quality[lead] = quality_t'(flags[lead][index-model.first]);
      tick.sample[lead] = sample_t'($urandom);
    end
    @(negedge clk);
    tick_valid = 1'b0;
    latency = 1;
    while (!done_valid) begin
      @(negedge clk);
      latency++;
      if (latency > 256) begin
        fail($sformatf("no done strobe for tick %0d", index));
        return;
      end
    end
    if (done_tick != tick_t'(index))
      fail($sformatf("done tick %0d expected %0d", done_tick, index));
    if (latency != 32) fail($sformatf("done %0d cycles after the tick, not 32", latency));
    if (latency > max_latency) max_latency = latency;
    last_done = index;
  endtask

  // Check every coefficient that became final at a tick
  task automatic check_final(input longint index);
    logic [HistoryWordWidth-1:0] word;
    for (int level = 1; level <= 6; level++) begin
      longint position = index - ((level == 6) ? ApproxDelay : DetailDelay[level]);
      int zeros = trailing_zeros(position);
      bit match = (level == 6) ? (zeros >= Levels) : (zeros == level - 1);
      if (!match || position < model.first - 8) continue;
      for (int lead = 0; lead < NumLeads; lead++) begin
        feature_read(lead, position, word);
        check_word(lead, position, word, 1'b1);
        if (position >= model.first) begin
          longint magnitude = word_coef(word);
          if (magnitude < 0) magnitude = -magnitude;
          if (magnitude > max_magnitude[level-1]) max_magnitude[level-1] = magnitude;
        end
      end
    end
  endtask

  // Random snippet reads of older words while ticks and feature reads run
  task automatic background_reads();
    logic [HistoryWordWidth-1:0] word;
    while (background_on) begin
      int lead = $urandom_range(NumLeads - 1);
      longint newest = last_done;
      longint position = newest - longint'($urandom_range(Depth - 200));
      repeat ($urandom_range(30)) @(negedge clk);
      if (!background_on) break;
      if (position < model.first - 2000) continue;
      snippet_read(lead, position, word);
      check_word(lead, position, word, position + final_delay(position) <= newest);
    end
  endtask

  // Run a segment tick by tick with checks at finality
  task automatic run_segment(input int count);
    for (int index = 0; index < count; index++) begin
      longint tick_index = model.first + index;
      drive_tick(tick_index);
      check_final(tick_index);
      repeat ($urandom_range(40)) @(negedge clk);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_random();
    longint first = longint'({$urandom, $urandom}) & 48'h7FFF_FFFF_0000;
    first += $urandom_range(100);
    $display("random: 5,000 ticks from tick %0d", first);
    new_segment(first, 5000, "random");
    model.transform();
    background_on = 1'b1;
    fork
      run_segment(5000);
      background_reads();
    join_any
    background_on = 1'b0;
    wait fork;
  endtask

  // Find the worst sign pattern of a coefficient's equivalent filter
  function automatic void worst_pattern(int level, ref longint pattern[]);
    longint target = (level == 6) ? 512 : 512 + (longint'(1) << (level - 1));
    lifting_model probe;
    pattern = new[256];
    for (int offset = -128; offset < 128; offset++) begin
      probe = new(1, 0, 1024);
      foreach (probe.sample[0][index]) probe.sample[0][index] = 0;
      probe.sample[0][target+offset] = longint'(1) << 24;
      probe.transform();
      pattern[offset+128] = (probe.coefficient(0, target) < 0) ? -FullScale - 1 : FullScale;
    end
  endfunction

  task automatic test_full_scale();
    longint first = 64;
    longint pattern[];
    $display("full_scale: alternating input, then the worst pattern of each level");
    new_segment(first, 600, "alternate");
    model.transform();
    run_segment(600);

    // Place one worst-case pattern per coefficient kind, 256 ticks apart
    reset_dut();
    new_segment(first, 6 * 256 + 400, "alternate");
    for (int level = 1; level <= 6; level++) begin
      int base = level * 256 + ((level == 6) ? 0 : (1 << (level - 1))) - int'(first);
      worst_pattern(level, pattern);
      for (int lead = 0; lead < NumLeads; lead++) begin
        for (int index = 0; index < 256; index++) begin
          model.sample[lead][base+index] = (lead == 1) ? -pattern[index] - 1 : pattern[index];
        end
      end
    end
    model.transform();
    run_segment(6 * 256 + 400);
    for (int level = 1; level <= 6; level++) begin
      $display("  %s peak magnitude %0d (limit %0d)",
               (level == 6) ? "level-5 approximation" : $sformatf("level-%0d detail", level),
               max_magnitude[level-1], 1 << 18);
      if (max_magnitude[level-1] >= (1 << 18)) fail("coefficient beyond the 19-bit range");
    end
    if (max_magnitude[4] < 90000) fail("worst pattern did not reach the level-5 bound");
  endtask

  task automatic test_inverse();
    longint first = 1000 + $urandom_range(63);
    int count = 3000;
    int usable = count - ApproxDelay;
    int compared = 0;
    longint values[];
    logic [HistoryWordWidth-1:0] word;
    $display("inverse: %0d ticks, then read back and invert", count);
    new_segment(first, count, "random");
    model.transform();
    run_segment(count);
    for (int lead = 0; lead < NumLeads; lead++) begin
      values = new[usable];
      for (int index = 0; index < usable; index++) begin
        feature_read(lead, first + index, word);
        values[index] = word_coef(word);
      end
      model.inverse(values);
      for (int index = 0; index < usable - 200; index++) begin
        compared++;
        if (values[index] != model.sample[lead][index]) begin
          fail($sformatf(
               "lead %0d position %0d rebuilt %0d expected %0d",
               lead,
               first + index,
               values[index],
               model.sample[lead][index]
               ));
        end
      end
      $display("  lead %0d rebuilt", lead);
    end
    checks += compared;
    $display("  %0d samples rebuilt exactly", compared - errors);
  endtask

  // Read in the first cycle after a reset or clear ends and expect zero
  task automatic read_after_reset(string which);
    logic [HistoryWordWidth-1:0] word;
    feature_req  = 1'b1;
    feature_lead = 2'd1;
    feature_addr = HistoryAddrWidth'(model.first + 10);
    #1;
    if (!feature_gnt) fail($sformatf("no grant in the first cycle after %s", which));
    @(negedge clk);
    feature_req = 1'b0;
    word = feature_rdata;
    if (!feature_rvalid || word != '0) fail($sformatf("read after %s returned %h", which, word));
    checks++;
  endtask

  task automatic test_clear();
    longint first = 5000;
    $display("clear: 400 ticks, clear in mid-sequence, 400 ticks, reset in mid-sequence");
    new_segment(first, 400, "random");
    model.transform();
    run_segment(400);

    // Clear three cycles into a tick sequence
    @(negedge clk);
    while (cycle - last_strobe < 40) @(negedge clk);
    last_strobe = cycle;
    tick_valid  = 1'b1;
    tick.index  = tick_t'(first + 400);
    @(negedge clk);
    tick_valid = 1'b0;
    repeat (2) @(negedge clk);
    clear = 1'b1;
    feature_req = 1'b1;
    feature_lead = 2'd1;
    feature_addr = HistoryAddrWidth'(model.first + 10);
    #1;
    if (feature_gnt) fail("grant while clear_i is high");
    @(negedge clk);
    clear = 1'b0;
    read_after_reset("clear_i");
    if (done_valid) fail("done strobe after clear_i");
    new_segment(first + 401, 400, "random");
    model.transform();
    run_segment(400);
    $display("  segment after clear_i checked");

    // Reset in mid-sequence, then read in the first cycle after it
    @(negedge clk);
    while (cycle - last_strobe < 40) @(negedge clk);
    last_strobe = cycle;
    tick_valid  = 1'b1;
    tick.index  = tick_t'(first + 801);
    @(negedge clk);
    tick_valid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    read_after_reset("rst_ni");
    new_segment(first + 900, 400, "smooth");
    model.transform();
    run_segment(400);
    $display("  segment after rst_ni checked");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    max_latency = 0;
    last_done = 0;
    last_strobe = 0;
    background_on = 1'b0;
    foreach (max_magnitude[level]) max_magnitude[level] = 0;
    // Start high so the reset has an edge even from a random initial state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear = 1'b0;
    tick_valid = 1'b0;
    tick = '0;
    feature_req = 1'b0;
    feature_lead = '0;
    feature_addr = '0;
    snippet_req = 1'b0;
    snippet_lead = '0;
    snippet_addr = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    model = new(NumLeads, 0, 1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("test %s", test_name);
    case (test_name)
      "random": test_random();
      "full_scale": test_full_scale();
      "inverse": test_inverse();
      "clear": test_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (10) @(negedge clk);
    $display("done latency %0d cycles", max_latency);
    $display("%0d cycles with feature and snippet requests together, %0d held by the sequence",
             both_requests, held_by_lifting);
    if (max_latency > 256) fail("done latency over 256 cycles");
    if (checks == 0) fail("no checks ran");
    if (rest_checks == 0) fail("outputs were never checked after a reset");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #100ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
