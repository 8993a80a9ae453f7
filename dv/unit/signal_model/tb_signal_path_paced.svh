// Paced record options, excision figures and the paced detection sweep

  // Set the pulse options of a paced record from the plusargs
  function automatic void paced_options();
    real value;
    int unsigned share;

    if ($value$plusargs("tau_min_ms=%f", value)) source.tail_tau_min_s = value * 1.0e-3;
    if ($value$plusargs("tau_max_ms=%f", value)) source.tail_tau_max_s = value * 1.0e-3;
    void'($value$plusargs("tail_fraction=%f", source.tail_fraction));
    if ($value$plusargs("tail_share=%d", share)) source.tail_share = share;
    if ($value$plusargs("tail_same_sign=%d", share)) source.tail_same_sign_share = share;
    if ($value$plusargs("biphasic_spikes=%d", share)) source.biphasic_spike_share = share;
    if ($value$plusargs("full_scale=%d", share)) source.full_scale_share = share;
    if ($value$plusargs("on_r=%d", share)) source.on_r_share = share;
    if ($test$plusargs("tail_exact")) source.tail_exact = 1'b1;
    if ($value$plusargs("spike_uv=%f", value)) begin
      source.spike_min_uv = value;
      source.spike_max_uv = value;
    end
    if ($value$plusargs("spike_us=%f", value)) begin
      source.spike_min_us = value;
      source.spike_max_us = value;
    end

    // Put the spikes on one lead only, so that a pulse past the rail has no other lead to be seen on
    if ($value$plusargs("spike_lead=%d", share))
      foreach (source.spike_axis[lead]) source.spike_axis[lead] = (lead == share) ? 1.0 : 0.0;
  endfunction

  // Add a second spike after every planned one, a spike every 0.35 s from 0.4 s on, and spikes after a
  // soft reset
  function automatic void paced_extra_spikes();
    real gap_min_ms;
    real gap_max_ms;
    real until_s;
    real starts[$];

    if ($value$plusargs("pair_min_ms=%f", gap_min_ms) && $value$plusargs("pair_max_ms=%f", gap_max_ms)) begin
      foreach (source.spikes[i]) starts.push_back(source.spikes[i].start);
      foreach (starts[i]) source.add_spike(starts[i] + source.uniform(gap_min_ms, gap_max_ms) * 1.0e-3, rbl_ecg_mixed::SpikePlaced);
    end
    if ($value$plusargs("placed_until=%f", until_s))
      for (real at = 0.4; at < until_s; at += 0.35) source.add_spike(at, rbl_ecg_mixed::SpikePlaced);

    // Put pulses just after a soft reset, once the guard of the new run has passed
    if ($value$plusargs("clear_s=%f", until_s)) begin
      source.add_spike(until_s + 0.012, rbl_ecg_mixed::SpikePlaced);
      source.add_spike(until_s + 0.090, rbl_ecg_mixed::SpikePlaced);
    end
  endfunction

  // Plan paced record r as the paced test does
  function automatic void plan_paced(int unsigned record, logic [6:0] select, real seconds);
    source.seed = 32'h5200 + record;
    listed_noise(record, select[1]);
    source.paced_share = 500;
    source.no_capture_share = 30;
    source.on_t_share = 40;
    source.refractory_share = 40;
    source.spike_min_uv = 1250.0;
    paced_options();
    source.plan(seconds);
    paced_extra_spikes();
    source.add_noise_burst(record % 3, seconds * 0.4, seconds * 0.4 + 1.0, 100.0);
  endfunction

  function automatic real sample_uv(longint value);
    return real'(value) / 65.536;
  endfunction

  // Read the differences of one lead at one tick through locals
  function automatic real dec_residual(int t, int lead);
    dec_sample_t a = model.dec_queue[t];
    dec_sample_t b = reference.dec_queue[t];
    sample_t x = a.sample[lead];
    sample_t y = b.sample[lead];
    return sample_uv(longint'(x) - longint'(y));
  endfunction

  function automatic real cond_residual(int t, int lead);
    cond_sample_t a = model.cond_queue[t];
    cond_sample_t b = reference.cond_queue[t];
    sample_t x = a.sample[lead];
    sample_t y = b.sample[lead];
    return sample_uv(longint'(x) - longint'(y));
  endfunction

  function automatic real timing_residual(int t, int lead);
    sample_t x = model.timing_queue[t].sample[lead];
    sample_t y = reference.timing_queue[t].sample[lead];
    return sample_uv(longint'(x) - longint'(y));
  endfunction

  function automatic string spike_text(int i);
    return $sformatf("%s %.3f ms %.0f uV tail %.0f uV tau %.1f ms biphasic %0d", source.spikes[i].kind.name(),
                     source.spikes[i].width * 1.0e3, source.spikes[i].amplitude[0] * 144.0e3,
                     source.spikes[i].tail[0] * 144.0e3, source.spikes[i].tail_tau * 1.0e3, source.spikes[i].biphasic);
  endfunction

  // Print the residual after every mark in the decimator output, the conditioned samples and the timing
  // branch, and return the largest conditioned peak in uV
  function automatic real report_residual(real threshold_uv);
    int unsigned ticks = (model.cond_queue.size() < reference.cond_queue.size()) ? model.cond_queue.size() :
                         reference.cond_queue.size();
    int unsigned timing_ticks = (model.timing_queue.size() < reference.timing_queue.size()) ? model.timing_queue.size() :
                                reference.timing_queue.size();
    int worst_cond = -100;
    int worst_timing = -100;
    int worst_dec = -100;
    real worst_peak = 0.0;

    $display("residual: %0d ticks compared, slope threshold %.1f uV per tick", ticks, threshold_uv);
    foreach (mark_log[m]) begin
      longint first_tick = longint'(mark_log[m].tick) - 10;
      longint stop_tick = longint'(mark_log[m].tick) + 400;
      real peak_dec = 0.0;
      real peak_cond = 0.0;
      real peak_slope = 0.0;
      real peak_timing = 0.0;
      int last_cond = -100;
      int last_timing = -100;
      int last_dec = -100;
      real time_s = mark_time(mark_log[m]);
      int spike = -1;

      foreach (source.spikes[i])
        if (spike < 0 || magnitude(source.spikes[i].start - time_s) < magnitude(source.spikes[spike].start - time_s)) spike = i;
      if (m + 1 < mark_log.size() && longint'(mark_log[m+1].tick) < stop_tick) stop_tick = longint'(mark_log[m+1].tick);
      for (longint t = first_tick; t < stop_tick && t + 1 < ticks; t++) begin
        if (t < 1) continue;
        for (int lead = 0; lead < NumLeads; lead++) begin
          real dec_now = dec_residual(t, lead);
          real dec_earlier = dec_residual(t - 1, lead);
          real now = cond_residual(t, lead);
          real earlier = cond_residual(t - 1, lead);
          int offset = int'(t - longint'(mark_log[m].tick));
          if (magnitude(dec_now) > peak_dec) peak_dec = magnitude(dec_now);
          if (magnitude(now) > peak_cond) peak_cond = magnitude(now);
          if (magnitude(now - earlier) > peak_slope) peak_slope = magnitude(now - earlier);
          if (magnitude(now - earlier) > threshold_uv) last_cond = offset;
          if (magnitude(dec_now - dec_earlier) > threshold_uv) last_dec = offset;
          if (t < timing_ticks) begin
            real timing_now = timing_residual(t, lead);
            real timing_earlier = timing_residual(t - 1, lead);
            if (magnitude(timing_now) > peak_timing) peak_timing = magnitude(timing_now);
            if (magnitude(timing_now - timing_earlier) > threshold_uv) last_timing = offset;
          end
        end
      end
      if (last_cond > worst_cond) worst_cond = last_cond;
      if (last_timing > worst_timing) worst_timing = last_timing;
      if (last_dec > worst_dec) worst_dec = last_dec;
      if (peak_cond > worst_peak) worst_peak = peak_cond;
      $display("residual: mark tick %0d leads %b, %s: peak %.0f uV decimated, %.0f uV conditioned, %.0f uV timing, slope %.1f uV/tick, last tick over the slope threshold %0d decimated, %0d conditioned, %0d timing",
               mark_log[m].tick, mark_log[m].leads, spike >= 0 ? spike_text(spike) : "no spike", peak_dec, peak_cond,
               peak_timing, peak_slope, last_dec, last_cond, last_timing);
    end
    $display("residual: latest tick over %.1f uV per tick after the mark: %0d decimated, %0d conditioned, %0d timing",
             threshold_uv, worst_dec, worst_cond, worst_timing);
    return worst_peak;
  endfunction

  // Build the spike-free copy with the settings of the model
  function automatic void start_reference();
    reference = new();
    foreach (reference_modulators[lead]) reference_modulators[lead] = new();
    reference.set_pacer_enable(pacer_enable);
    reference.set_pacer_slope(pacer_slope);
    reference.set_pacer_width(pacer_width_min, pacer_width_max);
    reference.set_pacer_blank(pacer_blank);
    reference.set_run_limit(run_limit);
  endfunction

  // Print the residual figures and the spike-free copy's score, and check the residual limit if one is given
  function automatic bit finish_reference(real seconds);
    real truth[$];
    real sensitivity;
    real predictivity;
    real limit_uv;
    real peak;

    void'(report_residual(5.0));
    peak = report_residual(10.0);
    void'(report_residual(20.0));
    source.r_peaks(truth, seconds);
    reference.tick_zero_s = 0.0;
    $display("reference: the same record without spikes");
    reference.match_beats(truth, reference_ticks, 0.1, sensitivity, predictivity, 2.8, seconds - 0.3);
    if ($value$plusargs("residual_limit_uv=%f", limit_uv)) begin
      $display("residual: largest conditioned peak %.0f uV, limit %.0f uV", peak, limit_uv);
      return peak <= limit_uv;
    end
    return 1'b1;
  endfunction

  // Print what excision did in the model, and check that the record exercised it
  function automatic bit excision_summary(real seconds);
    real truth[$];
    real sensitivity;
    real predictivity;
    int unsigned pulses = 0;

    foreach (source.spikes[i]) if (source.spikes[i].start < seconds - 0.1) pulses++;
    $display("excision: %0d pulses, %0d marks, %0d spans, %0d tails, %0d overshoots rejected", pulses, mark_log.size(),
             model.excision.spans, model.excision.tails, model.excision.rejected);
    source.r_peaks(truth, seconds);
    model.tick_zero_s = 0.0;
    model.match_beats(truth, fiducial_ticks, 0.1, sensitivity, predictivity, 2.8, seconds - 0.3);
    $display("excision: detection %.1f %% sensitivity, %.1f %% positive predictivity (not scored here)", sensitivity * 100.0,
             predictivity * 100.0);
    if (model.excision.spans == 0) $display("excision: no span was excised");
    return model.excision.spans != 0;
  endfunction

  // Score the paced detection of every listed record at every listed filter setting on the model, with the
  // marks of the pacer detector model
  task automatic paced_sweep(real seconds, output bit passed);
    int unsigned first_record = 0;
    int unsigned records = 10;
    int unsigned select_mask = 8'hFF;
    int unsigned beats = 0;
    int unsigned missed = 0;
    int unsigned false_detections = 0;
    int unsigned marks = 0;
    real sensitivity;
    real predictivity;

    void'($value$plusargs("first_record=%d", first_record));
    void'($value$plusargs("records=%d", records));
    void'($value$plusargs("selects=%h", select_mask));
    for (int unsigned select = 0; select < 8; select++) begin
      int unsigned setting_beats = 0;
      int unsigned setting_missed = 0;
      int unsigned setting_false = 0;
      if (!select_mask[select]) continue;
      for (int unsigned record = first_record; record < first_record + records; record++) begin
        real truth[$];
        int unsigned scored = 0;

        // Draw the record from its own seed, so that it does not depend on the order of the sweep
        source = new();
        source.srandom(32'h5400 + record);
        if (!source.randomize() with {fixed_bpm == 0; mean_rr_ms inside {[500:750]};}) begin
          passed = 1'b0;
          return;
        end
        plan_paced(record, 7'(select), seconds);
        foreach (modulators[lead]) modulators[lead] = new();
        model = new();
        model.set_pacer_enable(pacer_enable);
        model.set_pacer_slope(pacer_slope);
        model.set_pacer_width(pacer_width_min, pacer_width_max);
        model.set_pacer_blank(pacer_blank);
        model.set_run_limit(run_limit);
        fiducial_ticks.delete();
        fiducial_log.delete();
        mark_log.delete();
        blank_log.delete();
        run_model_alone(seconds, 7'(select));

        source.r_peaks(truth, seconds);
        foreach (truth[i]) if (truth[i] >= 2.8 && truth[i] <= seconds - 0.3) scored++;
        model.tick_zero_s = 0.0;
        model.match_beats(truth, fiducial_ticks, 0.1, sensitivity, predictivity, 2.8, seconds - 0.3);
        explain_errors(seconds);
        $display("sweep: select %02h record %0d: %0d beats, %0d missed, %0d false, %0d spikes, %0d marks", select, record,
                 scored, model.missed_times.size(), model.false_ticks.size(), source.spikes.size(), mark_log.size());
        $fflush();
        setting_beats += scored;
        setting_missed += model.missed_times.size();
        setting_false += model.false_ticks.size();
        marks += mark_log.size();
      end
      $display("sweep: select %02h: %0d beats, %0d missed, %0d false", select, setting_beats, setting_missed, setting_false);
      beats += setting_beats;
      missed += setting_missed;
      false_detections += setting_false;
    end

    sensitivity = (beats == 0) ? 0.0 : real'(beats - missed) / real'(beats);
    predictivity = (beats == missed) ? 0.0 : real'(beats - missed) / real'(beats - missed + false_detections);
    $display("sweep: %0d beats, %0d marks, %0d missed, %0d false, sensitivity %.2f %%, positive predictivity %.2f %%", beats,
             marks, missed, false_detections, sensitivity * 100.0, predictivity * 100.0);
    passed = beats != 0 && sensitivity >= 0.995 && predictivity >= 0.995;
  endtask
