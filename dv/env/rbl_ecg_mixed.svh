// Mixed-morphology and paced ECG

class rbl_ecg_mixed extends rbl_ecg_source;

  typedef enum int {
    ShapeNarrow = 0,
    ShapeWide = 1,
    ShapeVentricular = 2,
    ShapeBiphasic = 3,
    ShapePaced = 4
  } shape_e;

  typedef enum int {
    SpikeCapture = 0,
    SpikeNoCapture = 1,
    SpikeOnT = 2,
    SpikeRefractory = 3,
    SpikeOnR = 4,
    SpikePlaced = 5
  } spike_kind_e;

  typedef struct {
    real start;
    real width;
    real amplitude[3];
    real tail[3];
    real tail_tau;
    real finish;
    bit biphasic;
    spike_kind_e kind;
  } spike_t;

  // Shape mix in per mille of beats, the rest are narrow
  int unsigned wide_share = 150;
  int unsigned ventricular_share = 150;
  int unsigned biphasic_share = 200;
  int unsigned paced_share = 0;

  // Pacing faults in per mille of beats
  int unsigned no_capture_share = 0;
  int unsigned on_t_share = 0;
  int unsigned refractory_share = 0;

  // Narrow complexes with a very short R wave, as at the 150 Hz low-pass
  bit sharp = 1'b0;

  // R waves alone, for checking a timing path against a symmetric complex
  bit bare = 1'b0;

  // Spikes at the electrodes
  real spike_min_uv = 2000.0;
  real spike_max_uv = 110000.0;
  real spike_min_us = 100.0;
  real spike_max_us = 2000.0;
  int unsigned tail_share = 500;

  // Overshoot time constants, its size as a share of the pulse when above zero (else it balances the charge),
  // the chance that it keeps the pulse's sign, biphasic pulses and pulses beyond full scale, in per mille
  real tail_tau_min_s = 0.002;
  real tail_tau_max_s = 0.008;
  real tail_fraction = 0.0;
  bit tail_exact = 1'b0;
  int unsigned tail_same_sign_share = 0;
  int unsigned biphasic_spike_share = 0;
  int unsigned full_scale_share = 0;
  int unsigned on_r_share = 0;

  // Leave the spikes out, for a spike-free copy of a record
  bit spikes_off = 1'b0;

  // Record axes of the complex families
  real axis[3];
  real ventricular_axis[2][3];
  real paced_axis[3];
  real spike_axis[3];

  // Per beat, in the order of beats
  shape_e shapes[$];
  spike_t spikes[$];
  local int spike_cursor;

  function new();
    super.new();
    draw_axes();
  endfunction

  function void post_randomize();
    super.post_randomize();
    shapes.delete();
    spikes.delete();
    spike_cursor = 0;
    draw_axes();
  endfunction

  // Unit vector scaled by a random gain per lead, largest lead at one
  function void draw_axis(ref real target[3], input real negative_chance);
    real largest = 0.0;
    foreach (target[lead]) begin
      target[lead] = signed_uniform(0.3, 1.0, negative_chance);
      if (magnitude(target[lead]) > largest) largest = magnitude(target[lead]);
    end
    foreach (target[lead]) target[lead] /= largest;
  endfunction

  function void draw_axes();
    draw_axis(axis, 0.15);
    draw_axis(ventricular_axis[0], 0.4);
    draw_axis(ventricular_axis[1], 0.4);
    draw_axis(paced_axis, 0.4);
    draw_axis(spike_axis, 0.3);
  endfunction

  // Noise, wander and mains in microvolts, then the morphology drawn again
  function void set_noise(int unsigned noise, int unsigned wander, int unsigned mains, int unsigned frequency);
    noise_uv = noise;
    wander_uv = wander;
    mains_uv = mains;
    mains_hz = frequency;
    clean = (noise == 0 && wander == 0 && mains == 0);
    post_randomize();
  endfunction

  // Append one Gaussian wave on an axis
  function void put_wave(ref beat_t beat, input real center, input real sigma, input real size,
                         input real projection[3]);
    wave_t wave;
    wave.center = center;
    wave.sigma = sigma;
    foreach (wave.amplitude[lead]) wave.amplitude[lead] = size * projection[lead];
    beat.waves.push_back(wave);
  endfunction

  // Build one complex of a shape around its R wave centre; the R wave is always the first wave
  function void add_shaped_beat(real center, real rr, shape_e shape);
    beat_t beat;
    real size = scale(r_amplitude_uv) * (1.0 + 0.06 * normal());
    real qt = 0.40 * $sqrt(rr < 0.3 ? 0.3 : rr);
    real t_sigma = 0.05 * $sqrt(rr < 0.3 ? 0.3 : rr);
    real pr = 0.12 + 0.04 * (rr < 1.0 ? rr : 1.0);
    real lead_axis[3];
    real sigma;
    int focus;

    beat.rr = rr;
    beat.paced = (shape == ShapePaced);
    beat.kind = (shape == ShapeVentricular || shape == ShapePaced) ? BeatVentricular : BeatNormal;
    foreach (lead_axis[lead]) lead_axis[lead] = axis[lead] * uniform(0.9, 1.1);

    case (shape)
      ShapeNarrow: begin
        sigma = sharp ? uniform(0.004, 0.006) : uniform(0.006, 0.012);
        if (sharp) size *= uniform(1.5, 2.5);
        put_wave(beat, center, sigma, size, lead_axis);
        put_wave(beat, center - uniform(1.8, 2.6) * sigma, uniform(0.5, 0.8) * sigma, -uniform(0.0, 0.3) * size, lead_axis);
        put_wave(beat, center + uniform(1.8, 2.6) * sigma, uniform(0.6, 0.9) * sigma, -uniform(0.1, 0.5) * size, lead_axis);
        put_wave(beat, center + 0.65 * qt, t_sigma, uniform(0.15, 0.35) * size, lead_axis);
        put_wave(beat, center - pr, 0.025, uniform(0.05, 0.2) * size, lead_axis);
      end
      ShapeBiphasic: begin
        sigma = uniform(0.007, 0.012);
        put_wave(beat, center, sigma, size, lead_axis);
        put_wave(beat, center + uniform(2.0, 2.6) * sigma, uniform(0.8, 1.0) * sigma, -uniform(0.85, 1.0) * size, lead_axis);
        put_wave(beat, center + 0.65 * qt, t_sigma, uniform(0.1, 0.3) * size, lead_axis);
        put_wave(beat, center - pr, 0.025, uniform(0.05, 0.2) * size, lead_axis);
      end
      ShapeWide: begin
        sigma = uniform(0.016, 0.026);
        put_wave(beat, center, sigma, size * uniform(0.8, 1.1), lead_axis);
        put_wave(beat, center + uniform(1.8, 2.4) * sigma, uniform(0.6, 0.9) * sigma, -uniform(0.2, 0.6) * size, lead_axis);
        put_wave(beat, center + 0.7 * qt, 1.2 * t_sigma, -uniform(0.15, 0.35) * size, lead_axis);
        put_wave(beat, center - pr - sigma, 0.025, uniform(0.05, 0.2) * size, lead_axis);
      end
      ShapeVentricular, ShapePaced: begin
        real spread[3];
        focus = (uniform() < 0.5) ? 0 : 1;
        foreach (spread[lead])
          spread[lead] = (shape == ShapePaced ? paced_axis[lead] : ventricular_axis[focus][lead]) * uniform(0.9, 1.1);
        sigma = uniform(0.022, 0.040);
        size *= uniform(0.6, 1.6);
        put_wave(beat, center, sigma, size, spread);
        put_wave(beat, center + uniform(2.0, 2.5) * sigma, uniform(0.7, 0.9) * sigma, -uniform(0.3, 0.6) * size, spread);
        put_wave(beat, center + 0.65 * qt, 1.4 * t_sigma, -uniform(0.3, 0.5) * size, spread);
      end
      default: ;
    endcase

    if (bare) while (beat.waves.size() > 1) void'(beat.waves.pop_back());
    beat.apex = center;
    beats.push_back(beat);
    shapes.push_back(shape);
  endfunction

  // Add one spike; a positive polarity draws a random sign
  function void add_spike(real start_s, spike_kind_e kind, real microvolts = -1.0, real width_s = -1.0,
                          int polarity = 0, int recharge = -1);
    spike_t spike;
    real size;
    real sign;
    bit tail;

    if (microvolts < 0.0 && full_scale_share != 0 && uniform() * 1000.0 < full_scale_share) microvolts = uniform(150.0e3, 300.0e3);
    if (microvolts < 0.0) microvolts = spike_min_uv * $exp(uniform(0.0, $ln(spike_max_uv / spike_min_uv)));
    if (width_s < 0.0) width_s = uniform(spike_min_us, spike_max_us) * 1.0e-6;
    sign = (polarity > 0) ? 1.0 : (polarity < 0) ? -1.0 : (uniform() < 0.5 ? -1.0 : 1.0);
    tail = (recharge < 0) ? (uniform() * 1000.0 < tail_share) : (recharge != 0);
    size = sign * scale(microvolts);

    spike.start = start_s;
    spike.width = width_s;
    spike.kind = kind;
    spike.tail_tau = uniform(tail_tau_min_s, tail_tau_max_s);
    spike.biphasic = biphasic_spike_share != 0 && uniform() * 1000.0 < biphasic_spike_share;

    // Recharge tail of the opposite sign that carries the pulse's charge back
    foreach (spike.amplitude[lead]) begin
      spike.amplitude[lead] = size * spike_axis[lead];
      spike.tail[lead] = tail ? spike.amplitude[lead] * width_s / spike.tail_tau : 0.0;
    end
    if (tail && tail_fraction > 0.0) begin
      real fraction = tail_exact ? tail_fraction : uniform(0.1 * tail_fraction, tail_fraction);
      foreach (spike.tail[lead]) spike.tail[lead] = spike.amplitude[lead] * fraction;
    end
    if (tail && tail_same_sign_share != 0 && uniform() * 1000.0 < tail_same_sign_share)
      foreach (spike.tail[lead]) spike.tail[lead] = -spike.tail[lead];
    spike.finish = start_s + width_s + (tail ? 8.0 * spike.tail_tau : 0.0);

    // Keep the list in start order
    spikes.push_back(spike);
    for (int i = spikes.size() - 1; i > 0 && spikes[i].start < spikes[i-1].start; i--) begin
      spike_t swap = spikes[i];
      spikes[i] = spikes[i-1];
      spikes[i-1] = swap;
    end
    spike_cursor = 0;
  endfunction

  // Draw a shape from the mix
  function shape_e draw_shape();
    real pick = uniform() * 1000.0;
    if (pick < paced_share) return ShapePaced;
    pick -= paced_share;
    if (pick < ventricular_share) return ShapeVentricular;
    pick -= ventricular_share;
    if (pick < wide_share) return ShapeWide;
    pick -= wide_share;
    if (pick < biphasic_share) return ShapeBiphasic;
    return ShapeNarrow;
  endfunction

  // Plan every beat and spike up to a time, then stop automatic beats
  function void plan(real seconds, real first_s = 0.3);
    real mean_rr = (fixed_bpm != 0) ? 60.0 / fixed_bpm : mean_rr_ms * 1.0e-3;
    real time_s = first_s + uniform(0.0, mean_rr < 0.6 ? mean_rr : 0.6);
    real previous_rr = mean_rr;
    bit compensate = 1'b0;

    beats.delete();
    shapes.delete();
    spikes.delete();
    spike_cursor = 0;

    while (time_s < seconds + 1.0) begin
      shape_e shape = draw_shape();
      real rr = mean_rr;
      real center;
      real sigma;

      if (fixed_bpm == 0) begin
        rr = mean_rr * (1.0 + variability_permille * 1.0e-3 * normal());
        if (compensate) rr = 2.0 * mean_rr - previous_rr;
        compensate = 1'b0;
        if (shape == ShapeVentricular && uniform() < 0.6) begin
          rr = mean_rr * uniform(0.6, 0.8);
          compensate = 1'b1;
        end
        if (rr < 0.25) rr = 0.25;
        if (rr > 2.4) rr = 2.4;
      end

      // A spike that captures nothing takes the place of a beat
      if (uniform() * 1000.0 < no_capture_share && beats.size() != 0) begin
        add_spike(time_s - 0.06, SpikeNoCapture);
        time_s += rr;
        previous_rr = rr;
        continue;
      end

      center = time_s;
      add_shaped_beat(center, rr, shape);
      sigma = beats[$].waves[0].sigma;
      if (shape == ShapePaced) add_spike(center - 2.5 * sigma - uniform(0.005, 0.015), SpikeCapture);

      // Spikes the pacer fails to withhold
      if (on_r_share != 0 && uniform() * 1000.0 < on_r_share)
        add_spike(center + uniform(-0.006, 0.004), SpikeOnR);
      else if (uniform() * 1000.0 < on_t_share)
        add_spike(center + 0.26 * $sqrt(rr < 0.3 ? 0.3 : rr) + uniform(-0.02, 0.02), SpikeOnT);
      else if (uniform() * 1000.0 < refractory_share)
        add_spike(center + uniform(0.05, 0.18), SpikeRefractory);

      previous_rr = rr;
      time_s += rr;
    end
    finish_plan();
  endfunction

  // Place the reference apexes and add a far empty beat, so no automatic beat follows
  function void finish_plan();
    beat_t stop;
    for (int i = 0; i < beats.size(); i++) beats[i].apex = locate_apex(i);
    stop.apex = (beats.size() != 0 ? beats[$].apex : 0.0) + 1000.0;
    stop.rr = 1000.0;
    stop.kind = BeatNormal;
    stop.paced = 1'b0;
    beats.push_back(stop);
    shapes.push_back(ShapeNarrow);
    cursor = 0;
  endfunction

  // Noise-free value of one lead from the beats near a time
  function real clean_value(int lead, int around, real time_s);
    real value = 0.0;
    for (int i = around - 3; i <= around + 3; i++)
      if (i >= 0 && i < beats.size())
        foreach (beats[i].waves[w])
          value += bump(beats[i].waves[w].center, beats[i].waves[w].sigma, beats[i].waves[w].amplitude[lead], time_s);
    return value;
  endfunction

  // The R apex is the extreme of the first wave's sign on its largest lead, near the first wave
  function real locate_apex(int index);
    int strongest = 0;
    real center = beats[index].waves[0].center;
    real sigma = beats[index].waves[0].sigma;
    real sign;
    real best_time = center;
    real best_value = -1.0e9;
    real step = 1.0e-4;

    for (int lead = 1; lead < 3; lead++)
      if (magnitude(beats[index].waves[0].amplitude[lead]) > magnitude(beats[index].waves[0].amplitude[strongest]))
        strongest = lead;
    sign = (beats[index].waves[0].amplitude[strongest] < 0.0) ? -1.0 : 1.0;

    for (real time_s = center - 1.2 * sigma; time_s <= center + 1.2 * sigma; time_s += step) begin
      real value = sign * clean_value(strongest, index, time_s);
      if (value > best_value) begin
        best_value = value;
        best_time = time_s;
      end
    end

    // Refine to 5 us
    center = best_time;
    for (real time_s = center - step; time_s <= center + step; time_s += 5.0e-6) begin
      real value = sign * clean_value(strongest, index, time_s);
      if (value > best_value) begin
        best_value = value;
        best_time = time_s;
      end
    end
    return best_time;
  endfunction

  // Lead inputs with the spikes added
  virtual function void sample(input real time_s, output real value[3]);
    super.sample(time_s, value);
    if (spikes_off) return;

    if (spike_cursor > 0 && spike_cursor <= spikes.size() && spikes[spike_cursor-1].start > time_s) spike_cursor = 0;
    while (spike_cursor < spikes.size() && spikes[spike_cursor].finish < time_s) spike_cursor++;
    for (int i = spike_cursor; i < spikes.size() && spikes[i].start <= time_s; i++) begin
      real stop = spikes[i].start + spikes[i].width;
      if (spikes[i].biphasic && time_s >= spikes[i].start + 0.5 * spikes[i].width && time_s < stop)
        foreach (value[lead]) value[lead] -= spikes[i].amplitude[lead];
      else if (time_s < stop)
        foreach (value[lead]) value[lead] += spikes[i].amplitude[lead];
      else if (time_s < spikes[i].finish)
        foreach (value[lead]) value[lead] -= spikes[i].tail[lead] * $exp(-(time_s - stop) / spikes[i].tail_tau);
    end
  endfunction

  // Shapes of the beats up to a time, in the order of r_peaks
  function void beat_shapes(ref shape_e list[$], input real until_s);
    list.delete();
    foreach (beats[i])
      if (i < shapes.size() && beats[i].waves.size() != 0 && beats[i].apex <= until_s) list.push_back(shapes[i]);
  endfunction

  static function string shape_name(shape_e shape);
    case (shape)
      ShapeNarrow: return "narrow";
      ShapeWide: return "wide";
      ShapeVentricular: return "ventricular";
      ShapeBiphasic: return "biphasic";
      default: return "paced";
    endcase
  endfunction

  function string summary();
    int counts[5];
    int kinds[6];
    foreach (shapes[i]) if (beats[i].waves.size() != 0) counts[shapes[i]]++;
    foreach (spikes[i]) kinds[spikes[i].kind]++;
    return $sformatf("%0d narrow, %0d wide, %0d ventricular, %0d biphasic, %0d paced beats; spikes %0d capture, %0d no capture, %0d on T, %0d refractory, %0d on R, %0d placed",
                     counts[0], counts[1], counts[2], counts[3], counts[4],
                     kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]);
  endfunction

endclass
