// Learning restart with a complex under way

class rbl_test_learn_restart extends rbl_test_base;

  // Ticks from the last learning tick to the R wave of the complex that straddles the restarted end,
  // and the RR intervals around it
  localparam int unsigned StraddleLead = 21;
  localparam real LearnedRr = 0.235;
  localparam real FollowingRr = 0.280;
  localparam int unsigned FollowingBeats = 2;
  localparam int unsigned Straddle = 1;

  // Comparator release, as a tick on the tick bus
  localparam int unsigned ReturnTick = 1000;

  real apexes[$];
  rbl_ecg_source::beat_class_e kinds[$];
  real run_start_s;
  longint restart_end;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "learn_restart";
    learn_ticks = LearnTicksMin;
    pause_ticks = PauseMin;
    minimum_verdicts = 1;
  endfunction

  // Clean beats, scripted once the run has started, and none before
  virtual function void configure();
    void'(ecg.randomize() with {
      clean == 1;
      fixed_bpm == 0;
      wide_permille == 0;
      r_amplitude_uv inside {[1200:2000]};
    });
    ecg.beats.delete();
    ecg.add_beat(1000.0, 1000.0, rbl_ecg_source::BeatNormal);
  endfunction

  // Input time of a tick's decimator sample, from the start of the run
  function real time_of_tick(real tick);
    return run_start_s + (tick - rbl_signal_model::decimator_delay_ticks()) / 1000.0;
  endfunction

  // The first period learns nothing because every lead is off, and the second restarts at its end
  // because the leads join after its settled part has begun. One complex lies in the settled part of
  // the third period and the next is under way when it ends.
  function void place_beats();
    real straddle_s;

    restart_end = 3 * longint'(learn_length()) - 1;
    straddle_s = time_of_tick(real'(restart_end - StraddleLead));
    apexes.push_back(straddle_s - LearnedRr);
    apexes.push_back(straddle_s);
    for (int beat = 1; beat <= FollowingBeats; beat++) apexes.push_back(straddle_s + beat * FollowingRr);
    foreach (apexes[i]) kinds.push_back(rbl_ecg_source::BeatNormal);
    script_beats(apexes, kinds);
    for (int lead = 0; lead < NumLeads; lead++) ecg.add_comparator_glitch(lead, 0.0, time_of_tick(ReturnTick));
    $display("test %s: learning restarts at ticks %0d and %0d and ends at tick %0d, leads back at %.4f s", name,
             learn_length(), 2 * learn_length(), restart_end, time_of_tick(ReturnTick));
    foreach (apexes[i]) $display("test %s: R wave at %.4f s, tick %.1f", name, apexes[i],
                                 (apexes[i] - run_start_s) * 1000.0 + rbl_signal_model::decimator_delay_ticks());
    seconds = apexes[$] + 0.070 - ecg_time();
  endfunction

  virtual task scenario();
    load_reason_e expected;

    // Trace the detector model over a tick range, for a look at the restarted end
    void'($value$plusargs("trace_from=%d", scoreboard.signal.qrs.trace_from));
    void'($value$plusargs("trace_to=%d", scoreboard.signal.qrs.trace_to));

    // Leave the RR features out, so the verdict of a beat does not wait for the next one
    load_model(random_model(16'h0901, 16, 12, 4, 8'hF8), 1, 0, expected);
    set_run(1);
    run_start_s = ecg_time();
    place_beats();
    run_for(seconds);
  endtask

  // Tick of a beat's R wave on the tick bus
  function real apex_tick(int unsigned beat);
    return (apexes[beat] - run_start_s) * 1000.0 + rbl_signal_model::decimator_delay_ticks();
  endfunction

  // Fiducials of the design near a beat
  function int unsigned fiducials_near(int unsigned beat);
    int unsigned count = 0;
    foreach (scoreboard.fiducial_ticks[i])
      if (real'(scoreboard.fiducial_ticks[i]) > apex_tick(beat) - 30.0 &&
          real'(scoreboard.fiducial_ticks[i]) < apex_tick(beat) + 30.0) count++;
    return count;
  endfunction

  // R-sync rises between the R wave of a beat and that of the next
  function int unsigned pulses_after(int unsigned beat);
    int unsigned count = 0;
    real limit = (beat + 1 < apexes.size()) ? cycle_of_time(apexes[beat + 1]) : real'(tb.cycle);
    foreach (scoreboard.rsync_cycles[i])
      if (real'(scoreboard.rsync_cycles[i]) > cycle_of_time(apexes[beat]) && real'(scoreboard.rsync_cycles[i]) < limit)
        count++;
    return count;
  endfunction

  virtual function bit extra_checks();
    bit passed = 1;
    longint first_end = learning_end(0);
    longint second_end = learning_end(1);
    longint third_end = learning_end(2);

    // Every learning period ends where the restart rule puts them
    $display("test %s: model learning ends at ticks %0d, %0d and %0d, %0d, %0d and %0d expected", name, first_end,
             second_end, third_end, learn_length() - 1, 2 * learn_length() - 1, restart_end);
    if (first_end != longint'(learn_length()) - 1 || second_end != 2 * longint'(learn_length()) - 1 ||
        third_end != restart_end) passed = 0;

    // Nothing for the complex under way at the end, one fiducial and one pulse for each later beat
    $display("test %s: %0d fiducials and %0d R-sync pulses for the complex at the end of learning", name,
             fiducials_near(Straddle), pulses_after(Straddle));
    if (fiducials_near(Straddle) != 0 || pulses_after(Straddle) != 0) passed = 0;
    for (int beat = Straddle + 1; beat < apexes.size(); beat++) begin
      $display("test %s: beat at tick %.1f has %0d fiducials and %0d R-sync pulses", name, apex_tick(beat),
               fiducials_near(beat), pulses_after(beat));
      if (fiducials_near(beat) != 1 || pulses_after(beat) != 1) passed = 0;
    end
    return passed;
  endfunction

endclass
