// Signal path against the signal model

module tb_signal_path;
  import rbl_pkg::*;

  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_signal_model.svh"

  localparam real BitPeriod = 1.0 / 512000.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #61ns clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Register values driven straight into the units
  logic run = 1'b0;
  logic clear = 1'b0;
  tick_t timebase;
  logic [6:0] select = 7'h01;
  logic select_write = 1'b0;
  logic [7:0] coef_index = '0;
  logic [31:0] coef_data = '0;
  logic coef_write = 1'b0;
  logic commit = 1'b0;
  logic [3:0] beat_shift = 4'd8;
  logic [7:0] debounce = 8'd16;
  logic [15:0] run_limit = 16'd64;
  logic [23:0] flat_threshold = 24'h002000;
  logic [31:0] noise_threshold = 32'h0006_0000;
  logic [NumLeads-1:0] lead_enable = '1;
  logic [5:0] rsync_delay = 6'd24;
  logic [7:0] rsync_width = 8'd10;
  logic [11:0] refractory = 12'd200;
  logic [11:0] pause = 12'd2000;

  // Unit connections as in rbl_top
  logic mod_clk;
  logic [NumLeads-1:0] mod_data = '0;
  logic [NumLeads-1:0] lead_off = '0;
  logic mod_bit_valid;
  logic [NumLeads-1:0] mod_bit;
  logic cic_valid;
  cic_sample_t cic_sample;
  logic dec_valid;
  dec_sample_t dec_sample;
  logic commit_pending;
  logic [31:0] coef_read;
  logic committed;
  logic cond_valid;
  cond_sample_t cond_sample;
  logic tick_valid;
  tick_bus_t tick;
  logic [NumLeads-1:0] usable;
  logic fiducial_valid;
  fiducial_t fiducial;
  tick_t watermark;
  logic rsync;
  logic [15:0] search_back_count;
  logic [15:0] search_back_drop_count;
  logic search_back_drop;

  rbl_decimator u_decimator (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .clear_i        (clear),
    .run_i          (run),
    .mod_clk_o      (mod_clk),
    .mod_data_i     (mod_data),
    .mod_bit_valid_o(mod_bit_valid),
    .mod_bit_o      (mod_bit),
    .cic_valid_o    (cic_valid),
    .cic_o          (cic_sample),
    .sample_valid_o (dec_valid),
    .sample_o       (dec_sample)
  );

  rbl_cond_engine u_cond_engine (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .clear_i         (clear),
    .timebase_i      (timebase),
    .select_i        (select),
    .select_write_i  (select_write),
    .coef_index_i    (coef_index),
    .coef_data_i     (coef_data),
    .coef_write_i    (coef_write),
    .commit_i        (commit),
    .beat_shift_i    (beat_shift),
    .commit_pending_o(commit_pending),
    .coef_data_o     (coef_read),
    .committed_o     (committed),
    .in_valid_i      (dec_valid),
    .in_i            (dec_sample),
    .out_valid_o     (cond_valid),
    .out_o           (cond_sample)
  );

  rbl_signal_quality u_signal_quality (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .clear_i          (clear),
    .lead_off_i       (lead_off),
    .mod_bit_valid_i  (mod_bit_valid),
    .mod_bit_i        (mod_bit),
    .debounce_i       (debounce),
    .run_limit_i      (run_limit),
    .flat_threshold_i (flat_threshold),
    .noise_threshold_i(noise_threshold),
    .in_valid_i       (cond_valid),
    .in_i             (cond_sample),
    .tick_valid_o     (tick_valid),
    .tick_o           (tick),
    .usable_o         (usable)
  );

  rbl_qrs_detector u_qrs_detector (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .clear_i                 (clear),
    .tick_valid_i            (tick_valid),
    .tick_i                  (tick),
    .usable_i                (usable),
    .blank_i                 (1'b0),
    .lead_enable_i           (lead_enable),
    .rsync_delay_i           (rsync_delay),
    .rsync_width_i           (rsync_width),
    .refractory_i            (refractory),
    .pause_i                 (pause),
    .fiducial_valid_o        (fiducial_valid),
    .fiducial_o              (fiducial),
    .watermark_o             (watermark),
    .rsync_o                 (rsync),
    .search_back_count_o     (search_back_count),
    .search_back_drop_count_o(search_back_drop_count),
    .search_back_drop_o      (search_back_drop)
  );

  // Timebase holds the new tick's index in the strobe cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timebase <= '0;
    else if (dec_valid) timebase <= timebase + 1;
  end

  // Stimulus objects
  rbl_ecg_source source;
  rbl_modulator modulators[NumLeads];
  rbl_signal_model model;
  longint bit_count = 0;
  logic [NumLeads-1:0] driven[$];
  logic [NumLeads-1:0] lead_off_history[3];

  // Mismatch reporting
  int unsigned errors = 0;
  int unsigned printed[string];
  int unsigned compared[string];

  function void fail(string category, string message);
    errors++;
    if (!printed.exists(category)) printed[category] = 0;
    printed[category]++;
    if (printed[category] <= 8) $display("[cycle %0d] MISMATCH %s: %s", cycle, category, message);
    else if (printed[category] == 9) $display("[cycle %0d] MISMATCH %s: further mismatches not printed", cycle, category);
  endfunction

  function void count(string category);
    if (!compared.exists(category)) compared[category] = 0;
    compared[category]++;
  endfunction

  // Drive the modulators just after each rising edge of mod_clk_o
  logic mod_clk_previous = 1'b0;
  always @(posedge clk) begin
    if (rst_n && mod_clk && !mod_clk_previous && source != null) begin
      real value[3];
      real time_s;
      logic [NumLeads-1:0] bits;
      time_s = bit_count * BitPeriod;
      source.sample(time_s, value);
      foreach (modulators[lead]) bits[lead] = modulators[lead].step(value[lead]);
      foreach (lead_off[lead]) lead_off[lead] <= source.lead_off(lead, time_s);
      mod_data <= bits;
      driven.push_back(bits);
      bit_count++;
    end
    mod_clk_previous <= rst_n ? mod_clk : 1'b0;
  end

  // Compare every unit output with the model
  tick_t last_tick_index;
  longint strobe_cycles[$];
  logic rsync_previous = 1'b0;
  tick_t watermark_previous = '0;

  always @(negedge clk) if (rst_n && model != null) begin
    logic [NumLeads-1:0] sampled_lead_off;

    // Track the synchronizer view of lead_off_i
    sampled_lead_off = lead_off_history[1];
    lead_off_history[2] = lead_off_history[1];
    lead_off_history[1] = lead_off_history[0];
    lead_off_history[0] = lead_off;

    if (clear) begin
      model.reset(1'b1);
      strobe_cycles.delete();
    end

    // Captured bits
    if (mod_bit_valid) begin
      logic [NumLeads-1:0] bits;
      count("capture");
      if (driven.size() == 0) begin
        fail("capture", "mod_bit_valid_o with no bit driven");
        bits = mod_bit;
      end else begin
        bits = driven.pop_front();
        if (mod_bit !== bits) fail("capture", $sformatf("captured %b, driven %b", mod_bit, bits));
      end
      if (model.run != run) model.set_run(run);
      if (!clear) model.push_bits(bits, lead_off);
    end

    // Conditioning latency
    if (dec_valid) strobe_cycles.push_back(cycle);
    if (cond_valid) begin
      count("latency");
      if (strobe_cycles.size() == 0 || cycle - strobe_cycles.pop_front() != 120)
        fail("latency", "out_valid_o not exactly 120 cycles after in_valid_i");
    end

    // Conditioned samples
    if (cond_valid) begin
      cond_sample_t expected;
      count("cond");
      if (!clear) model.quality_strobe(sampled_lead_off);
      if (model.cond_queue.size() == 0) begin
        fail("cond", $sformatf("unexpected conditioned sample for tick %0d", cond_sample.index));
      end else begin
        expected = model.cond_queue.pop_front();
        if (cond_sample !== expected)
          fail("cond", $sformatf("tick %0d: expected %0d/%0d/%0d beat %0d/%0d/%0d sat %b, got tick %0d %0d/%0d/%0d beat %0d/%0d/%0d sat %b",
               expected.index, expected.sample[0], expected.sample[1], expected.sample[2],
               expected.beat_sample[0], expected.beat_sample[1], expected.beat_sample[2], expected.saturated,
               cond_sample.index, cond_sample.sample[0], cond_sample.sample[1], cond_sample.sample[2],
               cond_sample.beat_sample[0], cond_sample.beat_sample[1], cond_sample.beat_sample[2],
               cond_sample.saturated));
      end
    end

    // Tick bus and usable leads
    if (tick_valid) begin
      tick_bus_t expected;
      logic [NumLeads-1:0] expected_usable;
      count("tick");
      last_tick_index = tick.index;
      if (model.tick_queue.size() == 0) begin
        fail("tick", $sformatf("unexpected tick bus entry %0d", tick.index));
      end else begin
        expected = model.tick_queue.pop_front();
        expected_usable = model.usable_queue.pop_front();
        foreach (expected.quality[lead]) begin
          if (expected.quality[lead].lead_off) count("lead-off flag");
          if (expected.quality[lead].saturation) count("saturation flag");
          if (expected.quality[lead].flat) count("flat flag");
          if (expected.quality[lead].noise) count("noise flag");
        end
        if (tick !== expected)
          fail("tick", $sformatf("tick %0d: expected quality %03h, got tick %0d quality %03h",
               expected.index, expected.quality, tick.index, tick.quality));
        if (usable !== expected_usable)
          fail("usable", $sformatf("tick %0d: expected usable %b, got %b", expected.index, expected_usable, usable));
      end
    end

    // Fiducials and watermark
    if (fiducial_valid) begin
      fiducial_t expected;
      count("fiducial");
      if (model.fiducial_queue.size() == 0) begin
        fail("fiducial", $sformatf("unexpected fiducial %0d", fiducial.tick));
      end else begin
        expected = model.fiducial_queue.pop_front();
        void'(model.decision_queue.pop_front());
        if (expected.late) count("late fiducial");
        if (expected.search_back) count("search-back fiducial");
        if (fiducial !== expected)
          fail("fiducial", $sformatf("expected tick %0d sb %b late %b, got tick %0d sb %b late %b",
               expected.tick, expected.search_back, expected.late, fiducial.tick, fiducial.search_back, fiducial.late));
      end
    end
    if (watermark !== watermark_previous) begin
      count("watermark");
      if (model.watermark_queue.size() == 0) begin
        fail("watermark", $sformatf("unexpected watermark %0d", watermark));
      end else begin
        rbl_signal_model::watermark_t expected;
        expected = model.watermark_queue.pop_front();
        if (watermark !== expected.watermark)
          fail("watermark", $sformatf("expected %0d, got %0d", expected.watermark, watermark));
      end
      watermark_previous = watermark;
    end

    // R-sync pulse starts
    if (rsync === 1'b1 && rsync_previous !== 1'b1) begin
      count("rsync");
      if (model.rsync_queue.size() == 0) begin
        fail("rsync", $sformatf("unexpected R-sync pulse at tick %0d", last_tick_index));
      end else begin
        tick_t expected;
        expected = model.rsync_queue.pop_front();
        if (last_tick_index != expected)
          fail("rsync", $sformatf("expected R-sync at tick %0d, rose at tick %0d", expected, last_tick_index));
      end
    end
    rsync_previous = rsync;
  end

  // Run one record
  task automatic run_record(real seconds);
    longint cycles = longint'(seconds * 8192000.0);
    longint report = 8192000 * 2;
    for (longint i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i % report == 0)
        $display("[cycle %0d] %.1f s, %0d ticks, %0d fiducials, %0d mismatches", cycle, i / 8192000.0,
                 compared.exists("tick") ? compared["tick"] : 0,
                 compared.exists("fiducial") ? compared["fiducial"] : 0, errors);
    end
  endtask

  initial begin
    string test_name;
    real seconds = 12.0;
    int ok;
    logic [7:0] new_debounce;
    logic [15:0] new_run_limit;
    logic [23:0] new_flat;
    logic [31:0] new_noise;

    if (!$value$plusargs("test=%s", test_name)) test_name = "ecg";
    void'($value$plusargs("seconds=%f", seconds));
    $display("tb_signal_path: test %s, %.1f s", test_name, seconds);

    source = new();
    foreach (modulators[lead]) modulators[lead] = new();
    model = new();
    model.quality_on_strobe = 1'b1;
    void'($value$plusargs("trace_from=%d", model.qrs.trace_from));
    void'($value$plusargs("trace_to=%d", model.qrs.trace_to));

    case (test_name)
      "ecg": ok = source.randomize() with {clean == 0; pacer_permille == 0;};
      "lead_off", "quality": ok = source.randomize() with {clean == 0; pacer_permille == 0; fixed_bpm == 60;};
      "detector": ok = source.randomize() with {clean == 0; pacer_permille == 0; fixed_bpm == 30;};
      default: ok = source.randomize() with {clean == 1;};
    endcase
    if (!ok) fail("setup", "ecg source randomize failed");
    $display("tb_signal_path: %s", source.describe());

    // Rail lead 1 for 0.8 s, lead 2 for 50 ms, then lead 0 for good
    if (test_name == "lead_off") begin
      source.set_lead_off(1, seconds * 0.5, 1.0, seconds * 0.5 + 0.8);
      source.set_lead_off(2, seconds * 0.75, -1.0, seconds * 0.75 + 0.05);
      source.set_lead_off(0, seconds * 0.9, 1.0, -1.0);
    end

    // Tighten the quality limits and add comparator glitches around the debounce length
    if (test_name == "quality") begin
      debounce = 8'd3;
      run_limit = 16'd10;
      flat_threshold = 24'd150000;
      noise_threshold = 32'd100000;
      model.set_lead_off_debounce(debounce);
      model.set_run_limit(run_limit);
      model.set_flat_threshold(flat_threshold);
      model.set_noise_threshold(noise_threshold);
      source.add_noise_burst(2, seconds * 0.3, seconds * 0.6, 400.0);
      source.add_noise_burst(0, seconds * 0.5, seconds * 0.7, 150.0);
      for (int glitch = 0; glitch < 8; glitch++)
        source.add_comparator_glitch(glitch % 3, seconds * 0.2 + glitch * 0.05,
                                     seconds * 0.2 + glitch * 0.05 + (1 + glitch) * 0.001);
    end

    // Clamped detector registers, one lead left out and a short pause
    if (test_name == "detector") begin
      rsync_delay = 6'd40;
      rsync_width = 8'd0;
      refractory = 12'd100;
      pause = 12'd300;
      lead_enable = 3'b110;
      model.set_rsync_delay(rsync_delay);
      model.set_rsync_width(rsync_width);
      model.set_refractory(refractory);
      model.set_pause(pause);
      model.set_lead_enable(lead_enable);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    run <= 1'b1;

    case (test_name)
      "commit": begin
        run_record(seconds * 0.5);
        $display("tb_signal_path: select 0x06 and commit");
        @(posedge clk);
        select <= 7'h06;
        select_write <= 1'b1;
        model.set_cond_select(7'h06);
        @(posedge clk);
        select_write <= 1'b0;
        run_record(0.1);
        commit <= 1'b1;
        model.commit();
        @(posedge clk);
        commit <= 1'b0;
        run_record(0.3);
        $display("tb_signal_path: write the low-pass a2 and commit");
        coef_index <= 8'd17;
        coef_data <= 32'h000B_0502;
        coef_write <= 1'b1;
        model.write_coefficient(8'd17, 32'h000B_0502);
        @(posedge clk);
        coef_write <= 1'b0;
        run_record(0.1);
        commit <= 1'b1;
        model.commit();
        @(posedge clk);
        commit <= 1'b0;
        run_record(0.2);
        $display("tb_signal_path: beat shift 0, then 15");
        beat_shift <= 4'd0;
        model.set_beat_shift(4'd0);
        run_record(0.1);
        beat_shift <= 4'd15;
        model.set_beat_shift(4'd15);
        run_record(seconds * 0.5 - 0.8);
      end
      "clear": begin
        run_record(seconds * 0.4);
        $display("tb_signal_path: soft reset clear pulse");
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        run_record(seconds * 0.6);
      end
      "quality": begin
        for (int step = 0; step < int'(seconds * 4.0); step++) begin
          run_record(0.25);

          // Move every limit, so flags change in both directions
          new_debounce = 8'($urandom_range(6));
          new_run_limit = 16'($urandom_range(6, 2));
          new_flat = 24'($urandom_range(400000, 20000));
          new_noise = $urandom_range(150000, 5000);
          debounce <= new_debounce;
          run_limit <= new_run_limit;
          flat_threshold <= new_flat;
          noise_threshold <= new_noise;
          model.set_lead_off_debounce(new_debounce);
          model.set_run_limit(new_run_limit);
          model.set_flat_threshold(new_flat);
          model.set_noise_threshold(new_noise);
          $display("tb_signal_path: debounce %0d, run limit %0d, flat threshold %0d, noise threshold %0d",
                   new_debounce, new_run_limit, new_flat, new_noise);
        end
      end
      "run": begin
        run_record(seconds * 0.6);
        $display("tb_signal_path: RUN low for 0.2 s");
        run <= 1'b0;
        run_record(0.2);
        run <= 1'b1;
        run_record(seconds * 0.4 - 0.2);
      end
      default: run_record(seconds);
    endcase

    foreach (compared[category]) $display("tb_signal_path: %0d %s compared", compared[category], category);
    if (!compared.exists("cond") || !compared.exists("tick")) fail("setup", "nothing was compared");
    if (model.fiducial_queue.size() > 1) fail("fiducial", $sformatf("%0d expected fiducials never came", model.fiducial_queue.size()));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
