// Hard and soft resets in mid-traffic

class rbl_test_resets extends rbl_test_base;

  typedef enum int {
    ResetLoadAndRecord,
    ResetOnFiducial,
    ResetOnPhase
  } reset_case_e;

  bit use_soft_reset;
  reset_case_e reset_case;
  int unsigned clears_before;

  // Beats at a fixed RR, so every learning period holds a complex in its settled ticks
  real beat_rr = 0.300;

  // Clock period in ns, for waits that need no wake-up on every edge
  localparam real Period = 122.07;

  // Cycles from the tick strobe to the fiducial, and from the CTRL write call to the clear
  longint fiducial_offset = -1;
  longint clear_delay = -1;
  int unsigned fiducial_resets;

  // Cycles after the fiducial for each reset that meets one
  int unsigned meets[$];
  load_reason_e expected_reason;
  int unsigned verdicts_after_reset;

  // Model loads written during a soft reset and in the first cycle after its clear
  int unsigned loads_refused;
  bit load_after_clear;

  // Soft resets of the phase case, each clear a set number of cycles after a tick strobe on the tick bus
  int unsigned phase_offset = 0;
  int unsigned phase_stride = 1;
  int unsigned phase_count = 16;
  int unsigned phase_ticks = 24;
  int unsigned phase_resets;
  int unsigned phase_failures;
  int unsigned capture_clears;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               bit use_soft_reset, reset_case_e reset_case = ResetLoadAndRecord);
    super.new(tb, apb, memory, scoreboard);
    this.use_soft_reset = use_soft_reset;
    this.reset_case = reset_case;
    name = use_soft_reset ? "soft_reset" : "hard_reset";
    if (reset_case == ResetOnFiducial) name = {name, "_fiducial"};
    if (reset_case == ResetOnPhase) name = {name, "_phase"};
    seconds = 3.0;
    minimum_verdicts = 1;
  endfunction

  virtual function void configure();
    if (reset_case == ResetLoadAndRecord && !short_form) begin
      void'(ecg.randomize() with {
        clean == 1;
        fixed_bpm == 0;
        mean_rr_ms inside {[450:550]};
        premature_permille == 0;
      });
      memory.set_stalls(50, 20);
      return;
    end

    // A learning period of 768 ticks has 384 settled ticks, more than the RR plus the energy rise
    begin
      real apexes[$];
      rbl_ecg_source::beat_class_e kinds[$];
      void'(ecg.randomize() with {
        clean_pick == 0;
        r_amplitude_uv inside {[1400:2000]};
        fixed_bpm == 0;
      });
      learn_ticks = 768;
      for (real t = 0.25; t < 20.0; t += beat_rr) begin
        apexes.push_back(t);
        kinds.push_back(rbl_ecg_source::BeatNormal);
      end
      script_beats(apexes, kinds);
      if (reset_case == ResetLoadAndRecord) memory.set_stalls(50, 20);
      else memory.set_stalls(20, 6);
    end
  endfunction

  // Wait for a bus phase to be under way, with a cycle limit
  task wait_for_read();
    int unsigned waited = 0;
    while (!(tb.rst_n && memory.reads_open > 0) && waited < 200000) begin
      @(negedge tb.clk_i);
      waited++;
    end
    if (waited >= 200000) scoreboard.fail("test", "no read burst to interrupt");
  endtask

  task wait_for_write();
    int unsigned waited = 0;
    while (!(memory.writes_open > 0 || memory.w_queue.size() > 0) && waited < 40000000) begin
      @(negedge tb.clk_i);
      waited++;
    end
    if (waited >= 40000000) scoreboard.fail("test", "no write burst to interrupt");
  endtask

  // Wait a number of cycles without a wake-up on every edge
  task wait_cycles(longint cycles);
    if (cycles > 0) #(Period * cycles);
  endtask

  // Step to just after the tb_top monitor of the next falling edge
  task next_cycle();
    @(negedge tb.clk_i);
    #1ns;
  endtask

  // One read whose setup phase starts at the next clock edge, checked for pready in its first access cycle
  task exact_read(string register, output logic [31:0] data);
    apb_req_t request = '0;
    int unsigned waited = 0;
    request.paddr = apb.address_of(register);
    request.psel = 1'b1;
    apb.vif.driver_cb.req <= request;
    @(apb.vif.driver_cb);
    request.penable = 1'b1;
    apb.vif.driver_cb.req <= request;
    @(apb.vif.driver_cb);
    @(apb.vif.driver_cb);
    while (apb.vif.driver_cb.rsp.pready !== 1'b1 && waited < 64) begin
      waited++;
      @(apb.vif.driver_cb);
    end
    data = apb.vif.driver_cb.rsp.prdata;
    apb.vif.driver_cb.req <= '0;
    if (waited != 0 || apb.vif.driver_cb.rsp.pslverr !== 1'b0)
      scoreboard.fail("reset", $sformatf("read of %s after the reset took %0d wait cycles, pslverr %b", register, waited,
                                         apb.vif.driver_cb.rsp.pslverr));
  endtask

  task expect_read(string register, logic [31:0] expected, logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    exact_read(register, data);
    $display("test %s: %s reads 0x%08x", name, register, data);
    if ((data & mask) != (expected & mask))
      scoreboard.fail("reset", $sformatf("%s reads 0x%08x, expected 0x%08x under mask 0x%08x", register, data, expected, mask));
  endtask

  // Access the registers in the first cycle the reset allows
  task first_access();
    logic [31:0] data;
    bit error;
    apb.read(apb.address_of("ID"), data, error);
    $display("test %s: first access after reset reads ID 0x%08x%s", name, data, error ? " with pslverr" : "");
    if (error || data != 32'h5242_4C01) scoreboard.fail("reset", $sformatf("first access after reset read 0x%08x, error %0d", data, error));
  endtask

  // Release rst_ni and start a read in the first cycle after the two quiet cycles
  task release_hard_reset();
    tb.rst_n = 1;
    tb.memory_rst_n = 1;
    next_cycle();
    next_cycle();
    $display("test %s: rst_ni released, reading in the first cycle after reset at cycle %0d", name, tb.cycle + 1);
    expect_read("ID", 32'h5242_4C01);
    expect_read("STATUS", 32'h0);
    expect_read("IRQ_STATUS", 32'h0);
    expect_read("PAUSE", 32'd2000);
    expect_read("LEARN_TICKS", 32'd2560);
  endtask

  // Assert rst_ni with the memory port, a few ns after a falling edge
  task assert_hard_reset(int unsigned cycles = 4);
    #10ns;
    $display("test %s: rst_ni asserted at cycle %0d", name, tb.cycle);
    tb.rst_n = 0;
    tb.memory_rst_n = 0;
    wait_cycles(cycles);
    @(negedge tb.clk_i);
    #10ns;
  endtask

  task soft_reset_now();
    bit error;
    logic [31:0] status;
    int unsigned polls = 0;
    $display("test %s: soft reset at cycle %0d (%0d reads and %0d writes open)", name, tb.cycle, memory.reads_open, memory.writes_open);
    apb.write(apb.address_of("CTRL"), 32'h3, error);
    while (!dut_cleared && polls < 100000) begin
      @(negedge tb.clk_i);
      polls++;
    end
    first_access();
    if (polls >= 100000) scoreboard.fail("reset", "use_soft_reset reset never cleared the units");
  endtask

  // Start a soft reset from the current cycle and return in the cycle after the clear
  task soft_reset_exact(bit run, output longint delay);
    bit error;
    bit written = 0;
    longint start = tb.cycle;
    clears_before = scoreboard.clears;
    fork
      begin
        apb.write(apb.address_of("CTRL"), {30'd0, 1'b1, run}, error);
        written = 1;
      end
    join_none
    while (!dut_cleared && tb.cycle - start < 100000) next_cycle();
    delay = tb.cycle - start;
    if (!dut_cleared) scoreboard.fail("reset", "the soft reset never cleared the units");
    $display("test %s: soft reset written from cycle %0d, units cleared in cycle %0d", name, start, tb.cycle);

    // Registers in the first cycle after the clear
    expect_read("STATUS", 32'h0, 32'h1);
    expect_read("IRQ_STATUS", 32'h400, 32'h400);
    expect_read("CTRL", {31'd0, run});
    expect_read("LEARN_TICKS", learn_ticks);
    expect_read("PAUSE", pause_ticks);
    while (!written) next_cycle();
    if (error) scoreboard.fail("reset", "the CTRL write of the soft reset was refused");
  endtask

  // Write MODEL_LOAD right after a soft reset write, which lands in the drain or in the cycle of the clear, then
  // start another soft reset and write it in the first cycle after that clear. Both soft resets stop the
  // filters, so that no conditioned sample follows a clear at a new phase.
  task load_around_soft_reset();
    rbl_image_builder builder = random_model(16'h0708, 12, 8, 4);
    bit [31:0] image[$];
    bit [31:0] address = next_model_address();
    int unsigned results = scoreboard.loads_accepted + scoreboard.loads_rejected;
    int unsigned pulses = scoreboard.access.load_pulses;
    int unsigned saved_idle = apb.max_idle;
    logic [31:0] value;
    load_reason_e expected;
    bit error;

    // Stage a small model and clear its interrupts
    builder.build(image);
    memory.load(address, image);
    expected = scoreboard.beat.stage_load(image);
    write_register("MODEL_ADDR", address);
    write_register("IRQ_STATUS", 32'h460);
    apb.max_idle = 0;

    // Write MODEL_LOAD in the access after the soft reset write
    clears_before = scoreboard.clears;
    apb.write(apb.address_of("CTRL"), 32'h2, error);
    if (error) scoreboard.fail("reset", "the CTRL write of the soft reset was refused");
    apb.write(apb.address_of("MODEL_LOAD"), 32'h1, error);
    while (!dut_cleared() && tb.cycle < scoreboard.access.soft_reset_write_cycle + 100000) next_cycle();
    $display("test %s: soft reset written in cycle %0d, MODEL_LOAD in cycle %0d%s, clear in cycle %0d", name,
             scoreboard.access.soft_reset_write_cycle, scoreboard.access.load_write_cycle, error ? " refused" : " accepted",
             scoreboard.access.clear_cycle);
    if (!dut_cleared() || scoreboard.access.load_write_cycle > scoreboard.access.clear_cycle)
      scoreboard.fail("test", "the MODEL_LOAD write did not come before the end of the soft reset");
    else if (!error)
      scoreboard.fail("load", $sformatf("MODEL_LOAD written during the soft reset in cycle %0d completed without pslverr",
                                        scoreboard.access.load_write_cycle));
    else loads_refused++;

    // Expect no load from the refused write
    repeat (16) next_cycle();
    apb.get_register("MODEL_STATUS", value);
    if (value[0] || scoreboard.access.load_pulses != pulses || scoreboard.loads_accepted + scoreboard.loads_rejected != results)
      scoreboard.fail("load", $sformatf("the refused MODEL_LOAD write left MODEL_STATUS 0x%08x, %0d load pulses", value,
                                        scoreboard.access.load_pulses - pulses));

    // Start another soft reset and write from the cycle in which its clear is seen, so the access phase is the
    // first cycle after the clear
    clears_before = scoreboard.clears;
    apb.write(apb.address_of("CTRL"), 32'h2, error);
    if (error) scoreboard.fail("reset", "the CTRL write of the soft reset was refused");
    while (!dut_cleared() && tb.cycle < scoreboard.access.soft_reset_write_cycle + 100000) next_cycle();
    apb.write(apb.address_of("MODEL_LOAD"), 32'h1, error);
    apb.max_idle = saved_idle;
    $display("test %s: clear in cycle %0d, MODEL_LOAD written in cycle %0d%s", name, scoreboard.access.clear_cycle,
             scoreboard.access.load_write_cycle, error ? ", refused" : ", accepted");
    if (scoreboard.access.load_write_cycle != scoreboard.access.clear_cycle + 1)
      scoreboard.fail("test", $sformatf("the second MODEL_LOAD write came in cycle %0d, not in cycle %0d",
                                        scoreboard.access.load_write_cycle, scoreboard.access.clear_cycle + 1));
    else if (error)
      scoreboard.fail("load", $sformatf("MODEL_LOAD written in cycle %0d, the first after the clear, was refused",
                                        scoreboard.access.load_write_cycle));

    // Expect exactly one load, ended normally with its status and interrupt
    wait_load(results);
    repeat (4) next_cycle();
    apb.get_register("MODEL_STATUS", value);
    $display("test %s: load after the clear ended with MODEL_STATUS 0x%08x, %0d load pulses since the first soft reset", name,
             value, scoreboard.access.load_pulses - pulses);
    if (scoreboard.access.load_pulses != pulses + 1 || scoreboard.loads_accepted + scoreboard.loads_rejected != results + 1)
      scoreboard.fail("load", $sformatf("%0d load pulses and %0d results, expected one of each", scoreboard.access.load_pulses - pulses,
                                        scoreboard.loads_accepted + scoreboard.loads_rejected - results));
    if (value[0] || value[11:8] != expected || value[1] != (expected == LoadOk))
      scoreboard.fail("load", $sformatf("MODEL_STATUS 0x%08x after the load, expected reason %0d", value, expected));
    apb.get_register("IRQ_STATUS", value);
    if (value[5] != (expected == LoadOk) || value[6] != (expected != LoadOk))
      scoreboard.fail("load", $sformatf("IRQ_STATUS 0x%08x after the load, expected bit %0d", value, expected == LoadOk ? 5 : 6));
    else load_after_clear = !error;
  endtask

  // The clear pulse as the scoreboard saw it
  function bit dut_cleared();
    return scoreboard.clears != clears_before;
  endfunction

  // Wait for the next tick strobe on the tick bus and return its cycle
  task wait_tick(output longint strobe);
    int unsigned seen = scoreboard.ticks;
    int unsigned hard_resets = scoreboard.hard_resets;
    while (scoreboard.ticks == seen && scoreboard.hard_resets == hard_resets) next_cycle();
    strobe = tb.cycle;
  endtask

  // Wait for a tick whose work reports a fiducial, and return the cycle the fiducial is presented in
  task wait_fiducial_tick(output longint presented, input longint limit_ticks = 4000);
    longint strobe;
    int unsigned lead = 0;
    presented = -1;
    wait_tick(strobe);
    for (longint n = 0; n < limit_ticks; n++) begin
      // A fiducial that the model holds soon after the strobe belongs to this tick's work
      for (lead = 0; lead < 24 && scoreboard.signal.fiducial_queue.size() == 0; lead++) next_cycle();
      if (scoreboard.signal.fiducial_queue.size() > 0) break;
      wait_cycles(CyclesPerTick - 30);
      wait_tick(strobe);
    end
    if (scoreboard.signal.fiducial_queue.size() == 0) begin
      scoreboard.fail("test", "no fiducial to meet");
      return;
    end

    // Learn the strobe-to-fiducial distance on the first beat
    if (fiducial_offset < 0) begin
      int unsigned seen = scoreboard.fiducials;
      while (scoreboard.fiducials == seen && tb.cycle - strobe < CyclesPerTick) next_cycle();
      fiducial_offset = tb.cycle - strobe;
      $display("test %s: fiducial presented %0d cycles after its tick strobe, model %0d cycles after it", name,
               fiducial_offset, lead);
      presented = -1;
      return;
    end
    presented = strobe + fiducial_offset;
  endtask

  // A reset that meets a fiducial: rst_ni in its cycle, or the soft reset clear in its cycle or one after
  task reset_on_fiducial(int unsigned extra_cycles);
    longint presented = -1;
    tick_t fiducial_tick;
    if (use_soft_reset) write_register("IRQ_STATUS", 32'h400);
    while (presented < 0 && scoreboard.errors == 0) wait_fiducial_tick(presented);
    if (presented < 0) return;
    fiducial_tick = scoreboard.signal.fiducial_queue[0].tick;
    if (use_soft_reset) begin
      longint start = presented + extra_cycles - clear_delay;
      longint delay;
      if (start <= tb.cycle) begin
        scoreboard.fail("test", $sformatf("a soft reset %0d cycles long cannot reach the fiducial", clear_delay));
        return;
      end
      wait_cycles(start - tb.cycle);
      $display("test %s: clear due in cycle %0d, fiducial %0d presented in cycle %0d", name,
               start + clear_delay, fiducial_tick, presented);
      soft_reset_exact(1, delay);
      if (delay != clear_delay) scoreboard.fail("test", $sformatf("soft reset took %0d cycles, %0d before", delay, clear_delay));
    end else begin
      wait_cycles(presented - tb.cycle);
      $display("test %s: fiducial %0d presented in cycle %0d", name, fiducial_tick, tb.cycle);
      assert_hard_reset();
      release_hard_reset();
      setup();
      load_model(random_model(16'h0712, 24, 24, 5), 1, 0, expected_reason);
      set_run(1);
    end
    fiducial_resets++;
  endtask

  // Resets alone and on fiducials, each followed by beats and verdicts
  task fiducial_scenario();
    int unsigned verdicts;

    // The reset alone, before any traffic
    next_cycle();
    $display("test %s: %s reset with nothing in flight", name, use_soft_reset ? "soft" : "hard");
    if (use_soft_reset) soft_reset_exact(0, clear_delay);
    else begin
      assert_hard_reset();
      release_hard_reset();
      setup();
    end

    // Beats under a model, then a reset that meets a fiducial, then beats again
    load_model(random_model(16'h0711, 24, 24, 5), 1, 0, expected_reason);
    set_run(1);
    foreach (meets[m]) begin
      while (fiducial_offset < 0 && scoreboard.errors == 0) begin
        longint presented;
        wait_fiducial_tick(presented);
      end
      reset_on_fiducial(meets[m]);
      verdicts = scoreboard.verdicts;
      while (scoreboard.verdicts < verdicts + 2 && scoreboard.errors == 0 && ecg_time() < 18.0) #1ms;
      $display("test %s: %0d verdicts after the reset on a fiducial", name, scoreboard.verdicts - verdicts);
    end
  endtask

  // Step to the next capture cycle, the first low cycle of mod_clk_o, and return it
  task next_capture(output longint capture);
    logic seen = tb.mod_clk;
    next_cycle();
    while (!(seen === 1'b1 && tb.mod_clk === 1'b0)) begin
      seen = tb.mod_clk;
      next_cycle();
    end
    capture = tb.cycle;
  endtask

  // Soft resets with RUN kept, whose clears step through the cycles after a tick strobe, each followed by
  // enough ticks for the excision delay line and the timing branch to refill
  task phase_scenario();
    longint strobe;
    longint capture;
    longint target;
    longint delay;
    int unsigned errors;

    void'($value$plusargs("phase_offset=%d", phase_offset));
    void'($value$plusargs("phase_stride=%d", phase_stride));
    void'($value$plusargs("phase_count=%d", phase_count));
    void'($value$plusargs("phase_ticks=%d", phase_ticks));
    minimum_verdicts = 0;

    // Measure the clear delay with nothing in flight, then start the filters
    next_cycle();
    soft_reset_exact(0, clear_delay);
    set_run(1);

    for (int unsigned n = 0; n < phase_count; n++) begin
      longint offset = phase_offset + n * phase_stride;

      // Let the filters fill, then find a tick strobe and a capture cycle to count from
      while (scoreboard.ticks < 40) next_cycle();
      repeat (phase_ticks) wait_tick(strobe);
      next_capture(capture);
      target = strobe + offset;
      while (target - clear_delay <= tb.cycle) target += CyclesPerTick;
      wait_cycles(target - clear_delay - tb.cycle);

      errors = scoreboard.errors;
      soft_reset_exact(1, delay);
      if (delay != clear_delay) scoreboard.fail("test", $sformatf("soft reset took %0d cycles, %0d before", delay, clear_delay));
      $display("test %s: clear %0d in cycle %0d, %0d cycles after a tick strobe, %0d cycles after a capture cycle", name, n,
               scoreboard.clear_cycle, (scoreboard.clear_cycle - strobe) % CyclesPerTick,
               (scoreboard.clear_cycle - capture) % ModClockDivide);
      if ((scoreboard.clear_cycle - capture) % ModClockDivide == 0) capture_clears++;

      // Count the mismatches that follow this clear
      repeat (phase_ticks) wait_tick(strobe);
      $display("test %s: clear %0d followed by %0d mismatches", name, n, scoreboard.errors - errors);
      if (scoreboard.errors != errors) phase_failures++;
      phase_resets++;
    end
  endtask

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder big;

    if (reset_case == ResetOnFiducial) begin
      meets = use_soft_reset ? '{0, 1} : '{0};
      minimum_verdicts = 2 * meets.size();
      fiducial_scenario();
      return;
    end
    if (reset_case == ResetOnPhase) begin
      phase_scenario();
      return;
    end

    // Reset once with nothing in flight in the short record, reading the registers from the first cycle after it
    if (short_form) begin
      next_cycle();
      $display("test %s: %s reset with nothing in flight", name, use_soft_reset ? "soft" : "hard");
      if (use_soft_reset) soft_reset_exact(0, clear_delay);
      else begin
        assert_hard_reset();
        release_hard_reset();
        setup();
      end
    end

    // A reset in the middle of a model load
    big = random_model(16'h0701, 64, 64, 6);
    load_model(big, 0, 0, expected);
    wait_for_read();
    if (use_soft_reset) begin
      clears_before = scoreboard.clears;
      soft_reset_now();
    end else begin
      hard_reset(1);
      first_access();
      setup();
    end

    // A reset while a beat record is on the bus
    load_model(random_model(16'h0702, 24, 24, 5), 1, 0, expected);
    set_run(1);
    wait_for_write();
    if (use_soft_reset) begin
      clears_before = scoreboard.clears;
      soft_reset_now();
    end else begin
      hard_reset(1, 3);
      first_access();
      setup();
      load_model(random_model(16'h0703, 24, 24, 5), 1, 0, expected);
      set_run(1);
    end

    // Meet fiducials with the same reset in the short record, then end it at the second verdict after the last
    // reset
    if (short_form) begin
      meets = use_soft_reset ? '{0, 1} : '{0};
      minimum_verdicts = 2 * meets.size();
      foreach (meets[m]) begin
        int unsigned verdicts;
        real stop;
        while (fiducial_offset < 0 && scoreboard.errors == 0) begin
          longint presented;
          wait_fiducial_tick(presented);
        end
        reset_on_fiducial(meets[m]);
        verdicts = scoreboard.verdicts;
        stop = ecg_time() + 2.5;
        while (scoreboard.verdicts < verdicts + 2 && scoreboard.errors == 0 && ecg_time() < stop) #1ms;
        verdicts_after_reset = scoreboard.verdicts - verdicts;
        $display("test %s: %0d verdicts after the reset on a fiducial", name, verdicts_after_reset);
      end

      // Model loads around two more soft resets, last so that the resets above keep their cycles
      if (use_soft_reset) load_around_soft_reset();
      return;
    end
    run_for(seconds);
  endtask

  virtual function bit extra_checks();
    if (reset_case == ResetOnPhase) begin
      $display("test %s: %0d of %0d soft resets followed by mismatches, %0d clears in a capture cycle", name, phase_failures,
               phase_resets, capture_clears);
      return phase_resets == phase_count && capture_clears > 0;
    end
    if (reset_case != ResetOnFiducial) begin
      if (!short_form) return 1;
      $display("test %s: %0d resets on a fiducial, %0d verdicts after the last one", name, fiducial_resets,
               verdicts_after_reset);
      if (use_soft_reset) begin
        $display("test %s: %0d MODEL_LOAD writes refused during a soft reset, load from the first cycle after the clear %s",
                 name, loads_refused, load_after_clear ? "ended normally" : "failed");
        if (loads_refused != 1 || !load_after_clear) return 0;
      end
      return fiducial_resets == meets.size() && verdicts_after_reset >= 2;
    end
    $display("test %s: %0d resets on a fiducial, %0d verdicts, fiducial %0d cycles after its tick strobe", name,
             fiducial_resets, scoreboard.verdicts, fiducial_offset);
    if (use_soft_reset) $display("test %s: clear %0d cycles after the CTRL write starts", name, clear_delay);
    return fiducial_resets == meets.size();
  endfunction

endclass
