// Synthetic three-lead ECG

class rbl_ecg_source;

  typedef enum int {
    BeatNormal = 0,
    BeatSupraventricular = 1,
    BeatVentricular = 2
  } beat_class_e;

  typedef struct {
    real center;
    real sigma;
    real amplitude[3];
  } wave_t;

  typedef struct {
    real apex;
    real rr;
    beat_class_e kind;
    bit paced;
    wave_t waves[$];
  } beat_t;

  typedef struct {
    real start;
    real stop;
    real amplitude[3];
  } pulse_t;

  typedef struct {
    int lead;
    real start;
    real stop;
    real level;
    bit rail;
  } lead_off_t;

  typedef struct {
    int lead;
    real start;
    real stop;
    real rms;
  } burst_t;

  // Rhythm, in ms and per mille
  rand int unsigned mean_rr_ms;
  rand int unsigned variability_permille;
  rand int unsigned premature_permille;
  rand int unsigned ventricular_permille;
  rand int unsigned fixed_bpm;
  rand int unsigned wide_permille;
  rand int unsigned pacer_permille;

  // Amplitudes at the electrodes, in microvolts
  rand int unsigned r_amplitude_uv;
  rand int unsigned noise_uv;
  rand int unsigned wander_uv;
  rand int unsigned mains_uv;
  rand int unsigned pacer_uv;

  // Frequencies and widths
  rand int unsigned wander_mhz;
  rand int unsigned mains_hz;
  rand int unsigned pacer_width_us;

  rand bit clean;
  rand int unsigned seed;

  // Selectors weight the choices, because dist is not solved reliably
  rand int unsigned rate_pick;
  rand int unsigned wide_pick;
  rand int unsigned pacer_pick;
  rand int unsigned clean_pick;

  constraint rhythm_c {
    mean_rr_ms inside {[200:2000]};
    rate_pick < 12;
    (rate_pick == 0) -> mean_rr_ms < 400;
    (rate_pick inside {[1:7]}) -> mean_rr_ms inside {[400:1200]};
    (rate_pick >= 8) -> mean_rr_ms > 1200;
    variability_permille <= 100;
    premature_permille <= 200;
    ventricular_permille <= 1000;
    fixed_bpm inside {0, 30, 60, 120, 240};
    (rate_pick < 8) -> fixed_bpm == 0;
    wide_pick < 4;
    wide_permille <= 1000;
    (wide_pick != 0) -> wide_permille == 0;
    pacer_pick < 4;
    pacer_permille <= 1000;
    (pacer_pick != 0) -> pacer_permille == 0;
  }

  constraint amplitude_c {
    r_amplitude_uv inside {[500:2500]};
    noise_uv <= 30;
    wander_uv <= 1000;
    mains_uv <= 100;
    pacer_uv inside {[2000:20000]};
    wander_mhz inside {[100:500]};
    mains_hz inside {50, 60};
    pacer_width_us inside {[100:2000]};
    clean_pick < 5;
    clean == (clean_pick == 0);
    if (clean) {
      noise_uv == 0;
      wander_uv == 0;
      mains_uv == 0;
      pacer_permille == 0;
    }
  }

  // Front-end gain, with 1 mV at 1/144 of full scale as the default thresholds assume
  real millivolts_per_full_scale = 144.0;

  // Record morphology
  real r_projection[3];
  real v_projection[3];
  real p_projection[3];
  real pacer_projection[3];
  real r_sigma;
  real v_sigma;
  real q_ratio;
  real s_ratio;
  real t_ratio;
  real v_s_ratio;
  real v_t_ratio;
  real wander_frequency[2];
  real wander_amplitude[3][2];
  real wander_phase[3][2];
  real mains_amplitude[3];
  real mains_phase[3];

  // Beats and hooks
  beat_t beats[$];
  pulse_t pulses[$];
  lead_off_t lead_offs[$];
  burst_t bursts[$];
  real first_apex = -2.0;
  real latest_time;
  int cursor;

  local longint unsigned state;

  // Start from a plain 75 bpm record, because randomize() in new() leaves the fields at zero
  function new();
    mean_rr_ms = 800;
    variability_permille = 30;
    r_amplitude_uv = 1000;
    wander_mhz = 300;
    mains_hz = 50;
    pacer_uv = 5000;
    pacer_width_us = 500;
    clean = 1'b1;
    seed = $urandom;
    post_randomize();
  endfunction

  function void post_randomize();
    state = {32'h5EED_0000 ^ seed, seed};
    beats.delete();
    pulses.delete();
    lead_offs.delete();
    bursts.delete();
    cursor = 0;
    latest_time = 0.0;
    build_morphology();
  endfunction

  // Counter-based generator
  static function longint unsigned mix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  static function real to_unit(longint unsigned value);
    return (real'(value >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function real uniform(real low = 0.0, real high = 1.0);
    state = mix(state);
    return low + (high - low) * to_unit(state);
  endfunction

  function real normal();
    real u1 = uniform();
    real u2 = uniform();
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function real keyed_normal(longint unsigned key);
    longint unsigned a = mix(key ^ {seed, 32'h0});
    longint unsigned b = mix(a);
    return $sqrt(-2.0 * $ln(to_unit(a))) * $cos(6.283185307179586 * to_unit(b));
  endfunction

  static function real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function real signed_uniform(real low, real high, real negative_chance);
    real magnitude = uniform(low, high);
    return (uniform() < negative_chance) ? -magnitude : magnitude;
  endfunction

  // Convert microvolts to full-scale units
  function real scale(real microvolts);
    return microvolts * 1.0e-3 / millivolts_per_full_scale;
  endfunction

  // Draw the record morphology
  function void build_morphology();
    real amplitude = scale(r_amplitude_uv);

    foreach (r_projection[lead]) begin
      r_projection[lead] = amplitude * signed_uniform(0.4, 1.0, 0.15);
      v_projection[lead] = amplitude * signed_uniform(0.8, 1.8, 0.4);
      p_projection[lead] = (r_projection[lead] >= 0.0 ? 1.0 : -1.0) * amplitude * uniform(0.05, 0.2);
      pacer_projection[lead] = signed_uniform(0.5, 1.0, 0.3);
    end

    r_sigma = uniform(0.008, 0.013);
    v_sigma = uniform(0.022, 0.035);
    q_ratio = uniform(0.1, 0.25);
    s_ratio = uniform(0.15, 0.4);
    t_ratio = uniform(0.15, 0.35);
    v_s_ratio = uniform(0.3, 0.6);
    v_t_ratio = uniform(0.3, 0.5);

    wander_frequency[0] = wander_mhz * 1.0e-3;
    wander_frequency[1] = wander_frequency[0] * uniform(0.6, 0.9);
    if (wander_frequency[1] < 0.1) wander_frequency[1] = 0.1;
    foreach (wander_amplitude[lead]) begin
      wander_amplitude[lead][0] = scale(wander_uv) * uniform(0.5, 1.0);
      wander_amplitude[lead][1] = wander_amplitude[lead][0] * uniform(0.2, 0.5);
      wander_phase[lead][0] = uniform(0.0, 6.283185307179586);
      wander_phase[lead][1] = uniform(0.0, 6.283185307179586);
      mains_amplitude[lead] = scale(mains_uv) * uniform(0.5, 1.0);
      mains_phase[lead] = uniform(0.0, 6.283185307179586);
    end
  endfunction

  // Append one wave to a beat
  function void add_wave(ref beat_t beat, input real offset, input real sigma,
                         input real scale, input real projection[3]);
    wave_t wave;
    wave.center = beat.apex + offset;
    wave.sigma = sigma;
    foreach (wave.amplitude[lead]) wave.amplitude[lead] = scale * projection[lead];
    beat.waves.push_back(wave);
  endfunction

  // Build the waves of the next beat
  function void add_beat(real apex, real rr, beat_class_e kind);
    beat_t beat;
    real jitter = 1.0 + 0.05 * normal();
    real stretch = 1.0 + 0.03 * normal();
    real qt = 0.40 * $sqrt(rr);
    real pr = 0.12 + 0.04 * (rr < 1.0 ? rr : 1.0);
    real t_sigma = 0.05 * $sqrt(rr);
    real inverted[3];
    real sigma;

    beat.apex = apex;
    beat.rr = rr;
    beat.kind = kind;
    beat.paced = (uniform() * 1000.0 < pacer_permille);

    if (kind == BeatVentricular) begin
      sigma = v_sigma * stretch;
      add_wave(beat, 0.0, sigma, jitter, v_projection);
      add_wave(beat, 2.2 * sigma, 0.8 * sigma, -v_s_ratio * jitter, v_projection);
      add_wave(beat, 0.65 * qt, 1.4 * t_sigma, -v_t_ratio * jitter, v_projection);
    end else begin
      sigma = r_sigma * stretch;
      add_wave(beat, 0.0, sigma, jitter, r_projection);
      add_wave(beat, -2.2 * sigma, 0.6 * sigma, -q_ratio * jitter, r_projection);
      add_wave(beat, 2.2 * sigma, 0.7 * sigma, -s_ratio * jitter, r_projection);
      add_wave(beat, 0.65 * qt, t_sigma, t_ratio * jitter, r_projection);
      if (kind == BeatSupraventricular) begin
        foreach (inverted[lead]) inverted[lead] = -0.7 * p_projection[lead];
        add_wave(beat, -0.8 * pr, 0.02, jitter, inverted);
      end else begin
        add_wave(beat, -pr, 0.025, jitter, p_projection);
      end
    end

    // Pace ahead of the QRS onset
    if (beat.paced) begin
      pulse_t pulse;
      pulse.start = apex - 3.0 * sigma - 0.01;
      pulse.stop = pulse.start + pacer_width_us * 1.0e-6;
      foreach (pulse.amplitude[lead]) pulse.amplitude[lead] = scale(pacer_uv) * pacer_projection[lead];
      pulses.push_back(pulse);
    end

    beat.apex = find_apex(beat);
    beats.push_back(beat);
  endfunction

  // Locate the apex on the beat's strongest lead, with the tails of earlier beats
  function real find_apex(const ref beat_t beat);
    int strongest = 0;
    real best_time = beat.apex;
    real best_value = -1.0;
    real value;

    for (int lead = 1; lead < NumLeads; lead++)
      if (magnitude(beat.waves[0].amplitude[lead]) > magnitude(beat.waves[0].amplitude[strongest])) strongest = lead;

    for (int step = -200; step <= 200; step++) begin
      real time_s = beat.apex + step * 1.0e-4;
      value = 0.0;
      foreach (beat.waves[index])
        value += bump(beat.waves[index].center, beat.waves[index].sigma,
                      beat.waves[index].amplitude[strongest], time_s);
      for (int earlier = beats.size() - 3; earlier < beats.size(); earlier++)
        if (earlier >= 0)
          foreach (beats[earlier].waves[index])
            value += bump(beats[earlier].waves[index].center, beats[earlier].waves[index].sigma,
                          beats[earlier].waves[index].amplitude[strongest], time_s);
      value = magnitude(value);
      if (value > best_value) begin
        best_value = value;
        best_time = time_s;
      end
    end
    return best_time;
  endfunction

  // Extend the beat list past a time
  function void extend_beats(real until_s);
    real base;
    real rr;
    real previous_rr;
    beat_class_e kind;
    beat_class_e previous_kind;

    while (beats.size() == 0 || beats[$].apex < until_s) begin
      if (beats.size() == 0) begin
        base = (fixed_bpm != 0) ? 60.0 / fixed_bpm : mean_rr_ms * 1.0e-3;
        add_beat(first_apex + uniform(0.0, base), base, draw_plain_class());
        continue;
      end

      previous_rr = beats[$].rr;
      previous_kind = beats[$].kind;

      if (fixed_bpm != 0) begin
        rr = 60.0 / fixed_bpm;
        kind = draw_plain_class();
      end else begin
        base = mean_rr_ms * 1.0e-3 * (1.0 + variability_permille * 1.0e-3 * normal());
        kind = draw_plain_class();
        if (uniform() * 1000.0 < premature_permille) begin
          kind = (uniform() * 1000.0 < ventricular_permille) ? BeatVentricular : BeatSupraventricular;
          rr = base * uniform(0.55, 0.8);
        end else if (previous_kind == BeatVentricular && beats.size() > 1 &&
                     previous_rr < 0.9 * mean_rr_ms * 1.0e-3) begin
          rr = 2.0 * mean_rr_ms * 1.0e-3 - previous_rr;
        end else begin
          rr = base;
        end
        if (rr < 0.24) rr = 0.24;
        if (rr > 2.4) rr = 2.4;
      end

      add_beat(beats[$].apex + rr, rr, kind);
    end
  endfunction

  function beat_class_e draw_plain_class();
    return (uniform() * 1000.0 < wide_permille) ? BeatVentricular : BeatNormal;
  endfunction

  static function real bump(real center, real sigma, real amplitude, real time_s);
    real x = (time_s - center) / sigma;
    if (x > 6.0 || x < -6.0) return 0.0;
    return amplitude * $exp(-0.5 * x * x);
  endfunction

  // Noise knots at 8 kHz, linearly interpolated
  function real noise_at(int lead, real time_s, real rms, int unsigned stream);
    real position = time_s * 8000.0;
    longint knot = longint'($floor(position));
    real fraction = position - knot;
    longint unsigned key = {stream[7:0], lead[3:0], 52'(knot)};
    real left = keyed_normal(key);
    real right = keyed_normal(key + 1);
    return rms * (left + fraction * (right - left));
  endfunction

  // Clean ECG of the beats only
  function void sample_beats(input real time_s, output real value[3]);
    foreach (value[lead]) value[lead] = 0.0;
    extend_beats(time_s + 1.0);

    while (cursor > 0 && beats[cursor-1].apex >= time_s - 1.2) cursor--;
    while (cursor < beats.size() && beats[cursor].apex < time_s - 1.2) cursor++;

    for (int index = cursor; index < beats.size() && beats[index].apex <= time_s + 0.5; index++)
      foreach (beats[index].waves[wave]) begin
        real x = (time_s - beats[index].waves[wave].center) / beats[index].waves[wave].sigma;
        real shape;
        if (x > 6.0 || x < -6.0) continue;
        shape = $exp(-0.5 * x * x);
        foreach (value[lead]) value[lead] += beats[index].waves[wave].amplitude[lead] * shape;
      end
  endfunction

  // Lead inputs in modulator full-scale units
  virtual function void sample(input real time_s, output real value[3]);
    if (time_s > latest_time) latest_time = time_s;
    sample_beats(time_s, value);

    foreach (value[lead]) begin
      for (int part = 0; part < 2; part++)
        value[lead] += wander_amplitude[lead][part] *
            $sin(6.283185307179586 * wander_frequency[part] * time_s + wander_phase[lead][part]);
      value[lead] += mains_amplitude[lead] *
          $sin(6.283185307179586 * mains_hz * time_s + mains_phase[lead]);
      if (noise_uv != 0) value[lead] += noise_at(lead, time_s, scale(noise_uv), 0);
    end

    foreach (bursts[index])
      if (time_s >= bursts[index].start && time_s < bursts[index].stop)
        value[bursts[index].lead] += noise_at(bursts[index].lead, time_s, bursts[index].rms, index + 1);

    foreach (pulses[index])
      if (time_s >= pulses[index].start && time_s < pulses[index].stop)
        foreach (value[lead]) value[lead] += pulses[index].amplitude[lead];

    // Lead-off drives the lead to its rail last
    foreach (lead_offs[index])
      if (lead_offs[index].rail && time_s >= lead_offs[index].start &&
          (lead_offs[index].stop < 0.0 || time_s < lead_offs[index].stop))
        value[lead_offs[index].lead] = lead_offs[index].level;
  endfunction

  // Add a pacer pulse on every lead
  function void add_pacer(real time_s, real width_s, real microvolts);
    pulse_t pulse;
    pulse.start = time_s;
    pulse.stop = time_s + width_s;
    foreach (pulse.amplitude[lead]) pulse.amplitude[lead] = scale(microvolts) * pacer_projection[lead];
    pulses.push_back(pulse);
  endfunction

  // Drive a lead to a rail from a time, until stop_s if it is not negative
  function void set_lead_off(int lead, real time_s, real level = 1.0, real stop_s = -1.0);
    lead_off_t entry;
    entry.lead = lead;
    entry.start = time_s;
    entry.stop = stop_s;
    entry.level = level;
    entry.rail = 1'b1;
    lead_offs.push_back(entry);
  endfunction

  // Raise the lead-off comparator alone, with the lead still connected
  function void add_comparator_glitch(int lead, real start_s, real stop_s);
    lead_off_t entry;
    entry.lead = lead;
    entry.start = start_s;
    entry.stop = stop_s;
    entry.level = 0.0;
    entry.rail = 1'b0;
    lead_offs.push_back(entry);
  endfunction

  // Add a burst of broadband noise on one lead
  function void add_noise_burst(int lead, real start_s, real stop_s, real microvolts);
    burst_t burst;
    burst.lead = lead;
    burst.start = start_s;
    burst.stop = stop_s;
    burst.rms = scale(microvolts);
    bursts.push_back(burst);
  endfunction

  // Comparator state of the lead-off hooks
  function bit lead_off(int lead, real time_s);
    foreach (lead_offs[index])
      if (lead_offs[index].lead == lead && time_s >= lead_offs[index].start &&
          (lead_offs[index].stop < 0.0 || time_s < lead_offs[index].stop))
        return 1'b1;
    return 1'b0;
  endfunction

  // True R apex times up to until_s, or up to the latest sample time
  function void r_peaks(ref real times[$], input real until_s = -1.0);
    real limit = (until_s < 0.0) ? latest_time : until_s;
    times.delete();
    extend_beats(limit + 1.0);
    foreach (beats[index])
      if (beats[index].apex <= limit) times.push_back(beats[index].apex);
  endfunction

  // Beat classes in the order of r_peaks
  function void r_peak_classes(ref beat_class_e classes[$], input real until_s = -1.0);
    real limit = (until_s < 0.0) ? latest_time : until_s;
    classes.delete();
    extend_beats(limit + 1.0);
    foreach (beats[index])
      if (beats[index].apex <= limit) classes.push_back(beats[index].kind);
  endfunction

  function string describe();
    return $sformatf("rr %0d ms var %0d premature %0d ventricular %0d bpm %0d wide %0d pacer %0d r %0d uV noise %0d wander %0d mains %0d uV %0d Hz seed %0h",
                     mean_rr_ms, variability_permille, premature_permille, ventricular_permille,
                     fixed_bpm, wide_permille, pacer_permille, r_amplitude_uv, noise_uv,
                     wander_uv, mains_uv, mains_hz, seed);
  endfunction

endclass
