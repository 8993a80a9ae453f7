// Signal model self-test

module tb_signal_model;
  import rbl_pkg::*;

  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_apb_driver.svh"
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_signal_model.svh"
  `include "rbl_cond_reference.svh"

  localparam real BitPeriod = 1.0 / 512000.0;
  localparam real FullScaleLsb = 9437184.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int failures = 0;
  int checks = 0;
  string test_name;

  always #61ns clk = ~clk;

  rbl_apb_if apb_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Small APB completer with random wait states
  logic [31:0] memory[64];
  int unsigned wait_left;
  bit in_access;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_if.rsp <= '0;
      wait_left  <= 0;
      in_access  <= 1'b0;
      foreach (memory[i]) memory[i] <= 32'(i) * 32'h0101_0101;
    end else begin
      apb_if.rsp.pready  <= 1'b0;
      apb_if.rsp.pslverr <= 1'b0;
      if (apb_if.req.psel && !apb_if.req.penable) begin
        wait_left <= $urandom_range(3);
        in_access <= 1'b1;
      end else if (apb_if.req.psel && apb_if.req.penable && in_access && !apb_if.rsp.pready) begin
        if (wait_left != 0) begin
          wait_left <= wait_left - 1;
        end else begin
          apb_if.rsp.pready <= 1'b1;
          in_access <= 1'b0;
          if (apb_if.req.paddr[11:8] != 0 || apb_if.req.paddr[1:0] != 0) begin
            apb_if.rsp.pslverr <= 1'b1;
          end else if (apb_if.req.pwrite) begin
            if (apb_if.req.pstrb != 4'hF) apb_if.rsp.pslverr <= 1'b1;
            else memory[apb_if.req.paddr[7:2]] <= apb_if.req.pwdata;
          end else begin
            apb_if.rsp.prdata <= memory[apb_if.req.paddr[7:2]];
          end
        end
      end
    end
  end

  // Protocol checks on the requester side
  property setup_then_access;
    @(posedge clk) disable iff (!rst_n) apb_if.req.psel && !apb_if.req.penable |=> apb_if.req.psel && apb_if.req.penable;
  endproperty
  assert property (setup_then_access)
  else begin
    $display("TEST FAILED: access phase did not follow the setup phase");
    failures++;
  end

  property stable_in_access;
    @(posedge clk) disable iff (!rst_n)
      apb_if.req.psel && apb_if.req.penable && !apb_if.rsp.pready |=> $stable(
        apb_if.req
    );
  endproperty
  assert property (stable_in_access)
  else begin
    $display("TEST FAILED: request changed during the access phase");
    failures++;
  end

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("TEST FAILED: %s", message);
    end
  endfunction

  // Modulator output density against a slow sine
  task automatic test_modulator();
    rbl_modulator modulator = new();
    real worst = 0.0;
    int ones;
    real input_value;
    real average;
    real expected;
    real levels[5] = '{-0.8, -0.3, 0.0, 0.45, 0.8};

    $display("modulator: 5 Hz sine at 0.7 of full scale, 1 ms averages");
    for (int block = 0; block < 400; block++) begin
      ones = 0;
      expected = 0.0;
      for (int i = 0; i < 512; i++) begin
        input_value = 0.7 * $sin(6.283185307179586 * 5.0 * (block * 512 + i) * BitPeriod);
        expected += input_value / 512.0;
        ones += modulator.step(input_value);
      end
      average = (2.0 * ones - 512.0) / 512.0;
      if (block > 2 && absolute(average - expected) > worst) worst = absolute(average - expected);
    end
    $display("modulator: worst average error %.5f", worst);
    check(worst < 0.01, $sformatf("modulator density error %.5f", worst));

    // Hold DC at the edges of the stable range
    foreach (levels[k]) begin
      real level = levels[k];
      modulator.reset();
      ones = 0;
      for (int i = 0; i < 512000; i++) ones += modulator.step(level);
      average = (2.0 * ones - 512000.0) / 512000.0;
      $display("modulator: dc %.2f gives %.5f, integrators %.3f %.3f", level, average,
               modulator.first, modulator.second);
      check(absolute(average - level) < 1.0e-3, $sformatf(
            "modulator dc %.2f gives %.5f", level, average));
      check(absolute(modulator.second) < 3.0, $sformatf("modulator unstable at dc %.2f", level));
    end
  endtask

  // ECG source annotations against the waveform maxima
  task automatic test_ecg_source();
    rbl_ecg_source source = new();
    real peaks[$];
    rbl_ecg_source::beat_class_e classes[$];
    real value[3];
    real largest;
    int counts[3];
    real worst_offset;

    for (int record = 0; record < 12; record++) begin
      int ok;
      case (record % 4)
        0: ok = source.randomize() with {clean == 1;};
        1:
        ok = source.randomize() with {
          clean == 1;
          fixed_bpm == 240;
          wide_permille == 500;
        };
        2:
        ok = source.randomize() with {
          clean == 1;
          fixed_bpm == 0;
          premature_permille >= 150;
          mean_rr_ms < 700;
        };
        default:
        ok = source.randomize() with {
          clean == 1;
          fixed_bpm == 30;
          wide_permille == 1000;
        };
      endcase
      check(ok, "ecg source randomize failed");
      $display("ecg source: record %0d %s", record, source.describe());

      source.r_peaks(peaks, 20.0);
      source.r_peak_classes(classes, 20.0);
      worst_offset = 0.0;
      largest = 0.0;
      foreach (peaks[i]) begin
        int strongest = 0;
        real best_time = 0.0;
        real best_value = -1.0;
        real lead_scale[3];

        counts[classes[i]]++;
        if (i > 0)
          check(peaks[i] - peaks[i-1] >= 0.238, $sformatf(
                "ecg source RR %.3f s below 240 ms", peaks[i] - peaks[i-1]));

        // Find the largest excursion within 60 ms on the lead of the beat's own R wave
        foreach (lead_scale[lead])
        lead_scale[lead] = absolute(source.beats[i].waves[0].amplitude[lead]);
        for (int lead = 1; lead < 3; lead++)
        if (lead_scale[lead] > lead_scale[strongest]) strongest = lead;
        for (int step = -600; step <= 600; step++) begin
          real time_s = peaks[i] + step * 1.0e-4;
          source.sample(time_s, value);
          if (absolute(value[strongest]) > best_value) begin
            best_value = absolute(value[strongest]);
            best_time  = time_s;
          end
          foreach (value[lead])
          if (absolute(value[lead]) > largest) largest = absolute(value[lead]);
        end
        if (absolute(best_time - peaks[i]) > worst_offset)
          worst_offset = absolute(best_time - peaks[i]);
      end
      $display("ecg source: %0d beats, worst apex offset %.2f ms, largest value %.4f",
               peaks.size(), worst_offset * 1.0e3, largest);
      check(peaks.size() >= 8, "ecg source gave too few beats");
      check(worst_offset <= 1.0e-3, $sformatf("ecg source apex offset %.2f ms", worst_offset * 1.0e3
            ));
      check(largest < 0.5, $sformatf("ecg source value %.3f outside 0.5", largest));
    end
    $display("ecg source: %0d normal, %0d supraventricular, %0d ventricular beats", counts[0],
             counts[1], counts[2]);
    check(counts[1] > 0 && counts[2] > 0, "ecg source gave no premature beats");

    // Check the hooks
    void'(source.randomize() with {
      clean == 1;
      fixed_bpm == 60;
    });
    source.set_lead_off(1, 2.0, -1.0, 3.0);
    source.add_pacer(5.0, 0.5e-3, 10000.0);
    source.sample(2.5, value);
    check(value[1] == -1.0 && source.lead_off(1, 2.5) && !source.lead_off(1, 3.5
          ) && !source.lead_off(0, 2.5), "ecg source lead-off hook");
    begin
      real earlier[3];
      source.sample(5.0 - 1.0e-4, earlier);
      source.sample(5.0 + 2.0e-4, value);
      check(absolute(value[0] - earlier[0]) > 0.03, "ecg source pacer hook");
    end
  endtask

  // Decimator DC gain, saturation and timing
  task automatic test_decimator();
    rbl_decimator_model decimator = new();
    bit cic_ready;
    int ticks;
    logic [NumLeads-1:0] bits;
    longint g[125];
    bit stream[$];
    longint expected;
    int peak_tick;
    longint peak_value;

    $display("decimator: all ones, all zeros and a half-density pattern on the three leads");
    decimator.clear();
    ticks = 0;
    for (int n = 0; n < 512 * 40; n++) begin
      bits[0] = 1'b1;
      bits[1] = 1'b0;
      bits[2] = (n % 4 != 3);
      if (decimator.push(bits, cic_ready)) ticks++;
      if (cic_ready && n > 200) begin
        check(decimator.cic_value[0] == (64'sd1 << 20), $sformatf(
              "cic all ones gives %0d", decimator.cic_value[0]));
        check(decimator.cic_value[1] == -(64'sd1 << 20), $sformatf(
              "cic all zeros gives %0d", decimator.cic_value[1]));
        check(decimator.cic_value[2] == (64'sd1 << 19), $sformatf(
              "cic half density gives %0d", decimator.cic_value[2]));
      end
    end
    $display("decimator: %0d ticks, outputs %0d %0d %0d, saturated %b", ticks, decimator.sample[0],
             decimator.sample[1], decimator.sample[2], decimator.saturated);
    check(ticks == 40, "decimator tick count");
    check(decimator.sample[0] == 24'sd8388607 && decimator.saturated[0],
          "all ones must settle at 8388607 saturated");
    check(decimator.sample[1] == -24'sd8388608 && decimator.saturated[1],
          "all zeros must settle at -8388608 saturated");
    check(decimator.sample[2] == 24'sd4718592 && !decimator.saturated[2],
          "half density must give 4718592");

    // CIC against its impulse response
    begin
      longint box [125];
      longint next[125];
      foreach (box[k]) box[k] = (k == 0);
      for (int order = 0; order < 4; order++) begin
        foreach (next[k]) begin
          next[k] = 0;
          for (int i = 0; i < 32; i++) if (k - i >= 0) next[k] += box[k-i];
        end
        box = next;
      end
      g = box;
    end
    expected = 0;
    foreach (g[k]) expected += g[k];
    check(expected == (64'sd1 << 20), "cic impulse response sum");

    decimator.clear();
    for (int n = 0; n < 32 * 20; n++) begin
      bits = 3'($urandom);
      stream.push_back(bits[1]);
      void'(decimator.push(bits, cic_ready));
      if (cic_ready) begin
        expected = 0;
        foreach (g[k]) if (n - k >= 0) expected += g[k] * (stream[n-k] ? 1 : -1);
        check(decimator.cic_value[1] == expected, $sformatf(
              "cic sample after bit %0d is %0d, convolution gives %0d",
              n,
              decimator.cic_value[1],
              expected
              ));
      end
    end

    // Pulse delay: tick t represents bit 512t - 3999
    decimator.clear();
    peak_tick = -1;
    peak_value = 0;
    ticks = 0;
    for (int n = 0; n < 512 * 40; n++) begin
      bits = (n >= 512 * 20 - 3999 - 128 && n <= 512 * 20 - 3999 + 128) ? 3'b111 : {3{n[0]}};
      if (decimator.push(bits, cic_ready)) begin
        if (ticks >= 12 && longint'(decimator.sample[0]) > peak_value) begin
          peak_value = decimator.sample[0];
          peak_tick  = ticks;
        end
        ticks++;
      end
    end
    $display("decimator: pulse centred on bit %0d peaks at tick %0d with %0d", 512 * 20 - 3999,
             peak_tick, peak_value);
    check(peak_tick == 20, "decimator pulse delay differs from 3999 bits");

    // Modulator DC through the decimator
    begin
      rbl_modulator modulators[3];
      real levels[3] = '{0.25, -0.6, 0.05};
      foreach (modulators[lead]) modulators[lead] = new();
      decimator.clear();
      for (int n = 0; n < 512 * 30; n++) begin
        foreach (modulators[lead]) bits[lead] = modulators[lead].step(levels[lead]);
        void'(decimator.push(bits, cic_ready));
      end
      foreach (levels[lead]) begin
        real error = decimator.sample[lead] / FullScaleLsb - levels[lead];
        $display("decimator: modulator dc %.2f gives %0d (error %.2e of full scale)", levels[lead],
                 decimator.sample[lead], error);
        check(absolute(error) < 2.0e-5, $sformatf(
              "decimator dc %.2f error %.2e", levels[lead], error));
      end
    end
  endtask

  // Signal quality flags on directed inputs
  task automatic test_quality();
    rbl_quality_model quality = new();
    cond_sample_t in;
    tick_bus_t out;
    logic [NumLeads-1:0] usable;
    int changed_at;

    $display("quality: lead-off debounce of 16 ticks on lead 1");
    in = '0;
    changed_at = -1;
    for (int tick = 0; tick < 40; tick++) begin
      out = quality.process(in, (tick >= 5 && tick != 12) ? 3'b010 : 3'b000, usable);
      if (out.quality[1].lead_off && changed_at < 0) changed_at = tick;
    end
    check(changed_at == 12 + 16, $sformatf("lead-off set at tick %0d", changed_at));
    check(usable == 3'b101, "usable follows lead-off");

    $display("quality: run limit of 64 bits");
    quality.reset();
    for (int n = 0; n < 64; n++) quality.push_bit({n[0], n[0], 1'b1});
    out = quality.process(in, '0, usable);
    check(!out.quality[0].saturation, "run of 64 must not set saturation");
    quality.push_bit(3'b001);
    out = quality.process(in, '0, usable);
    check(out.quality[0].saturation && !out.quality[1].saturation && usable == 3'b110,
          "run of 65 sets saturation");
    quality.push_bit(3'b000);
    out = quality.process(in, '0, usable);
    check(!out.quality[0].saturation, "run break clears saturation");

    $display("quality: flat line over 2048 ticks and noise over 256 ticks");
    quality.reset();
    quality.noise_threshold = 204799;
    for (int tick = 0; tick < 4096; tick++) begin
      in.sample[0] = (tick % 512 == 0) ? 24'sd8191 : 24'sd0;
      in.sample[1] = (tick % 512 == 0) ? 24'sd8192 : 24'sd0;
      in.sample[2] = (tick % 2 == 0) ? 24'sd200 : -24'sd200;
      out = quality.process(in, '0, usable);
      if (tick == 2046) check(!out.quality[0].flat, "flat before the first block ends");
      if (tick == 2047)
        check(out.quality[0].flat && !out.quality[1].flat, "flat threshold of 8192");
      if (tick == 254) check(!out.quality[2].noise, "noise before the first block ends");
      if (tick == 255)
        check(!out.quality[2].noise,
              "noise sum of 203200 in the first block must not set the flag");
      if (tick == 511) check(out.quality[2].noise, "noise sum of 204800 must set the flag");
    end
  endtask

  // Run one input record through the model and the reference
  function automatic real compare_cond(string name, logic [6:0] select, ref real input_values[$][3]);
    rbl_cond_model model = new();
    rbl_cond_reference reference = new();
    dec_sample_t sample;
    cond_sample_t out;
    real expected;
    real error;
    real worst = 0.0;
    int worst_tick = 0;

    model.write_select(select);
    model.request_commit();
    reference.clear();
    foreach (input_values[tick]) begin
      foreach (sample.sample[lead]) sample.sample[lead] = sample_t'($rtoi(input_values[tick][lead]));
      sample.saturated = 3'b101;
      out = model.process(sample, tick_t'(tick));
      check(out.index == tick && out.saturated == 3'b101, "cond index and saturated flags");
      for (int lead = 0; lead < 3; lead++) begin
        expected = reference.run(model, lead, real'(sample.sample[lead]));
        if (expected > 8388607.0) expected = 8388607.0;
        if (expected < -8388608.0) expected = -8388608.0;
        error = absolute(real'(out.sample[lead]) - expected);
        if (error > worst) begin
          worst = error;
          worst_tick = tick;
        end
      end
    end
    $display("cond: %-28s select %02x, %0d ticks, worst error %.4f LSB at tick %0d", name, select,
             input_values.size(), worst, worst_tick);
    check(worst <= 2.0, $sformatf("cond %s select %02x error %.4f LSB", name, select, worst));
    return worst;
  endfunction

  // Conditioning model against floating point, banks and beat shift
  task automatic test_cond();
    real input_values[$][3];
    real row[3];
    rbl_ecg_source source = new();
    rbl_cond_model model = new();
    dec_sample_t sample;
    cond_sample_t out;
    logic [31:0] word;
    int ok;

    // Step of one LSB into the 0.05 Hz high-pass
    for (int tick = 0; tick < 20000; tick++) begin
      foreach (row[lead]) row[lead] = (tick >= 100) ? 1.0 : 0.0;
      row[2] = (tick >= 100) ? -1.0 : 0.0;
      input_values.push_back(row);
    end
    void'(compare_cond("1 LSB step", 7'h00, input_values));
    void'(compare_cond("1 LSB step, high-pass only", 7'h60, input_values));

    // Full-scale steps
    input_values.delete();
    for (int tick = 0; tick < 8000; tick++) begin
      foreach (row[lead]) row[lead] = ((tick / 1500) % 2 == 0) ? 4000000.0 : -4000000.0;
      input_values.push_back(row);
    end
    void'(compare_cond("4M steps", 7'h01, input_values));
    void'(compare_cond("4M steps", 7'h06, input_values));

    // Mains at the notch frequencies, near full scale
    for (int k = 0; k < 2; k++) begin
      real frequency = (k == 0) ? 50.0 : 60.0;
      input_values.delete();
      for (int tick = 0; tick < 6000; tick++) begin
        foreach (row[lead]) row[lead] = 7000000.0 * $sin(6.283185307179586 * frequency * tick * 1.0e-3 + lead);
        input_values.push_back(row);
      end
      void'(compare_cond($sformatf("%0.0f Hz mains", frequency), k == 0 ? 7'h01 : 7'h03, input_values));
    end

    // Noisy ECG records on every setting and bypass
    for (int setting = 0; setting < 16; setting++) begin
      logic [6:0] select = {setting[3] ? 3'($urandom) : 3'b000, 1'b0, 3'(setting)};
      ok = source.randomize() with {clean == 0; noise_uv >= 10;};
      check(ok, "ecg source randomize failed");
      input_values.delete();
      for (int tick = 0; tick < 6000; tick++) begin
        source.sample(tick * 1.0e-3, row);
        foreach (row[lead]) row[lead] = $floor(row[lead] * FullScaleLsb + 0.5);
        input_values.push_back(row);
      end
      void'(compare_cond("ECG record", select, input_values));
    end

    $display("cond: shadow bank, commits and beat shift");
    check(model.read_coefficient(8'd0) == 32'h13048A && model.read_coefficient(8'd12) == 32'h0B060E,
          "cond reset coefficients");
    check(model.read_coefficient(8'd5) == 0 && model.read_coefficient(8'd24) == 0, "cond unlisted index reads zero");
    model.write_coefficient(8'd5, 32'hFFFF_FFFF);
    check(model.read_coefficient(8'd5) == 0, "cond unlisted index ignores writes");
    model.write_coefficient(8'd18, 32'hFFFF_FFFF);
    check(model.read_coefficient(8'd18) == 32'h001F_0FFF, "cond coefficient write masks unused bits");

    model.write_select(7'h00);
    model.request_commit();
    sample = '0;
    out = model.process(sample, '0);
    check(model.active.coefficient[0][0] == 32'h170747, "cond first commit takes the 0.05 Hz high-pass");
    model.write_coefficient(8'd16, 32'h0C06B3);
    model.request_commit();
    out = model.process(sample, '0);
    check(model.active.coefficient[0][0] == 32'h170747 && model.active.coefficient[2][0] == 32'h0C06B3,
          "cond second commit must keep the first one");

    model.beat_shift = 4'd0;
    sample.sample[0] = 24'sd100000;
    sample.sample[1] = -24'sd100000;
    model.write_select(7'h70);
    model.request_commit();
    out = model.process(sample, '0);
    check(out.sample[0] == 24'sd100000 && out.beat_sample[0] == 16'sd32767 && out.beat_sample[1] == -16'sd32768,
          "cond bypass and beat-path clamp");
    model.beat_shift = 4'd8;
    out = model.process(sample, '0);
    check(out.beat_sample[0] == 16'sd390 && out.beat_sample[1] == -16'sd391, "cond beat shift is arithmetic");
  endtask

  // Detector on clean synthetic records fed tick by tick
  task automatic test_qrs();
    rbl_ecg_source source = new();
    rbl_signal_model model;
    real value[3];
    real truth[$];
    tick_t ticks[$];
    real sensitivity;
    real predictivity;
    int unsigned detected = 0;
    int unsigned missed = 0;
    int unsigned false_detections = 0;
    dec_sample_t sample;
    int records = 6;
    int seconds = 60;
    bit noisy = 1'b0;

    void'($value$plusargs("records=%d", records));
    void'($value$plusargs("noisy=%d", noisy));
    void'($value$plusargs("seconds=%d", seconds));
    for (int record = 0; record < records; record++) begin
      int ok;
      case (record % 3)
        0: ok = source.randomize() with {clean == !noisy; pacer_permille == 0;};
        1:
        ok = source.randomize() with {
          clean == !noisy;
          pacer_permille == 0;
          fixed_bpm == 0;
          premature_permille >= 100;
        };
        default:
        ok = source.randomize() with {
          clean == !noisy;
          pacer_permille == 0;
          fixed_bpm != 0;
          wide_permille >= 300;
        };
      endcase
      check(ok, "ecg source randomize failed");
      $display("qrs: record %0d, %0d s, %s", record, seconds, source.describe());

      model = new();
      model.set_run(1'b1);
      model.tick_zero_s = 0.0;
      model.path_delay_ticks = model.cond.group_delay_ticks();
      void'($value$plusargs("trace_from=%d", model.qrs.trace_from));
      void'($value$plusargs("trace_to=%d", model.qrs.trace_to));
      for (int tick = 0; tick < seconds * 1000; tick++) begin
        source.sample(tick * 1.0e-3, value);
        foreach (value[lead]) sample.sample[lead] = sample_t'($rtoi(value[lead] * FullScaleLsb));
        sample.saturated = '0;
        model.push_sample(sample);
      end

      source.r_peaks(truth, seconds);
      ticks.delete();
      foreach (model.fiducial_queue[i]) ticks.push_back(model.fiducial_queue[i].tick);
      model.match_beats(truth, ticks, 0.1, sensitivity, predictivity, 2.5, seconds - 0.3);
      detected += model.total_detected;
      missed += model.total_missed;
      false_detections += model.total_false;
      check_detector_rules(model);
    end

    // Score the records together, as gross statistics
    sensitivity = real'(detected) / (detected + missed);
    predictivity = real'(detected) / (detected + false_detections);
    $display("qrs: %0d records, %0d beats, %0d missed, %0d false, sensitivity %.4f, positive predictivity %.4f",
             records, detected + missed, missed, false_detections, sensitivity, predictivity);
    check(sensitivity >= 0.995 && predictivity >= 0.995,
          $sformatf("qrs sensitivity %.4f predictivity %.4f below 0.995", sensitivity, predictivity));
  endtask

  // Whole path from modulator bits to fiducials
  task automatic test_chain();
    rbl_ecg_source source = new();
    rbl_signal_model model = new();
    rbl_modulator modulators[3];
    real value[3];
    real truth[$];
    tick_t ticks[$];
    logic [NumLeads-1:0] bits;
    real sensitivity;
    real predictivity;
    int seconds = 20;
    real start_s = 0.0;
    int ok;

    void'($value$plusargs("seconds=%d", seconds));
    ok = source.randomize() with {
      clean == 0;
      noise_uv <= 20;
      pacer_permille == 0;
    };
    check(ok, "ecg source randomize failed");
    $display("chain: %0d s through the modulators, %s", seconds, source.describe());
    foreach (modulators[lead]) modulators[lead] = new();

    // Idle bits before RUN reach only the run-length counters
    for (int n = 0; n < 64; n++) model.push_bits(3'b010, '0);
    model.set_run(1'b1);
    model.tick_zero_s = start_s;
    for (longint n = 0; n < longint'(seconds) * 512000; n++) begin
      source.sample(start_s + n * BitPeriod, value);
      foreach (value[lead]) bits[lead] = modulators[lead].step(value[lead]);
      model.push_bits(bits, '0);
      if (n % 2560000 == 0)
        $display(
            "chain: %0d s, %0d ticks, %0d fiducials",
            n / 512000,
            model.cond_queue.size(),
            model.fiducial_queue.size()
        );
    end

    check(model.cond_queue.size() == seconds * 1000 - 1, $sformatf(
          "chain gave %0d ticks", model.cond_queue.size()));
    check(model.tick_queue.size() == model.cond_queue.size(), "chain tick bus count");
    foreach (model.cond_queue[i])
      if (model.cond_queue[i].index != i) begin
        check(1'b0, $sformatf("tick %0d carries index %0d", i, model.cond_queue[i].index));
        break;
      end

    source.r_peaks(truth, start_s + seconds);
    foreach (model.fiducial_queue[i]) ticks.push_back(model.fiducial_queue[i].tick);
    model.match_beats(truth, ticks, 0.1, sensitivity, predictivity, 2.5, seconds - 0.3);
    check_detector_rules(model);
    check(sensitivity >= 0.995 && predictivity >= 0.995, $sformatf(
          "chain sensitivity %.4f predictivity %.4f", sensitivity, predictivity));
  endtask

  // Signal model timing: run, soft reset and both quality strobe modes
  task automatic test_timing();
    rbl_signal_model fixed = new();
    rbl_signal_model strobed = new();
    rbl_modulator modulators[3];
    real value[3];
    logic [NumLeads-1:0] bits;
    int strobes_due[$];
    int ticks_before;

    $display("timing: fixed quality lag against explicit strobes, RUN toggles and a soft reset");
    foreach (modulators[lead]) modulators[lead] = new();
    strobed.quality_on_strobe = 1'b1;
    fixed.set_run_limit(16'd20);
    strobed.set_run_limit(16'd20);
    for (int n = 0; n < 512 * 40; n++) begin
      foreach (value[lead]) value[lead] = 0.5 * $sin(6.283185307179586 * (3.0 + lead) * n * BitPeriod);
      foreach (bits[lead]) bits[lead] = modulators[lead].step(value[lead]);

      // Toggle RUN and clear at odd places
      if (n == 100 || n == 512 * 12 + 520) begin
        fixed.set_run(1'b1);
        strobed.set_run(1'b1);
      end
      if (n == 512 * 9 + 5) begin
        fixed.set_run(1'b0);
        strobed.set_run(1'b0);
      end
      if (n == 512 * 25 + 300) begin
        ticks_before = fixed.cond_queue.size();
        fixed.reset(1'b1);
        strobed.reset(1'b1);
        strobes_due.delete();
      end

      fixed.push_bits(bits, {2'b00, n[11]});
      ticks_before = strobed.cond_queue.size();
      strobed.push_bits(bits, {2'b00, n[11]});
      if (strobed.cond_queue.size() != ticks_before) strobes_due.push_back(n + 7);
      if (strobes_due.size() != 0 && strobes_due[0] == n) begin
        strobed.quality_strobe({2'b00, n[11]});
        void'(strobes_due.pop_front());
      end
    end

    $display("timing: %0d conditioned ticks, %0d tick bus entries", fixed.cond_queue.size(), fixed.tick_queue.size());
    check(fixed.cond_queue.size() == strobed.cond_queue.size() && fixed.tick_queue.size() == strobed.tick_queue.size(),
          "timing: both modes must give the same number of ticks");
    foreach (fixed.tick_queue[i])
      if (i < strobed.tick_queue.size())
        check(fixed.tick_queue[i] == strobed.tick_queue[i], $sformatf("timing: tick bus entry %0d differs", i));
    foreach (fixed.cond_queue[i])
      if (i > 0) check(fixed.cond_queue[i].index == fixed.cond_queue[i-1].index + 1, "timing: tick index must count up");

    // Count whole ticks of the runs from bits 100, 6664 and, after the clear, 13100
    check(fixed.cond_queue.size() == 8 + 12 + 14, $sformatf("timing: %0d ticks, expected 34", fixed.cond_queue.size()));
  endtask

  // R-sync latency from the R apex at the modulator input, through the whole model
  task automatic test_rsync();
    int rates[4] = '{30, 60, 120, 240};
    int seconds = 14;
    real overall_low = 1.0;
    real overall_high = 0.0;

    void'($value$plusargs("seconds=%d", seconds));
    foreach (rates[r]) begin
      rbl_ecg_source source = new();
      rbl_signal_model model = new();
      rbl_modulator modulators[3];
      real value[3];
      real truth[$];
      rbl_ecg_source::beat_class_e classes[$];
      logic [NumLeads-1:0] bits;
      real low = 1.0;
      real high = 0.0;
      int pulses = 0;
      int ok;

      ok = source.randomize() with {
        clean == 0;
        noise_uv <= 15;
        pacer_permille == 0;
        fixed_bpm == rates[r];
        wide_permille == 500;
      };
      check(ok, "ecg source randomize failed");
      $display("rsync: %0d bpm, %s", rates[r], source.describe());
      foreach (modulators[lead]) modulators[lead] = new();
      model.set_run(1'b1);
      for (longint n = 0; n < longint'(seconds) * 512000; n++) begin
        source.sample(n * BitPeriod, value);
        foreach (value[lead]) bits[lead] = modulators[lead].step(value[lead]);
        model.push_bits(bits, '0);
      end

      // Rise of tick k: its last bit, the decimator strobe, conditioning, quality and detector stages
      source.r_peaks(truth, seconds);
      source.r_peak_classes(classes, seconds);
      foreach (model.rsync_queue[i]) begin
        real rise = (512.0 * model.rsync_queue[i] + 511.0) * BitPeriod + (288 + 120 + 1 + 6) / 8192000.0;
        real best = 1.0;
        int nearest = 0;
        if (rise > seconds - 0.1) continue;
        foreach (truth[k])
          if (rise - truth[k] >= 0.0 && rise - truth[k] < best) begin
            best = rise - truth[k];
            nearest = k;
          end
        $display("rsync: %0d bpm, %s beat at %.4f s, pulse at tick %0d, %.3f ms later", rates[r],
                 classes[nearest] == rbl_ecg_source::BeatVentricular ? "wide" : "narrow", truth[nearest],
                 model.rsync_queue[i], best * 1.0e3);
        if (best < low) low = best;
        if (best > high) high = best;
        pulses++;
      end
      $display("rsync: %0d bpm, %0d pulses, latency %.3f to %.3f ms", rates[r], pulses, low * 1.0e3, high * 1.0e3);
      check(pulses >= (seconds - 3) * rates[r] / 60 - 1, $sformatf("rsync: only %0d pulses at %0d bpm", pulses, rates[r]));
      if (low < overall_low) overall_low = low;
      if (high > overall_high) overall_high = high;
    end
    $display("rsync: latency %.3f to %.3f ms over every rate", overall_low * 1.0e3, overall_high * 1.0e3);
    check(overall_high < 0.050, "rsync: latency reaches 50 ms");
    check(overall_high - overall_low <= 0.001, "rsync: jitter exceeds one tick");
  endtask

  // Rules that every detector output must obey
  function automatic void check_detector_rules(rbl_signal_model model);
    int rsync_index = 0;
    int late = 0;
    int search_back = 0;
    foreach (model.fiducial_queue[i]) begin
      fiducial_t fiducial = model.fiducial_queue[i];
      tick_t decision = model.decision_queue[i];
      if (i > 0)
        check(fiducial.tick >= model.fiducial_queue[i-1].tick + RefractoryFloor, $sformatf(
              "fiducials %0d and %0d closer than the refractory floor",
              model.fiducial_queue[i-1].tick,
              fiducial.tick
              ));
      if (fiducial.late) late++;
      if (fiducial.search_back) search_back++;
      if (!fiducial.search_back && !fiducial.late) begin
        check(
            rsync_index < model.rsync_queue.size() && model.rsync_queue[rsync_index] == fiducial.tick + 24,
            $sformatf("no R-sync 24 ticks after fiducial %0d", fiducial.tick));
        rsync_index++;
      end
      if (!fiducial.search_back)
        check(decision >= fiducial.tick + ConfirmTicks, $sformatf(
              "decision %0d too early for %0d", decision, fiducial.tick));
    end
    check(rsync_index == model.rsync_queue.size(), "R-sync pulses without a fiducial");
    foreach (model.watermark_queue[i])
    if (i > 0)
      check(model.watermark_queue[i].watermark > model.watermark_queue[i-1].watermark,
            "watermark must rise");
    $display(
        "qrs: %0d fiducials, %0d late, %0d search-back, %0d R-sync pulses, %0d watermark updates",
        model.fiducial_queue.size(), late, search_back, model.rsync_queue.size(),
        model.watermark_queue.size());
  endfunction

  // APB driver against the small completer
  task automatic test_apb();
    rbl_apb_driver driver = new(apb_if);
    logic [31:0] data;
    logic [31:0] shadow[64];
    bit error;

    $display("apb: reset, then random writes and reads with wait states");
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    driver.wait_reset();
    driver.max_idle = 2;
    foreach (shadow[i]) shadow[i] = 32'(i) * 32'h0101_0101;
    for (int i = 0; i < 300; i++) begin
      logic [5:0] index = 6'($urandom);
      if ($urandom_range(1)) begin
        data = $urandom;
        driver.write({4'd0, index, 2'b00}, data, error);
        check(!error, "apb write error");
        shadow[index] = data;
      end else begin
        driver.read({4'd0, index, 2'b00}, data, error);
        check(!error && data == shadow[index], $sformatf(
              "apb read of %0d gave %08h, expected %08h", index, data, shadow[index]));
      end
    end

    driver.write(12'h004, 32'h1234, error, 4'h3);
    check(error, "apb partial strobe must give pslverr");
    driver.read(12'h104, data, error);
    check(error, "apb unmapped read must give pslverr");
    driver.read(12'h004, data, error);
    check(!error && data == shadow[1], "apb refused write must change nothing");
    check(rbl_apb_driver::address_of("RING_TAIL", 2) == 12'h150, "ring register address");
    check(rbl_apb_driver::address_of("PAUSE") == 12'h08C, "register address");
    $display("apb: %0d transfers, %0d errors", driver.transfers, driver.errors);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("tb_signal_model: test %s", test_name);

    if (test_name == "modulator" || test_name == "all") test_modulator();
    if (test_name == "ecg_source" || test_name == "all") test_ecg_source();
    if (test_name == "decimator" || test_name == "all") test_decimator();
    if (test_name == "cond" || test_name == "all") test_cond();
    if (test_name == "quality" || test_name == "all") test_quality();
    if (test_name == "qrs" || test_name == "all") test_qrs();
    if (test_name == "timing" || test_name == "all") test_timing();
    if (test_name == "rsync" || test_name == "all") test_rsync();
    if (test_name == "chain" || test_name == "all") test_chain();
    if (test_name == "apb" || test_name == "all") test_apb();

    if (checks == 0) begin
      $display("TEST FAILED: no checks ran for test %s", test_name);
      failures++;
    end
    $display("tb_signal_model: %0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
