// Signal path against the signal model

module tb_signal_path;
  import rbl_pkg::*;

  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_ecg_mixed.svh"
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_pacer_model.svh"
  `include "rbl_excision_model.svh"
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
  logic [2*NumLeads-1:0] polarity_mode = '0;
  logic [5:0] rsync_delay = 6'd25;
  logic [7:0] rsync_width = 8'd10;
  logic [11:0] refractory = 12'd200;
  logic [11:0] pause = 12'd2000;
  logic [11:0] learn_ticks = 12'd2560;
  logic [7:0] join_quiet = 8'd64;
  logic pacer_enable = PacerEnableDefault;
  logic [15:0] pacer_slope = PacerSlopeDefault;
  logic [7:0] pacer_width_min = PacerWidthMinDefault;
  logic [7:0] pacer_width_max = PacerWidthMaxDefault;
  logic [7:0] pacer_blank = PacerBlankDefault;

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
  logic mains_60;
  logic timing_valid;
  sample_t [NumLeads-1:0] timing_sample;
  logic timing_mains_60;
  logic mark_valid;
  pacer_mark_t mark;
  logic blank_valid;
  blank_t blank;
  logic [31:0] pacer_count;
  logic commit_pending;
  logic [31:0] coef_read;
  logic committed;
  logic cond_valid;
  cond_sample_t cond_sample;
  logic tick_valid;
  tick_bus_t tick;
  logic [NumLeads-1:0] usable;
  pacer_span_t span;
  logic [NumLeads-1:0] restore;
  logic [NumLeads-1:0][7:0] restore_count;
  logic [NumLeads-1:0] joined;
  logic [15:0] late_count;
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
    .sample_o       (dec_sample),
    .mains_60_i       (mains_60),
    .usable_i         (usable),
    .span_i           (span),
    .timing_valid_o   (timing_valid),
    .timing_o         (timing_sample),
    .timing_mains_60_o(timing_mains_60)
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
    .mains_60_o      (mains_60),
    .in_valid_i      (dec_valid),
    .in_i            (dec_sample),
    .restore_i       (restore),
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
    .usable_o         (usable),
    .restore_o        (restore),
    .restore_count_o  (restore_count)
  );

  rbl_pacer_detector u_pacer_detector (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .clear_i          (clear),
    .run_i            (run),
    .enable_i         (pacer_enable),
    .slope_threshold_i(pacer_slope),
    .width_min_i      (pacer_width_min),
    .width_max_i      (pacer_width_max),
    .blank_length_i   (pacer_blank),
    .timebase_i       (timebase),
    .cic_valid_i      (cic_valid),
    .cic_i            (cic_sample),
    .usable_i         (usable),
    .lead_enable_i    (lead_enable),
    .mark_valid_o     (mark_valid),
    .mark_o           (mark),
    .blank_valid_o    (blank_valid),
    .blank_o          (blank),
    .count_o          (pacer_count),
    .span_o           (span)
  );

  rbl_qrs_detector u_qrs_detector (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .clear_i                 (clear),
    .timing_valid_i          (timing_valid),
    .timing_i                (timing_sample),
    .timing_mains_60_i       (timing_mains_60),
    .tick_valid_i            (tick_valid),
    .tick_i                  (tick),
    .usable_i                (usable),
    .blank_valid_i           (blank_valid),
    .blank_i                 (blank),
    .lead_enable_i           (lead_enable),
    .polarity_mode_i         (polarity_mode),
    .rsync_delay_i           (rsync_delay),
    .rsync_width_i           (rsync_width),
    .refractory_i            (refractory),
    .pause_i                 (pause),
    .learn_ticks_i           (learn_ticks),
    .join_quiet_i            (join_quiet),
    .fiducial_valid_o        (fiducial_valid),
    .fiducial_o              (fiducial),
    .watermark_o             (watermark),
    .rsync_o                 (rsync),
    .search_back_count_o     (search_back_count),
    .search_back_drop_count_o(search_back_drop_count),
    .search_back_drop_o      (search_back_drop),
    .joined_o                (joined),
    .late_count_o            (late_count)
  );

  // Timebase holds the new tick's index in the strobe cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timebase <= '0;
    else if (dec_valid) timebase <= timebase + 1;
  end

  // Stimulus objects
  rbl_ecg_mixed source;
  rbl_modulator modulators[NumLeads];
  rbl_signal_model model;
  longint bit_count = 0;
  longint first_bit_cycle = -1;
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

  // Bit patterns of period 32 per lead, each moving from its old to its new level at a set cycle
  bit pattern_mode = 1'b0;
  logic [31:0] pattern_old[NumLeads];
  logic [31:0] pattern_new[NumLeads];
  longint pattern_switch[NumLeads] = '{default: 0};
  longint off_cycle = 0;
  longint release_cycle = 64'h7FFF_FFFF_FFFF_FFFF;

  // Spread the ones of a level evenly over the period, so no run builds up
  function automatic logic [31:0] level_pattern(int unsigned ones);
    logic [31:0] pattern;
    for (int position = 0; position < 32; position++) pattern[position] = (position * ones) % 32 < ones;
    return pattern;
  endfunction

  // Hold leads 1 and 2 off between off_cycle and release_cycle, lead 0 never
  always @(posedge clk)
    if (pattern_mode)
      foreach (lead_off[lead]) lead_off[lead] <= lead != 0 && cycle + 1 >= off_cycle && cycle + 1 < release_cycle;

  // Drive the modulators just after each rising edge of mod_clk_o
  logic mod_clk_previous = 1'b0;
  always @(posedge clk) begin
    if (rst_n && mod_clk && !mod_clk_previous && source != null) begin
      real value[3];
      real time_s;
      logic [NumLeads-1:0] bits;
      logic [31:0] pattern;
      time_s = bit_count * BitPeriod;
      if (first_bit_cycle < 0) first_bit_cycle = cycle;
      if (pattern_mode) begin
        foreach (bits[lead]) begin
          pattern = cycle + 1 >= pattern_switch[lead] ? pattern_new[lead] : pattern_old[lead];
          bits[lead] = pattern[bit_count % 32];
        end
      end else begin
        source.sample(time_s, value);
        foreach (modulators[lead]) bits[lead] = modulators[lead].step(value[lead]);
        foreach (lead_off[lead]) lead_off[lead] <= source.lead_off(lead, time_s);
      end
      mod_data <= bits;
      driven.push_back(bits);
      bit_count++;
    end
    mod_clk_previous <= rst_n ? mod_clk : 1'b0;
  end

  // Compare every unit output with the model
  tick_t last_tick_index;
  longint strobe_cycles[$];
  longint timing_cycles[$];
  longint tick_cycle[tick_t];
  logic rsync_previous = 1'b0;
  tick_t watermark_previous = '0;
  longint rise_cycles[$];
  int unsigned marks_seen = 0;
  int unsigned count_expected = 0;
  longint status_due[$];
  logic [NumLeads-1:0] joined_previous = '0;
  logic [15:0] late_previous = '0;
  longint clear_seen = -10;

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
      timing_cycles.delete();
      count_expected = 0;
      status_due.delete();
      model.status_queue.delete();
      clear_seen = cycle;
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

    // Conditioning and timing branch latency
    if (dec_valid) begin
      strobe_cycles.push_back(cycle);
      timing_cycles.push_back(cycle);
    end
    if (cond_valid) begin
      count("latency");
      if (strobe_cycles.size() == 0 || cycle - strobe_cycles.pop_front() != 120)
        fail("latency", "out_valid_o not exactly 120 cycles after in_valid_i");
    end

    // Timing branch samples
    if (timing_valid) begin
      count("timing");
      if (timing_cycles.size() == 0 || cycle - timing_cycles.pop_front() != 68)
        fail("timing latency", "timing_valid_o not exactly 68 cycles after sample_valid_o");
      if (model.timing_queue.size() == 0) begin
        fail("timing", "unexpected timing branch sample");
      end else begin
        rbl_signal_model::timing_t expected;
        expected = model.timing_queue.pop_front();
        if (timing_sample[0] !== expected.sample[0] || timing_sample[1] !== expected.sample[1] ||
            timing_sample[2] !== expected.sample[2] || timing_mains_60 !== expected.mains_60)
          fail("timing", $sformatf("tick %0d: expected %0d/%0d/%0d mains %0d, got %0d/%0d/%0d mains %0d", expected.index,
               expected.sample[0], expected.sample[1], expected.sample[2], expected.mains_60,
               timing_sample[0], timing_sample[1], timing_sample[2], timing_mains_60));
      end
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
      tick_cycle[tick.index] = cycle;
      if (tick_cycle.size() > 600) tick_cycle.delete(tick.index - 600);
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

      // Restore requests and counts of the same tick, and the detector outputs 28 cycles on
      count("restore");
      if (model.quality.restore != 0) count("restore request");
      if (restore !== model.quality.restore)
        fail("restore", $sformatf("tick %0d: expected restore_o %b, got %b", tick.index, model.quality.restore, restore));
      foreach (restore_count[lead])
        if (restore_count[lead] !== model.quality.restore_count[lead])
          fail("restore count", $sformatf("tick %0d lead %0d: expected %0d, got %0d", tick.index, lead,
               model.quality.restore_count[lead], restore_count[lead]));
      status_due.push_back(cycle + 28);
    end

    // Joined leads and the late count change only in a tick's output cycle or after a clear
    if (status_due.size() != 0 && cycle == status_due[0]) begin
      void'(status_due.pop_front());
      count("joined");
      if (model.status_queue.size() == 0) begin
        fail("joined", "no model status for a tick");
      end else begin
        rbl_qrs_model::status_t expected;
        expected = model.status_queue.pop_front();
        if (joined !== expected.joined || late_count !== expected.late_count)
          fail("joined", $sformatf("tick %0d: expected joined %b late %0d, got joined %b late %0d", expected.tick,
               expected.joined, expected.late_count, joined, late_count));
      end
    end else if ((joined !== joined_previous || late_count !== late_previous) && cycle > clear_seen + 2) begin
      fail("joined", $sformatf("joined_o %b or late_count_o %0d changed outside an output cycle", joined, late_count));
    end
    joined_previous = joined;
    late_previous = late_count;

    // Pacer marks, windows and count
    if (mark_valid) begin
      count("pacer mark");
      marks_seen++;
      if (model.mark_queue.size() == 0) begin
        fail("pacer mark", $sformatf("unexpected mark at tick %0d phase %0d leads %b", mark.tick, mark.phase, mark.leads));
      end else begin
        pacer_mark_t expected;
        expected = model.mark_queue.pop_front();
        count_expected++;
        if (mark !== expected)
          fail("pacer mark", $sformatf("expected tick %0d phase %0d leads %b, got tick %0d phase %0d leads %b",
               expected.tick, expected.phase, expected.leads, mark.tick, mark.phase, mark.leads));
      end
    end
    if (blank_valid) begin
      count("pacer window");
      if (model.blank_queue.size() == 0) begin
        fail("pacer window", "unexpected blanking window");
      end else begin
        blank_t expected;
        expected = model.blank_queue.pop_front();
        if (blank !== expected)
          fail("pacer window", $sformatf("expected energy %0d..%0d timing %0d..%0d, got energy %0d..%0d timing %0d..%0d",
               expected.energy.first, expected.energy.last, expected.timing.first, expected.timing.last,
               blank.energy.first, blank.energy.last, blank.timing.first, blank.timing.last));
      end
      if (!mark_valid) fail("pacer window", "blank_valid_o without mark_valid_o");
    end
    // Skip the count in a clear cycle, because count_o drops to zero in the cycle after clear_i
    if (!clear && pacer_count !== 32'(count_expected))
      fail("pacer count", $sformatf("expected %0d, got %0d", count_expected, pacer_count));

    // Fiducials and watermark, in the output cycle 28 after the decision tick
    if (fiducial_valid) begin
      fiducial_t expected;
      tick_t decision;
      count("fiducial");
      if (model.fiducial_queue.size() == 0) begin
        fail("fiducial", $sformatf("unexpected fiducial %0d", fiducial.tick));
      end else begin
        expected = model.fiducial_queue.pop_front();
        decision = model.decision_queue.pop_front();
        void'(model.apex_queue.pop_front());
        if (expected.late) count("late fiducial");
        if (expected.search_back) count("search-back fiducial");
        if (expected.pacer) count("paced fiducial");
        if (expected.settling) count("settling fiducial");
        if (fiducial !== expected)
          fail("fiducial", $sformatf("expected tick %0d fraction %0d sb %b late %b pacer %b settling %b, got tick %0d fraction %0d sb %b late %b pacer %b settling %b",
               expected.tick, int'(expected.fraction), expected.search_back, expected.late, expected.pacer, expected.settling,
               fiducial.tick, int'(fiducial.fraction), fiducial.search_back, fiducial.late, fiducial.pacer, fiducial.settling));
        if (!tick_cycle.exists(decision) || cycle != tick_cycle[decision] + 28)
          fail("fiducial", $sformatf("fiducial %0d not 28 cycles after the strobe of its decision tick %0d", fiducial.tick, decision));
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

    // R-sync edges in the cycle the model gives, from the strobe of the edge's tick
    if (rsync !== rsync_previous) begin
      count("rsync edge");
      if (rsync === 1'b1) rise_cycles.push_back(cycle);
      if (model.rsync_edge_queue.size() == 0) begin
        fail("rsync", $sformatf("unexpected R-sync edge to %b after tick %0d", rsync, last_tick_index));
      end else begin
        rbl_qrs_model::edge_t expected;
        longint due;
        expected = model.rsync_edge_queue.pop_front();
        due = tick_cycle.exists(expected.tick) ? tick_cycle[expected.tick] + 28 + expected.offset : -1;
        if (rsync !== expected.level || cycle != due)
          fail("rsync", $sformatf("expected edge to %0d at cycle %0d (tick %0d offset %0d), got %b at cycle %0d",
               expected.level, due, expected.tick, expected.offset, rsync, cycle));
      end
    end
    rsync_previous = rsync;
  end

  // Run one record, waiting in chunks because a wait per cycle costs more than the design
  task automatic run_record(real seconds);
    longint cycles = longint'(seconds * 8192000.0);
    longint chunk;
    while (cycles > 0) begin
      chunk = (cycles > 8192000) ? 8192000 : cycles;
      #((chunk - 1) * 122.0ns + 30.0ns);
      @(posedge clk);
      cycles -= chunk;
      $display("[cycle %0d] %0d ticks, %0d fiducials, %0d mismatches", cycle,
               compared.exists("tick") ? compared["tick"] : 0,
               compared.exists("fiducial") ? compared["fiducial"] : 0, errors);
      $fflush();
    end
  endtask

  // DUT fiducials for scoring
  tick_t fiducial_ticks[$];
  fiducial_t fiducial_log[$];
  always @(negedge clk) if (rst_n && fiducial_valid) begin
    fiducial_ticks.push_back(fiducial.tick);
    fiducial_log.push_back(fiducial);
  end

  // Spike-free copy of the record through the same model, for the residual of excision
  rbl_signal_model reference;
  tick_t reference_ticks[$];
  rbl_modulator reference_modulators[NumLeads];

  // Feed the model bit by bit from the source and keep its fiducials, marks and windows for scoring.
  // Two bits reach the capture before RUN, as on the design, so the decimator phase is the same.
  task automatic run_model_alone(real seconds, logic [6:0] start_select);
    logic [NumLeads-1:0] bits;
    logic [NumLeads-1:0] off;
    real value[3];
    longint total = longint'(seconds * 512000.0) + 2;

    model.quality_on_strobe = 1'b0;
    if (start_select != 7'h01) begin
      model.set_cond_select(start_select);
      model.commit();
    end
    if (reference != null) begin
      reference.quality_on_strobe = 1'b0;
      if (start_select != 7'h01) begin
        reference.set_cond_select(start_select);
        reference.commit();
      end
    end
    for (longint n = 0; n < total; n++) begin
      real time_s = n * BitPeriod;
      source.sample(time_s, value);
      foreach (modulators[lead]) bits[lead] = modulators[lead].step(value[lead]);
      foreach (off[lead]) off[lead] = source.lead_off(lead, time_s);
      if (n == 2) model.set_run(1'b1);
      model.push_bits(bits, off);

      // Same record without its spikes
      if (reference != null) begin
        logic [NumLeads-1:0] clean_bits;
        source.spikes_off = 1'b1;
        source.sample(time_s, value);
        source.spikes_off = 1'b0;
        foreach (reference_modulators[lead]) clean_bits[lead] = reference_modulators[lead].step(value[lead]);
        if (n == 2) reference.set_run(1'b1);
        reference.push_bits(clean_bits, off);
        while (reference.fiducial_queue.size() != 0) begin
          fiducial_t clean = reference.fiducial_queue.pop_front();
          reference_ticks.push_back(clean.tick);
        end
        while (reference.mark_queue.size() != 0) void'(reference.mark_queue.pop_front());
        while (reference.blank_queue.size() != 0) void'(reference.blank_queue.pop_front());
      end

      // Move the results to the logs the scoring reads
      while (model.fiducial_queue.size() != 0) begin
        fiducial_t expected = model.fiducial_queue.pop_front();
        fiducial_ticks.push_back(expected.tick);
        fiducial_log.push_back(expected);
      end
      while (model.mark_queue.size() != 0) mark_log.push_back(model.mark_queue.pop_front());
      while (model.blank_queue.size() != 0) blank_log.push_back(model.blank_queue.pop_front());
      if (n % 512000 == 0) begin
        $display("tb_signal_path: model alone at %0d s, %0d fiducials, %0d marks", n / 512000, fiducial_log.size(),
                 mark_log.size());
        $fflush();
      end
    end
  endtask

  // Write the conditioning select and commit it, in the model too
  task automatic select_filters(logic [6:0] value);
    @(posedge clk);
    select <= value;
    select_write <= 1'b1;
    model.set_cond_select(value);
    @(posedge clk);
    select_write <= 1'b0;
    commit <= 1'b1;
    model.commit();
    @(posedge clk);
    commit <= 1'b0;
  endtask

  // Noise, wander and mains as in the listed detector records, mains at the notch setting
  function automatic void listed_noise(int unsigned record, bit mains_60);
    case (record % 4)
      0: source.set_noise(20, 600, 200, mains_60 ? 60 : 50);
      1: source.set_noise(30, 800, 300, mains_60 ? 60 : 50);
      2: source.set_noise(40, 800, 400, mains_60 ? 60 : 50);
      default: source.set_noise(50, 1000, 500, mains_60 ? 60 : 50);
    endcase
  endfunction

  // R-sync latency from each R apex at the modulator input, over the beats that get a pulse
  function automatic bit measure_rsync(real from_s, real until_s);
    real truth[$];
    rbl_ecg_mixed::shape_e shapes[$];
    longint low = 64'h7FFF_FFFF;
    longint high = 0;
    int pulses = 0;
    int scored = 0;
    int next = 0;

    source.r_peaks(truth, until_s);
    source.beat_shapes(shapes, until_s);
    foreach (truth[k]) begin
      longint apex = first_bit_cycle + longint'(truth[k] * 8192000.0);
      longint latency = -1;
      while (next < rise_cycles.size() && rise_cycles[next] < apex) next++;
      if (next < rise_cycles.size() && rise_cycles[next] - apex < 491520) latency = rise_cycles[next] - apex;
      if (truth[k] < from_s) continue;
      scored++;
      if (latency < 0) begin
        $display("rsync: %s beat at %.4f s has no pulse", rbl_ecg_mixed::shape_name(shapes[k]), truth[k]);
        continue;
      end
      pulses++;
      if (latency < low) low = latency;
      if (latency > high) high = latency;
      $display("rsync: %s beat at %.4f s, pulse %0d cycles (%.3f ms) later", rbl_ecg_mixed::shape_name(shapes[k]),
               truth[k], latency, latency / 8192.0);
    end
    $display("rsync: %0d of %0d beats with a pulse, latency %.3f to %.3f ms, spread %0d cycles (bounds 50 ms and 8192 cycles)",
             pulses, scored, low / 8192.0, high / 8192.0, high - low);
    if (pulses == 0 || 4 * pulses < 3 * scored) begin
      $display("rsync: fewer than three quarters of the beats got a pulse");
      return 1'b0;
    end
    return high < 409600 && high - low <= 8192;
  endfunction

  // Fiducials against the true beats, marks against the true spikes
  function automatic bit score_record(real from_s, real until_s, bit spikes_only);
    real truth[$];
    real sensitivity;
    real predictivity;
    int matched = 0;
    int missed = 0;
    int false_marks = 0;
    int false_by_cause[string];
    string causes[3] = '{"at lead-off transitions", "in muscle noise bursts", "elsewhere, near complexes"};
    bit used[];
    bit passed = 1'b1;

    if (!spikes_only) begin
      source.r_peaks(truth, until_s);
      model.tick_zero_s = 0.0;
      model.match_beats(truth, fiducial_ticks, 0.1, sensitivity, predictivity, from_s, until_s - 0.3);
      if (sensitivity < 0.995 || predictivity < 0.995) passed = 1'b0;
      explain_errors(until_s);
    end

    used = new[mark_log.size()];
    foreach (source.spikes[i])
      $display("pacer: spike at %.4f s, %.3f ms, kind %0d, %0.0f uV on lead 0", source.spikes[i].start,
               source.spikes[i].width * 1.0e3, source.spikes[i].kind, source.spikes[i].amplitude[0] * 144.0e3);
    foreach (source.spikes[i]) begin
      int found = -1;
      if (source.spikes[i].start < from_s || source.spikes[i].start > until_s - 0.1) continue;
      foreach (mark_log[m])
        if (!used[m] && mark_time(mark_log[m]) >= source.spikes[i].start - 0.5e-3 &&
            mark_time(mark_log[m]) <= source.spikes[i].start + 0.6e-3) begin
          found = m;
          break;
        end
      if (found >= 0) begin
        used[found] = 1'b1;
        matched++;
      end else begin
        missed++;
        $display("pacer: missed spike at %.4f s, width %.3f ms, kind %0d", source.spikes[i].start,
                 source.spikes[i].width * 1.0e3, source.spikes[i].kind);
      end
    end
    foreach (mark_log[m])
      if (!used[m] && mark_time(mark_log[m]) >= from_s && mark_time(mark_log[m]) <= until_s - 0.1) begin
        string cause = false_mark_cause(mark_time(mark_log[m]));
        false_marks++;
        false_by_cause[cause] = false_by_cause.exists(cause) ? false_by_cause[cause] + 1 : 1;
        $display("pacer: false mark at tick %0d phase %0d (%.4f s), leads %b, %s", mark_log[m].tick, mark_log[m].phase,
                 mark_time(mark_log[m]), mark_log[m].leads, cause);
      end
    $display("pacer: %0d spikes marked, %0d missed, %0d false marks", matched, missed, false_marks);
    foreach (causes[c])
      $display("pacer: %0d false marks %s", false_by_cause.exists(causes[c]) ? false_by_cause[causes[c]] : 0, causes[c]);
    return passed && missed == 0 && false_marks == 0;
  endfunction

  // Score a paced or pacer_false record over the span that test scores
  function automatic bit score_pacer_test(string name, real seconds);
    return (name == "paced") ? score_record(2.8, seconds, 1'b0) : score_record(0.0, seconds, 1'b1);
  endfunction

  // Name the condition around a false mark: a lead-off step and the 0.3 s after it, a noise burst, or neither
  function automatic string false_mark_cause(real time_s);
    foreach (source.lead_offs[i]) begin
      if (time_s >= source.lead_offs[i].start - 0.01 && time_s <= source.lead_offs[i].start + 0.3) return "at lead-off transitions";
      if (source.lead_offs[i].stop >= 0.0 && time_s >= source.lead_offs[i].stop - 0.01 && time_s <= source.lead_offs[i].stop + 0.3)
        return "at lead-off transitions";
    end
    foreach (source.bursts[i])
      if (time_s >= source.bursts[i].start - 0.01 && time_s <= source.bursts[i].stop + 0.01) return "in muscle noise bursts";
    return "elsewhere, near complexes";
  endfunction

  // Input time of a mark's onset: CIC sample n ends at bit 32 n + 31 and is centred 62 bits earlier
  function automatic real mark_time(pacer_mark_t value);
    return (32.0 * (16.0 * value.tick + value.phase) + 31.0 - 62.0) * BitPeriod;
  endfunction

  pacer_mark_t mark_log[$];
  blank_t blank_log[$];
  always @(negedge clk) if (rst_n && mark_valid) begin
    mark_log.push_back(mark);
    blank_log.push_back(blank);
  end

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Describe the nearest true beat to an input time
  function automatic string beat_near(real time_s, real until_s);
    real truth[$];
    rbl_ecg_mixed::shape_e shapes[$];
    int best = -1;
    source.r_peaks(truth, until_s);
    source.beat_shapes(shapes, until_s);
    foreach (truth[k])
      if (best < 0 || magnitude(truth[k] - time_s) < magnitude(truth[best] - time_s)) best = k;
    if (best < 0) return "no beat";
    return $sformatf("%s beat at %.4f s (tick %.1f, %.1f ms)", best < shapes.size() ? rbl_ecg_mixed::shape_name(shapes[best]) : "?",
                     truth[best], model.tick_of_time(truth[best]), (truth[best] - time_s) * 1.0e3);
  endfunction

  // Describe the nearest spike, with its mark and window
  function automatic string spike_near(real time_s);
    int best = -1;
    string text;
    foreach (source.spikes[i])
      if (best < 0 || magnitude(source.spikes[i].start - time_s) < magnitude(source.spikes[best].start - time_s)) best = i;
    if (best < 0) return "no spike";
    text = $sformatf("%s spike at %.4f s (%.1f ms), %.3f ms, %.0f/%.0f/%.0f uV", source.spikes[best].kind.name(),
                     source.spikes[best].start, (source.spikes[best].start - time_s) * 1.0e3, source.spikes[best].width * 1.0e3,
                     source.spikes[best].amplitude[0] * 144.0e3, source.spikes[best].amplitude[1] * 144.0e3,
                     source.spikes[best].amplitude[2] * 144.0e3);
    foreach (mark_log[m])
      if (mark_time(mark_log[m]) >= source.spikes[best].start - 0.5e-3 && mark_time(mark_log[m]) <= source.spikes[best].start + 0.6e-3)
        return $sformatf("%s, mark tick %0d phase %0d leads %b, window energy %0d..%0d timing %0d..%0d", text, mark_log[m].tick,
                         mark_log[m].phase, mark_log[m].leads, blank_log[m].energy.first, blank_log[m].energy.last,
                         blank_log[m].timing.first, blank_log[m].timing.last);
    return {text, ", no mark"};
  endfunction

  // Describe the nearest fiducial, with its flags
  function automatic string fiducial_near(real tick_index);
    int best = -1;
    foreach (fiducial_log[i])
      if (best < 0 || magnitude(real'(fiducial_log[i].tick) - tick_index) < magnitude(real'(fiducial_log[best].tick) - tick_index)) best = i;
    if (best < 0) return "no fiducial";
    return $sformatf("fiducial %0d (%.1f ticks) sb %b late %b pacer %b settling %b", fiducial_log[best].tick,
                     real'(fiducial_log[best].tick) - tick_index, fiducial_log[best].search_back, fiducial_log[best].late,
                     fiducial_log[best].pacer, fiducial_log[best].settling);
  endfunction

  // Print every missed beat and false detection with the nearest spike, beat and fiducial
  function automatic void explain_errors(real until_s);
    foreach (model.missed_times[i]) begin
      real at = model.missed_times[i];
      $display("miss: %s", beat_near(at, until_s));
      $display("miss:   nearest %s", spike_near(at));
      $display("miss:   nearest %s", fiducial_near(model.tick_of_time(at)));
    end
    foreach (model.false_ticks[i]) begin
      real at = model.time_of_tick(real'(model.false_ticks[i]));
      $display("false: %s at tick %0d (%.4f s)", fiducial_near(real'(model.false_ticks[i])), model.false_ticks[i], at);
      $display("false:   nearest %s", beat_near(at, until_s));
      $display("false:   nearest %s", spike_near(at));
    end
  endfunction

  // Returning leads read exactly 0 in every conditioned sample from their restore tick on, for a constant input
  bit round_open = 1'b0;
  logic [NumLeads-1:0] restore_sampled[$];
  longint restore_tick[NumLeads];
  int unsigned zero_checked[NumLeads];
  int unsigned nonzero[NumLeads];
  longint largest[NumLeads];

  always @(negedge clk) if (rst_n && pattern_mode) begin
    if (dec_valid) restore_sampled.push_back(restore);
    if (cond_valid && restore_sampled.size() != 0) begin
      logic [NumLeads-1:0] restored;
      restored = restore_sampled.pop_front();
      for (int lead = 1; lead < NumLeads; lead++) begin
        if (!round_open) continue;
        if (restored[lead]) begin
          if (restore_tick[lead] >= 0)
            fail("restore zero", $sformatf("lead %0d restored again at tick %0d", lead, cond_sample.index));
          restore_tick[lead] = longint'(cond_sample.index);
        end
        if (restore_tick[lead] >= 0) begin
          zero_checked[lead]++;
          if (cond_sample.sample[lead] != 0) begin
            nonzero[lead]++;
            if (magnitude(real'(cond_sample.sample[lead])) > real'(largest[lead]))
              largest[lead] = longint'(magnitude(real'(cond_sample.sample[lead])));
          end
        end
      end
    end
  end

  // Wait for the decimator strobe of a tick and give its cycle
  task automatic wait_strobe(tick_t index, output longint at);
    do @(negedge clk); while (!(dec_valid && timebase == index));
    at = cycle;
  endtask

  // One lead return: leads 1 and 2 off, both released 18 cycles before the lead-off sample of tick
  // release_tick, lead 1 on a new level from that cycle and lead 2 from 2,112 bits earlier
  task automatic restore_round(int round, logic [7:0] round_debounce, logic [6:0] round_select, tick_t off_tick,
                               tick_t release_tick, int unsigned ones_1, int unsigned ones_2);
    longint at;

    // Take both leads off, except in the first round, where they are off from the start
    if (round != 0) begin
      wait_strobe(off_tick, at);
      release_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
      off_cycle = at + 100;
    end

    // Set the debounce and the sections while the leads are flagged
    wait_strobe(off_tick + 10, at);
    debounce <= round_debounce;
    model.set_lead_off_debounce(round_debounce);
    if (round_select != select) select_filters(round_select);
    $display("tb_signal_path: round %0d, debounce %0d, select 0x%02h, release at tick %0d", round, round_debounce,
             round_select, release_tick);

    // Plan the release and both level changes from a strobe five ticks ahead
    wait_strobe(release_tick - 5, at);
    release_cycle = at + 5 * 8192 + 100;
    foreach (pattern_old[lead]) pattern_old[lead] = pattern_new[lead];
    pattern_new[1] = level_pattern(ones_1);
    pattern_new[2] = level_pattern(ones_2);
    pattern_switch[1] = release_cycle;
    pattern_switch[2] = release_cycle - 2112 * 16;
    foreach (restore_tick[lead]) begin
      restore_tick[lead] = -1;
      zero_checked[lead] = 0;
      nonzero[lead] = 0;
      largest[lead] = 0;
    end
    round_open = 1'b1;

    // Check the returning leads for 150 ticks after the release
    wait_strobe(release_tick + 150, at);
    round_open = 1'b0;
    $display("tb_signal_path: round %0d restored leads 1 and 2 in ticks %0d and %0d, lead 1 non-zero in %0d of %0d samples (largest %0d), lead 2 in %0d of %0d (largest %0d)",
             round, restore_tick[1], restore_tick[2], nonzero[1], zero_checked[1], largest[1], nonzero[2],
             zero_checked[2], largest[2]);
    if (restore_tick[1] < 0 || restore_tick[1] != restore_tick[2])
      fail("restore zero", $sformatf("round %0d: leads 1 and 2 not restored in one tick", round));
    for (int lead = 1; lead < NumLeads; lead++) begin
      if (zero_checked[lead] < 100)
        fail("restore zero", $sformatf("round %0d: only %0d samples of lead %0d after its restore", round,
             zero_checked[lead], lead));
      if (nonzero[lead] != 0)
        fail("restore zero", $sformatf("round %0d: lead %0d non-zero in %0d samples after its restore, largest %0d",
             round, lead, nonzero[lead], largest[lead]));
    end
  endtask

  `include "tb_signal_path_paced.svh"

  initial begin
    string test_name;
    real seconds = 12.0;
    int ok;
    int unsigned record = 0;
    int unsigned bpm = 120;
    logic [6:0] start_select = 7'h01;
    bit check_passed = 1'b1;
    logic [7:0] new_debounce;
    logic [15:0] new_run_limit;
    logic [23:0] new_flat;
    logic [31:0] new_noise;

    if (!$value$plusargs("test=%s", test_name)) test_name = "ecg";
    void'($value$plusargs("seconds=%f", seconds));
    void'($value$plusargs("record=%d", record));
    void'($value$plusargs("bpm=%d", bpm));
    void'($value$plusargs("select=%h", start_select));
    $display("tb_signal_path: test %s, %.1f s", test_name, seconds);

    source = new();
    foreach (modulators[lead]) modulators[lead] = new();
    model = new();
    model.quality_on_strobe = 1'b1;

    // Mirror the pacer settings
    model.set_pacer_enable(pacer_enable);
    model.set_pacer_slope(pacer_slope);
    model.set_pacer_width(pacer_width_min, pacer_width_max);
    model.set_pacer_blank(pacer_blank);

    // Run limit and window length of paced records
    if ($value$plusargs("run_limit=%d", run_limit)) model.set_run_limit(run_limit);
    if ($value$plusargs("blank=%d", pacer_blank)) model.set_pacer_blank(pacer_blank);

    void'($value$plusargs("trace_from=%d", model.qrs.trace_from));
    void'($value$plusargs("trace_to=%d", model.qrs.trace_to));

    case (test_name)
      "ecg": ok = source.randomize() with {clean == 0; pacer_permille == 0;};
      "lead_off", "quality": ok = source.randomize() with {clean == 0; pacer_permille == 0; fixed_bpm == 60;};
      "detector": ok = source.randomize() with {clean == 0; pacer_permille == 0; fixed_bpm == 30;};
      "rsync", "min_delay", "mains_change": ok = source.randomize() with {r_amplitude_uv inside {[800:2000]};};
      "paced", "excision", "paced_sweep": ok = source.randomize() with {fixed_bpm == 0; mean_rr_ms inside {[500:750]};};
      "pacer_false": ok = source.randomize() with {fixed_bpm == 0; mean_rr_ms inside {[500:1000]};};
      default: ok = source.randomize() with {clean == 1;};
    endcase
    if (!ok) fail("setup", "ecg source randomize failed");

    // Records of mixed complexes with the noise of the listed detector records
    if (test_name inside {"rsync", "min_delay", "mains_change"}) begin
      source.seed = 32'h5100 + record;
      source.fixed_bpm = bpm;
      listed_noise(record, start_select[1]);

      // Narrow complexes around a mains change, so the beat in the settling span is a timed one
      if (test_name == "mains_change") begin
        source.wide_share = 0;
        source.ventricular_share = 0;
      end
      source.plan(seconds);
    end

    // Paced records: captured complexes, spikes that capture nothing, spikes on T waves and in the refractory period
    if (test_name inside {"paced", "excision"}) plan_paced(record, start_select, seconds);

    // No spikes: sharp narrow complexes, muscle noise bursts and lead-off transitions
    if (test_name == "pacer_false") begin
      source.seed = 32'h5300 + record;
      source.set_noise(30, 600, 200, 50);
      source.sharp = 1'b1;
      source.wide_share = 0;
      source.ventricular_share = 0;
      source.biphasic_share = 0;
      source.plan(seconds);
      for (int lead = 0; lead < 3; lead++)
        source.add_noise_burst(lead, seconds * (0.3 + 0.15 * lead), seconds * (0.3 + 0.15 * lead) + 0.8, 100.0);

      // Rails at full scale, or below it and a step that stays clear of the rail level
      if (record == 0) begin
        source.set_lead_off(1, seconds * 0.8, 1.0, seconds * 0.8 + 0.3);
        source.set_lead_off(2, seconds * 0.9, -1.0, seconds * 0.9 + 0.05);
      end else begin
        source.set_lead_off(0, seconds * 0.75, 0.4, seconds * 0.75 + 0.03);
        source.set_lead_off(1, seconds * 0.8, 0.6, seconds * 0.8 + 0.3);
        source.set_lead_off(2, seconds * 0.9, -0.95, seconds * 0.9 + 0.05);
      end
    end
    $display("tb_signal_path: %s", source.describe());
    if (source.shapes.size() != 0) $display("tb_signal_path: %s", source.summary());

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

    // The smallest D: a register value below the clamp
    if (test_name == "min_delay") begin
      rsync_delay = 6'd0;
      rsync_width = 8'd3;
      model.set_rsync_delay(rsync_delay);
      model.set_rsync_width(rsync_width);
    end

    // Constant levels on every lead, leads 1 and 2 off through learning, a short learning period
    if (test_name == "restore") begin
      pattern_mode = 1'b1;
      pattern_new[0] = level_pattern(17);
      pattern_new[1] = level_pattern(16);
      pattern_new[2] = level_pattern(16);
      pattern_old = pattern_new;
      learn_ticks = 12'd700;
      model.set_learn_ticks(learn_ticks);
    end

    // Sweep the paced records on the model alone
    if (test_name == "paced_sweep") begin
      paced_sweep(seconds, check_passed);
      if (check_passed) $display("TEST PASSED");
      else $display("TEST FAILED: the paced detection target was missed");
      $finish;
    end

    // Score the model alone on the same record, with the design held in reset
    if ($test$plusargs("model_only")) begin
      if ($test$plusargs("residual")) start_reference();
      if ($test$plusargs("excise_verbose")) model.excision.verbose = 1'b1;
      run_model_alone(seconds, start_select);
      if (reference != null && !finish_reference(seconds)) check_passed = 1'b0;
      if (test_name == "paced" || test_name == "pacer_false") begin
        if (!score_pacer_test(test_name, seconds)) check_passed = 1'b0;
      end else if (test_name == "excision") begin
        if (!excision_summary(seconds)) check_passed = 1'b0;
      end else begin
        $display("tb_signal_path: the model alone scores only the paced and pacer_false records");
        check_passed = 1'b0;
      end
      if (check_passed) $display("TEST PASSED");
      else $display("TEST FAILED: a target was missed by the model alone");
      $finish;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    if (start_select != 7'h01) begin
      $display("tb_signal_path: select 0x%02h before the run", start_select);
      select_filters(start_select);
    end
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
      "mains_change": begin
        real truth[$];
        int pick;

        // The timing apex of a beat follows its input apex by about 18 ticks, so a change 18 ms after the
        // input apex lands in the middle of the beat's settling span, and a change 100 ms before the next
        // beat lands in none
        source.r_peaks(truth, seconds);
        pick = truth.size() / 2;
        while (pick < truth.size() - 1 && truth[pick] < 3.0) pick++;
        run_record(truth[pick] + 0.018 - (cycle - first_bit_cycle) / 8192000.0);
        $display("tb_signal_path: notch setting changed 18 ms after the beat at %.4f s", truth[pick]);
        select_filters(start_select ^ 7'h02);
        run_record(truth[pick + 1] - 0.1 - (cycle - first_bit_cycle) / 8192000.0);
        $display("tb_signal_path: notch setting back 100 ms before the beat at %.4f s", truth[pick + 1]);
        select_filters(start_select);
        run_record(seconds - (cycle - first_bit_cycle) / 8192000.0);
      end
      "restore": begin
        restore_round(0, 8'd1, 7'h01, 0, 720, 18, 14);
        restore_round(1, 8'd2, 7'h01, 880, 920, 13, 19);
        restore_round(2, 8'd0, 7'h06, 1080, 1120, 21, 12);
        restore_round(3, 8'd4, 7'h07, 1280, 1320, 15, 17);
      end
      "excision": begin
        real change_s;
        if ($value$plusargs("clear_s=%f", change_s)) begin
          run_record(change_s);
          $display("tb_signal_path: soft reset clear pulse at %.3f s", change_s);
          clear <= 1'b1;
          @(posedge clk);
          clear <= 1'b0;
          run_record(seconds - change_s);
        end else if ($value$plusargs("notch_change_s=%f", change_s)) begin
          run_record(change_s);
          $display("tb_signal_path: notch setting changed at %.3f s", change_s);
          select_filters(start_select ^ 7'h02);
          run_record(seconds - change_s);
        end else begin
          run_record(seconds);
        end
      end
      default: run_record(seconds);
    endcase

    foreach (compared[category]) $display("tb_signal_path: %0d %s compared", compared[category], category);
    if (!compared.exists("cond") || !compared.exists("tick") || !compared.exists("timing")) fail("setup", "nothing was compared");
    if (model.fiducial_queue.size() > 1) fail("fiducial", $sformatf("%0d expected fiducials never came", model.fiducial_queue.size()));
    foreach (model.rsync_edge_queue[i])
      if (tick_cycle.exists(model.rsync_edge_queue[i].tick))
        fail("rsync", $sformatf("expected R-sync edge at tick %0d offset %0d never came", model.rsync_edge_queue[i].tick,
             model.rsync_edge_queue[i].offset));
    if (model.mark_queue.size() > 0) fail("pacer mark", $sformatf("%0d expected marks never came", model.mark_queue.size()));

    // Measurements against the stimulus
    case (test_name)
      "rsync", "min_delay": check_passed = measure_rsync(2.8, seconds - 0.1);
      "mains_change": begin
        int settling = 0;
        foreach (fiducial_log[i]) if (fiducial_log[i].settling) settling++;
        $display("tb_signal_path: %0d settling fiducials", settling);
        check_passed = measure_rsync(2.8, seconds - 0.1);
        if (settling != 1) begin
          $display("tb_signal_path: %0d beats in a settling span, exactly one expected", settling);
          check_passed = 1'b0;
        end
      end
      "paced", "pacer_false": check_passed = score_pacer_test(test_name, seconds);
      "excision": check_passed = excision_summary(seconds);
      default: ;
    endcase
    if (!check_passed) fail("measurement", "a target was missed, see above");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
