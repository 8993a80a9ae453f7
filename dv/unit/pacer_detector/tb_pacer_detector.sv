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
      .count_o          (count)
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

  // Modulator, noise and CIC state per lead
  real first_integrator[NumLeads];
  real second_integrator[NumLeads];
  longint noise_knot[NumLeads];
  real noise_left[NumLeads];
  real noise_right[NumLeads];
  longint burst_knot[NumLeads];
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

  // Broadband noise from knots at 8 kHz, linearly interpolated
  function automatic real knot_noise(int lead, real time_s, bit burst);
    real position;
    longint knot;
    position = time_s * 8000.0;
    knot = longint'($floor(position));
    if (burst) begin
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
        value += bursts[index].rms * knot_noise(lead, time_s, 1'b1);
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
    if (rst_n && $isunknown({mark_valid, blank_valid, count})) begin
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
          burst_t burst;
          burst.lead  = index % NumLeads;
          burst.start = current_time() + 0.05;
          burst.stop  = burst.start + uniform(0.2, 0.5);
          burst.rms   = millivolts(uniform(0.05, 0.1));
          bursts.push_back(burst);
          random_projection(projection);
          add_beat(burst.start + 0.1, uniform(0.008, 0.013), uniform(0.5, 2.5), projection);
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
