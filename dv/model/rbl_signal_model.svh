// Signal path reference model

class rbl_signal_model;

  typedef rbl_qrs_model::watermark_t watermark_t;

  typedef struct {
    int unsigned wait_bits;
    dec_sample_t sample;
    cond_sample_t conditioned;
    bit conditioned_done;
    sample_t timing_50[NumLeads];
    sample_t timing_60[NumLeads];
    bit mains_60;
    int unsigned timing_wait;
  } pending_t;

  typedef struct {
    tick_t index;
    sample_t sample[NumLeads];
    bit mains_60;
  } timing_t;

  // Bits from the last bit of a tick to its decimator strobe
  localparam int unsigned StrobeBits = 288 / ModClockDivide;

  // Bits from the decimator strobe to the last capture before timing_valid_o
  localparam int unsigned TimingBits = 68 / ModClockDivide;

  rbl_decimator_model decimator;
  rbl_cond_model cond;
  rbl_quality_model quality;
  rbl_qrs_model qrs;
  rbl_pacer_model pacer;
  rbl_excision_model excision;

  // Bits from the decimator strobe to the signal quality strobe
  int unsigned quality_lag_bits;

  // Take the signal quality strobe from quality_strobe() instead of the fixed lag
  bit quality_on_strobe;
  cond_sample_t awaiting[$];

  // Modulator-input time of tick 0 and the decimator delay, for matching fiducials to beats
  real tick_zero_s;
  real path_delay_ticks;

  // Beat matching totals over every call
  int unsigned total_detected;
  int unsigned total_missed;
  int unsigned total_false;

  // Missed beats and false detections of the latest call
  real missed_times[$];
  tick_t false_ticks[$];

  bit run;
  tick_t timebase;
  pending_t pending[$];
  logic [NumLeads-1:0] last_usable;

  // Timing sample latched for the detector's next tick
  sample_t timing_latch[NumLeads];
  bit mains_latch;

  // Expected outputs, popped by the scoreboard
  dec_sample_t dec_queue[$];
  cond_sample_t cond_queue[$];
  tick_bus_t tick_queue[$];
  logic [NumLeads-1:0] usable_queue[$];
  fiducial_t fiducial_queue[$];
  tick_t decision_queue[$];
  tick_t apex_queue[$];
  watermark_t watermark_queue[$];
  tick_t rsync_queue[$];
  rbl_qrs_model::edge_t rsync_edge_queue[$];
  rbl_qrs_model::status_t status_queue[$];
  timing_t timing_queue[$];
  pacer_mark_t mark_queue[$];
  blank_t blank_queue[$];

  function new();
    decimator = new();
    cond = new();
    quality = new();
    qrs = new();
    pacer = new();
    excision = new();
    decimator.split = 1'b1;
    quality_lag_bits = cond.latency_bits();
    path_delay_ticks = decimator_delay_ticks();
    run = 1'b0;
    timebase = '0;
  endfunction

  // Model rst_ni, or the soft reset clear pulse when soft_reset is set
  function void reset(bit soft_reset = 1'b0);
    decimator.reset();
    cond.reset();
    quality.reset();
    qrs.reset();
    pacer.reset();
    excision.reset();
    pending.delete();
    awaiting.delete();
    last_usable = '0;
    foreach (timing_latch[lead]) timing_latch[lead] = '0;
    mains_latch = 1'b0;
    if (!soft_reset) begin
      run = 1'b0;
      timebase = '0;
      cond.reset_registers();
      quality = new();
      qrs = new();
      pacer = new();
    end
    collect();
  endfunction

  // Register setters
  function void set_run(bit value, bit ran_last_cycle = 1'b0);
    pending_t kept[$];

    // Drop passes that have not reached the decimator strobe. A strobe due in the first cycle of the stop
    // still appears, and a tick whose strobe appeared finishes its timing sample.
    if (!value) begin
      decimator.clear();
      pacer.start_run();
      excision.reset();
      foreach (pending[i])
        if (pending[i].conditioned_done || (ran_last_cycle && pending[i].wait_bits == 1)) kept.push_back(pending[i]);
      pending = kept;
    end
    run = value;
  endfunction

  function void set_cond_select(logic [6:0] value);
    cond.write_select(value);
  endfunction

  function void write_coefficient(logic [7:0] index, logic [31:0] data);
    cond.write_coefficient(index, data);
  endfunction

  function void commit();
    cond.request_commit();
  endfunction

  function void set_beat_shift(logic [3:0] value);
    cond.beat_shift = value;
  endfunction

  function void set_lead_off_debounce(logic [7:0] value);
    quality.debounce = value;
  endfunction

  function void set_run_limit(logic [15:0] value);
    quality.run_limit = value;
  endfunction

  function void set_flat_threshold(logic [23:0] value);
    quality.flat_threshold = value;
  endfunction

  function void set_noise_threshold(logic [31:0] value);
    quality.noise_threshold = value;
  endfunction

  function void set_rsync_delay(logic [5:0] value);
    qrs.rsync_delay = value;
  endfunction

  function void set_rsync_width(logic [7:0] value);
    qrs.rsync_width = value;
  endfunction

  function void set_refractory(logic [11:0] value);
    qrs.refractory = value;
  endfunction

  function void set_pause(logic [11:0] value);
    qrs.pause = value;
  endfunction

  function void set_learn_ticks(logic [11:0] value);
    qrs.learn_ticks = value;
  endfunction

  function void set_lead_enable(logic [NumLeads-1:0] value);
    qrs.lead_enable = value;
    pacer.lead_enable = value;
  endfunction

  function void set_polarity_mode(logic [2*NumLeads-1:0] value);
    qrs.polarity_mode = value;
  endfunction

  function void set_join_quiet(logic [7:0] value);
    qrs.join_quiet = value;
  endfunction

  function void set_pacer_enable(bit value);
    pacer.enable = value;
  endfunction

  function void set_pacer_slope(logic [15:0] value);
    pacer.slope_threshold = value;
  endfunction

  function void set_pacer_width(logic [7:0] shortest, logic [7:0] longest);
    pacer.width_min = shortest;
    pacer.width_max = longest;
  endfunction

  function void set_pacer_blank(logic [7:0] value);
    pacer.blank_length = value;
  endfunction

  // Path delay in ticks from the modulator input to the decimator output, with the excision delay line
  static function real decimator_delay_ticks();
    return (3999.0 + real'(CicDecimation * rbl_excision_model::Depth)) / 512.0;
  endfunction

  // Take one captured modulator bit per lead. Call set_run, the register
  // setters and reset(1) of the same clock cycle first, because the units
  // sample them in the capture cycle.
  function void push_bits(logic [NumLeads-1:0] bits, logic [NumLeads-1:0] lead_off);
    pending_t entry;
    bit cic_ready;
    bit tick_ready;
    bit marked = 1'b0;
    longint delayed[NumLeads];

    quality.push_bit(bits);

    // Advance ticks in flight
    foreach (pending[i]) begin
      if (pending[i].timing_wait != 0) begin
        pending[i].timing_wait--;
        if (pending[i].timing_wait == 0) emit_timing(pending[i]);
      end
      if (pending[i].wait_bits != 0) pending[i].wait_bits--;
      if (pending[i].wait_bits == 0 && !pending[i].conditioned_done) begin
        condition(pending[i]);
        pending[i].wait_bits = quality_on_strobe ? 0 : quality_lag_bits;
      end
    end
    while (pending.size() != 0 && pending[0].conditioned_done && pending[0].wait_bits == 0 &&
           pending[0].timing_wait == 0) begin
      if (quality_on_strobe) awaiting.push_back(pending[0].conditioned);
      else finish(pending[0].conditioned, lead_off);
      void'(pending.pop_front());
    end

    if (!run) return;

    // Decimate, with the pacer detector and excision between the CIC and the FIR stages
    tick_ready = decimator.push(bits, cic_ready);
    if (cic_ready) begin
      marked = pacer.push(decimator.cic_value, timebase, last_usable);
      excision.mains_60 = cond.mains_60();
      excision.push(decimator.cic_value, last_usable, pacer.span_open, pacer.span_close, pacer.span_onset,
                    pacer.span_edge, delayed);
      tick_ready = decimator.push_fir(delayed);
    end
    if (tick_ready) begin
      entry.sample.sample = {decimator.sample[2], decimator.sample[1], decimator.sample[0]};
      entry.sample.saturated = decimator.saturated;
      entry.wait_bits = StrobeBits;
      entry.conditioned_done = 1'b0;
      entry.conditioned = '0;
      entry.timing_wait = 0;
      decimator.timing(1'b0, entry.timing_50);
      decimator.timing(1'b1, entry.timing_60);
      pending.push_back(entry);
    end

    // Pacer detector at the CIC strobe, with the timebase and usable leads of that cycle
    if (marked) begin
      mark_queue.push_back(pacer.marks.pop_front());
      blank_queue.push_back(pacer.blanks.pop_front());
      qrs.set_window(pacer.window);
    end
  endfunction

  // Timing branch sample, with the mains setting of the tick's conditioning pass
  function void emit_timing(pending_t entry);
    timing_t timing;
    timing.index = entry.conditioned.index;
    timing.mains_60 = entry.mains_60;
    foreach (timing.sample[lead]) timing.sample[lead] = entry.mains_60 ? entry.timing_60[lead] : entry.timing_50[lead];
    timing_queue.push_back(timing);
    timing_latch = timing.sample;
    mains_latch = timing.mains_60;
  endfunction

  // Mark the signal quality strobe of the oldest conditioned tick, after the bits of that cycle
  function void quality_strobe(logic [NumLeads-1:0] lead_off);
    if (awaiting.size() == 0) begin
      $error("signal model: quality strobe with no conditioned tick waiting");
      return;
    end
    finish(awaiting.pop_front(), lead_off);
  endfunction

  // Run the conditioning program at the decimator strobe
  function void condition(ref pending_t entry);
    dec_queue.push_back(entry.sample);
    entry.conditioned = cond.process(entry.sample, timebase, quality.restore);
    entry.conditioned_done = 1'b1;
    entry.mains_60 = cond.mains_60();
    entry.timing_wait = TimingBits;
    timebase++;
    cond_queue.push_back(entry.conditioned);
  endfunction

  // Add quality flags and run the detector
  function void finish(cond_sample_t conditioned, logic [NumLeads-1:0] lead_off);
    tick_bus_t bus;
    logic [NumLeads-1:0] usable;
    bus = quality.process(conditioned, lead_off, usable);
    last_usable = usable;
    tick_queue.push_back(bus);
    usable_queue.push_back(usable);
    qrs.process(bus, usable, timing_latch, mains_latch);
    collect();
  endfunction

  // Move the detector's results to the expected queues
  function void collect();
    while (qrs.fiducials.size() != 0) fiducial_queue.push_back(qrs.fiducials.pop_front());
    while (qrs.decision_ticks.size() != 0) decision_queue.push_back(qrs.decision_ticks.pop_front());
    while (qrs.apex_ticks.size() != 0) apex_queue.push_back(qrs.apex_ticks.pop_front());
    while (qrs.watermarks.size() != 0) watermark_queue.push_back(qrs.watermarks.pop_front());
    while (qrs.rsync_starts.size() != 0) rsync_queue.push_back(qrs.rsync_starts.pop_front());
    while (qrs.rsync_edges.size() != 0) rsync_edge_queue.push_back(qrs.rsync_edges.pop_front());
    while (qrs.statuses.size() != 0) status_queue.push_back(qrs.statuses.pop_front());
  endfunction

  // Expected tick of a modulator-input time
  function real tick_of_time(real time_s);
    return (time_s - tick_zero_s) * 1000.0 + path_delay_ticks;
  endfunction

  function real time_of_tick(real tick_index);
    return (tick_index - path_delay_ticks) / 1000.0 + tick_zero_s;
  endfunction

  // Match true R apex times to fiducial ticks and score the detector
  function void match_beats(input real truth_times[$], input tick_t fiducial_ticks[$],
                            input real tolerance_s, output real sensitivity,
                            output real predictivity, input real score_from_s = 0.0,
                            input real score_until_s = 1.0e9);
    real tolerance = tolerance_s * 1000.0;
    real score_from = tick_of_time(score_from_s);
    real score_until = tick_of_time(score_until_s);
    bit used[];
    int true_positive = 0;
    int missed = 0;
    int false_positive = 0;
    int first = 0;

    used = new[fiducial_ticks.size()];
    missed_times.delete();
    false_ticks.delete();
    foreach (truth_times[i]) begin
      real expected = tick_of_time(truth_times[i]);
      int best = -1;
      real best_distance = tolerance;
      if (truth_times[i] < score_from_s || truth_times[i] > score_until_s) continue;

      // Pick the nearest unused fiducial within the tolerance
      while (first < fiducial_ticks.size() && real'(fiducial_ticks[first]) < expected - tolerance) first++;
      for (int j = first; j < fiducial_ticks.size() && real'(fiducial_ticks[j]) <= expected + tolerance; j++) begin
        real distance = real'(fiducial_ticks[j]) - expected;
        if (distance < 0.0) distance = -distance;
        if (!used[j] && distance <= best_distance) begin
          best = j;
          best_distance = distance;
        end
      end

      if (best >= 0) begin
        used[best] = 1'b1;
        true_positive++;
      end else begin
        missed++;
        missed_times.push_back(truth_times[i]);
        $display("match: missed beat at %.3f s (tick %.1f)", truth_times[i], expected);
      end
    end

    foreach (fiducial_ticks[j])
      if (!used[j] && real'(fiducial_ticks[j]) >= score_from && real'(fiducial_ticks[j]) <= score_until) begin
        false_positive++;
        false_ticks.push_back(fiducial_ticks[j]);
        $display("match: false detection at tick %0d (%.3f s)", fiducial_ticks[j],
                 time_of_tick(real'(fiducial_ticks[j])));
      end

    total_detected += true_positive;
    total_missed += missed;
    total_false += false_positive;
    sensitivity = (true_positive + missed == 0) ? 0.0 : real'(true_positive) / (true_positive + missed);
    predictivity = (true_positive + false_positive == 0) ? 0.0 : real'(true_positive) / (true_positive + false_positive);
    $display("match: %0d beats, %0d detected, %0d missed, %0d false, sensitivity %.4f, positive predictivity %.4f",
             true_positive + missed, true_positive, missed, false_positive, sensitivity, predictivity);
  endfunction

  // Feed one decimated sample directly, for detector-level tests
  function void push_sample(dec_sample_t sample, logic [NumLeads-1:0] lead_off = '0);
    pending_t entry;
    entry.sample = sample;
    entry.wait_bits = 0;
    entry.conditioned_done = 1'b0;
    decimator.push_tick(sample);
    decimator.timing(1'b0, entry.timing_50);
    decimator.timing(1'b1, entry.timing_60);
    condition(entry);
    emit_timing(entry);
    finish(entry.conditioned, lead_off);
  endfunction

endclass
