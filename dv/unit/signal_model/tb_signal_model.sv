// Signal model self-test

module tb_signal_model;
  import rbl_pkg::*;

  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_ecg_mixed.svh"
  `include "rbl_apb_driver.svh"
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_pacer_model.svh"
  `include "rbl_excision_model.svh"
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
    check(usable[0] && out.quality[0].saturation, "run break clears the run flag, the restore mark stays");

    $display("quality: restore request 22 ticks after the return, mark through the restore tick");
    for (int tick = 2; tick <= 23; tick++) begin
      out = quality.process(in, '0, usable);
      check(quality.restore[0] == (tick == 22), $sformatf("restore request at usable tick %0d", tick));
      check(out.quality[0].saturation, $sformatf("restore mark at usable tick %0d", tick));
    end
    out = quality.process(in, '0, usable);
    check(!out.quality[0].saturation && quality.restore_count[0] == 1, "mark gone after the restore tick");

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
      model.path_delay_ticks = 0.0;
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

  // R-sync latency from the R apex at the modulator input, through the whole model, on mixed complexes
  task automatic test_rsync();
    int rates[4] = '{30, 60, 120, 240};
    int seconds = 14;
    longint overall_low = 64'h7FFF_FFFF;
    longint overall_high = 0;

    void'($value$plusargs("seconds=%d", seconds));
    foreach (rates[r]) begin
      rbl_ecg_mixed source = new();
      rbl_signal_model model = new();
      rbl_modulator modulators[3];
      real value[3];
      real truth[$];
      rbl_ecg_mixed::shape_e shapes[$];
      logic [NumLeads-1:0] bits;
      longint rises[$];
      longint low;
      longint high;
      int pulses;
      int unpulsed;
      int ok;

      ok = source.randomize() with {fixed_bpm == rates[r]; r_amplitude_uv inside {[800:2000]};};
      check(ok, "ecg source randomize failed");
      source.set_noise(20 + 10 * r, 400 + 200 * r, 200 + 100 * r, (r % 2) ? 60 : 50);
      if ($test$plusargs("clean")) source.set_noise(0, 0, 0, 50);
      source.bare = $test$plusargs("bare");
      if ($test$plusargs("narrow")) begin
        source.wide_share = 0;
        source.ventricular_share = 0;
        source.biphasic_share = 0;
      end
      source.plan(seconds);
      $display("rsync: %0d bpm, %s", rates[r], source.describe());
      $display("rsync: %0d bpm, %s", rates[r], source.summary());
      foreach (modulators[lead]) modulators[lead] = new();
      model.qrs.trace_fits = $test$plusargs("fits");
      void'($value$plusargs("trace_from=%d", model.qrs.trace_from));
      void'($value$plusargs("trace_to=%d", model.qrs.trace_to));
      if (source.mains_hz == 60) begin
        model.set_cond_select(7'h03);
        model.commit();
      end
      model.set_run(1'b1);
      for (longint n = 0; n < longint'(seconds) * 512000; n++) begin
        source.sample(n * BitPeriod, value);
        foreach (value[lead]) bits[lead] = modulators[lead].step(value[lead]);
        model.push_bits(bits, '0);
      end

      // Rise cycle of an edge at tick k: the strobe 288 + 121 cycles after bit 512 k + 511, then 28 plus the offset
      foreach (model.rsync_edge_queue[i])
        if (model.rsync_edge_queue[i].level)
          rises.push_back((512 * longint'(model.rsync_edge_queue[i].tick) + 511) * 16 + 288 + 121 + 28 +
                          model.rsync_edge_queue[i].offset);
      source.r_peaks(truth, seconds - 0.1);
      source.beat_shapes(shapes, seconds - 0.1);
      measure_latency(truth, shapes, rises, 2.8, low, high, pulses, unpulsed);
      $display("rsync: %0d bpm, %0d pulses, %0d beats without a pulse, latency %.3f to %.3f ms, spread %0d cycles",
               rates[r], pulses, unpulsed, low / 8192.0, high / 8192.0, high - low);
      check(pulses > 0 && 4 * pulses >= 3 * (pulses + unpulsed), $sformatf(
            "rsync: only %0d of %0d beats got a pulse at %0d bpm", pulses, pulses + unpulsed, rates[r]));
      if (low < overall_low) overall_low = low;
      if (high > overall_high) overall_high = high;
    end
    $display("rsync: latency %.3f to %.3f ms over every rate, spread %0d cycles (bound 8192)", overall_low / 8192.0,
             overall_high / 8192.0, overall_high - overall_low);
    check(overall_high < 409600, "rsync: latency reaches 50 ms");
    check(overall_high - overall_low <= 8192, "rsync: spread exceeds one sample");
  endtask

  // Latency in cycles of the first rise within 60 ms after each R apex, from a time on
  function automatic void measure_latency(real truth[$], rbl_ecg_mixed::shape_e shapes[$], longint rises[$],
                                          real from_s, output longint low, output longint high,
                                          output int pulses, output int unpulsed);
    int next = 0;
    low = 64'h7FFF_FFFF;
    high = 0;
    pulses = 0;
    unpulsed = 0;
    foreach (truth[k]) begin
      longint apex = longint'(truth[k] * 8192000.0);
      longint latency = -1;
      while (next < rises.size() && rises[next] < apex) next++;
      if (next < rises.size() && rises[next] - apex < 491520) latency = rises[next] - apex;
      if (truth[k] < from_s) continue;
      if (latency < 0) begin
        unpulsed++;
        $display("rsync: %s beat at %.4f s has no pulse", rbl_ecg_mixed::shape_name(shapes[k]), truth[k]);
        continue;
      end
      pulses++;
      if (latency < low) low = latency;
      if (latency > high) high = latency;
      $display("rsync: %s beat at %.4f s, pulse %.3f ms later", rbl_ecg_mixed::shape_name(shapes[k]), truth[k],
               latency / 8192.0);
    end
  endfunction

  // Rules that every detector output must obey
  function automatic void check_detector_rules(rbl_signal_model model);
    int rsync_index = 0;
    int late = 0;
    int search_back = 0;
    int flagged = 0;
    foreach (model.fiducial_queue[i]) begin
      fiducial_t fiducial = model.fiducial_queue[i];
      tick_t decision = model.decision_queue[i];
      tick_t apex = model.apex_queue[i];
      check(fiducial.tick == apex - 10, "fiducial ten ticks before its timing apex");
      if (i > 0)
        check(fiducial.tick >= model.fiducial_queue[i-1].tick + RefractoryFloor, $sformatf(
              "fiducials %0d and %0d closer than the refractory floor",
              model.fiducial_queue[i-1].tick,
              fiducial.tick
              ));
      if (fiducial.late) late++;
      if (fiducial.search_back) search_back++;
      if (fiducial.pacer || fiducial.settling) flagged++;
      if (fiducial.search_back || fiducial.late)
        check(fiducial.fraction == 0, $sformatf("fiducial %0d: fraction without a fit", fiducial.tick));
      if (!fiducial.search_back && !fiducial.late && !fiducial.pacer && !fiducial.settling) begin
        check(rsync_index < model.rsync_queue.size() && model.rsync_queue[rsync_index] == apex + model.qrs.delay_value() - 1,
              $sformatf("no R-sync D - 1 ticks after timing apex %0d", apex));
        rsync_index++;
      end
      if (!fiducial.search_back)
        check(decision >= apex + ConfirmTicks, $sformatf("decision %0d too early for %0d", decision, apex));
    end
    check(rsync_index == model.rsync_queue.size(), "R-sync pulses without a fiducial");
    foreach (model.watermark_queue[i])
    if (i > 0)
      check(model.watermark_queue[i].watermark > model.watermark_queue[i-1].watermark,
            "watermark must rise");
    $display(
        "qrs: %0d fiducials, %0d late, %0d search-back, %0d paced or settling, %0d R-sync pulses, %0d watermark updates",
        model.fiducial_queue.size(), late, search_back, flagged, model.rsync_queue.size(),
        model.watermark_queue.size());
  endfunction

  // Timing branch FIR on directed ticks, then through the signal model with a mains commit
  task automatic test_timing_branch();
    rbl_decimator_model decimator = new();
    sample_t value[NumLeads];
    longint impulse = 64'd1 << 20;

    $display("timing branch: coefficient sums, impulse response and DC");
    check(rbl_decimator_model::timing_table_ok(), "timing branch sets must each sum to 2^20");
    for (int mains = 0; mains < 2; mains++) begin
      decimator.clear();
      for (int t = 0; t < 30; t++) begin
        for (int k = 20; k > 0; k--)
          foreach (decimator.tick_history[lead]) decimator.tick_history[lead][k] = decimator.tick_history[lead][k-1];
        decimator.tick_history[0][0] = (t == 3) ? impulse : 0;
        decimator.tick_history[1][0] = 1000000;
        decimator.tick_history[2][0] = (t == 3) ? -impulse : 0;
        decimator.timing(mains[0], value);
        if (t >= 3 && t <= 23) begin
          check(value[0] == rbl_decimator_model::timing_coefficient(mains[0], t - 3), $sformatf(
                "timing impulse at tap %0d gives %0d, mains %0d", t - 3, value[0], mains));
          check(value[2] == -rbl_decimator_model::timing_coefficient(mains[0], t - 3), "timing negative impulse");
        end else check(value[0] == 0 && value[2] == 0, "timing impulse outside the taps");
        if (t >= 20) check(value[1] == 1000000, $sformatf("timing DC gives %0d", value[1]));
      end
    end

    // Clamp at the rails without a flag
    decimator.clear();
    foreach (decimator.tick_history[lead, k]) decimator.tick_history[lead][k] = (lead == 0) ? 8388607 : -8388608;
    decimator.timing(1'b1, value);
    check(value[0] == 8388607 && value[1] == -8388608, "timing branch clamp");

    // Mains rejection of the 50 Hz set and the delay of ten ticks
    begin
      real worst = 0.0;
      decimator.clear();
      for (int t = 0; t < 200; t++) begin
        for (int k = 20; k > 0; k--)
          foreach (decimator.tick_history[lead]) decimator.tick_history[lead][k] = decimator.tick_history[lead][k-1];
        decimator.tick_history[0][0] = longint'(1.0e6 * $sin(6.283185307179586 * 50.0 * t * 1.0e-3));
        decimator.tick_history[1][0] = longint'(1.0e6 * $sin(6.283185307179586 * 150.0 * t * 1.0e-3));
        decimator.tick_history[2][0] = (t >= 50 && t <= 70) ? longint'(1.0e6 * (1.0 - absolute(t - 60) / 10.0)) : 0;
        decimator.timing(1'b0, value);
        if (t > 25 && absolute(value[0]) > worst) worst = absolute(value[0]);
        if (t > 25 && absolute(value[1]) > worst) worst = absolute(value[1]);
        if (t == 70) check(value[2] > 0, "timing branch delay");
      end
      $display("timing branch: 50 and 150 Hz at 1e6 LSB leave at most %.0f LSB", worst);
      check(worst <= 4.0, "timing branch must reject 50 Hz and its harmonics");
    end

    // Through the signal model: one sample per tick, mains setting from the commit of that tick
    begin
      rbl_signal_model model = new();
      rbl_modulator modulators[3];
      logic [NumLeads-1:0] bits;
      real level[3];
      int checked = 0;
      foreach (modulators[lead]) modulators[lead] = new();
      model.set_run(1'b1);
      for (int n = 0; n < 512 * 60; n++) begin
        foreach (level[lead]) level[lead] = 0.3 * $sin(6.283185307179586 * (2.0 + lead) * n * BitPeriod);
        foreach (bits[lead]) bits[lead] = modulators[lead].step(level[lead]);
        if (n == 512 * 30 + 100) begin
          model.set_cond_select(7'h03);
          model.commit();
        end
        model.push_bits(bits, '0);
      end
      $display("timing branch: %0d timing samples, %0d conditioned ticks", model.timing_queue.size(), model.cond_queue.size());
      check(model.timing_queue.size() == model.cond_queue.size() && model.timing_queue.size() >= 58,
            "timing branch gives one sample per tick");
      foreach (model.timing_queue[i]) begin
        check(model.timing_queue[i].index == model.cond_queue[i].index, "timing sample index");
        check(model.timing_queue[i].mains_60 == (model.timing_queue[i].index >= 30), $sformatf(
              "tick %0d timing mains flag %0d", model.timing_queue[i].index, model.timing_queue[i].mains_60));
        checked++;
      end
      check(checked > 0, "timing branch samples compared");
    end
  endtask

  // Pacer detector rules on hand-built CIC samples
  // Excision model on CIC samples: an exact delay without marks, then a pulse with an overshoot
  task automatic test_excision();
    rbl_excision_model excision = new();
    longint value[NumLeads];
    longint delayed[NumLeads];
    longint history[$];
    longint overshoot = 72820;
    longint worst = 0;
    int worst_sample = 0;
    int mismatches = 0;

    $display("excision: delay of %0d samples without marks", excision.Depth);
    for (int n = 0; n < 400; n++) begin
      foreach (value[lead]) value[lead] = longint'((n * 7919 + lead * 104729) % 400000) - 200000;
      history.push_back(value[0]);
      excision.push(value, '1, 1'b0, 1'b0, 0, 0, delayed);
      if (delayed[0] != ((n >= excision.Depth) ? history[n-excision.Depth] : 0)) mismatches++;
    end
    check(mismatches == 0, $sformatf("excision: %0d words differ from the delayed input", mismatches));

    // Check the table ends against the formulas
    check(excision.factor[0] == longint'($floor($exp(-1.0 / 32.0) * 262144.0 + 0.5)) &&
          excision.factor[63] == longint'($floor($exp(-1.0 / 2048.0) * 262144.0 + 0.5)),
          $sformatf("excision: factors %0d and %0d", excision.factor[0], excision.factor[63]));
    check(excision.sine[0] == 0 && excision.sine[400] == 32767 && excision.sine[800] == 0 && excision.sine[1200] == -32767,
          "excision: sine quarter points");
    foreach (excision.ratio_bound[g, j])
      if (j > 0) check(excision.ratio_bound[g][j] > excision.ratio_bound[g][j-1], "excision: ratio bounds rise");

    // A 40 mV, 1 ms pulse at samples 100 to 115 with a -10 mV overshoot of 4 ms (64 samples), marked with
    // its onset at 100 and its last edge at 116, on a flat baseline of 1,000 LSB
    $display("excision: 40 mV, 1 ms pulse with a -10 mV overshoot of 4 ms");
    excision = new();
    history.delete();
    for (int n = 0; n < 1200; n++) begin
      real level = 1000.0;
      if (n >= 100 && n < 116) level += 291280.0;
      if (n >= 116) level -= real'(overshoot) * $exp(-real'(n - 116) / 64.0);
      foreach (value[lead]) value[lead] = longint'($floor(level + 0.5));
      excision.push(value, '1, n == 106, n == 100 + 36 + 4, 100, 116, delayed);
      if (n >= excision.Depth) begin
        longint error = delayed[0] - 1000;
        if (error < 0) error = -error;
        if (error > worst) begin
          worst = error;
          worst_sample = n - excision.Depth;
        end
      end
    end
    $display("excision: %0d spans, %0d tails, table index %0d, largest error %0d LSB at sample %0d", excision.spans,
             excision.tails, excision.last_index[0], worst, worst_sample);
    check(excision.spans == 1 && excision.tails == 3, "excision: one span and a tail on every lead");
    check(worst * 50 < overshoot, $sformatf("excision: error %0d LSB above 2 %% of the overshoot", worst));

    excision_record();
  endtask

  // Log a long record of pulses, pairs, overshoots, mains, a setting change and an unusable lead, with the
  // model's output, for the independent recomputation in dv/unit/decimator/check_excision_model.py
  task automatic excision_record();
    rbl_excision_model excision = new();
    longint value[NumLeads];
    longint delayed[NumLeads];
    string outdir;
    int log_file;
    int next_pulse = 1000;
    int onset = -1;
    int width = 0;
    int second_width = 0;
    real size[NumLeads];
    real overshoot[NumLeads];
    real tau = 64.0;
    int pulse_end = -1000000;
    int pair_at = -1;
    int open_at[$];
    int close_at[$];
    int close_onset[$];
    int close_edge[$];
    logic [NumLeads-1:0] usable;

    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    log_file = $fopen({outdir, "/excision.log"}, "w");
    check(log_file != 0, "excision: cannot open the record log");
    if (log_file == 0) return;
    $display("excision: record of 60,000 samples in %s/excision.log", outdir);
    for (int n = 0; n < 60000; n++) begin
      bit open_strobe = 1'b0;
      bit close_strobe = 1'b0;
      bit mains_60 = (n >= 30000);

      // Start a pulse, sometimes a second one shortly after the last
      if (n == next_pulse || n == pair_at) begin
        onset = n;
        width = $urandom_range(2, 30);
        second_width = ($urandom_range(3) == 0) ? $urandom_range(2, 9) : 0;
        tau = real'($urandom_range(16, 1600));
        foreach (size[lead]) begin
          size[lead] = real'($urandom_range(20, 300)) * 7282.0 * (($urandom_range(1) == 0) ? 1.0 : -1.0);
          if (lead == 2 && $urandom_range(1) == 0) size[lead] = size[lead] * 0.05;
          overshoot[lead] = ($urandom_range(3) == 0) ? 0.0 : -size[lead] * real'($urandom_range(1, 25)) / 100.0;
          if ($urandom_range(4) == 0) overshoot[lead] = -overshoot[lead];
        end
        pulse_end = onset + width + second_width;
        open_at.push_back(onset + width + 1);
        close_at.push_back(onset + 40);
        close_onset.push_back(onset);
        close_edge.push_back(pulse_end + 1);
        if (n == next_pulse) begin
          pair_at = ($urandom_range(1) == 0) ? n + (($urandom_range(2) != 0) ? $urandom_range(16, 44) : $urandom_range(64, 1280)) : -1;
          next_pulse = n + $urandom_range(1600, 4000);
          if (pair_at >= next_pulse - 200) pair_at = -1;
        end
      end
      if (open_at.size() != 0 && n == open_at[0]) begin
        open_strobe = 1'b1;
        void'(open_at.pop_front());
      end
      if (close_at.size() != 0 && n == close_at[0]) begin
        close_strobe = 1'b1;
        void'(close_at.pop_front());
      end
      usable = (n >= 20000 && n < 24000) ? 3'b101 : 3'b111;

      foreach (value[lead]) begin
        real level = 2200.0 * $sin(6.283185307179586 * (mains_60 ? 60.0 : 50.0) * real'(n) / 16000.0) + 300.0 * real'(lead);
        if (onset >= 0 && n >= onset && n < onset + width) level += size[lead];
        else if (onset >= 0 && n >= onset + width && n < pulse_end) level -= size[lead];
        else if (onset >= 0 && n >= pulse_end) level += overshoot[lead] * $exp(-real'(n - pulse_end) / tau);
        level += real'($urandom_range(400)) - 200.0;
        if (level > 1048576.0) level = 1048576.0;
        if (level < -1048576.0) level = -1048576.0;
        value[lead] = longint'($floor(level));
      end
      excision.mains_60 = mains_60;
      begin
        int span_onset = close_strobe ? close_onset.pop_front() : 0;
        int span_edge = close_strobe ? close_edge.pop_front() : 0;
        excision.push(value, usable, open_strobe, close_strobe, span_onset, span_edge, delayed);
        $fdisplay(log_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", n, value[0], value[1], value[2], usable,
                  open_strobe, close_strobe, span_onset, span_edge, mains_60, delayed[0], delayed[1], delayed[2]);
      end
    end
    $fclose(log_file);
    $display("excision: %0d spans, %0d tails, %0d kept, %0d rejected, %0d early, %0d cleared", excision.spans,
             excision.tails, excision.kept_tails, excision.rejected, excision.early, excision.cleared);
  endtask

  task automatic test_pacer();
    rbl_pacer_model pacer;
    longint value[NumLeads];
    int marks;
    int decided;

    $display("pacer: guard, width limits, hold, gather, leads, rails, windows");

    // Rectangle of 5 samples on lead 0 after the guard
    pacer = new();
    marks = run_pulses(pacer, '{100}, '{5}, 5000, 3'b001, 3'b111, 200);
    check(marks == 1, $sformatf("pacer: one pulse gives %0d marks", marks));
    if (pacer.marks.size() == 1) begin
      check(pacer.marks[0].tick == 1006 && pacer.marks[0].phase == 4 && pacer.marks[0].leads == 3'b001,
            $sformatf("pacer: mark tick %0d phase %0d leads %b", pacer.marks[0].tick, pacer.marks[0].phase, pacer.marks[0].leads));
      check(pacer.blanks[0].energy.first == 1013 && pacer.blanks[0].energy.last == 1036 &&
            pacer.blanks[0].timing.first == 1013 && pacer.blanks[0].timing.last == 1056, "pacer: blanking window");
    end
    check(pacer.count == 1, "pacer: count");
    check(pacer.open_onset == 100 && pacer.span_onset == 100 && pacer.span_edge == 105, $sformatf(
          "pacer: span opened at onset %0d, closed with onset %0d and last edge %0d", pacer.open_onset, pacer.span_onset,
          pacer.span_edge));

    // Guard at the start of a run, and a slope too small
    pacer = new();
    check(run_pulses(pacer, '{40}, '{5}, 5000, 3'b001, 3'b111, 200) == 0, "pacer: guard of 64 samples");
    pacer = new();
    check(run_pulses(pacer, '{100}, '{5}, 2200, 3'b001, 3'b111, 200) == 0, "pacer: slope must exceed the threshold");
    pacer = new();
    check(run_pulses(pacer, '{100}, '{5}, 2201, 3'b001, 3'b111, 200) == 1, "pacer: slope of threshold plus one");

    // Width limits: 36 is the longest, 37 disarms
    pacer = new();
    check(run_pulses(pacer, '{100}, '{36}, 5000, 3'b001, 3'b111, 300) == 1, "pacer: width 36 detected");
    pacer = new();
    check(run_pulses(pacer, '{100}, '{37}, 5000, 3'b001, 3'b111, 300) == 0, "pacer: width 37 rejected");
    pacer = new();
    pacer.width_max = 8'd200;
    check(run_pulses(pacer, '{100}, '{40}, 5000, 3'b001, 3'b111, 300) == 1, "pacer: longest used as 40");
    pacer = new();
    pacer.width_max = 8'd200;
    check(run_pulses(pacer, '{100}, '{41}, 5000, 3'b001, 3'b111, 300) == 0, "pacer: width 41 rejected");
    pacer = new();
    pacer.width_min = 8'd3;
    check(run_pulses(pacer, '{100}, '{2}, 5000, 3'b001, 3'b111, 300) == 0, "pacer: width below the shortest");
    pacer = new();
    pacer.width_min = 8'd3;
    pacer.width_max = 8'd2;
    check(run_pulses(pacer, '{100}, '{3}, 5000, 3'b001, 3'b111, 300) == 0, "pacer: empty width range");

    // Hold: the next pulse arms 49 samples after the first hit at the earliest
    pacer = new();
    check(run_pulses(pacer, '{100, 150}, '{5, 5}, 5000, 3'b001, 3'b111, 300) == 1, "pacer: pulse inside the hold");
    pacer = new();
    check(run_pulses(pacer, '{100, 154}, '{5, 5}, 5000, 3'b001, 3'b111, 300) == 2, "pacer: pulse after the hold");
    if (pacer.blanks.size() == 2)
      check(pacer.blanks[1].energy.first == 1013 && pacer.blanks[1].energy.last == 1039, $sformatf(
            "pacer: overlapping window extended to %0d..%0d", pacer.blanks[1].energy.first, pacer.blanks[1].energy.last));

    // Leads of a gather, earliest onset
    pacer = new();
    marks = run_pulses(pacer, '{100}, '{5}, 5000, 3'b011, 3'b111, 200, 1);
    check(marks == 1 && pacer.marks[0].leads == 3'b011 && pacer.marks[0].phase == 4, "pacer: two leads, one mark");

    // Lead not usable, detector disabled
    pacer = new();
    check(run_pulses(pacer, '{100}, '{5}, 5000, 3'b001, 3'b110, 200) == 0, "pacer: unusable lead");
    pacer = new();
    pacer.enable = 1'b0;
    check(run_pulses(pacer, '{100}, '{5}, 5000, 3'b001, 3'b111, 200) == 0, "pacer: disabled");

    // Rail: a railed run that returns within the longest width is a pulse, its return the trailing edge
    pacer = new();
    marks = run_pulses(pacer, '{100, 180}, '{5, 5}, 600000, 3'b001, 3'b111, 300);
    check(marks == 2, $sformatf("pacer: two railed pulses give %0d marks", marks));
    if (pacer.marks.size() == 2) begin
      check(pacer.marks[0].tick == 1006 && pacer.marks[0].phase == 4 && pacer.marks[1].tick == 1011 &&
            pacer.marks[1].phase == 4 && pacer.marks[1].leads == 3'b001, $sformatf(
            "pacer: railed marks at tick %0d phase %0d and tick %0d phase %0d", pacer.marks[0].tick,
            pacer.marks[0].phase, pacer.marks[1].tick, pacer.marks[1].phase));
      check(pacer.blanks[1].energy.first == 1013 && pacer.blanks[1].energy.last == 1041 &&
            pacer.blanks[1].timing.first == 1013 && pacer.blanks[1].timing.last == 1061, "pacer: railed windows merged");
      check(pacer.span_onset == 180 && pacer.span_edge == 185, $sformatf("pacer: railed span onset %0d, last edge %0d",
            pacer.span_onset, pacer.span_edge));
    end
    pacer = new();
    check(run_pulses(pacer, '{100, 180}, '{5, 5}, 510000, 3'b001, 3'b111, 300) == 2, "pacer: pulse just below the rail");
    pacer = new();
    check(run_pulses(pacer, '{100}, '{36}, -600000, 3'b001, 3'b111, 300) == 1, "pacer: low rail of the longest width");
    pacer = new();
    check(run_pulses(pacer, '{100}, '{37}, 600000, 3'b001, 3'b111, 300) == 0, "pacer: rail one past the longest width");

    // Guard after a long rail: the lead is back in use 65 samples after its last railed sample
    pacer = new();
    check(run_pulses(pacer, '{100, 200}, '{37, 5}, 600000, 3'b001, 3'b111, 300) == 0, "pacer: pulse inside the rail guard");
    pacer = new();
    check(run_pulses(pacer, '{100, 201}, '{37, 5}, 600000, 3'b001, 3'b111, 300) == 1, "pacer: pulse after the rail guard");

    // Decision: the mark is final the longest width and four samples after its onset
    pacer = new();
    decided = -1;
    for (int n = 0; n < 200; n++) begin
      foreach (value[lead]) value[lead] = (lead == 0 && n >= 100 && n < 105) ? 5000 : 0;
      if (pacer.push(value, tick_t'(1000 + n / 16), 3'b111) && decided < 0) decided = n;
    end
    check(decided == 140, $sformatf("pacer: mark decided at sample %0d", decided));

    // Rail flip: a lead still railed at the decision leaves the mark, an empty mark is dropped
    pacer = new();
    marks = run_levels(pacer, '{'{0, 100, 120, 600000}, '{0, 120, 150, -600000}}, 300);
    check(marks == 0 && pacer.count == 0 && pacer.blanks.size() == 0, $sformatf(
          "pacer: rail flip alone gives %0d marks", marks));
    pacer = new();
    marks = run_levels(pacer, '{'{0, 100, 120, 600000}, '{0, 120, 150, -600000}, '{1, 100, 120, 5000}}, 300);
    check(marks == 1, $sformatf("pacer: rail flip with a copy gives %0d marks", marks));
    if (pacer.marks.size() == 1)
      check(pacer.marks[0].leads == 3'b010 && pacer.marks[0].tick == 1006 && pacer.marks[0].phase == 4,
            $sformatf("pacer: rail flip mark leads %b tick %0d phase %0d", pacer.marks[0].leads,
                      pacer.marks[0].tick, pacer.marks[0].phase));

    // Hold: a return inside the span reloads it, one after the decision does not
    pacer = new();
    marks = run_levels(pacer, '{'{0, 100, 110, 600000}, '{2, 120, 125, 600000}, '{0, 170, 175, 5000}}, 300);
    check(marks == 1, $sformatf("pacer: pulse after a return in the span gives %0d marks", marks - 1));
    pacer = new();
    marks = run_levels(pacer, '{'{0, 100, 110, 600000}, '{2, 120, 146, 600000}, '{0, 170, 175, 5000}}, 300);
    check(marks == 2, $sformatf("pacer: pulse after a return past the decision gives %0d marks", marks - 1));
  endtask

  // Drive level segments (lead, first sample, sample after the last, value); returns the mark count
  function automatic int run_levels(rbl_pacer_model pacer, longint segments[$][4], int samples);
    longint value[NumLeads];
    int marks = 0;
    for (int n = 0; n < samples; n++) begin
      foreach (value[lead]) value[lead] = 0;
      foreach (segments[index])
        if (n >= segments[index][1] && n < segments[index][2]) value[segments[index][0]] = segments[index][3];
      if (pacer.push(value, tick_t'(1000 + n / 16), 3'b111)) marks++;
    end
    return marks;
  endfunction

  // Drive rectangle pulses on some leads, lead 1 one sample late when asked; returns the mark count
  function automatic int run_pulses(rbl_pacer_model pacer, int starts[$], int widths[$], longint height,
                                    logic [NumLeads-1:0] leads, logic [NumLeads-1:0] usable, int samples,
                                    int lag = 0);
    longint value[NumLeads];
    int marks = 0;
    for (int n = 0; n < samples; n++) begin
      foreach (value[lead]) begin
        int shift = (lead == 1) ? lag : 0;
        value[lead] = 0;
        foreach (starts[p])
          if (leads[lead] && n >= starts[p] + shift && n < starts[p] + shift + widths[p]) value[lead] = height;
      end
      if (pacer.push(value, tick_t'(1000 + n / 16), usable)) marks++;
    end
    return marks;
  endfunction

  // Mixed source: apex placement, shapes and spikes
  task automatic test_ecg_mixed();
    rbl_ecg_mixed source = new();
    rbl_ecg_mixed::shape_e shapes[$];
    real apexes[$];
    int ok;
    real worst = 0.0;

    ok = source.randomize() with {clean == 1; fixed_bpm == 0; mean_rr_ms inside {[600:900]};};
    check(ok, "mixed source randomize failed");
    source.wide_share = 200;
    source.ventricular_share = 200;
    source.biphasic_share = 300;
    source.paced_share = 100;
    source.no_capture_share = 30;
    source.on_t_share = 30;
    source.refractory_share = 30;
    source.plan(60.0);
    source.r_peaks(apexes, 60.0);
    source.beat_shapes(shapes, 60.0);
    $display("ecg mixed: %s", source.summary());
    check(apexes.size() == shapes.size() && apexes.size() > 50, "mixed source beat count");

    // The apex is the largest value of the R wave's sign on its largest lead
    foreach (apexes[i]) begin
      int strongest = 0;
      real sign;
      real at_apex;
      for (int lead = 1; lead < 3; lead++)
        if (absolute(source.beats[i].waves[0].amplitude[lead]) > absolute(source.beats[i].waves[0].amplitude[strongest])) strongest = lead;
      sign = (source.beats[i].waves[0].amplitude[strongest] < 0.0) ? -1.0 : 1.0;
      at_apex = sign * source.clean_value(strongest, i, apexes[i]);
      for (int step = -50; step <= 50; step++) begin
        real time_s = apexes[i] + step * 2.0e-4;
        if (absolute(time_s - source.beats[i].waves[0].center) > 1.2 * source.beats[i].waves[0].sigma) continue;
        if (sign * source.clean_value(strongest, i, time_s) > at_apex + 1.0e-9) begin
          check(1'b0, $sformatf("mixed source beat %0d apex at %.4f s is not the largest", i, apexes[i]));
          break;
        end
      end
      if (absolute(apexes[i] - source.beats[i].waves[0].center) > worst) worst = absolute(apexes[i] - source.beats[i].waves[0].center);
      if (i > 0) check(apexes[i] - apexes[i-1] > 0.2, "mixed source RR below 200 ms");
    end
    $display("ecg mixed: %0d beats, apex at most %.2f ms from the R wave centre", apexes.size(), worst * 1.0e3);

    // Spikes: widths, amplitudes and charge of the recharge tail
    foreach (source.spikes[i]) begin
      real largest = 0.0;
      foreach (source.spikes[i].amplitude[lead])
        if (absolute(source.spikes[i].amplitude[lead]) > largest) largest = absolute(source.spikes[i].amplitude[lead]);
      check(source.spikes[i].width >= 0.99e-4 && source.spikes[i].width <= 2.0e-3, "mixed source spike width");
      check(largest >= source.scale(source.spike_min_uv) * 0.999 && largest <= source.scale(source.spike_max_uv) * 1.001,
            $sformatf("mixed source spike amplitude %.4f", largest));
    end
    check(source.spikes.size() > 5, "mixed source gave too few spikes");
  endtask

  // Spikes through the modulators and the pacer model: one mark per spike, none elsewhere
  task automatic test_pacer_chain();
    rbl_ecg_mixed source = new();
    rbl_signal_model model = new();
    rbl_modulator modulators[3];
    real value[3];
    logic [NumLeads-1:0] bits;
    int seconds = 30;
    int missed;
    int false_marks;
    int ok;

    void'($value$plusargs("seconds=%d", seconds));
    ok = source.randomize() with {clean == 0; noise_uv <= 20; mains_uv <= 100; fixed_bpm == 0;};
    check(ok, "mixed source randomize failed");
    source.paced_share = 400;
    source.no_capture_share = 50;
    source.on_t_share = 60;
    source.refractory_share = 60;
    source.spike_min_uv = 1250.0;
    void'($value$plusargs("paced=%d", source.paced_share));
    source.plan(seconds);
    if (!$test$plusargs("quiet")) begin
      source.add_noise_burst(0, 5.0, 7.0, 100.0);
      source.add_noise_burst(1, 12.0, 13.5, 100.0);
      source.set_lead_off(2, 20.0, 1.0, 20.6);
    end else source.spikes.delete();
    $display("pacer chain: %s", source.describe());
    $display("pacer chain: %s", source.summary());
    foreach (modulators[lead]) modulators[lead] = new();
    model.set_run(1'b1);
    for (longint n = 0; n < longint'(seconds) * 512000; n++) begin
      source.sample(n * BitPeriod, value);
      foreach (value[lead]) bits[lead] = modulators[lead].step(value[lead]);
      model.push_bits(bits, '0);
      if (n % 2560000 == 0) begin
        $display("pacer chain: %0d s, %0d marks", n / 512000, model.mark_queue.size());
        $fflush();
      end
    end
    foreach (source.spikes[i])
      $display("pacer chain: spike at %.4f s, %.3f ms, %.0f uV, tail %0d, kind %0d", source.spikes[i].start,
               source.spikes[i].width * 1.0e3, largest_uv(source, i), source.spikes[i].tail[0] != 0.0, source.spikes[i].kind);
    foreach (model.mark_queue[i])
      $display("pacer chain: mark at tick %0d phase %0d (%.4f s), leads %b", model.mark_queue[i].tick,
               model.mark_queue[i].phase, mark_time(model.mark_queue[i]), model.mark_queue[i].leads);
    score_marks(source, model.mark_queue, 0.0, seconds - 0.1, missed, false_marks);
    check(missed == 0 && false_marks == 0, $sformatf("pacer chain: %0d missed and %0d false marks", missed, false_marks));
  endtask

  // Match marks to spikes: the onset lies within 0.5 ms before to 0.6 ms after the spike start
  function automatic void score_marks(rbl_ecg_mixed source, pacer_mark_t marks[$], real from_s, real until_s,
                                      output int missed, output int false_marks);
    bit used[];
    int matched = 0;
    used = new[marks.size()];
    missed = 0;
    false_marks = 0;
    foreach (source.spikes[i]) begin
      int found = -1;
      if (source.spikes[i].start < from_s || source.spikes[i].start > until_s) continue;
      foreach (marks[m]) begin
        real onset = mark_time(marks[m]);
        if (!used[m] && onset >= source.spikes[i].start - 0.5e-3 && onset <= source.spikes[i].start + 0.6e-3) begin
          found = m;
          break;
        end
      end
      if (found >= 0) begin
        used[found] = 1'b1;
        matched++;
      end else begin
        missed++;
        $display("pacer: missed spike at %.4f s, width %.3f ms, %.0f uV on the largest lead, kind %0d", source.spikes[i].start,
                 source.spikes[i].width * 1.0e3, largest_uv(source, i), source.spikes[i].kind);
      end
    end
    foreach (marks[m])
      if (!used[m] && mark_time(marks[m]) >= from_s && mark_time(marks[m]) <= until_s) begin
        false_marks++;
        $display("pacer: false mark at tick %0d phase %0d (%.4f s), leads %b", marks[m].tick, marks[m].phase,
                 mark_time(marks[m]), marks[m].leads);
      end
    $display("pacer: %0d spikes marked, %0d missed, %0d false marks", matched, missed, false_marks);
  endfunction

  // Input time of a mark's onset sample: the CIC sample ends at bit 32 n + 31 and is centred 62 bits earlier
  function automatic real mark_time(pacer_mark_t mark);
    return ((32.0 * (16.0 * mark.tick + mark.phase) + 31.0 - 62.0)) * BitPeriod;
  endfunction

  function automatic real largest_uv(rbl_ecg_mixed source, int index);
    real largest = 0.0;
    foreach (source.spikes[index].amplitude[lead])
      if (absolute(source.spikes[index].amplitude[lead]) > largest) largest = absolute(source.spikes[index].amplitude[lead]);
    return largest * source.millivolts_per_full_scale * 1.0e3;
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
    if (test_name == "timing_branch" || test_name == "all") test_timing_branch();
    if (test_name == "pacer" || test_name == "all") test_pacer();
    if (test_name == "excision" || test_name == "all") test_excision();
    if (test_name == "ecg_mixed" || test_name == "all") test_ecg_mixed();
    if (test_name == "pacer_chain") test_pacer_chain();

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
