// Pacer spikes and lead-off at the top level

class rbl_test_pacer extends rbl_test_base;

  typedef enum int {
    PacerCorners,
    PacerLeadOffWindow,
    PacerRecord
  } kind_e;

  kind_e kind;
  rbl_ecg_mixed mixed;
  real lead_off_apex;
  int unsigned corner_beat[4];

  // First scored beat and first scripted corner, in seconds of ECG
  real score_from_s = 2.8;
  real corners_from_s = 3.0;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               kind_e kind);
    super.new(tb, apb, memory, scoreboard);
    this.kind = kind;
    name = (kind == PacerCorners) ? "pacer_corners" : (kind == PacerLeadOffWindow) ? "lead_off_window" : "pacer_record";
    // Run the lead-off record long enough for two verdicts from its real beats
    seconds = (kind == PacerCorners) ? 9.5 : (kind == PacerLeadOffWindow) ? 6.0 : 8.0;
    minimum_verdicts = 2;
    mixed = new();
    ecg = mixed;
  endfunction

  virtual function void configure();
    real truth[$];
    if (short_form)
      void'(mixed.randomize() with {
        fixed_bpm == 0;
        mean_rr_ms inside {[550:650]};
        variability_permille <= 30;
        r_amplitude_uv inside {[1000:2000]};
      });
    else
      void'(mixed.randomize() with {
        fixed_bpm == 0;
        mean_rr_ms inside {[800:900]};
        variability_permille <= 30;
        r_amplitude_uv inside {[1000:2000]};
      });
    mixed.seed = 32'h5500 + kind;
    mixed.set_noise(20, 400, 100, 50);
    mixed.spike_min_uv = 1250.0;
    mixed.ventricular_share = 0;
    mixed.wide_share = 0;
    mixed.biphasic_share = 0;
    if (kind == PacerRecord) begin
      mixed.paced_share = 400;
      mixed.no_capture_share = 50;
      mixed.on_t_share = 60;
      mixed.refractory_share = 60;
      mixed.ventricular_share = 100;
      mixed.biphasic_share = 200;
    end
    // Keep the paced record as measured, and learn over the first beat of the scripted tests and of the
    // short paced record
    if (kind == PacerRecord && !short_form) begin
      mixed.plan(seconds + 1.0);
      mixed.r_peaks(truth, seconds + 1.0);
    end else begin
      mixed.plan(seconds + 1.0, 0.42);
      mixed.r_peaks(truth, seconds + 1.0);
      learn_over_first_beat(truth);
      check_learning(truth);
      seconds -= learn_shift();
      score_from_s -= learn_shift();
      corners_from_s -= learn_shift();
    end

    // Start the short corners and lead-off cases on the first scored beat, and end each short record
    // after the beats its checks need
    if (short_form) begin
      corners_from_s = score_from_s;
      if (kind == PacerRecord) begin
        int beat = 0;
        while (beat + 2 < truth.size() && truth[beat] < score_from_s) beat++;
        seconds = truth[beat + 2] + 0.2;
      end
    end

    // A spike just before the first scored R wave, one on the next R wave with one in its refractory
    // period, then a beat without a spike for the R-sync check
    if (kind == PacerCorners && short_form) begin
      int beat = 0;
      while (beat < truth.size() && truth[beat] < corners_from_s) beat++;
      corner_beat = '{beat, beat + 1, beat + 1, beat + 1};
      mixed.add_spike(truth[beat] - 0.015, rbl_ecg_mixed::SpikePlaced, 5000.0, 0.5e-3, 1, 0);
      mixed.add_spike(truth[beat + 1] - 0.0002, rbl_ecg_mixed::SpikeOnR, 5000.0, 1.0e-3, -1, 0);
      mixed.add_spike(truth[beat + 1] + 0.100, rbl_ecg_mixed::SpikeRefractory, 5000.0, 1.0e-3, 1, 1);
      seconds = truth[beat + 2] + 0.3;
      $display("test %s: spikes at the beats of %.4f s and %.4f s, native beat at %.4f s", name, truth[beat],
               truth[beat + 1], truth[beat + 2]);
    end

    // One corner per second beat from 3 s on
    if (kind == PacerCorners && !short_form) begin
      int beat = 0;
      while (beat < truth.size() && truth[beat] < corners_from_s) beat++;
      foreach (corner_beat[c]) corner_beat[c] = beat + 2 * c;
      mixed.add_spike(truth[corner_beat[0]] - 0.015, rbl_ecg_mixed::SpikePlaced, 5000.0, 0.5e-3, 1, 0);
      mixed.add_spike(truth[corner_beat[1]] - 0.060, rbl_ecg_mixed::SpikePlaced, 5000.0, 0.5e-3, 1, 1);
      mixed.add_spike(truth[corner_beat[1]] - 0.052, rbl_ecg_mixed::SpikePlaced, 3000.0, 0.4e-3, -1, 0);
      mixed.add_spike(truth[corner_beat[2]] + 0.100, rbl_ecg_mixed::SpikeRefractory, 5000.0, 1.0e-3, 1, 1);
      mixed.add_spike(truth[corner_beat[3]] - 0.0002, rbl_ecg_mixed::SpikeOnR, 5000.0, 1.0e-3, -1, 0);
      foreach (corner_beat[c]) $display("test %s: corner %0d at the beat of %.4f s", name, c, truth[corner_beat[c]]);
    end

    // Lead 1 off for 60 ms from 40 ms after a beat, inside that beat's window
    if (kind == PacerLeadOffWindow) begin
      int beat = 0;
      while (beat < truth.size() && truth[beat] < corners_from_s) beat++;
      lead_off_apex = truth[beat];
      mixed.set_lead_off(1, lead_off_apex + 0.040, 1.0, lead_off_apex + 0.100);
      if (short_form) seconds = truth[beat + 2] + 0.3;
      $display("test %s: lead 1 off from %.4f s to %.4f s", name, lead_off_apex + 0.040, lead_off_apex + 0.100);
    end
    $display("test %s: %s", name, mixed.summary());
  endfunction

  virtual task scenario();
    load_reason_e expected;

    // Trace the detector model over a tick range, set after the hard reset that renews the model
    void'($value$plusargs("trace_from=%d", scoreboard.signal.qrs.trace_from));
    void'($value$plusargs("trace_to=%d", scoreboard.signal.qrs.trace_to));
    load_model(random_model(16'h0601, 16, 16, 4), 1, 0, expected);

    // Write the pacer registers with their reset values, so the record also runs the register path
    if (kind == PacerRecord) begin
      write_register("PACER_CTRL", 32'd1);
      write_register("PACER_SLOPE", 32'(PacerSlopeDefault));
      write_register("PACER_WIDTH", {16'd0, PacerWidthMaxDefault, PacerWidthMinDefault});
      write_register("PACER_BLANK", 32'(PacerBlankDefault));
    end
    set_run(1);
    run_for(seconds);
    if (kind == PacerRecord) check_count();
    if (kind == PacerLeadOffWindow) check_lead_return();
  endtask

  // Compare RSYNC_LATE and LEAD_RESTORES with the model, which must have restored lead 1 once
  bit lead_return_passed;

  task check_lead_return();
    logic [31:0] late;
    logic [31:0] restores;
    logic [31:0] expected;
    bit late_error;
    bit restores_error;
    apb.read_register("RSYNC_LATE", late, late_error);
    apb.read_register("LEAD_RESTORES", restores, restores_error);
    expected = {8'h0, scoreboard.signal.quality.restore_count[2], scoreboard.signal.quality.restore_count[1],
                scoreboard.signal.quality.restore_count[0]};
    $display("test %s: RSYNC_LATE %0d, model %0d", name, late, scoreboard.signal.qrs.late_count);
    $display("test %s: LEAD_RESTORES %06x, model %06x", name, restores, expected);
    lead_return_passed = 1;
    if (late_error || late != 32'(scoreboard.signal.qrs.late_count)) begin
      scoreboard.fail("register", $sformatf("RSYNC_LATE read %0d%s, model %0d", late, late_error ? " with pslverr" : "",
                      scoreboard.signal.qrs.late_count));
      lead_return_passed = 0;
    end
    if (restores_error || restores != expected || expected[15:8] == 0) begin
      scoreboard.fail("register", $sformatf("LEAD_RESTORES read %06x%s, model %06x with lead 1 restored", restores,
                      restores_error ? " with pslverr" : "", expected));
      lead_return_passed = 0;
    end
  endtask

  // Compare PACER_COUNT with the marks seen
  task check_count();
    logic [31:0] count;
    bit error;
    apb.read_register("PACER_COUNT", count, error);
    $display("test %s: PACER_COUNT %0d, %0d marks seen", name, count, scoreboard.pacer_checker.marks);
    if (error || count != scoreboard.pacer_checker.marks)
      scoreboard.fail("pacer count", $sformatf("PACER_COUNT read %0d%s, %0d marks seen", count, error ? " with pslverr" : "",
                      scoreboard.pacer_checker.marks));
  endtask

  virtual function bit extra_checks();
    bit passed = 1;
    real truth[$];
    real sensitivity;
    real predictivity;
    tick_t ticks[$];

    // No false or lost fiducial
    mixed.r_peaks(truth, ecg_time() - 0.4);
    scoreboard.signal.tick_zero_s = 0.0;
    foreach (scoreboard.fiducial_ticks[i]) ticks.push_back(scoreboard.fiducial_ticks[i]);
    scoreboard.signal.match_beats(truth, ticks, 0.1, sensitivity, predictivity, score_from_s, ecg_time() - 0.4);
    if (sensitivity < 0.995 || predictivity < 0.995) passed = 0;
    explain_errors();

    // One mark for every spike and none elsewhere
    if (!score_marks(0.0, ecg_time() - 0.1)) passed = 0;

    case (kind)
      PacerCorners: if (!native_rsync()) passed = 0;
      PacerLeadOffWindow: if (!lead_off_in_mask() || !lead_return_passed) passed = 0;
      default: ;
    endcase
    return passed;
  endfunction

  // Input time of a mark's onset: CIC sample n ends at bit 32 n + 31 and is centred 62 bits earlier
  static function real mark_time(pacer_mark_t value);
    return (32.0 * (16.0 * value.tick + value.phase) + 31.0 - 62.0) / 512000.0;
  endfunction

  function bit score_marks(real from_s, real until_s);
    bit used[];
    int matched = 0;
    int missed = 0;
    int false_marks = 0;
    pacer_mark_t marks[$] = scoreboard.pacer_checker.mark_log;
    used = new[marks.size()];
    foreach (mixed.spikes[i]) begin
      int found = -1;
      if (mixed.spikes[i].start < from_s || mixed.spikes[i].start > until_s) continue;
      foreach (marks[m])
        if (!used[m] && mark_time(marks[m]) >= mixed.spikes[i].start - 0.5e-3 && mark_time(marks[m]) <= mixed.spikes[i].start + 0.6e-3) begin
          found = m;
          break;
        end
      if (found >= 0) begin
        used[found] = 1;
        matched++;
      end else begin
        missed++;
        $display("test %s: missed spike at %.4f s, width %.3f ms", name, mixed.spikes[i].start, mixed.spikes[i].width * 1.0e3);
      end
    end
    foreach (marks[m])
      if (!used[m] && mark_time(marks[m]) >= from_s && mark_time(marks[m]) <= until_s) begin
        false_marks++;
        $display("test %s: false mark at tick %0d phase %0d (%.4f s)", name, marks[m].tick, marks[m].phase, mark_time(marks[m]));
      end
    $display("test %s: %0d spikes marked, %0d missed, %0d false marks", name, matched, missed, false_marks);
    return missed == 0 && false_marks == 0;
  endfunction

  static function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Describe the nearest true beat to an input time
  function string beat_near(real time_s);
    real truth[$];
    int best = -1;
    mixed.r_peaks(truth, ecg_time());
    foreach (truth[k]) if (best < 0 || magnitude(truth[k] - time_s) < magnitude(truth[best] - time_s)) best = k;
    if (best < 0) return "no beat";
    return $sformatf("beat at %.4f s (tick %.1f, %.1f ms away)", truth[best], scoreboard.signal.tick_of_time(truth[best]),
                     (truth[best] - time_s) * 1.0e3);
  endfunction

  // Describe the nearest spike, with its mark and window
  function string spike_near(real time_s);
    pacer_mark_t marks[$] = scoreboard.pacer_checker.mark_log;
    blank_t blanks[$] = scoreboard.pacer_checker.blank_log;
    int best = -1;
    string text;
    foreach (mixed.spikes[i])
      if (best < 0 || magnitude(mixed.spikes[i].start - time_s) < magnitude(mixed.spikes[best].start - time_s)) best = i;
    if (best < 0) return "no spike";
    text = $sformatf("%s spike at %.4f s (%.1f ms away), %.3f ms, %.0f/%.0f/%.0f uV", mixed.spikes[best].kind.name(),
                     mixed.spikes[best].start, (mixed.spikes[best].start - time_s) * 1.0e3, mixed.spikes[best].width * 1.0e3,
                     mixed.spikes[best].amplitude[0] * 144.0e3, mixed.spikes[best].amplitude[1] * 144.0e3,
                     mixed.spikes[best].amplitude[2] * 144.0e3);
    foreach (marks[m])
      if (m < blanks.size() && mark_time(marks[m]) >= mixed.spikes[best].start - 0.5e-3 &&
          mark_time(marks[m]) <= mixed.spikes[best].start + 0.6e-3)
        return $sformatf("%s, mark tick %0d phase %0d leads %b, window energy %0d..%0d timing %0d..%0d", text, marks[m].tick,
                         marks[m].phase, marks[m].leads, blanks[m].energy.first, blanks[m].energy.last,
                         blanks[m].timing.first, blanks[m].timing.last);
    return {text, ", no mark"};
  endfunction

  // Print every missed beat and false detection with the nearest spike and beat
  function void explain_errors();
    rbl_signal_model signal = scoreboard.signal;
    foreach (mixed.lead_offs[i])
      $display("test %s: lead %0d off from %.4f s (tick %.1f) to %.4f s (tick %.1f)", name, mixed.lead_offs[i].lead,
               mixed.lead_offs[i].start, signal.tick_of_time(mixed.lead_offs[i].start), mixed.lead_offs[i].stop,
               signal.tick_of_time(mixed.lead_offs[i].stop));
    foreach (signal.missed_times[i]) begin
      $display("test %s: missed %s", name, beat_near(signal.missed_times[i]));
      $display("test %s:   nearest %s", name, spike_near(signal.missed_times[i]));
    end
    foreach (signal.false_ticks[i]) begin
      real at = signal.time_of_tick(real'(signal.false_ticks[i]));
      $display("test %s: false detection at tick %0d (%.4f s), nearest %s", name, signal.false_ticks[i], at, beat_near(at));
      $display("test %s:   nearest %s", name, spike_near(at));
    end
  endfunction

  // Beats away from every spike keep their R-sync latency within one sample
  function bit native_rsync();
    real truth[$];
    longint low = 64'h7FFF_FFFF;
    longint high = 0;
    int pulses = 0;
    int next = 0;
    mixed.r_peaks(truth, ecg_time() - 0.1);
    foreach (truth[k]) begin
      longint apex = longint'(cycle_of_time(truth[k]));
      bit near_spike = 0;
      foreach (mixed.spikes[i]) if (mixed.spikes[i].start > truth[k] - 0.2 && mixed.spikes[i].start < truth[k] + 0.2) near_spike = 1;
      while (next < scoreboard.rsync_cycles.size() && scoreboard.rsync_cycles[next] < apex) next++;
      if (truth[k] < score_from_s || near_spike) continue;
      if (next >= scoreboard.rsync_cycles.size() || scoreboard.rsync_cycles[next] - apex >= 491520) begin
        $display("test %s: native beat at %.4f s has no pulse", name, truth[k]);
        return 0;
      end
      pulses++;
      if (scoreboard.rsync_cycles[next] - apex < low) low = scoreboard.rsync_cycles[next] - apex;
      if (scoreboard.rsync_cycles[next] - apex > high) high = scoreboard.rsync_cycles[next] - apex;
    end
    $display("test %s: %0d native beats, latency %.3f to %.3f ms, spread %0d cycles", name, pulses, low / 8192.0,
             high / 8192.0, high - low);
    return pulses > 0 && high < 409600 && high - low <= 8192;
  endfunction

  // The record of the beat around the lead-off shows lead 1 off, and the beat has its verdict
  function bit lead_off_in_mask();
    rbl_ring_model ring = scoreboard.rings[0];
    real apex_tick = beat_tick(lead_off_apex);
    for (int index = 0; index < ring.head; index++) begin
      bit [31:0] low_word = memory.read_word(ring.address_of(index, 1));
      bit [31:0] mask_word = memory.read_word(ring.address_of(index, 2));
      real distance = real'(low_word) - apex_tick;
      if (distance < 0.0) distance = -distance;
      if (distance <= 20.0) begin
        $display("test %s: record %0d of beat %0d, quality mask %03h", name, index, low_word, mask_word[31:20]);
        return mask_word[24] == 1'b1;
      end
    end
    $display("test %s: no beat record near %.4f s", name, lead_off_apex);
    return 0;
  endfunction

endclass
