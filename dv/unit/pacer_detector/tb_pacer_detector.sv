// Pacer detector unit testbench

`timescale 1ns / 1ps

module tb_pacer_detector;
  import rbl_pkg::*;

  localparam real ModRate = 512_000.0;
  localparam real MillivoltsPerFullScale = 144.0;
  localparam real Pi = 3.14159265358979323846;
  localparam int BitsPerSample = CicDecimation;
  localparam int StrobeSpacing = 16;

  typedef logic signed [CicWidth-1:0] cic_value_t;

  typedef struct {
    real start;
    real width;
    real amplitude[NumLeads];
    real tail_ratio;
    real tail_tau;
    int  expected;
  } pulse_t;

  typedef struct {
    real center;
    real sigma;
    real amplitude[NumLeads];
  } wave_t;

  typedef struct {
    int  lead;
    real start;
    real stop;
    real rms;
    real rate;
  } burst_t;

  typedef struct {
    int  lead;
    real start;
    real stop;
    real level;
  } lead_off_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic run;
  logic enable;
  logic [15:0] slope_threshold;
  logic [7:0] width_min;
  logic [7:0] width_max;
  logic [7:0] blank_length;
  tick_t timebase;
  logic cic_valid;
  cic_sample_t cic;
  logic [NumLeads-1:0] usable;
  logic [NumLeads-1:0] lead_enable;
  logic mark_valid;
  pacer_mark_t mark;
  logic blank_valid;
  blank_t blank;
  logic [31:0] count;
  pacer_span_t span;

  rbl_pacer_detector #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clear_i          (clear),
      .run_i            (run),
      .enable_i         (enable),
      .slope_threshold_i(slope_threshold),
      .width_min_i      (width_min),
      .width_max_i      (width_max),
      .blank_length_i   (blank_length),
      .timebase_i       (timebase),
      .cic_valid_i      (cic_valid),
      .cic_i            (cic),
      .usable_i         (usable),
      .lead_enable_i    (lead_enable),
      .mark_valid_o     (mark_valid),
      .mark_o           (mark),
      .blank_valid_o    (blank_valid),
      .blank_o          (blank),
      .count_o          (count),
      .span_o           (span)
  );

  initial clk = 1'b0;
  always #61 clk = ~clk;

  // Test state
  string test_name;
  string outdir;
  int log_file;
  int errors;
  longint cycle;
  longint sample_number;
  longint bit_number;
  int run_samples;
  int marks_seen;

  // Signal sources
  pulse_t pulses[$];
  wave_t waves[$];
  burst_t bursts[$];
  lead_off_t lead_offs[$];
  real noise_rms;
  real knot_rate;
  int beat_count;

  // Modulator, noise and CIC state per lead
  real first_integrator[NumLeads];
  real second_integrator[NumLeads];
  longint noise_knot[NumLeads];
  real noise_left[NumLeads];
  real noise_right[NumLeads];
  longint burst_knot[NumLeads];
  real burst_rate[NumLeads];
  real burst_left[NumLeads];
  real burst_right[NumLeads];
  cic_value_t integrator[NumLeads][4];
  cic_value_t comb_delay[NumLeads][4];

  always @(posedge clk) cycle <= cycle + 1;

  // Standard normal deviate
  function automatic real normal();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom) / 4294967296.0;
  endfunction

  function automatic real millivolts(real value);
    return value / MillivoltsPerFullScale;
  endfunction

  // Broadband noise from independent knots, linearly interpolated, at 8 kHz unless given
  function automatic real knot_noise(int lead, real time_s, bit burst, real rate = 8000.0);
    real position;
    longint knot;
    position = time_s * rate;
    knot = longint'($floor(position));
    if (burst) begin
      // Start the stream afresh at a new knot rate, because its knot count belongs to the old one
      if (rate != burst_rate[lead]) begin
        burst_rate[lead]  = rate;
        burst_knot[lead]  = knot;
        burst_left[lead]  = normal();
        burst_right[lead] = normal();
      end
      while (burst_knot[lead] < knot) begin
        burst_knot[lead]++;
        burst_left[lead]  = burst_right[lead];
        burst_right[lead] = normal();
      end
      return burst_left[lead] + (position - knot) * (burst_right[lead] - burst_left[lead]);
    end
    while (noise_knot[lead] < knot) begin
      noise_knot[lead]++;
      noise_left[lead]  = noise_right[lead];
      noise_right[lead] = normal();
    end
    return noise_left[lead] + (position - knot) * (noise_right[lead] - noise_left[lead]);
  endfunction

  // Lead input at the electrodes, in modulator full-scale units
  function automatic real lead_input(int lead, real time_s);
    real value;
    value = 0.0;
    foreach (waves[index]) begin
      real x;
      x = (time_s - waves[index].center) / waves[index].sigma;
      if (x > -6.0 && x < 6.0) value += waves[index].amplitude[lead] * $exp(-0.5 * x * x);
    end
    if (noise_rms != 0.0) value += noise_rms * knot_noise(lead, time_s, 1'b0);
    foreach (bursts[index]) begin
      if (bursts[index].lead == lead && time_s >= bursts[index].start &&
          time_s < bursts[index].stop) begin
        value += bursts[index].rms * knot_noise(lead, time_s, 1'b1, bursts[index].rate);
      end
    end
    foreach (pulses[index]) begin
      real after;
      after = time_s - pulses[index].start - pulses[index].width;
      if (time_s >= pulses[index].start && after < 0.0) begin
        value += pulses[index].amplitude[lead];
      end else if (after >= 0.0 && pulses[index].tail_ratio != 0.0 &&
                   after < 10.0 * pulses[index].tail_tau) begin
        value -= pulses[index].tail_ratio * pulses[index].amplitude[lead] *
            $exp(-after / pulses[index].tail_tau);
      end
    end
    foreach (lead_offs[index]) begin
      if (lead_offs[index].lead == lead && time_s >= lead_offs[index].start &&
          time_s < lead_offs[index].stop) begin
        value = lead_offs[index].level;
      end
    end
    return value;
  endfunction

  // Second-order modulator with clamped integrators
  function automatic logic modulate(int lead, real value);
    logic bit_value;
    real  feedback;
    bit_value = (second_integrator[lead] >= 0.0);
    feedback  = bit_value ? 1.0 : -1.0;
    second_integrator[lead] += 0.5 * (first_integrator[lead] - feedback);
    first_integrator[lead] += 0.5 * (value - feedback);
    if (first_integrator[lead] > 4.0) first_integrator[lead] = 4.0;
    if (first_integrator[lead] < -4.0) first_integrator[lead] = -4.0;
    if (second_integrator[lead] > 4.0) second_integrator[lead] = 4.0;
    if (second_integrator[lead] < -4.0) second_integrator[lead] = -4.0;
    return bit_value;
  endfunction

  // Run 32 modulator bits through the CIC model of every lead
  function automatic cic_sample_t next_cic();
    cic_sample_t result;
    for (int step = 0; step < BitsPerSample; step++) begin
      real time_s;
      time_s = real'(bit_number) / ModRate;
      for (int lead = 0; lead < NumLeads; lead++) begin
        logic bit_value;
        bit_value = modulate(lead, lead_input(lead, time_s));
        integrator[lead][0] += bit_value ? cic_value_t'(1) : -cic_value_t'(1);
        for (int stage = 1; stage < 4; stage++) begin
          integrator[lead][stage] += integrator[lead][stage-1];
        end
      end
      bit_number++;
    end
    for (int lead = 0; lead < NumLeads; lead++) begin
      cic_value_t value;
      value = integrator[lead][3];
      for (int stage = 0; stage < 4; stage++) begin
        cic_value_t output_value;
        output_value = value - comb_delay[lead][stage];
        comb_delay[lead][stage] = value;
        value = output_value;
      end
      result.value[lead] = value;
    end
    return result;
  endfunction

  // Start the CIC model from a zero state, as the decimator does on a new run
  function automatic void restart_cic();
    for (int lead = 0; lead < NumLeads; lead++) begin
      for (int stage = 0; stage < 4; stage++) begin
        integrator[lead][stage] = '0;
        comb_delay[lead][stage] = '0;
      end
    end
  endfunction

  // Drive one CIC sample and log what the detector samples with it
  task automatic drive_sample();
    cic_sample_t value;
    int lead_value[NumLeads];
    value = next_cic();
    for (int lead = 0; lead < NumLeads; lead++) begin
      lead_value[lead] = int'(cic_value_t'(value.value[lead]));
    end
    @(posedge clk);
    cic <= value;
    cic_valid <= 1'b1;
    @(posedge clk);
    cic_valid <= 1'b0;
    if (run && !clear) begin
      $fdisplay(log_file, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                sample_number, timebase, lead_value[0], lead_value[1], lead_value[2], usable,
                lead_enable, enable, slope_threshold, width_min, width_max, blank_length);
      run_samples++;
      if (run_samples % SamplesPerTick == 0) timebase <= timebase + 1'b1;
    end
    sample_number++;
    repeat (StrobeSpacing - 2) @(posedge clk);
  endtask

  task automatic run_for(real seconds);
    longint samples;
    samples = longint'(seconds * 16_000.0);
    for (longint index = 0; index < samples; index++) begin
      drive_sample();
      if (sample_number % 16_000 == 0) begin
        $display("%0d: %0d samples, %0d marks, count %0d", cycle, sample_number, marks_seen, count);
      end
    end
  endtask

  task automatic run_strobes(int count);
    repeat (count) drive_sample();
  endtask

  // Stop the run for a few strobes, then start a new one
  task automatic restart_run(bit with_clear);
    if (with_clear) begin
      clear <= 1'b1;
      drive_sample();
      clear <= 1'b0;
      $fdisplay(log_file, "C %0d", cycle);
    end else begin
      run <= 1'b0;
      drive_sample();
      drive_sample();
      run <= 1'b1;
    end
    restart_cic();
    run_samples = 0;
    $fdisplay(log_file, "R %0d", cycle);
    $display("%0d: new run%s", cycle, with_clear ? " after a clear" : "");
  endtask

  // Signal sources, times in seconds at the electrodes
  function automatic real current_time();
    return real'(bit_number) / ModRate;
  endfunction

  task automatic add_pulse(real start, real width, real amplitude_mv, real projection[NumLeads],
                           real tail_ratio, int expected);
    pulse_t pulse;
    pulse.start = start;
    pulse.width = width;
    foreach (projection[lead]) pulse.amplitude[lead] = millivolts(amplitude_mv * projection[lead]);
    pulse.tail_ratio = tail_ratio;
    pulse.tail_tau   = uniform(0.002, 0.01);
    pulse.expected   = expected;
    pulses.push_back(pulse);
    $fdisplay(log_file, "P %0d %0d %0.1f %0.3f %0.3f %0.3f %0.2f %0d", longint'(start * 16_000.0),
              longint'((start + width) * 16_000.0), width * 1.0e6, amplitude_mv * projection[0],
              amplitude_mv * projection[1], amplitude_mv * projection[2], tail_ratio, expected);
  endtask

  // Two phases of opposite sign, of which only the first may be marked
  task automatic add_biphasic(real start, real first_width, real second_width, real first_mv,
                              real second_mv, real projection[NumLeads], int expected = 1);
    real inverse[NumLeads];
    foreach (projection[lead]) inverse[lead] = -projection[lead];
    add_pulse(start, first_width, first_mv, projection, 0.0, expected);
    add_pulse(start + first_width, second_width, second_mv, inverse, 0.0, 0);
  endtask

  // Start time a little ahead, at a random point inside a CIC sample
  function automatic real pulse_time(real ahead);
    return current_time() + ahead + uniform(0.0, 1.0 / 16_000.0);
  endfunction

  // Full amplitude on one lead, nothing on the others
  function automatic void one_lead(int lead, real sign, output real projection[NumLeads]);
    foreach (projection[other]) projection[other] = 0.0;
    projection[lead] = sign;
  endfunction

  task automatic add_burst(int lead, real start, real stop, real rms_mv, real rate);
    burst_t burst;
    burst.lead  = lead;
    burst.start = start;
    burst.stop  = stop;
    burst.rms   = millivolts(rms_mv);
    burst.rate  = rate;
    bursts.push_back(burst);
    $fdisplay(log_file, "B %0d %0d %0d %0.1f %0.0f", lead, longint'(start * 16_000.0),
              longint'(stop * 16_000.0), rms_mv * 1000.0, rate);
  endtask

  task automatic add_lead_off(int lead, real start, real stop, real level);
    lead_off_t step;
    step.lead  = lead;
    step.start = start;
    step.stop  = stop;
    step.level = level;
    lead_offs.push_back(step);
    $fdisplay(log_file, "L %0d %0d %0d %0.2f", lead, longint'(start * 16_000.0),
              longint'(stop * 16_000.0), level);
  endtask

  task automatic add_beat(real center, real sigma, real amplitude_mv, real projection[NumLeads]);
    wave_t wave;
    wave.center = center;
    wave.sigma  = sigma;
    foreach (projection[lead]) wave.amplitude[lead] = millivolts(amplitude_mv * projection[lead]);
    waves.push_back(wave);
    // S wave after the R wave, and a T wave
    wave.center = center + 2.2 * sigma;
    wave.sigma  = 0.7 * sigma;
    foreach (projection[lead])
      wave.amplitude[lead] = -0.4 * millivolts(amplitude_mv * projection[lead]);
    waves.push_back(wave);
    wave.center = center + 0.25;
    wave.sigma  = 0.04;
    foreach (projection[lead])
      wave.amplitude[lead] = 0.25 * millivolts(amplitude_mv * projection[lead]);
    waves.push_back(wave);
  endtask

  // Drop sources that lie behind the current time
  function automatic void prune();
    real now;
    now = current_time();
    for (int index = pulses.size() - 1; index >= 0; index--) begin
      if (pulses[index].start + pulses[index].width + 10.0 * pulses[index].tail_tau < now - 0.01)
        pulses.delete(index);
    end
    for (int index = waves.size() - 1; index >= 0; index--) begin
      if (waves[index].center + 6.0 * waves[index].sigma < now - 0.01) waves.delete(index);
    end
    for (int index = bursts.size() - 1; index >= 0; index--) begin
      if (bursts[index].stop < now - 0.01) bursts.delete(index);
    end
    for (int index = lead_offs.size() - 1; index >= 0; index--) begin
      if (lead_offs[index].stop < now - 0.01) lead_offs.delete(index);
    end
  endfunction

  function automatic void random_projection(output real projection[NumLeads]);
    foreach (projection[lead]) begin
      projection[lead] = uniform(0.5, 1.0) * (($urandom_range(9) < 3) ? -1.0 : 1.0);
    end
  endfunction

  // Paced rhythm: a pulse before each QRS complex, with random shapes
  task automatic paced_rhythm(int count, real min_mv, real max_mv, bit mixed_leads);
    for (int index = 0; index < count; index++) begin
      real start;
      real width;
      real amplitude;
      real projection[NumLeads];
      real beat_projection[NumLeads];
      real tail;
      start = current_time() + uniform(0.05, 0.1);
      width = uniform(0.0001, 0.002);
      if (index % 6 == 0) width = 0.0001;
      if (index % 6 == 1) width = 0.002;
      amplitude = uniform(min_mv, max_mv);
      random_projection(projection);
      // Put the full amplitude on one lead so the promised minimum is met
      projection[$urandom_range(NumLeads-1)] = ($urandom_range(1) != 0) ? 1.0 : -1.0;
      if (mixed_leads && index % 3 == 0) begin
        for (int lead = 0; lead < NumLeads; lead++) begin
          if ($urandom_range(1) != 0 && projection[lead] < 1.0 && projection[lead] > -1.0)
            projection[lead] = 0.0;
        end
      end
      if (index % 2 != 0) begin
        foreach (projection[lead]) projection[lead] = -projection[lead];
      end
      tail = (index % 4 >= 2) ? uniform(0.1, 0.3) : 0.0;
      add_pulse(start, width, amplitude, projection, tail, 1);
      random_projection(beat_projection);
      add_beat(start + uniform(0.034, 0.05), uniform(0.008, 0.013), uniform(0.5, 2.5),
               beat_projection);
      run_for(uniform(0.25, 0.4));
      prune();
    end
  endtask

  // Log and count the detector's outputs
  always @(posedge clk) begin
    if (rst_n && mark_valid) begin
      $fdisplay(log_file, "K %0d %0d %0d %0d %0d", cycle, mark.tick, mark.phase, mark.leads, count);
      marks_seen++;
    end
    if (rst_n && blank_valid) begin
      $fdisplay(log_file, "W %0d %0d %0d %0d %0d", cycle, blank.energy.first, blank.energy.last,
                blank.timing.first, blank.timing.last);
    end
    if (rst_n && span.open) $fdisplay(log_file, "O %0d %0d", cycle, span.onset);
    if (rst_n && span.close) $fdisplay(log_file, "X %0d %0d %0d", cycle, span.onset, span.last_edge);
    if (rst_n && (span.close !== mark_valid)) begin
      $display("%0d: span close %b with mark_valid_o %b", cycle, span.close, mark_valid);
      errors++;
    end
    if (rst_n && $isunknown({mark_valid, blank_valid, count, span.open, span.close})) begin
      $display("%0d: unknown output bits", cycle);
      errors++;
    end
  end

  initial begin
    real projection[NumLeads];
    errors = 0;
    cycle = 0;
    sample_number = 0;
    bit_number = 0;
    run_samples = 0;
    marks_seen = 0;
    noise_rms = millivolts(0.03);
    for (int lead = 0; lead < NumLeads; lead++) begin
      first_integrator[lead] = 0.0;
      second_integrator[lead] = 0.0;
      noise_knot[lead] = -1;
      noise_left[lead] = 0.0;
      noise_right[lead] = 0.0;
      burst_knot[lead] = -1;
      burst_rate[lead] = 8000.0;
      burst_left[lead] = 0.0;
      burst_right[lead] = 0.0;
    end
    restart_cic();
    rst_n = 1'b0;
    clear = 1'b0;
    run = 1'b0;
    cic_valid = 1'b0;
    cic = '0;
    timebase = 48'h0000_7FFF_FFF0;
    usable = '1;
    lead_enable = '1;
    enable = PacerEnableDefault;
    slope_threshold = PacerSlopeDefault;
    width_min = PacerWidthMinDefault;
    width_max = PacerWidthMaxDefault;
    blank_length = PacerBlankDefault;

    if (!$value$plusargs("test=%s", test_name)) test_name = "pulses";
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    if (!$value$plusargs("knots=%f", knot_rate)) knot_rate = 8000.0;
    if (!$value$plusargs("beats=%d", beat_count)) beat_count = 36;
    log_file = $fopen({outdir, "/pacer.log"}, "w");
    if (log_file == 0) begin
      $display("TEST FAILED: cannot open %s/pacer.log", outdir);
      $finish;
    end
    $fdisplay(log_file, "N %s", test_name);
    $display("test %s, log in %s/pacer.log", test_name, outdir);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;
    repeat (3) @(posedge clk);
    $fdisplay(log_file, "R %0d", cycle);

    case (test_name)
      "pulses": begin
        // Widths of 0.1 to 2 ms, both polarities, with and without a recharge tail
        run_for(0.05);
        paced_rhythm(36, 1.5, 20.0, 1'b0);
        run_for(0.1);
      end
      "small_pulses": begin
        // The promised minimum amplitude on one lead, half to all of it or nothing on the others
        run_for(0.05);
        paced_rhythm(36, 1.5, 1.6, 1'b1);
        run_for(0.1);
      end
      "coincidence": begin
        // The same pulse on one, two or three leads, with mixed polarities
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          for (int lead = 0; lead < NumLeads; lead++) begin
            projection[lead] = ((index >> lead) & 1) != 0 ? 1.0 : 0.0;
            if (((index >> 3) & 1) != 0 && lead == 1) projection[lead] = -projection[lead];
          end
          if (index % 8 == 0) projection[index%NumLeads] = -1.0;
          add_pulse(current_time() + 0.02, uniform(0.0001, 0.002), uniform(3.0, 15.0), projection,
                    (index % 3 == 0) ? 0.2 : 0.0, 1);
          run_for(0.15);
          prune();
        end
      end
      "window": begin
        // Pulse pairs at several gaps, each followed by a biphasic pulse
        run_for(0.05);
        for (int index = 0; index < 10; index++) begin
          real start;
          real gap;
          random_projection(projection);
          projection[0] = 1.0;
          start = current_time() + 0.02;
          // Open windows, the energy merge boundary, timing merges only, separate windows
          if (index < 4) gap = uniform(0.004, 0.02);
          else if (index < 6) gap = uniform(0.026, 0.031);
          else if (index < 8) gap = uniform(0.033, 0.045);
          else gap = uniform(0.055, 0.08);
          add_pulse(start, 0.0005, 5.0, projection, 0.0, 1);
          add_pulse(start + gap, 0.001, 5.0, projection, 0.2, 1);
          run_for(0.2);
          // Biphasic pulse, whose second phase must not count again
          foreach (projection[lead]) projection[lead] = -projection[lead];
          start = current_time() + 0.02;
          add_pulse(start, 0.0005, 4.0, projection, 0.0, 1);
          foreach (projection[lead]) projection[lead] = -projection[lead];
          add_pulse(start + 0.0005, 0.0005, 4.0, projection, 0.0, 0);
          run_for(0.2);
          prune();
        end
      end
      "qrs": begin
        // Narrow and wide complexes at 240 bpm with noise, no pulses
        for (int index = 0; index < 40; index++) begin
          random_projection(projection);
          add_beat(current_time() + 0.1, (index % 2 == 0) ? uniform(0.003, 0.006) : uniform(
                   0.02, 0.04), uniform(2.0, 5.0), projection);
          run_for(0.25);
          prune();
        end
      end
      "muscle": begin
        // Broadband noise bursts of up to 100 uV RMS with beats underneath
        for (int index = 0; index < 12; index++) begin
          real start;
          real stop;
          start = current_time() + 0.05;
          stop  = start + uniform(0.2, 0.5);
          add_burst(index % NumLeads, start, stop, uniform(0.05, 0.1), 8000.0);
          random_projection(projection);
          add_beat(start + 0.1, uniform(0.008, 0.013), uniform(0.5, 2.5), projection);
          run_for(0.6);
          prune();
        end
      end
      "lead_off": begin
        // Steps to a rail and back, and steps that stay, on every lead
        run_for(0.05);
        for (int index = 0; index < 12; index++) begin
          lead_off_t step;
          real levels[4] = '{1.0, -1.0, 0.95, 0.6};
          step.lead  = index % NumLeads;
          step.start = current_time() + 0.02;
          step.stop  = step.start + ((index < 8) ? uniform(0.01, 0.1) : 10.0);
          step.level = (index < 8) ? levels[index%4] : uniform(-0.4, 0.4);
          lead_offs.push_back(step);
          run_for((index < 8) ? 0.2 : 0.3);
          if (index >= 8) lead_offs.delete();
          run_for(0.1);
        end
      end
      "controls": begin
        // Disable, lead masks, usable flags, width limits, window length and run restarts
        run_for(0.05);
        random_projection(projection);
        foreach (projection[lead]) projection[lead] = 1.0;
        enable <= 1'b0;
        add_pulse(current_time() + 0.02, 0.001, 5.0, projection, 0.0, 0);
        run_for(0.1);
        enable <= 1'b1;
        lead_enable <= 3'b010;
        add_pulse(current_time() + 0.02, 0.001, 5.0, projection, 0.0, 1);
        run_for(0.1);
        lead_enable <= '1;
        usable <= 3'b000;
        add_pulse(current_time() + 0.02, 0.001, 5.0, projection, 0.0, 0);
        run_for(0.1);
        usable <= 3'b101;
        width_max <= 8'd10;
        add_pulse(current_time() + 0.02, 0.002, 5.0, projection, 0.0, 0);
        run_for(0.1);
        add_pulse(current_time() + 0.02, 0.0003, 5.0, projection, 0.0, 1);
        run_for(0.1);
        width_max <= 8'd200;
        width_min <= 8'd0;
        blank_length <= 8'd0;
        add_pulse(current_time() + 0.02, 0.002, 5.0, projection, 0.0, 1);
        run_for(0.1);
        width_min <= 8'd8;
        blank_length <= 8'd255;
        add_pulse(current_time() + 0.02, 0.0001, 5.0, projection, 0.0, 0);
        run_for(0.1);
        add_pulse(current_time() + 0.02, 0.001, 5.0, projection, 0.0, 1);
        run_for(0.1);
        width_min <= PacerWidthMinDefault;
        width_max <= PacerWidthMaxDefault;
        blank_length <= PacerBlankDefault;
        slope_threshold <= 16'hFFFF;
        add_pulse(current_time() + 0.02, 0.001, 5.0, projection, 0.0, 0);
        run_for(0.1);
        slope_threshold <= PacerSlopeDefault;
        usable <= '1;
        // A stop in the middle of a pulse, then a clear in the middle of one
        add_pulse(current_time() + 0.005, 0.002, 5.0, projection, 0.0, -1);
        run_for(0.006);
        restart_run(1'b0);
        run_for(0.1);
        add_pulse(current_time() + 0.005, 0.002, 5.0, projection, 0.0, -1);
        run_for(0.006);
        restart_run(1'b1);
        run_for(0.1);
        add_pulse(current_time() + 0.02, 0.001, 5.0, projection, 0.0, 1);
        run_for(0.1);
        // Disable inside a gather
        add_pulse(current_time() + 0.02, 0.0005, 5.0, projection, 0.0, -1);
        for (int index = 0; index < 400; index++) begin
          drive_sample();
          if (index > 300) enable <= 1'($urandom_range(1));
        end
        enable <= 1'b1;
        run_for(0.1);

        // Disable, then a soft reset, inside the span of a railed 0.1 ms pulse
        add_pulse(pulse_time(0.02), 0.0001, 100.0, projection, 0.0, 0);
        run_strobes(340);
        enable <= 1'b0;
        drive_sample();
        enable <= 1'b1;
        run_for(0.1);
        add_pulse(pulse_time(0.02), 0.0001, 100.0, projection, 0.0, 0);
        run_strobes(340);
        restart_run(1'b1);
        run_for(0.1);

        // Disable for one strobe around the decision, which lies 360 to 362 strobes ahead
        for (int offset = 356; offset <= 366; offset++) begin
          add_pulse(pulse_time(0.02), 0.0005, 5.0, projection, 0.0,
                    (offset <= 360) ? 0 : ((offset >= 363) ? 1 : -1));
          run_strobes(offset);
          enable <= 1'b0;
          drive_sample();
          enable <= 1'b1;
          $display("%0d: detector off for one strobe at sample %0d", cycle, sample_number - 1);
          run_for(0.05);
          prune();
        end

        // Longest width lowered from 36 to 10 after the hit, then raised from 10 to 40
        add_pulse(pulse_time(0.02), 0.0005, 5.0, projection, 0.0, 1);
        run_strobes(340);
        width_max <= 8'd10;
        run_strobes(60);
        width_max <= PacerWidthMaxDefault;
        run_for(0.05);
        width_max <= 8'd10;
        add_pulse(pulse_time(0.02), 0.0003, 5.0, projection, 0.0, 1);
        run_strobes(331);
        width_max <= 8'd40;
        run_strobes(60);
        width_max <= PacerWidthMaxDefault;
        run_for(0.05);

        // Lead mask and usable flags dropped after the hit, the mark keeps every lead
        add_pulse(pulse_time(0.02), 0.0005, 5.0, projection, 0.0, 1);
        run_strobes(335);
        lead_enable <= 3'b110;
        usable <= 3'b011;
        run_strobes(65);
        lead_enable <= '1;
        usable <= '1;
        run_for(0.1);
      end
      "wideband": begin
        // Bursts of noise with power up to several kHz on every lead, beats underneath
        $display("bursts with independent values at %0.0f Hz", knot_rate);
        run_for(0.05);
        for (int index = 0; index < 12; index++) begin
          real start;
          real stop;
          start = current_time() + 0.05;
          stop  = start + 1.5;
          for (int lead = 0; lead < NumLeads; lead++) begin
            add_burst(lead, start, stop, (index % 2 == 0) ? 0.1 : uniform(0.05, 0.1), knot_rate);
          end
          for (real center = start + 0.1; center < stop; center += uniform(0.25, 0.4)) begin
            random_projection(projection);
            add_beat(center, uniform(0.004, 0.006), uniform(1.0, 5.0), projection);
          end
          run_for(stop - current_time() + 0.1);
          prune();
        end
      end
      "burst_pulses": begin
        // Pulses of 1.5 mV on the noisy lead alone, just before, inside and just after a burst
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          int  lead;
          int  place;
          real rate;
          real width;
          real start;
          real pulse_start;
          lead  = index % NumLeads;
          rate  = (index % 2 == 0) ? 8000.0 : 16000.0;
          width = ((index / 2) % 2 == 0) ? 0.0001 : 0.002;
          place = (index / 4) % 3;
          foreach (projection[other]) projection[other] = 0.0;
          projection[lead] = (index < 12) ? 1.0 : -1.0;
          start = current_time() + 0.02;
          case (place)
            0: begin
              pulse_start = start;
              add_burst(lead, start + width + uniform(0.002, 0.01), start + 0.2, 0.1, rate);
            end
            1: begin
              pulse_start = start + uniform(0.08, 0.15);
              add_burst(lead, start, start + 0.25, 0.1, rate);
            end
            default: begin
              pulse_start = start + 0.2 + uniform(0.002, 0.01);
              add_burst(lead, start, start + 0.2, 0.1, rate);
            end
          endcase
          add_pulse(pulse_start, width, 1.5, projection, 0.0, 1);
          run_for(0.35);
          prune();
        end
      end
      "noise_pulses": begin
        // Bursts of 100 and 200 uV on every lead with pulses inside them and small pulses after them
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          real rms;
          real rate;
          real start;
          real stop;
          int  lead;
          rms   = (index % 2 == 0) ? 0.1 : 0.2;
          rate  = ((index / 2) % 2 == 0) ? 8000.0 : 16000.0;
          start = current_time() + 0.03;
          stop  = start + uniform(0.2, 0.5);
          for (int other = 0; other < NumLeads; other++) add_burst(other, start, stop, rms, rate);

          // Place a scored pulse inside the burst, and at 200 uV an unscored one of 1.5 mV
          lead = $urandom_range(NumLeads - 1);
          foreach (projection[other]) projection[other] = 0.0;
          projection[lead] = ($urandom_range(1) != 0) ? 1.0 : -1.0;
          add_pulse(start + uniform(0.05, 0.09), uniform(0.0001, 0.002),
                    (rms > 0.15) ? uniform(2.0, 5.0) : uniform(1.5, 5.0), projection, 0.0, 1);
          if (rms > 0.15) begin
            add_pulse(stop - uniform(0.05, 0.09), (index % 4 == 1) ? 0.0001 : 0.002, 1.5, projection,
                      0.0, -1);
          end

          // Follow the burst with a pulse of 1.5 mV
          lead = $urandom_range(NumLeads - 1);
          foreach (projection[other]) projection[other] = 0.0;
          projection[lead] = ($urandom_range(1) != 0) ? 1.0 : -1.0;
          add_pulse(stop + 0.02, ((index / 4) % 2 == 0) ? 0.0001 : uniform(0.0001, 0.002), 1.5,
                    projection, 0.0, 1);
          run_for(stop + 0.08 - current_time());
          prune();
        end
      end
      "loud_bursts": begin
        // Abrupt bursts of 0.5 and 1 mV on every lead, each followed by a pulse of 1.5 mV
        run_for(0.05);
        for (int index = 0; index < 16; index++) begin
          real start;
          real stop;
          start = current_time() + 0.03;
          stop  = start + 0.3;
          for (int lead = 0; lead < NumLeads; lead++) begin
            add_burst(lead, start, stop, (index % 2 == 0) ? 0.5 : 1.0,
                      ((index / 2) % 2 == 0) ? 8000.0 : 16000.0);
          end
          random_projection(projection);
          add_beat(start + 0.15, uniform(0.004, 0.006), uniform(1.0, 5.0), projection);
          foreach (projection[other]) projection[other] = 0.0;
          projection[index % NumLeads] = ((index / 4) % 2 == 0) ? 1.0 : -1.0;
          add_pulse(stop + 0.02, ((index / 8) % 2 == 0) ? 0.0001 : 0.002, 1.5, projection, 0.0, 1);
          run_for(stop + 0.08 - current_time());
          prune();
        end
      end
      "large_pulses": begin
        // Pulses of 40 to 140 mV, beyond the rail level, on one lead or with smaller copies on the others
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          real width;
          width = (index % 3 == 0) ? 0.0001 : ((index % 3 == 1) ? 0.002 : uniform(0.0001, 0.002));
          foreach (projection[other]) begin
            projection[other] = (index % 2 == 0) ? 0.0 : uniform(0.2, 0.5);
          end
          projection[index % NumLeads] = 1.0;
          if ((index / 2) % 2 != 0) begin
            foreach (projection[other]) projection[other] = -projection[other];
          end
          add_pulse(current_time() + 0.02, width, 40.0 + 100.0 * index / 23.0, projection,
                    (index % 4 == 3) ? 0.2 : 0.0, 1);
          run_for(0.15);
          prune();
        end
      end
      "rail_pulses": begin
        // Railed runs that return within the longest width, at each sign, on one lead or with copies
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          real widths[4] = '{0.0001, 0.0005, 0.001, 0.002};
          real sign;
          sign = ((index / 4) % 2 == 0) ? 1.0 : -1.0;
          one_lead(index % NumLeads, sign, projection);
          if (index >= 12) begin
            foreach (projection[other])
              if (projection[other] == 0.0) projection[other] = sign * uniform(0.1, 0.4);
          end
          add_pulse(pulse_time(0.02), widths[index%4], uniform(100.0, 140.0), projection,
                    (index % 6 == 5) ? 0.1 : 0.0, 1);
          run_for(0.12);
          prune();
        end
      end
      "long_rails": begin
        // Rails just past the longest width, then the lead back in use after the guard
        run_for(0.05);
        for (int index = 0; index < 12; index++) begin
          real start;
          real stop;
          int  lead;
          lead  = index % NumLeads;
          one_lead(lead, ((index / 2) % 2 == 0) ? 1.0 : -1.0, projection);
          start = pulse_time(0.02);
          stop  = start + ((index % 2 == 0) ? 0.0024 : 0.0025);
          add_pulse(start, stop - start, uniform(120.0, 140.0), projection, 0.0, 0);
          add_pulse(stop + 0.002, 0.0005, 5.0, projection, 0.0, 0);
          add_pulse(stop + 0.008, 0.0005, 5.0, projection, 0.0, 1);
          run_for(0.1);
          prune();
        end

        // Lead-off rails of 200 ms, a pulse inside the guard after each and one after it
        for (int index = 0; index < 6; index++) begin
          real levels[3] = '{1.0, -1.0, 0.95};
          real start;
          int  lead;
          lead  = index % NumLeads;
          start = current_time() + 0.02;
          add_lead_off(lead, start, start + 0.2, levels[index%3]);
          one_lead(lead, (index % 2 == 0) ? 1.0 : -1.0, projection);
          add_pulse(start + 0.2 + 0.002, 0.0005, 5.0, projection, 0.0, 0);
          add_pulse(start + 0.2 + 0.01 + uniform(0.0, 0.0001), 0.0005, 5.0, projection, 0.0, 1);
          run_for(0.3);
          prune();
        end
      end
      "biphasic": begin
        // Biphasic pulses up to the longest width, and ones whose second phase rails
        run_for(0.05);
        for (int index = 0; index < 16; index++) begin
          real first_widths[4] = '{0.0005, 0.001, 0.0011, 0.0003};
          real second_widths[4] = '{0.0005, 0.001, 0.0011, 0.0019};
          random_projection(projection);
          projection[index%NumLeads] = (index % 2 == 0) ? 1.0 : -1.0;
          add_biphasic(pulse_time(0.02), first_widths[index%4], second_widths[index%4],
                       uniform(3.0, 10.0), uniform(3.0, 10.0), projection);
          run_for(0.1);
          prune();
        end

        // Rail the second phase, then the first
        for (int index = 0; index < 12; index++) begin
          real width;
          width = (index % 3 == 0) ? 0.0005 : ((index % 3 == 1) ? 0.001 : 0.0003);
          one_lead(index % NumLeads, ((index / 3) % 2 == 0) ? 1.0 : -1.0, projection);
          if (index < 8) begin
            add_biphasic(pulse_time(0.02), width, width, uniform(3.0, 10.0), uniform(100.0, 140.0),
                         projection);
          end else begin
            add_biphasic(pulse_time(0.02), width, width, uniform(100.0, 140.0), uniform(3.0, 10.0),
                         projection);
          end
          run_for(0.1);
          prune();
        end
      end
      "pulse_pairs": begin
        // A second pulse 3 ms after the first falls in the hold, one 4 ms after it is marked
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          real start;
          real gap;
          random_projection(projection);
          projection[index%NumLeads] = ((index / 2) % 2 == 0) ? 1.0 : -1.0;
          start = pulse_time(0.02);
          gap   = (index % 2 == 0) ? 0.003 : 0.004;
          add_pulse(start, 0.0005, 5.0, projection, 0.0, 1);
          add_pulse(start + gap, 0.0005, 5.0, projection, 0.0, (index % 2 == 0) ? 0 : 1);
          run_for(0.1);
          prune();
        end
      end
      "width_change": begin
        // Longest width changed while a mark is open, and while a lead is armed
        int changes[6] = '{20, 20, 20, -5, 4, 30};
        logic [7:0] longest[6] = '{8'd4, 8'd200, 8'd20, 8'd10, 8'd4, 8'd0};
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          int case_index;
          int start_sample;
          int expected;
          case_index = index % 6;
          one_lead(index % NumLeads, ((index / 6) % 2 == 0) ? 1.0 : -1.0, projection);
          expected = (case_index == 4) ? 0 : 1;
          add_pulse(pulse_time(0.02), (case_index == 4) ? 0.001 : 0.0005, 5.0, projection, 0.0,
                    expected);
          // Change the register a set number of strobes from the pulse start, 20 ms ahead
          start_sample = 320;
          run_strobes(start_sample + changes[case_index]);
          width_max <= longest[case_index];
          $display("%0d: longest width %0d from sample %0d", cycle, longest[case_index],
                   sample_number);
          run_strobes(100);
          width_max <= PacerWidthMaxDefault;
          run_for(0.05);
          prune();
        end
      end
      "width_onset": begin
        // Mark settings written before the pulse, while its lead is armed, and at several points
        // of the open mark, whose hit comes about 10 samples after the pulse start and whose
        // decision about 40 samples after it
        int kinds[16] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 2};
        int offsets[16] = '{-3, 5, 12, 24, 38, 41, 12, -3, 11, 24, 39, -3, 12, 30, 41, 44};
        int values[16] = '{'h0204, 'h0204, 'h0204, 'h0128, 'h080C, 'h0000, 'h1424, 'hFFFF,
                           'hFFFF, 600, 'hFFFF, 60, 60, 1, 200, 0};
        int marked[16] = '{0, 0, 1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1};
        string names[3] = '{"PACER_WIDTH", "PACER_SLOPE", "PACER_BLANK"};
        run_for(0.05);
        for (int index = 0; index < 32; index++) begin
          int case_index;
          case_index = index % 16;
          one_lead(index % NumLeads, (index < 16) ? 1.0 : -1.0, projection);
          add_pulse(pulse_time(0.02), 0.0005, 5.0, projection, 0.0, marked[case_index]);

          // Write one setting a set number of strobes from the pulse start, 20 ms ahead
          run_strobes(320 + offsets[case_index]);
          case (kinds[case_index])
            0: begin
              width_max <= 8'(values[case_index] & 'hFF);
              width_min <= 8'(values[case_index] >> 8);
            end
            1: slope_threshold <= 16'(values[case_index]);
            default: blank_length <= 8'(values[case_index]);
          endcase
          $display("%0d: %s %0h from sample %0d, %0d samples from the pulse start", cycle,
                   names[kinds[case_index]], values[case_index], sample_number,
                   offsets[case_index]);

          // Restore the reset values once the mark has closed
          run_strobes(100);
          width_min <= PacerWidthMinDefault;
          width_max <= PacerWidthMaxDefault;
          slope_threshold <= PacerSlopeDefault;
          blank_length <= PacerBlankDefault;
          run_for(0.05);
          prune();
        end
      end
      "rail_flip": begin
        // A railed first phase followed by a lead-off at the other rail, alone or with a copy
        run_for(0.05);
        for (int index = 0; index < 12; index++) begin
          real start;
          real first_mv;
          real first_width;
          real sign;
          int  lead;
          bit  copy;
          lead        = index % NumLeads;
          sign        = ((index / 2) % 2 == 0) ? 1.0 : -1.0;
          first_mv    = (index % 2 == 0) ? 137.0 : 100.0;
          first_width = (index % 2 == 0) ? 0.001 : 0.0015;
          copy        = (index >= 4 && index < 8) || index >= 10;
          one_lead(lead, sign, projection);
          if (copy) projection[(lead+1)%NumLeads] = sign * 30.0 / first_mv;
          start = pulse_time(0.02);
          add_pulse(start, first_width, first_mv, projection, 0.0, copy ? 1 : 0);
          add_lead_off(lead, start + first_width, start + first_width + 0.2,
                       -sign * millivolts(137.0));
          run_for(0.3);
          prune();
        end
      end
      "large_biphasic": begin
        // Railed biphasic pulses, each with a 5 mV pulse 2.5 or 4 ms after the return
        run_for(0.05);
        for (int index = 0; index < 24; index++) begin
          real first_widths[4] = '{0.0005, 0.001, 0.001, 0.001};
          real second_widths[4] = '{0.0005, 0.001, 0.0015, 0.00175};
          real start;
          real stop;
          real gap;
          int  shape;
          bit  dropped;
          shape   = index % 4;
          dropped = (shape >= 2);
          gap     = ((index / 4) % 2 == 0) ? 0.0025 : 0.004;
          one_lead((index + index / 4) % NumLeads, ((index / 8) % 2 == 0) ? 1.0 : -1.0,
                   projection);
          start = pulse_time(0.02);
          stop  = start + first_widths[shape] + second_widths[shape];
          add_biphasic(start, first_widths[shape], second_widths[shape], 100.0, 100.0, projection,
                       dropped ? 0 : 1);
          add_pulse(stop + gap, 0.0005, 5.0, projection, 0.0, (dropped || gap > 0.003) ? 1 : 0);
          run_for(0.1);
          prune();
        end

        // A second 2 ms pulse inside the hold of a railed one, at two window lengths
        for (int index = 0; index < 8; index++) begin
          real start;
          blank_length <= (index % 2 == 0) ? 8'd19 : 8'd24;
          one_lead(index % NumLeads, ((index / 2) % 2 == 0) ? 1.0 : -1.0, projection);
          start = pulse_time(0.02);
          add_pulse(start, 0.002, uniform(100.0, 140.0), projection, 0.0, 1);
          add_pulse(start + ((index < 4) ? 0.004 : 0.0045), 0.002, (index % 4 < 2) ? 5.0 : 120.0,
                    projection, 0.0, 0);
          run_for(0.1);
          prune();
        end
        blank_length <= PacerBlankDefault;
      end
      "narrow_pulses": begin
        // Pulses of 0.1 ms at exactly 1.5 mV on one lead, the others flat
        run_for(0.05);
        for (int index = 0; index < 48; index++) begin
          foreach (projection[other]) projection[other] = 0.0;
          projection[index % NumLeads] = ((index / NumLeads) % 2 == 0) ? 1.0 : -1.0;
          add_pulse(current_time() + uniform(0.02, 0.03), 0.0001, 1.5, projection,
                    (index % 4 == 3) ? 0.2 : 0.0, 1);
          run_for(0.1);
          prune();
        end
      end
      "random": begin
        // Sharp and wide complexes, paced or not, with bursts and lead-off steps at random
        real burst_end[NumLeads];
        real levels[6] = '{1.0, -1.0, 0.95, 0.6, 0.4, -0.4};
        int paced;
        int burst_number;
        int step_number;
        paced = 0;
        burst_number = 0;
        step_number = 0;
        foreach (burst_end[lead]) burst_end[lead] = 0.0;
        run_for(0.05);
        for (int index = 0; index < beat_count; index++) begin
          real start;
          real rr;
          real center;
          real beat_projection[NumLeads];
          int  lead;
          start  = current_time();
          rr     = uniform(0.45, 0.9);
          center = start + uniform(0.13, 0.16);

          // Put a pacing pulse ahead of the complex
          if ($urandom_range(1) != 0) begin
            real width;
            width = uniform(0.0001, 0.002);
            if (paced % 4 == 0) width = 0.0001;
            if (paced % 4 == 1) width = 0.002;
            random_projection(projection);
            projection[$urandom_range(NumLeads-1)] = ($urandom_range(1) != 0) ? 1.0 : -1.0;
            for (int other = 0; other < NumLeads; other++) begin
              if ($urandom_range(2) == 0 && projection[other] < 1.0 && projection[other] > -1.0)
                projection[other] = 0.0;
            end
            add_pulse(center - uniform(0.034, 0.05), width, uniform(1.5, 10.0), projection,
                      ($urandom_range(2) == 0) ? uniform(0.1, 0.3) : 0.0, 1);
            paced++;
          end

          // Add a complex, sharp as the 150 Hz low-pass passes it, or wide
          random_projection(beat_projection);
          if ($urandom_range(3) == 0) begin
            add_beat(center, uniform(0.02, 0.035), uniform(0.5, 2.5), beat_projection);
          end else begin
            add_beat(center, uniform(0.004, 0.006), uniform(1.0, 5.0), beat_projection);
          end

          // Start a burst on a lead whose last burst has ended
          lead = $urandom_range(NumLeads - 1);
          if ($urandom_range(1) == 0 && burst_end[lead] < start) begin
            real burst_start;
            burst_start = start + uniform(0.0, 0.6 * rr);
            burst_end[lead] = burst_start + uniform(0.2, 0.8);
            add_burst(lead, burst_start, burst_end[lead], uniform(0.05, 0.1),
                      ($urandom_range(1) != 0) ? 16000.0 : 8000.0);
            burst_number++;
          end

          // Step a lead off after the complex, clear of the next pulse
          if ($urandom_range(4) == 0) begin
            real step_start;
            step_start = center + uniform(0.15, 0.2);
            add_lead_off($urandom_range(NumLeads - 1), step_start, step_start + uniform(0.01, 0.1),
                         levels[$urandom_range(5)]);
            step_number++;
          end

          run_for(rr);
          prune();
        end
        run_for(0.1);
        $display("random record: %0d beats, %0d paced, %0d bursts, %0d lead-off steps", beat_count,
                 paced, burst_number, step_number);
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase

    repeat (4) @(posedge clk);
    $fdisplay(log_file, "E %0d", cycle);
    $fclose(log_file);
    $display("%0d samples, %0d marks, count %0d", sample_number, marks_seen, count);
    if (errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s, %0d errors", test_name, errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd122 * 64'd400_000_000);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
