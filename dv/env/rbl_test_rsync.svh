// R-sync latency and jitter at a fixed rate

class rbl_test_rsync extends rbl_test_base;

  localparam longint LatencyLimit = 50 * 8192;
  localparam longint SpreadLimit = 8192;

  int unsigned bpm;
  rbl_ecg_mixed mixed;

  // First beat scored, a quarter second after the reset learning length
  real score_from_s = 2.8;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               int unsigned bpm);
    super.new(tb, apb, memory, scoreboard);
    this.bpm = bpm;
    name = $sformatf("rsync_%0d", bpm);
    seconds = 2.8 + 4.0 * 60.0 / bpm;
    if (seconds < 4.5) seconds = 4.5;
    minimum_verdicts = 2;
    mixed = new();
    ecg = mixed;
  endfunction

  // Narrow, wide, ventricular and biphasic complexes with the noise of the listed detector records
  virtual function void configure();
    real truth[$];
    void'(mixed.randomize() with {
      fixed_bpm == bpm;
      r_amplitude_uv inside {[800:2000]};
    });
    mixed.seed = 32'h5400 + bpm;
    mixed.set_noise(30, 800, 300, 50);
    mixed.wide_share = 200;
    mixed.ventricular_share = 200;
    mixed.biphasic_share = 300;
    // Start the record whole beats later, so the beat before the first scored one is the first
    // after 0.42 s, and learn over it. The scored beats keep their shapes and RR.
    begin
      real rr = 60.0 / bpm;
      real shift = rr * ($floor((score_from_s - 0.42) / rr) - 1.0);
      if (shift < 0.0) shift = 0.0;
      mixed.plan(seconds + 1.0, 0.3 - shift);
      seconds -= shift;
      score_from_s -= shift;
    end
    mixed.r_peaks(truth, seconds);
    learn_over_first_beat(truth);
    check_learning(truth);

    // Score the short record from a quarter second after its own learning length, and end it at the third
    // beat after that, whose post-RR gives the second verdict
    if (short_form) begin
      int beat = 0;
      score_from_s = real'(learn_length()) / 1000.0 + 0.25;
      while (beat + 2 < truth.size() && truth[beat] < score_from_s) beat++;
      seconds = truth[beat + 2] + 0.15;
    end
    $display("test %s: %s", name, mixed.summary());
  endfunction

  virtual task scenario();
    load_reason_e expected;
    load_model(random_model(16'h0501, 16, 16, 4), 1, 0, expected);
    set_run(1);
    run_for(seconds);
  endtask

  virtual function bit extra_checks();
    return rsync_latency(score_from_s, ecg_time() - 0.1);
  endfunction

  // Latency in cycles from each R apex at the modulator input to the first rise within 60 ms after it
  function bit rsync_latency(real from_s, real until_s);
    real truth[$];
    rbl_ecg_mixed::shape_e shapes[$];
    longint low = 64'h7FFF_FFFF;
    longint high = 0;
    int pulses = 0;
    int scored = 0;
    int next = 0;
    bit passed = 1;

    mixed.r_peaks(truth, until_s);
    mixed.beat_shapes(shapes, until_s);
    foreach (truth[k]) begin
      longint apex = longint'(cycle_of_time(truth[k]));
      longint latency = -1;
      while (next < scoreboard.rsync_cycles.size() && scoreboard.rsync_cycles[next] < apex) next++;
      if (next < scoreboard.rsync_cycles.size() && scoreboard.rsync_cycles[next] - apex < 491520)
        latency = scoreboard.rsync_cycles[next] - apex;
      if (truth[k] < from_s) continue;
      scored++;
      if (latency < 0) begin
        $display("rsync: %s beat at %.4f s has no pulse", rbl_ecg_mixed::shape_name(shapes[k]), truth[k]);
        continue;
      end
      pulses++;
      if (latency < low) low = latency;
      if (latency > high) high = latency;
      $display("rsync: %s beat at %.4f s, pulse %0d cycles (%.3f ms) later", rbl_ecg_mixed::shape_name(shapes[k]),
               truth[k], latency, latency / 8192.0);
    end
    $display("test %s: %0d of %0d beats with a pulse", name, pulses, scored);
    if (pulses < 2 || 4 * pulses < 3 * scored) begin
      $display("ERROR: test %s: %0d of %0d beats with a pulse, fewer than three quarters", name, pulses, scored);
      passed = 0;
    end
    if (pulses == 0) return 0;

    // Judge latency and spread apart, so that the known spread never hides a late pulse
    $display("test %s: R-sync latency at the pin %0d to %0d cycles, %.3f to %.3f ms (bound 50 ms)", name, low, high,
             low / 8192.0, high / 8192.0);
    $display("test %s: R-sync spread %0d cycles, %.3f ms (bound 8192 cycles)", name, high - low, (high - low) / 8192.0);
    if (high >= LatencyLimit) begin
      $display("ERROR: test %s: R-sync latency %0d cycles (%.3f ms) reaches 50 ms", name, high, high / 8192.0);
      passed = 0;
    end
    if (high - low > SpreadLimit) begin
      $display("ERROR: test %s: R-sync spread %0d cycles (%.3f ms) above one tick", name, high - low,
               (high - low) / 8192.0);
      passed = 0;
    end
    return passed;
  endfunction

endclass
