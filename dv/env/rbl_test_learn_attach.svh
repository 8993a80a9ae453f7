// Leads that attach after an empty learning period

class rbl_test_learn_attach extends rbl_test_base;

  // Comparator release and R waves, as ticks on the tick bus
  localparam int unsigned ReleaseTick = 750;
  localparam int unsigned ApexTicks[4] = '{1262, 1512, 1762, 2012};

  // The first period has no joined lead and restarts, so the second one, which holds the first
  // complex in its settled part, is the one that counts
  localparam longint CountedEnd = 2 * LearnTicksMin - 1;

  // Ticks a fiducial or a pulse may lie from its R wave
  localparam real NearTicks = 3.0;

  // Cycles from an apex at the modulator input to its R-sync rise, as the QRS detector page gives them
  localparam real InputToStrobeCycles = 109461.0;
  localparam real RsyncCycles = InputToStrobeCycles + 8192.0 * real'(TimingDelay[0] + RsyncDelayMax - 1);

  real apexes[$];
  rbl_ecg_source::beat_class_e kinds[$];
  real run_start_s;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "learn_attach";
    learn_ticks = LearnTicksMin;
    pause_ticks = PauseMin;
    minimum_verdicts = 1;
  endfunction

  // Clean normal beats of 1.2 mV, scripted once the run has started, and none before
  virtual function void configure();
    void'(ecg.randomize() with {
      clean == 1;
      fixed_bpm == 0;
      wide_permille == 0;
      r_amplitude_uv == 1200;
    });
    ecg.beats.delete();
    ecg.add_beat(1000.0, 1000.0, rbl_ecg_source::BeatNormal);
  endfunction

  // Debounce lead-off over one tick, so the leads come back at the tick of the release
  virtual task setup();
    super.setup();
    write_register("LEAD_OFF_DEBOUNCE", 1);
  endtask

  // Input time of a tick's decimator sample, from the start of the run
  function real time_of_tick(real tick);
    return run_start_s + (tick - rbl_signal_model::decimator_delay_ticks()) / 1000.0;
  endfunction

  // Tick of a beat's R wave on the tick bus
  function real apex_tick(int unsigned beat);
    return (apexes[beat] - run_start_s) * 1000.0 + rbl_signal_model::decimator_delay_ticks();
  endfunction

  // Every lead off from reset until the release, then beats every 250 ms
  function void place_beats();
    foreach (ApexTicks[i]) begin
      apexes.push_back(time_of_tick(real'(ApexTicks[i])));
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
    script_beats(apexes, kinds);
    for (int lead = 0; lead < NumLeads; lead++) ecg.add_comparator_glitch(lead, 0.0, time_of_tick(ReleaseTick));
    $display("test %s: leads off until tick %0d (%.4f s), learning counts from the period ending at tick %0d", name,
             ReleaseTick, time_of_tick(ReleaseTick), CountedEnd);
    foreach (apexes[i]) $display("test %s: R wave at %.4f s, tick %.2f", name, apexes[i], apex_tick(i));
    seconds = apexes[$] + 0.070 - ecg_time();
  endfunction

  virtual task scenario();
    load_reason_e expected;

    // Leave the RR features out, so the verdict of a beat does not wait for the next one
    load_model(random_model(16'h0911, 16, 12, 4, 8'hF8), 1, 0, expected);
    set_run(1);
    run_start_s = ecg_time();
    place_beats();
    run_for(seconds);
  endtask

  // Distance in ticks from a tick to the nearest R wave
  function real apex_distance(real tick);
    real best = 1.0e9;
    foreach (apexes[i]) begin
      real distance = tick - apex_tick(i);
      if (distance < 0.0) distance = -distance;
      if (distance < best) best = distance;
    end
    return best;
  endfunction

  // Distance in ticks from an R-sync rise to the rise that the nearest R wave would give
  function real pulse_distance(longint rise);
    real best = 1.0e9;
    foreach (apexes[i]) begin
      real distance = (real'(rise) - cycle_of_time(apexes[i]) - RsyncCycles) / 8192.0;
      if (distance < 0.0) distance = -distance;
      if (distance < best) best = distance;
    end
    return best;
  endfunction

  // Fiducials, records and pulses only at R waves, and every beat after the counted learning found.
  // These checks use the scripted apexes alone, not the model.
  virtual function bit extra_checks();
    bit passed = 1;
    real counted_end_cycle = cycle_of_time(time_of_tick(real'(CountedEnd)));

    // Learning ends of the model
    $display("test %s: model learning ends at ticks %0d and %0d, %0d and %0d expected", name, learning_end(0),
             learning_end(1), LearnTicksMin - 1, CountedEnd);
    if (learning_end(0) != longint'(LearnTicksMin) - 1 || learning_end(1) != CountedEnd) passed = 0;

    // Each fiducial and beat record near an R wave
    foreach (scoreboard.fiducial_ticks[i]) begin
      real distance = apex_distance(real'(scoreboard.fiducial_ticks[i]));
      $display("test %s: fiducial %0d, %.2f ticks from the nearest R wave", name, scoreboard.fiducial_ticks[i], distance);
      if (distance > NearTicks) passed = 0;
    end
    foreach (scoreboard.record_ticks[i]) begin
      real distance = apex_distance(real'(scoreboard.record_ticks[i]));
      $display("test %s: beat record %0d, %.2f ticks from the nearest R wave", name, scoreboard.record_ticks[i], distance);
      if (distance > NearTicks) passed = 0;
    end

    // Each R-sync rise at the fixed delay after an R wave, and none before the counted learning ends
    foreach (scoreboard.rsync_cycles[i]) begin
      real distance = pulse_distance(scoreboard.rsync_cycles[i]);
      $display("test %s: R-sync rise at cycle %0d, %.2f ticks from the rise of the nearest R wave", name,
               scoreboard.rsync_cycles[i], distance);
      if (distance > NearTicks) passed = 0;
      if (real'(scoreboard.rsync_cycles[i]) < counted_end_cycle) begin
        $display("test %s: R-sync rise at cycle %0d before the counted learning ends at cycle %.0f", name,
                 scoreboard.rsync_cycles[i], counted_end_cycle);
        passed = 0;
      end
    end

    // A fiducial and a pulse for every R wave after the counted learning
    foreach (apexes[beat]) begin
      int unsigned fiducials = 0;
      int unsigned pulses = 0;
      if (apex_tick(beat) <= real'(CountedEnd)) continue;
      foreach (scoreboard.fiducial_ticks[i])
        if (real'(scoreboard.fiducial_ticks[i]) - apex_tick(beat) <= NearTicks &&
            apex_tick(beat) - real'(scoreboard.fiducial_ticks[i]) <= NearTicks) fiducials++;
      foreach (scoreboard.rsync_cycles[i]) begin
        real offset = (real'(scoreboard.rsync_cycles[i]) - cycle_of_time(apexes[beat]) - RsyncCycles) / 8192.0;
        if (offset >= -NearTicks && offset <= NearTicks) pulses++;
      end
      $display("test %s: R wave at tick %.2f has %0d fiducials and %0d R-sync pulses", name, apex_tick(beat), fiducials,
               pulses);
      if (fiducials != 1 || pulses != 1) passed = 0;
    end
    return passed;
  endfunction

endclass
