// Roblin-ECG top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import rbl_pkg::*;
  import rbl_env_pkg::*;

  localparam real HalfPeriod = 61.035;
  localparam longint WatchdogCycles = 400000;

  logic clk = 0;
  longint cycle = 0;

  rbl_tb_if tb (.clk_i(clk));
  rbl_apb_if apb_if (.clk_i(clk), .rst_ni(tb.rst_n));
  rbl_axi_if axi_if (.clk_i(clk));

  rbl_apb_driver apb;
  rbl_axi_memory memory;
  rbl_scoreboard scoreboard;
  rbl_coverage coverage;
  rbl_test_base test;

  // Clock and cycle count
  always #(HalfPeriod) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign tb.cycle = cycle;

  // Drive the idle pins from a block that never waits, because Verilator evaluates the logic behind
  // a pin that a waiting process writes again at every clock edge
  initial begin
    tb.mod_data = '0;
    tb.lead_off = '0;
    axi_if.rsp = '0;
  end

  // Start with a falling reset edge, so the asynchronous reset reaches every flop before the first clock
  initial begin
    tb.rst_n = 1;
    tb.memory_rst_n = 1;
    #1;
    tb.rst_n = 0;
    tb.memory_rst_n = 0;
  end

  // Hold the design's assertions off for the first two clock edges of reset. A reset synchronizer
  // that powers up low gives the flops behind it no falling reset edge in simulation, so they take
  // their reset values only at the first clock edge, while silicon resets them on the level.
  initial begin
    $assertoff(0, dut);
    repeat (2) @(posedge clk);
    $asserton(0, dut);
  end

  rbl_top #(
    .Cfg(DefaultCfg)
  ) dut (
    .clk_i     (clk),
    .rst_ni    (tb.rst_n),
    .mod_clk_o (tb.mod_clk),
    .mod_data_i(tb.mod_data),
    .lead_off_i(tb.lead_off),
    .apb_req_i (apb_if.req),
    .apb_rsp_o (apb_if.rsp),
    .axi_req_o (axi_if.req),
    .axi_rsp_i (axi_if.rsp),
    .irq_o     (tb.irq),
    .rsync_o   (tb.rsync)
  );

  assign axi_if.rst_n = tb.memory_rst_n;

  // Outputs that must be low in and just after reset
  function automatic void check_quiet(string when);
    string high = "";
    if (apb_if.rsp.pready !== 1'b0) high = {high, " pready"};
    if (tb.irq !== 1'b0) high = {high, " irq_o"};
    if (tb.rsync !== 1'b0) high = {high, " rsync_o"};
    if (axi_if.req.aw_valid !== 1'b0) high = {high, " awvalid"};
    if (axi_if.req.w_valid !== 1'b0) high = {high, " wvalid"};
    if (axi_if.req.ar_valid !== 1'b0) high = {high, " arvalid"};
    if (axi_if.req.b_ready !== 1'b0) high = {high, " bready"};
    if (axi_if.req.r_ready !== 1'b0) high = {high, " rready"};
    if (high != "") scoreboard.fail("reset", $sformatf("not low %s:%s", when, high));
  endfunction

  // Probe monitors, in dependency order within a cycle
  logic mod_clk_seen = 0;
  logic run_seen = 0;
  logic rsync_seen = 0;
  logic in_reset = 1;
  logic drain_seen = 0;
  int unsigned reset_low_cycles;
  logic [NumRings-1:0][RingIndexWidth-1:0] ring_heads_seen = '0;
  longint max_cycles = 2_000_000_000;

  // Run the testbench work of every cycle from this one static block, to avoid the scheduling
  // cost of class tasks that wait on each clock edge
  always @(negedge clk) if (scoreboard != null) begin
    scoreboard.cycle = cycle;

    // Memory responses for the next rising edge
    axi_if.rsp = memory.respond(axi_if.req, axi_if.rst_n);

    // Resets
    if (tb.rst_n !== 1'b1) begin
      if (!in_reset && coverage != null) coverage.hard_reset();
      if (!in_reset) scoreboard.hard_reset();

      // Outputs settle in the cycle after rst_ni falls, so check from then on
      if (in_reset && reset_low_cycles == 0)
        check_quiet("while rst_ni is low");
      in_reset = 1;
      reset_low_cycles = 0;
      mod_clk_seen = 0;
      run_seen = 0;
      ring_heads_seen = '0;
      drain_seen = 0;
    end else begin
      if (in_reset && reset_low_cycles < 2) check_quiet($sformatf("%0d cycles after rst_ni rose", reset_low_cycles));
      reset_low_cycles++;
      if (reset_low_cycles >= 2) in_reset = 0;

      // Published records, load pulses and register accesses, ahead of a clear in the same cycle
      for (int r = 0; r < NumRings; r++)
        if (dut.hw2reg.ring_head[r] != ring_heads_seen[r]) begin
          if (r == 0) scoreboard.check_head(0, dut.hw2reg.ring_head[0]);
          scoreboard.ring_head_moved(r, dut.hw2reg.ring_head[r]);
          ring_heads_seen[r] = dut.hw2reg.ring_head[r];
        end
      scoreboard.access_step(dut.reg2hw.model_load, dut.model_accepted || dut.model_rejected);
      if (apb_if.req.psel && apb_if.req.penable && apb_if.rsp.pready)
        scoreboard.check_access(apb_if.req, apb_if.rsp, dut.hw2reg.ring_error_valid, dut.hw2reg.ring_head);

      if (dut.reg2hw.clear) scoreboard.soft_clear();
      if (dut.reg2hw.drain && !drain_seen) scoreboard.beat.abort_load();
      drain_seen = dut.reg2hw.drain;
      if (dut.reg2hw.model_load) scoreboard.load_started();

      // Modulator bits, at the first falling edge after mod_clk_o rises
      if (mod_clk_seen !== 1'b1 && tb.mod_clk === 1'b1 && test != null) begin
        logic [NumLeads-1:0] bits;
        logic [NumLeads-1:0] lead_off;
        if (test.next_bits(bits, lead_off)) begin
          tb.mod_data = bits;
          tb.lead_off = lead_off;
        end
      end

      // Captured modulator bits
      if (mod_clk_seen === 1'b1 && tb.mod_clk === 1'b0) begin
        if (dut.mod_bit_valid !== 1'b1) scoreboard.fail("capture", "no mod_bit_valid_o in the first low cycle of mod_clk_o");
        if (scoreboard.signal.run != dut.reg2hw.run) scoreboard.signal.set_run(dut.reg2hw.run, run_seen);
        // The decimator and the signal quality unit drop a bit captured in the cycle of a clear
        if (!dut.reg2hw.clear) scoreboard.signal.push_bits(tb.mod_data, tb.lead_off);
      end else if (dut.mod_bit_valid === 1'b1) begin
        scoreboard.fail("capture", "mod_bit_valid_o outside the first low cycle of mod_clk_o");
      end
      mod_clk_seen = tb.mod_clk;
      run_seen = dut.reg2hw.run;

      // Signal path
      if (dut.u_cond_engine.out_valid_o) scoreboard.check_cond(dut.u_cond_engine.out_o);
      if (dut.u_signal_quality.tick_valid_o) scoreboard.check_tick(dut.u_signal_quality.tick_o);

      // Beat path
      if (dut.u_beat_tracker.beat_valid_o) scoreboard.check_beat(dut.u_beat_tracker.beat_o);
      if (dut.u_qrs_detector.fiducial_valid_o) scoreboard.check_fiducial(dut.u_qrs_detector.fiducial_o);
      if (dut.lift_done_valid) scoreboard.lift_done(dut.lift_done_tick, dut.u_qrs_detector.watermark_o);
      if (dut.u_tree_engine.alloc_valid_i) scoreboard.check_alloc(dut.u_tree_engine.alloc_i);
      if (dut.u_tree_engine.post_valid_i) scoreboard.check_post(dut.u_tree_engine.post_i);
      if (dut.u_tree_engine.verdict_valid_o) scoreboard.check_verdict(dut.u_tree_engine.verdict_o);

      // Model store results
      if (dut.model_accepted || dut.model_rejected)
        scoreboard.load_finished(dut.model_accepted, dut.hw2reg.model_reason, dut.hw2reg.model_pending_version);

      // R-sync pulses
      if (tb.rsync === 1'b1 && rsync_seen !== 1'b1) scoreboard.rsync_cycles.push_back(cycle);
      rsync_seen = tb.rsync;

      // Test plan cover points
      if (coverage != null)
        coverage.sample_cycle(dut.reg2hw, dut.hw2reg, dut.u_signal_quality.tick_valid_o, dut.u_signal_quality.tick_o,
                              dut.u_qrs_detector.fiducial_valid_o, dut.u_qrs_detector.fiducial_o,
                              dut.u_tree_engine.alloc_valid_i, dut.u_tree_engine.alloc_i, dut.u_tree_engine.post_valid_i,
                              dut.u_tree_engine.post_i, dut.u_tree_engine.verdict_valid_o, dut.u_tree_engine.verdict_o,
                              dut.u_beat_tracker.beat_valid_o, dut.u_beat_tracker.beat_o, dut.lift_done_valid,
                              dut.lift_done_tick, dut.model_accepted, dut.model_rejected,
                              dut.u_pacer_detector.mark_valid_o, dut.u_pacer_detector.mark_o);

      // Bus activity counts as progress
      if (apb_if.rsp.pready || (axi_if.req.r_ready && axi_if.rsp.r_valid) || (axi_if.req.w_valid && axi_if.rsp.w_ready))
        scoreboard.advance();
    end

    // Watchdog and cycle limit
    if (cycle - scoreboard.progress_cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog, no progress for %0d cycles at cycle %0d", WatchdogCycles, cycle);
      $finish;
    end
    if (cycle >= max_cycles) begin
      $display("TEST FAILED: %0d cycles passed", max_cycles);
      $finish;
    end
  end

  // Test selection
  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    void'($value$plusargs("max_cycles=%d", max_cycles));
    apb = new(apb_if);
    memory = new("memory", axi_if);
    memory.write_outstanding_max = DefaultCfg.WriteBursts;
    memory.read_outstanding_max = DefaultCfg.ReadBursts;
    scoreboard = new(memory);
    coverage = new(scoreboard, memory);
    case (name)
      "smoke": begin
        rbl_test_smoke smoke;
        smoke = new(tb, apb, memory, scoreboard);
        test = smoke;
      end
      "random_models": begin
        rbl_test_random_models random_models;
        random_models = new(tb, apb, memory, scoreboard);
        test = random_models;
      end
      "swap": begin
        rbl_test_swap swap;
        swap = new(tb, apb, memory, scoreboard);
        test = swap;
      end
      "rr240", "pause", "missed_beat", "pvc_pause_swap": begin
        rbl_test_rhythm rhythm;
        rhythm = new(tb, apb, memory, scoreboard,
                     name == "rr240" ? rbl_test_rhythm::RhythmFast :
                     name == "pause" ? rbl_test_rhythm::RhythmPause :
                     name == "missed_beat" ? rbl_test_rhythm::RhythmMissed : rbl_test_rhythm::RhythmPvcPause);
        test = rhythm;
      end
      "rsync_30", "rsync_60", "rsync_120", "rsync_240": begin
        rbl_test_rsync rsync;
        int unsigned bpm;
        void'($sscanf(name, "rsync_%d", bpm));
        rsync = new(tb, apb, memory, scoreboard, bpm);
        test = rsync;
      end
      "pacer_corners", "lead_off_window", "pacer_record": begin
        rbl_test_pacer pacer;
        pacer = new(tb, apb, memory, scoreboard,
                    name == "pacer_corners" ? rbl_test_pacer::PacerCorners :
                    name == "lead_off_window" ? rbl_test_pacer::PacerLeadOffWindow : rbl_test_pacer::PacerRecord);
        test = pacer;
      end
      "early_window": begin
        rbl_test_early_window early;
        early = new(tb, apb, memory, scoreboard);
        test = early;
      end
      "budget_edge", "budget_random": begin
        rbl_test_budget budget;
        budget = new(tb, apb, memory, scoreboard,
                     name == "budget_edge" ? rbl_test_budget::BudgetEdge : rbl_test_budget::BudgetRandom);
        test = budget;
      end
      "learn_short", "learn_write": begin
        rbl_test_learn learn;
        learn = new(tb, apb, memory, scoreboard, name == "learn_short" ? rbl_test_learn::LearnShort : rbl_test_learn::LearnWrite);
        test = learn;
      end
      "learn_restart": begin
        rbl_test_learn_restart learn_restart;
        learn_restart = new(tb, apb, memory, scoreboard);
        test = learn_restart;
      end
      "ring_enable": begin
        rbl_test_ring_enable ring_enable;
        ring_enable = new(tb, apb, memory, scoreboard);
        test = ring_enable;
      end
      "stop_sweep": begin
        rbl_test_stop stop;
        stop = new(tb, apb, memory, scoreboard);
        test = stop;
      end
      "learn_attach": begin
        rbl_test_learn_attach learn_attach;
        learn_attach = new(tb, apb, memory, scoreboard);
        test = learn_attach;
      end
      "hard_reset", "soft_reset": begin
        rbl_test_resets resets;
        resets = new(tb, apb, memory, scoreboard, name == "soft_reset");
        test = resets;
      end
      default: begin
        test = rbl_test_records::create(name, tb, apb, memory, scoreboard);
        if (test == null) test = rbl_closure_tests::create(name, tb, apb, memory, scoreboard);
        if (test == null) begin
          $display("TEST FAILED: unknown test %s", name);
          $finish;
        end
      end
    endcase
    test.run();
    $finish;
  end

endmodule
