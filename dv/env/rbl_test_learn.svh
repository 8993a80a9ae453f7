// Detector learning length from the register

class rbl_test_learn extends rbl_test_base;

  typedef enum int {
    LearnShort,
    LearnWrite
  } learn_e;

  learn_e kind;
  real apexes[$];
  rbl_ecg_source::beat_class_e kinds[$];

  // Writes during learning, as the tick after each write and the value
  longint write_tick[$];
  int unsigned write_value[$];

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               learn_e kind);
    super.new(tb, apb, memory, scoreboard);
    this.kind = kind;
    name = (kind == LearnShort) ? "learn_short" : "learn_write";
    minimum_verdicts = 2;
  endfunction

  // Beats 700 ms apart, one of them inside the settled learning ticks
  virtual function void configure();
    void'(ecg.randomize() with {
      clean_pick == 0;
      r_amplitude_uv inside {[1400:2000]};
      fixed_bpm == 0;
    });
    if (kind == LearnShort) begin
      learn_ticks = 1024;
      seconds = 3.0;
    end else begin
      learn_ticks = 800;
      seconds = 3.4;
    end
    for (real t = 0.55; t < seconds + 2.0; t += 0.700) begin
      apexes.push_back(t);
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
    script_beats(apexes, kinds);
    memory.set_stalls(20, 4);
  endfunction

  // Check the register reads back, then write it through the base setup
  virtual task setup();
    logic [31:0] value;
    apb.wait_reset();
    apb.get_register("LEARN_TICKS", value);
    $display("test %s: LEARN_TICKS reads %0d after reset", name, value);
    if (value != LearnTicksReset) scoreboard.fail("register", $sformatf("LEARN_TICKS reads %0d after reset", value));
    super.setup();
    apb.get_register("LEARN_TICKS", value);
    if (value != learn_ticks) scoreboard.fail("register", $sformatf("LEARN_TICKS reads %0d after a write of %0d", value, learn_ticks));
  endtask

  // Write the length just after a tick strobe, so the next tick is the first to use it
  task write_after_tick(int unsigned value);
    int unsigned seen = scoreboard.ticks;
    while (scoreboard.ticks == seen) @(negedge tb.clk_i);
    write_register("LEARN_TICKS", value);
    write_tick.push_back(longint'(scoreboard.signal.qrs.learning_count));
    write_value.push_back(value);
    $display("test %s: LEARN_TICKS %0d written before tick %0d, %0d learning ticks counted", name, value,
             write_tick[$], scoreboard.signal.qrs.learning_count);
  endtask

  task wait_ticks(int unsigned count);
    while (scoreboard.ticks < count) #1ms;
  endtask

  virtual task scenario();
    load_reason_e expected;
    load_model(random_model(16'h0801, 16, 16, 4), 1, 0, expected);
    set_run(1);
    if (kind == LearnWrite) begin
      // Extend the running period past 800, then end it with a value below the ticks counted
      wait_ticks(500);
      write_after_tick(3000);
      wait_ticks(1600);
      write_after_tick(1200);
    end
    run_for(seconds - ecg_time());
  endtask

  virtual function bit extra_checks();
    longint expected_end;
    longint end_tick = learning_end();
    longint first_fiducial;
    bit passed = 1;

    // The model follows the rule of the detector page for the length it was given
    if (kind == LearnShort) expected_end = learn_ticks - 1;
    else expected_end = write_tick[$];
    $display("test %s: model learning ends at tick %0d, %0d expected", name, end_tick, expected_end);
    if (end_tick != expected_end) passed = 0;

    // The design's first verdict is for the model's first fiducial, which only a short period allows
    if (scoreboard.signal.apex_queue.size() == 0 || scoreboard.verdict_ticks.size() == 0) begin
      $display("test %s: no fiducial or no verdict", name);
      return 0;
    end
    first_fiducial = longint'(scoreboard.signal.apex_queue[0]) - rbl_qrs_model::TimingDelayTicks;
    $display("test %s: first verdict for beat %0d, model's first fiducial %0d", name, scoreboard.verdict_ticks[0],
             first_fiducial);
    if (longint'(scoreboard.verdict_ticks[0]) != first_fiducial) passed = 0;
    if (first_fiducial <= end_tick || first_fiducial >= LearnTicksReset) begin
      $display("test %s: first fiducial %0d is not between the learning end and tick %0d", name, first_fiducial,
               LearnTicksReset);
      passed = 0;
    end
    return passed;
  endfunction

endclass
