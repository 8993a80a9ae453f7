// R-sync latency and jitter at a fixed rate

class rbl_test_rsync extends rbl_test_base;

  int unsigned bpm;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               int unsigned bpm);
    super.new(tb, apb, memory, scoreboard);
    this.bpm = bpm;
    name = $sformatf("rsync_%0d", bpm);
    seconds = 2.3 + 3.0 * 60.0 / bpm;
    if (seconds < 4.0) seconds = 4.0;
    minimum_verdicts = 2;
  endfunction

  // Alternate normal and wide beats at the fixed rate
  virtual function void configure();
    real rr = 60.0 / bpm;
    real apexes[$];
    rbl_ecg_source::beat_class_e kinds[$];
    void'(ecg.randomize() with {
      clean == 1;
      r_amplitude_uv inside {[1200:2000]};
    });
    for (int i = 0; 0.2 + i * rr < seconds + 3.0; i++) begin
      apexes.push_back(0.2 + i * rr + 0.0003 * i);
      kinds.push_back(i % 2 ? rbl_ecg_source::BeatVentricular : rbl_ecg_source::BeatNormal);
    end
    script_beats(apexes, kinds);
  endfunction

  virtual task scenario();
    load_reason_e expected;
    load_model(random_model(16'h0501, 16, 16, 4), 1, 0, expected);
    set_run(1);
    run_for(seconds);
  endtask

  // Every pulse under 50 ms, all within one tick of each other
  virtual function bit extra_checks();
    real minimum_ms, maximum_ms;
    int unsigned matched;
    measure_rsync(minimum_ms, maximum_ms, matched, 2.2);
    $display("test %s: %0d R-sync pulses, latency %.3f to %.3f ms, jitter %.3f ms (bounds 50 ms and 1 tick)",
             name, matched, minimum_ms, maximum_ms, maximum_ms - minimum_ms);
    if (matched < 2) begin
      $display("test %s: fewer than 2 R-sync pulses to measure", name);
      return 0;
    end
    return maximum_ms < 50.0 && maximum_ms - minimum_ms <= 1.0;
  endfunction

endclass
