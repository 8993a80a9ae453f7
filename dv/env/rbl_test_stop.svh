// CTRL.RUN cleared just after a tick strobe

class rbl_test_stop extends rbl_test_base;

  // Cycles from sample_valid_o to the tick bus strobe, 120 in the conditioning engine and 1 in signal quality
  localparam longint TickBusLag = 121;

  // Cycles after sample_valid_o in which the timing passes of its tick run
  localparam int unsigned TimingWindow = 68;

  // Stops placed at each offset from the sample strobe
  int unsigned stops_at[TimingWindow];
  int unsigned stops;
  int unsigned misplaced;
  int unsigned timebase_errors;
  int unsigned timing_missing;

  // Cycles from the call of an APB transfer to its access phase, corrected at every stop
  longint access_lag = 1;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "stop_sweep";
    minimum_verdicts = 0;
  endfunction

  virtual function void configure();
    void'(ecg.randomize() with {
      fixed_bpm == 0;
      mean_rr_ms inside {[700 : 900]};
      r_amplitude_uv inside {[1200 : 2000]};
    });
  endfunction

  // Read TIME_LO in every cycle around a sample strobe, in two passes of alternate cycles, and check that
  // it steps in the cycle after the strobe that the tick bus gives
  task check_strobe_cycle();
    longint strobe;
    longint step_cycle = -1;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      logic [31:0] value;
      logic [31:0] previous;
      longint read_cycle;
      @(scoreboard.ticked);
      strobe = scoreboard.cycle - TickBusLag + CyclesPerTick;
      while (tb.cycle < strobe - 8 + pass - access_lag) @(negedge tb.clk_i);
      apb.get_register("TIME_LO", previous);
      repeat (8) begin
        read_cycle = tb.cycle + access_lag;
        apb.get_register("TIME_LO", value);
        if (value == previous + 1 && (step_cycle < 0 || read_cycle - strobe < step_cycle))
          step_cycle = read_cycle - strobe;
        if (value != previous) break;
      end
    end
    $display("test %s: TIME_LO first reads the next index at sample strobe + %0d", name, step_cycle);
    if (step_cycle != 1)
      scoreboard.fail("timebase", $sformatf(
                      "TIME_LO stepped at sample strobe + %0d, expected + 1 from the tick bus", step_cycle));
  endtask

  // Stop the run so that run_i is low from the sample strobe plus offset, after a number of ticks of the run
  task stop_after(int unsigned offset, int unsigned ticks);
    longint strobe;
    longint issue;
    longint placed;
    logic [31:0] time_low;

    // Wait for a tick on the tick bus, then aim at the next sample strobe a tick period on
    repeat (ticks) @(scoreboard.ticked);
    strobe = scoreboard.cycle - TickBusLag + CyclesPerTick;
    issue  = strobe + offset - 1 - access_lag;
    while (tb.cycle < issue) @(negedge tb.clk_i);
    set_run(0);
    stops++;

    // The write takes effect from the cycle after its access phase
    access_lag += scoreboard.access.run_write_cycle - (strobe + offset - 1);
    placed = scoreboard.access.run_write_cycle + 1 - strobe;
    if (placed >= 0 && placed < TimingWindow) stops_at[placed]++;
    if (placed != offset) misplaced++;

    // Read the timebase once the stopped tick has reached the detector
    while (tb.cycle < strobe + TickBusLag + 64) @(negedge tb.clk_i);
    apb.get_register("TIME_LO", time_low);
    $display(
        "test %s: run_i low from sample strobe + %0d (aimed at + %0d) after %0d ticks, TIME_LO %0d, model %0d, last tick %0d",
        name, placed, offset, ticks + 1, time_low, scoreboard.signal.timebase, scoreboard.last_tick);
    if (time_low != scoreboard.signal.timebase[31:0] || time_low != scoreboard.last_tick[31:0] + 1) begin
      timebase_errors++;
      scoreboard.fail("timebase", $sformatf(
                      "TIME_LO %0d after the stop, model %0d, last tick on the bus %0d",
                      time_low,
                      scoreboard.signal.timebase,
                      scoreboard.last_tick
                      ));
    end

    // Every tick on the tick bus had its timing sample
    if (scoreboard.pacer_checker.timing_samples + timing_missing != scoreboard.ticks) begin
      scoreboard.fail(
          "timing", $sformatf(
          "tick %0d reached the detector without its timing sample, run_i low from + %0d", scoreboard.last_tick, placed
          ));
      timing_missing = scoreboard.ticks - scoreboard.pacer_checker.timing_samples;
    end
    set_run(1);
  endtask

  virtual task scenario();
    set_run(1);
    check_strobe_cycle();

    // Sweep the offsets after two ticks of each run, and after 24 ticks for every eighth offset, whose
    // timing samples are no longer zero
    for (int unsigned offset = 0; offset < TimingWindow; offset++) begin
      stop_after(offset, offset % 8 == 7 ? 23 : 1);
      if (stops_at[offset] == 0) stop_after(offset, 1);
    end

    // Run on for a few ticks after the last stop
    repeat (3) @(scoreboard.ticked);
  endtask

  virtual function bit extra_checks();
    int unsigned missing = 0;
    foreach (stops_at[offset]) if (stops_at[offset] == 0) missing++;
    $display(
        "test %s: %0d stops, %0d off their offset, %0d offsets never reached, %0d timebase errors, %0d timing samples for %0d ticks",
        name, stops, misplaced, missing, timebase_errors, scoreboard.pacer_checker.timing_samples, scoreboard.ticks);
    return missing == 0 && timebase_errors == 0 && scoreboard.pacer_checker.timing_samples == scoreboard.ticks &&
        scoreboard.signal.timing_queue.size() == 0;
  endfunction

endclass
