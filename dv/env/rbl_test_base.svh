// Top-level test base

class rbl_test_base;

  string name = "base";
  virtual rbl_tb_if tb;
  rbl_apb_driver apb;
  rbl_axi_memory memory;
  rbl_scoreboard scoreboard;
  rbl_ecg_source ecg;
  rbl_modulator modulators[NumLeads];

  // Record length and traffic knobs
  real seconds = 8.0;
  bit [31:0] ring_base = 32'h0001_0000;
  int unsigned ring_size = 256;
  bit [31:0] model_base = 32'h0008_0000;
  int unsigned model_slot;
  int unsigned pause_ticks = 2000;
  int unsigned pre_fiducial = 96;
  int unsigned minimum_verdicts = 1;

  // Shorter record of the same case for the CI tier, chosen with +short
  bit short_form;

  // Detector learning length, set short by a test that knows its beats, because learning is the
  // largest fixed cost of a top-level test
  localparam int unsigned LearnTicksReset = 2560;
  localparam int unsigned LearnTicksMin = 674;
  int unsigned learn_ticks = LearnTicksReset;

  // Modulator time axis
  longint unsigned bits_driven;
  longint first_bit_cycle = -1;
  bit driving;
  real wall_start;


  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    this.tb = tb;
    this.apb = apb;
    this.memory = memory;
    this.scoreboard = scoreboard;
    ecg = new();
    foreach (modulators[lead]) modulators[lead] = new();
    add_lead_return_registers();
    short_form = $test$plusargs("short");
  endfunction

  // Lead return registers of the interface page
  static function void add_lead_return_registers();
    rbl_apb_driver::register_offset["LEAD_RESTORES"] = 'h074;
    rbl_apb_driver::register_offset["RSYNC_LATE"] = 'h09C;
    rbl_apb_driver::register_offset["JOIN_QUIET"] = 'h0A4;
    rbl_apb_driver::register_offset["LEAD_JOINED"] = 'h0A8;
  endfunction

  // Test steps that a test overrides
  virtual function void configure();
  endfunction

  virtual task scenario();
    run_for(seconds);
  endtask

  virtual function bit extra_checks();
    return 1;
  endfunction

  // Whole test
  task run();
    $display("test %s: start", name);
    wall_start = rbl_wall_seconds();
    configure();
    if (!$value$plusargs("seconds=%f", seconds)) ;
    $display("test %s: %s", name, ecg.describe());
    driving = 1;
    hard_reset(1);
    setup();
    scenario();
    finish();
  endtask

  // Reset the block, and the memory port with it when asked
  task hard_reset(bit with_memory, int unsigned cycles = 5);
    $display("test %s: hard reset%s at cycle %0d", name, with_memory ? " with the memory port" : "", tb.cycle);
    @(negedge tb.clk_i);
    tb.rst_n = 0;
    if (with_memory) tb.memory_rst_n = 0;
    repeat (cycles) @(negedge tb.clk_i);
    tb.rst_n = 1;
    tb.memory_rst_n = 1;
  endtask

  // Registers with their model mirrors
  task write_register(string field, bit [31:0] value, int unsigned ring = 0);
    apb.set_register(field, value, ring);

    case (field)
      "PAUSE": begin
        scoreboard.signal.set_pause(value);
        scoreboard.beat.set_pause(value);
      end
      "PRE_FIDUCIAL": scoreboard.beat.set_pre_fiducial(value);
      "LEARN_TICKS": scoreboard.signal.set_learn_ticks(value[11:0]);
      "JOIN_QUIET": scoreboard.signal.set_join_quiet(value[7:0]);
      "REFRACTORY": scoreboard.signal.set_refractory(value);
      "RSYNC_DELAY": scoreboard.signal.set_rsync_delay(value);
      "RSYNC_WIDTH": scoreboard.signal.set_rsync_width(value);
      "LEAD_ENABLE": scoreboard.signal.set_lead_enable(value);
      "BEAT_SHIFT": scoreboard.signal.set_beat_shift(value);
      "COND_SELECT": scoreboard.signal.set_cond_select(value);
      "LEAD_OFF_DEBOUNCE": scoreboard.signal.set_lead_off_debounce(value);
      "RUN_LIMIT": scoreboard.signal.set_run_limit(value);
      "FLAT_THRESHOLD": scoreboard.signal.set_flat_threshold(value);
      "NOISE_THRESHOLD": scoreboard.signal.set_noise_threshold(value);
      "RING_TAIL": scoreboard.rings[ring].tail = value;
      "PACER_CTRL": scoreboard.signal.set_pacer_enable(value[0]);
      "PACER_SLOPE": scoreboard.signal.set_pacer_slope(value[15:0]);
      "PACER_WIDTH": scoreboard.signal.set_pacer_width(value[7:0], value[15:8]);
      "PACER_BLANK": scoreboard.signal.set_pacer_blank(value[7:0]);
      default: ;
    endcase
  endtask

  task enable_ring(int unsigned ring, bit [31:0] base, int unsigned size);
    write_register("RING_CTRL", 0, ring);
    write_register("RING_BASE", base, ring);
    write_register("RING_SIZE", size, ring);
    write_register("RING_CTRL", 1, ring);
    scoreboard.rings[ring].enable(base, size);
    memory.fill(base, size * scoreboard.rings[ring].record_words, 32'hDEAD_BEEF);
  endtask

  // Registers and the beat ring after a hard reset
  virtual task setup();
    apb.wait_reset();
    write_register("IRQ_ENABLE", 32'hFFF);
    write_register("PAUSE", pause_ticks);
    write_register("PRE_FIDUCIAL", pre_fiducial);
    if (learn_ticks != LearnTicksReset) begin
      $display("test %s: detector learns for %0d ticks", name, learn_ticks);
      write_register("LEARN_TICKS", learn_ticks);
    end
    enable_ring(0, ring_base, ring_size);
  endtask

  // Seconds a scripted test moves its beats forward when it learns for fewer ticks than after reset
  function real learn_shift();
    return (real'(LearnTicksReset) - real'(learn_length())) / 1000.0;
  endfunction

  // Learning length after the detector's clamp
  function int unsigned learn_length();
    return (learn_ticks < LearnTicksMin) ? LearnTicksMin : learn_ticks;
  endfunction

  // Tick of a beat's R wave on the tick bus
  static function real beat_tick(real apex_s);
    return apex_s * 1000.0 + rbl_signal_model::decimator_delay_ticks();
  endfunction

  // Settled learning ticks hold a complex whose energy rises from 30 ticks before its R wave
  // until 60 ticks after it
  function bit learns_over(real apex_s);
    return beat_tick(apex_s) >= 384.0 + 30.0 && beat_tick(apex_s) + 60.0 <= real'(learn_length());
  endfunction

  // Shortest learning length over the first complex after the settling ticks, for a test that knows
  // its beats
  function void learn_over_first_beat(real apexes[$]);
    foreach (apexes[i])
      if (beat_tick(apexes[i]) >= 384.0 + 30.0) begin
        learn_ticks = int'($ceil(beat_tick(apexes[i]))) + 60;
        if (learn_ticks < LearnTicksMin) learn_ticks = LearnTicksMin;
        return;
      end
  endfunction

  // Apex of the n-th beat after learning, counting from 0, among beats that the detector is sure to find
  // outside its learning ticks, or the last apex when the script ends sooner
  function real apex_after_learning(real apexes[$], int unsigned number);
    foreach (apexes[i])
      if (beat_tick(apexes[i]) > real'(learn_length()) + 100.0)
        return apexes[(i + number < apexes.size()) ? i + number : apexes.size() - 1];
    return apexes[$];
  endfunction

  // Fail a test whose learning period holds no complex, which would learn from a P or T wave
  function void check_learning(real apexes[$]);
    foreach (apexes[i]) if (learns_over(apexes[i])) return;
    scoreboard.fail("test", $sformatf("no complex in the settled part of %0d learning ticks", learn_length()));
  endfunction

  // Tick of the model's n-th learning end, the only watermark change to the tick minus 10, or -1
  function longint learning_end(int unsigned number = 0);
    foreach (scoreboard.signal.watermark_queue[i])
      if (scoreboard.signal.watermark_queue[i].watermark ==
          scoreboard.signal.watermark_queue[i].tick - rbl_qrs_model::TimingDelayTicks) begin
        if (number == 0) return longint'(scoreboard.signal.watermark_queue[i].tick);
        number--;
      end
    return -1;
  endfunction

  // Place an image, start its load and wait for the result
  task load_model(rbl_image_builder builder, bit wait_result = 1, bit read_error = 0,
                  output load_reason_e expected);
    bit [31:0] image[$];
    bit [31:0] address;
    int unsigned results;
    builder.build(image);
    address = next_model_address();
    memory.load(address, image);
    expected = scoreboard.beat.stage_load(image, read_error);
    $display("test %s: load %s at 0x%08x (%0d words), expecting %s", name, builder.describe(), address, image.size(), expected.name());
    results = scoreboard.loads_accepted + scoreboard.loads_rejected;
    write_register("MODEL_ADDR", address);
    write_register("MODEL_LOAD", 1);
    if (!wait_result) return;
    wait_load(results);
  endtask

  // Loads that load_each_reject saw rejected, and images whose reason the model did not expect
  int unsigned rejected;
  int unsigned reason_mismatches;

  // Place an image, load it and compare the reason with the model's and the intended one
  task load_image(string what, bit [31:0] image[$], load_reason_e intended, bit read_error = 0);
    bit [31:0] address = next_model_address();
    int unsigned results = scoreboard.loads_accepted + scoreboard.loads_rejected;
    load_reason_e expected;
    logic [31:0] status;
    memory.load(address, image);
    if (read_error) memory.read_error_burst[memory.read_bursts + 1] = 1;
    expected = scoreboard.beat.stage_load(image, read_error);
    $display("test %s: load %s (%0d words), model expects %s", name, what, image.size(), expected.name());
    if (expected != intended) begin
      reason_mismatches++;
      scoreboard.fail("test", $sformatf("%s: the model expects %s, the image was built for %s", what, expected.name(),
                                        intended.name()));
    end
    write_register("MODEL_ADDR", address);
    write_register("MODEL_LOAD", 1);
    wait_load(results);

    // The reason field of MODEL_STATUS
    apb.get_register("MODEL_STATUS", status);
    if (status[11:8] != expected)
      scoreboard.fail("load", $sformatf("%s: MODEL_STATUS reason %0d, expected %0d", what, status[11:8], expected));
    if (expected != LoadOk) rejected++;
  endtask

  // Chains of depth 6 whose roots test post-RR, 17 per lane, so P and F are 119 on each lane
  function rbl_image_builder over_budget(bit [15:0] version);
    rbl_image_builder builder = new(version);
    int post_rr;
    builder.random_features(12, 8'b1111_1101);
    post_rr = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
    for (int t = 0; t < 34; t++) begin
      builder.shaped_tree(t % 5, 13, 6, t % 2);
      builder.nodes[builder.tree_first[t]][30:25] = post_rr;
    end
    return builder;
  endfunction

  // A good model, then one image for each reject reason of the model image page, so no model is pending
  task load_each_reject();
    bit [31:0] image[$];
    load_reason_e intended;
    rbl_image_builder builder;
    rbl_image_builder::malformed_e faults[$] = '{
        rbl_image_builder::MalformedMagic, rbl_image_builder::MalformedFeatureCount, rbl_image_builder::MalformedKind,
        rbl_image_builder::MalformedLevel, rbl_image_builder::MalformedApproxLevel, rbl_image_builder::MalformedClass,
        rbl_image_builder::MalformedRoot, rbl_image_builder::MalformedSelfLoop, rbl_image_builder::MalformedCrossTree,
        rbl_image_builder::MalformedReserved, rbl_image_builder::MalformedFeatureIndex,
        rbl_image_builder::MalformedUnclosed, rbl_image_builder::MalformedCrc};

    // Load a good model, whose pending bank the next load clears
    builder = random_model(16'h0731, 24, 24, 5);
    builder.build(image);
    load_image("a good model", image, LoadOk);

    // Load one fault per image
    foreach (faults[i]) begin
      builder = random_model(16'h0740 + i, 20, 12, 5);
      intended = builder.build_malformed(faults[i], image);
      load_image(faults[i].name(), image, intended);
    end
    builder = random_model(16'h0750, 20, 12, 5);
    builder.add_deep_tree();
    builder.build(image);
    load_image("a tree of depth 7", image, LoadTooDeep);
    builder = over_budget(16'h0751);
    builder.build(image);
    load_image("one tree over the budget", image, LoadOverBudget);
    builder = random_model(16'h0752, 20, 12, 5);
    builder.build(image);
    load_image("a read error on the second burst", image, LoadReadError, 1);
  endtask

  // Every reject of load_each_reject came with the reason its image was built for
  function bit rejects_passed();
    $display("test %s: %0d loads rejected, %0d with a reason the model did not expect", name, rejected, reason_mismatches);
    return rejected == 16 && reason_mismatches == 0;
  endfunction

  // Image places of 32 KB, reused in turn
  function bit [31:0] next_model_address();
    return model_base + 32'h8000 * (model_slot++ % 8);
  endfunction

  task wait_load(int unsigned results, int unsigned limit = 400000);
    int unsigned waited = 0;
    while (scoreboard.loads_accepted + scoreboard.loads_rejected == results && waited < limit) begin
      @(negedge tb.clk_i);
      waited++;
    end
    if (waited >= limit) scoreboard.fail("load", "no load result");
  endtask

  // Wait until the tracker allocates another beat
  task wait_allocation(longint limit_cycles = 40000000);
    int unsigned seen = scoreboard.allocations;
    fork
      begin
        fork
          while (scoreboard.allocations == seen) @(scoreboard.allocated);
          repeat (limit_cycles / 8192) #1ms;
        join_any
        disable fork;
      end
    join
    if (scoreboard.allocations == seen) scoreboard.fail("test", "no allocation to wait for");
  endtask

  task set_run(bit run);
    apb.set_run(run);
  endtask

  // Let the record play for a while
  task run_for(real duration_s);
    longint cycles = longint'(duration_s * 8192000.0);
    longint stop = tb.cycle + cycles;
    real next_report = $floor(ecg_time()) + 1.0;
    $display("test %s: running %.2f s of ECG", name, duration_s);
    while (tb.cycle < stop) begin
      #1ms;
      if (ecg_time() >= next_report) begin
        $display("test %s: ECG time %.1f s, %0d ticks, %0d fiducials, %0d verdicts, %0d records, %0d mismatches",
                 name, ecg_time(), scoreboard.ticks, scoreboard.fiducials, scoreboard.verdicts, scoreboard.records, scoreboard.errors);
        next_report += 1.0;
        $fflush();
      end
    end
  endtask

  function real ecg_time();
    return bits_driven / 512000.0;
  endfunction

  // Next modulator bits, asked for at the first falling clock edge after each rising edge of mod_clk_o
  function bit next_bits(output logic [NumLeads-1:0] bits, output logic [NumLeads-1:0] lead_off);
    real value[NumLeads];
    real time_s;
    bits = '0;
    lead_off = '0;
    if (!driving || tb.rst_n !== 1'b1) return 0;
    if (first_bit_cycle < 0) first_bit_cycle = tb.cycle;
    time_s = ecg_time();
    ecg.sample(time_s, value);
    foreach (value[lead]) begin
      bits[lead] = modulators[lead].step(value[lead]);
      lead_off[lead] = ecg.lead_off(lead, time_s);
    end
    bits_driven++;
    return 1;
  endfunction

  // Cycle at which the modulator input showed a given ECG time
  function real cycle_of_time(real time_s);
    return first_bit_cycle + time_s * 8192000.0;
  endfunction

  // Latency of every R-sync pulse from the R apex before it
  function void measure_rsync(output real minimum_ms, output real maximum_ms, output int unsigned matched,
                              input real from_s = 0.0);
    real apexes[$];
    minimum_ms = 1.0e9;
    maximum_ms = -1.0e9;
    matched = 0;
    ecg.r_peaks(apexes, ecg_time());
    foreach (scoreboard.rsync_cycles[i]) begin
      real best = -1.0;
      real best_apex = 0.0;
      foreach (apexes[k]) begin
        real latency = (scoreboard.rsync_cycles[i] - cycle_of_time(apexes[k])) / 8192.0;
        if (apexes[k] >= from_s && latency > 0.0 && latency < 100.0 && (best < 0.0 || latency < best)) begin
          best = latency;
          best_apex = apexes[k];
        end
      end
      if (best < 0.0) begin
        $display("rsync: pulse at cycle %0d matches no R peak", scoreboard.rsync_cycles[i]);
        continue;
      end
      matched++;
      if (best < minimum_ms) minimum_ms = best;
      if (best > maximum_ms) maximum_ms = best;
      $display("rsync: R peak at %.4f s, pulse %.3f ms later (bound 50 ms)", best_apex, best);
    end
  endfunction

  // Script one beat per apex time, then a far beat that stops automatic beats
  function void script_beats(real apexes[$], rbl_ecg_source::beat_class_e kinds[$]);
    ecg.beats.delete();
    foreach (apexes[i]) ecg.add_beat(apexes[i], i == 0 ? 1.0 : apexes[i] - apexes[i - 1], kinds[i]);
    ecg.add_beat(apexes[$] + 1000.0, 1000.0, rbl_ecg_source::BeatNormal);
  endfunction

  // Scale the waves of one beat, for a beat the detector can miss
  function void scale_beat(int unsigned index, real factor);
    foreach (ecg.beats[index].waves[w])
      foreach (ecg.beats[index].waves[w].amplitude[lead]) ecg.beats[index].waves[w].amplitude[lead] *= factor;
  endfunction

  // A random model that fits the budget
  function rbl_image_builder random_model(bit [15:0] version, int unsigned features, int unsigned trees,
                                          int unsigned depth, bit [7:0] kinds = 8'hFF);
    rbl_image_builder builder = new(version);
    builder.random_model(features, trees, depth, kinds);
    builder.place();
    while (!builder.within_budget(scoreboard.beat.banks[scoreboard.beat.active_bank].lane_p) && builder.tree_count() > 1) begin
      builder.tree_first.pop_back();
      builder.tree_size.pop_back();
      builder.tree_class.pop_back();
      builder.tree_lane_request.pop_back();
      builder.place();
    end
    return builder;
  endfunction

  // Simulated time per wall-clock time, from the start of the test
  function void report_speed();
    real wall = rbl_wall_seconds() - wall_start;
    real simulated = tb.cycle / 8192000.0;
    $display("test %s: %.2f s simulated in %.1f s of wall time, %.4f simulated seconds per wall second",
             name, simulated, wall, wall > 0.0 ? simulated / wall : 0.0);
  endfunction

  // Read the detector and lead return status registers just after a tick strobe, when every one of
  // them has settled on that tick, and compare them with the model
  task check_status_registers();
    logic [31:0] joined;
    logic [31:0] late;
    logic [31:0] restores;
    bit errors[3];
    bit ticked = 0;

    fork
      begin
        fork
          begin
            @(scoreboard.ticked);
            ticked = 1;
          end
          repeat (3 * CyclesPerTick) @(negedge tb.clk_i);
        join_any
        disable fork;
      end
    join
    if (!ticked) $display("test %s: no tick for %0d cycles, status registers read as they stand", name, 3 * CyclesPerTick);
    repeat (64) @(negedge tb.clk_i);
    apb.read_register("LEAD_JOINED", joined, errors[0]);
    apb.read_register("RSYNC_LATE", late, errors[1]);
    apb.read_register("LEAD_RESTORES", restores, errors[2]);
    scoreboard.check_status(joined, late, restores, errors[0] | errors[1] | errors[2]);
  endtask

  // Let the beats in flight finish, then check and report
  task finish();
    bit passed;
    $display("test %s: draining", name);
    repeat (600) @(negedge tb.clk_i);
    check_status_registers();
    scoreboard.check_order();
    scoreboard.check_leftovers();
    scoreboard.report();
    memory.report();
    passed = scoreboard.errors == 0 && memory.errors == 0;
    if (scoreboard.verdicts < minimum_verdicts) begin
      $display("test %s: %0d verdicts, at least %0d needed", name, scoreboard.verdicts, minimum_verdicts);
      passed = 0;
    end
    if (!extra_checks()) passed = 0;
    $display("test %s: %0d cycles, ECG time %.2f s", name, tb.cycle, ecg_time());
    report_speed();
    if (passed) $display("TEST PASSED");
    else $display("TEST FAILED");
  endtask

endclass
