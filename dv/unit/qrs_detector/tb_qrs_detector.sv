// QRS detector unit testbench

module tb_qrs_detector;
  import rbl_pkg::*;

  localparam int unsigned TickSpacing = 8;
  localparam int unsigned OutputLatency = 6;
  localparam int MatchWindow = 100;

  typedef struct {
    longint tick;
    longint apex;
    string kind;
    string expect_kind;
    int fiducial;
  } beat_entry_t;

  typedef struct {
    longint label;
    longint tick;
    bit search_back;
    bit late;
    bit pacer;
    bit matched;
  } fiducial_entry_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic tick_valid;
  tick_bus_t tick;
  logic [NumLeads-1:0] usable;
  logic blank;
  logic [NumLeads-1:0] lead_enable;
  logic [5:0] rsync_delay;
  logic [7:0] rsync_width;
  logic [11:0] refractory;
  logic [11:0] pause;
  logic fiducial_valid;
  fiducial_t fiducial;
  tick_t watermark;
  logic rsync;
  logic [15:0] search_back_count;
  logic [15:0] drop_count;
  logic drop;

  rbl_qrs_detector u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .clear_i                 (clear),
      .tick_valid_i            (tick_valid),
      .tick_i                  (tick),
      .usable_i                (usable),
      .blank_i                 (blank),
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
      .search_back_drop_count_o(drop_count),
      .search_back_drop_o      (drop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Record, annotations and results
  longint stim_index[$];
  int stim_sample[NumLeads][$];
  int stim_usable[$];
  int stim_blank[$];
  beat_entry_t beats[$];
  longint pause_after[$];
  fiducial_entry_t fiducials[$];
  longint watermark_label[$];
  longint watermark_value[$];
  longint rsync_rise[$];
  longint rsync_fall[$];
  int errors;
  int drop_pulses;

  string outdir;
  string spec;
  int delay_setting;
  int width_setting;
  int refractory_setting;
  int pause_setting;
  int enable_setting;
  longint change_at;
  int delay_after;
  int width_after;
  int refractory_after;
  int pause_after_change;
  int enable_after;
  int spacing_extra;
  longint clear_at;
  int min_se;
  int min_ppv;
  bit check_apex;
  bit check_kind;
  bit use_reset;
  int expect_pauses;
  int score_from;

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Register values seen by the strobe of a tick
  function automatic int delay_at(longint index);
    return clamp(
        (change_at >= 0 && index >= change_at) ? delay_after : delay_setting,
        int'(RsyncDelayMin),
        int'(RsyncDelayMax)
    );
  endfunction

  function automatic int width_at(longint index);
    int value;
    value = (change_at >= 0 && index >= change_at) ? width_after : width_setting;
    return (value == 0) ? 1 : value;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 40) begin
      $display("ERROR: %s", message);
    end
  endtask

  // Generate the record and read it
  task automatic load_record();
    int handle;
    int status;
    string command;
    string word;
    longint first;
    longint second;
    string kind;
    string expect_kind;
    int fields[6];

    command = $sformatf("python3 scripts/make_ecg.py %s --out %s", spec, outdir);
    $display("tb: %s", command);
    status = $system(command);
    if (status != 0) begin
      $display("TEST FAILED: record generator returned %0d", status);
      $finish;
    end

    handle = $fopen({outdir, "/stim.txt"}, "r");
    if (handle == 0) begin
      $display("TEST FAILED: cannot open %s/stim.txt", outdir);
      $finish;
    end
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5]
    ) == 6) begin
      stim_index.push_back(longint'(fields[0]));
      for (int lead = 0; lead < NumLeads; lead++) begin
        stim_sample[lead].push_back(fields[lead+1]);
      end
      stim_usable.push_back(fields[4]);
      stim_blank.push_back(fields[5]);
    end
    $fclose(handle);

    handle = $fopen({outdir, "/ann.txt"}, "r");
    if (handle == 0) begin
      $display("TEST FAILED: cannot open %s/ann.txt", outdir);
      $finish;
    end
    while ($fscanf(
        handle, "%s %d %d %s %s\n", word, first, second, kind, expect_kind
    ) == 5) begin
      if (word == "beat") begin
        beats.push_back('{first, second, kind, expect_kind, -1});
      end else begin
        pause_after.push_back(first);
      end
    end
    $fclose(handle);
    $display("tb: %0d ticks, %0d annotated beats", stim_index.size(), beats.size());
  endtask

  task automatic write_settings();
    int handle;
    handle = $fopen({outdir, "/settings.txt"}, "w");
    $fdisplay(handle, "delay %0d", delay_setting);
    $fdisplay(handle, "width %0d", width_setting);
    $fdisplay(handle, "refractory %0d", refractory_setting);
    $fdisplay(handle, "pause %0d", pause_setting);
    $fdisplay(handle, "enable %0d", enable_setting);
    $fdisplay(handle, "clear_at %0d", clear_at);
    $fdisplay(handle, "change_at %0d", change_at);
    $fdisplay(handle, "delay_after %0d", delay_after);
    $fdisplay(handle, "width_after %0d", width_after);
    $fdisplay(handle, "refractory_after %0d", refractory_after);
    $fdisplay(handle, "pause_after %0d", pause_after_change);
    $fdisplay(handle, "enable_after %0d", enable_after);
    $fclose(handle);
  endtask

  // Drive every tick and watch the outputs
  task automatic run_record();
    longint label;
    bit rsync_seen;
    tick_t watermark_seen;
    bit clear_seen;
    int phase;
    int spacing;

    label = -1;
    rsync_seen = 1'b0;
    watermark_seen = '0;
    clear_seen = 1'b0;
    for (int position = 0; position <= stim_index.size(); position++) begin
      spacing = int'(TickSpacing) +
          ((spacing_extra > 0) ? int'($urandom_range(0, spacing_extra)) : 0);
      for (phase = 0; phase < spacing; phase++) begin
        @(negedge clk);

        // Observe outputs of the last tick, or of a clear in the cycle before
        if (fiducial_valid) begin
          if (phase != int'(OutputLatency)) begin
            fail($sformatf("fiducial strobe in phase %0d of tick %0d", phase, label));
          end
          fiducials.push_back('{label, longint'(fiducial.tick), fiducial.search_back, fiducial.late,
                              fiducial.pacer, 1'b0});
        end
        if (watermark != watermark_seen) begin
          if (phase != int'(OutputLatency) && !clear_seen) begin
            fail($sformatf("watermark change in phase %0d of tick %0d", phase, label));
          end
          watermark_label.push_back(label);
          watermark_value.push_back(longint'(watermark));
          watermark_seen = watermark;
        end
        if (rsync != rsync_seen) begin
          if (phase != int'(OutputLatency) && !clear_seen) begin
            fail($sformatf("rsync change in phase %0d of tick %0d", phase, label));
          end
          if (rsync) begin
            rsync_rise.push_back(label);
          end else begin
            rsync_fall.push_back(label);
          end
          rsync_seen = rsync;
        end
        if (drop) begin
          drop_pulses++;
        end
        clear_seen = 1'b0;

        // Drive the next strobe, or a clear just before it
        tick_valid = 1'b0;
        clear = 1'b0;
        if (position < stim_index.size()) begin
          if (phase == 0) begin
            tick_valid = 1'b1;
            tick.index = tick_t'(stim_index[position]);
            for (int lead = 0; lead < NumLeads; lead++) begin
              tick.sample[lead] = sample_t'(stim_sample[lead][position]);
            end
            usable = NumLeads'(stim_usable[position]);
            if (change_at >= 0 && stim_index[position] >= change_at) begin
              lead_enable = NumLeads'(enable_after);
              rsync_delay = 6'(delay_after);
              rsync_width = 8'(width_after);
              refractory = 12'(refractory_after);
              pause = 12'(pause_after_change);
            end
            blank = stim_blank[position][0];
            label = stim_index[position];
          end else if (position + 1 < stim_index.size() && stim_index[position+1] == clear_at) begin
            // Reset ends, or clear is high, in the cycle before the next strobe
            if (use_reset && phase == spacing - 2) begin
              rst_n = 1'b0;
              clear_seen = 1'b1;
              label = clear_at;
            end else if (phase == spacing - 1) begin
              if (use_reset) begin
                rst_n = 1'b1;
              end else begin
                clear = 1'b1;
              end
              clear_seen = 1'b1;
              label = clear_at;
            end
          end
        end
        if (position > 0 && position % 50000 == 0 && phase == 0) begin
          $display("tb: tick %0d of %0d, %0d fiducials", position, stim_index.size(),
                   fiducials.size());
        end
      end
    end
    if (rsync_seen) begin
      rsync_fall.push_back(-1);
    end
  endtask

  task automatic write_results();
    int handle;
    handle = $fopen({outdir, "/fid_rtl.txt"}, "w");
    foreach (fiducials[i]) begin
      $fdisplay(handle, "%0d %0d %0d %0d %0d", fiducials[i].label, fiducials[i].tick,
                fiducials[i].search_back, fiducials[i].late, fiducials[i].pacer);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/wm_rtl.txt"}, "w");
    foreach (watermark_label[i]) begin
      $fdisplay(handle, "%0d %0d", watermark_label[i], watermark_value[i]);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/rsync_rtl.txt"}, "w");
    foreach (rsync_rise[i]) begin
      $fdisplay(handle, "%0d %0d", rsync_rise[i], rsync_fall[i]);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/count_rtl.txt"}, "w");
    $fdisplay(handle, "%0d %0d", search_back_count, drop_count);
    $fclose(handle);
  endtask

  // Order, watermark promise and R-sync timing
  task automatic check_rules();
    int delay;
    int width;
    int pulse;
    longint last_tick;
    int mark;

    delay = clamp(delay_setting, int'(RsyncDelayMin), int'(RsyncDelayMax));
    width = (width_setting == 0) ? 1 : width_setting;
    last_tick = -1;
    mark = 0;
    foreach (fiducials[i]) begin
      // Watermark as it stood before this report
      while (mark < watermark_label.size() && watermark_label[mark] < fiducials[i].label) begin
        mark++;
      end
      if (mark > 0 && watermark_value[mark-1] >= fiducials[i].tick
          && !(clear_at >= 0 && fiducials[i].label >= clear_at && watermark_label[mark-1] < clear_at))
      begin
        fail($sformatf(
             "fiducial %0d reported at or before watermark %0d",
             fiducials[i].tick,
             watermark_value[mark-1]
             ));
      end
      if (fiducials[i].tick <= last_tick && !(clear_at >= 0 && fiducials[i].label >= clear_at)) begin
        fail($sformatf("fiducial %0d not after %0d", fiducials[i].tick, last_tick));
      end
      last_tick = fiducials[i].tick;
    end
    for (int i = 1; i < watermark_value.size(); i++) begin
      if (watermark_value[i] < watermark_value[i-1] && watermark_label[i] != clear_at) begin
        fail($sformatf("watermark fell from %0d to %0d", watermark_value[i-1], watermark_value[i]));
      end
    end

    // Every timely real-time beat gets one pulse D ticks after its fiducial
    pulse = 0;
    foreach (fiducials[i]) begin
      if (fiducials[i].search_back || fiducials[i].late) begin
        continue;
      end
      delay = delay_at(fiducials[i].label);
      width = width_at(fiducials[i].tick + delay);
      if (fiducials[i].label - fiducials[i].tick > delay) begin
        fail($sformatf(
             "beat %0d decided %0d ticks late without the late flag",
             fiducials[i].tick,
             fiducials[i].label - fiducials[i].tick
             ));
      end
      if (clear_at >= 0 && fiducials[i].tick + delay >= clear_at && fiducials[i].label < clear_at)
      begin
        continue;
      end
      if (pulse >= rsync_rise.size()) begin
        fail($sformatf("no R-sync pulse for fiducial %0d", fiducials[i].tick));
        continue;
      end
      if (rsync_rise[pulse] != fiducials[i].tick + delay) begin
        fail($sformatf(
             "R-sync for fiducial %0d rose at tick %0d, expected %0d",
             fiducials[i].tick,
             rsync_rise[pulse],
             fiducials[i].tick + delay
             ));
      end else if (rsync_fall[pulse] != rsync_rise[pulse] + width && rsync_fall[pulse] != -1
                   && rsync_fall[pulse] != clear_at) begin
        fail($sformatf(
             "R-sync for fiducial %0d fell at tick %0d, expected %0d",
             fiducials[i].tick,
             rsync_fall[pulse],
             rsync_rise[pulse] + width
             ));
      end
      pulse++;
    end
    if (pulse != rsync_rise.size()) begin
      fail($sformatf("%0d R-sync pulses for %0d timely beats", rsync_rise.size(), pulse));
    end
    if (drop_count != 0 || drop_pulses != 0) begin
      fail($sformatf("%0d search-back candidates dropped", drop_count));
    end
  endtask

  // Match fiducials to annotations and score the detector
  task automatic score();
    longint start;
    longint finish;
    int true_positive;
    int false_negative;
    int false_positive;
    int search_back_beats;
    int worst_offset;
    int late_beats;
    real sensitivity;
    real predictivity;
    int pauses_seen;
    int pause_cursor;
    int pause_value;
    int delay;
    int latency;
    int latency_min;
    int latency_max;

    delay = clamp(delay_setting, int'(RsyncDelayMin), int'(RsyncDelayMax));
    latency_min = 1 << 30;
    latency_max = -(1 << 30);
    start = stim_index[0] + score_from;
    finish = stim_index[stim_index.size()-1];
    true_positive = 0;
    false_negative = 0;
    false_positive = 0;
    search_back_beats = 0;
    worst_offset = 0;
    late_beats = 0;

    foreach (beats[b]) begin
      int best;
      longint best_distance;
      bit scored;
      scored = beats[b].tick >= start
          && !(clear_at >= 0 && beats[b].tick >= clear_at && beats[b].tick < clear_at + score_from);
      best = -1;
      best_distance = MatchWindow + 1;
      foreach (fiducials[f]) begin
        longint distance;
        if (fiducials[f].matched) begin
          continue;
        end
        distance = fiducials[f].tick - beats[b].tick;
        if (distance < 0) begin
          distance = -distance;
        end
        if (distance < best_distance) begin
          best = f;
          best_distance = distance;
        end
      end
      if (!scored) begin
        // Beats still in the learning time only take their fiducial out of the count
        if (best >= 0) begin
          fiducials[best].matched = 1'b1;
        end
        continue;
      end
      if (best < 0) begin
        // Beats this close to the end may not be decided yet
        if (beats[b].tick + 3100 < finish) begin
          false_negative++;
          $display("MISS  beat at tick %0d (%s)", beats[b].tick, beats[b].kind);
        end
        continue;
      end
      fiducials[best].matched = 1'b1;
      beats[b].fiducial = best;
      true_positive++;
      if (!fiducials[best].search_back && !fiducials[best].late) begin
        latency = int'(fiducials[best].tick - beats[b].tick) + delay_at(fiducials[best].label);
        latency_min = (latency < latency_min) ? latency : latency_min;
        latency_max = (latency > latency_max) ? latency : latency_max;
      end
      if (fiducials[best].search_back) begin
        search_back_beats++;
      end
      if (fiducials[best].late) begin
        late_beats++;
      end
      if (check_apex) begin
        longint offset;
        offset = fiducials[best].tick - beats[b].apex;
        if (offset < 0) begin
          offset = -offset;
        end
        if (int'(offset) > worst_offset) begin
          worst_offset = int'(offset);
        end
        if (offset > 1) begin
          fail($sformatf(
               "fiducial %0d is %0d ticks from the apex at %0d",
               fiducials[best].tick,
               fiducials[best].tick - beats[b].apex,
               beats[b].apex
               ));
        end
      end
      if (check_kind) begin
        if ((beats[b].expect_kind == "P") != fiducials[best].pacer) begin
          fail($sformatf(
               "beat at %0d expected %s, got pacer flag %0d",
               beats[b].tick,
               beats[b].expect_kind,
               fiducials[best].pacer
               ));
        end
        if ((beats[b].expect_kind == "S") != fiducials[best].search_back) begin
          fail($sformatf(
               "beat at %0d expected %s, got search-back %0d late %0d",
               beats[b].tick,
               beats[b].expect_kind,
               fiducials[best].search_back,
               fiducials[best].late
               ));
        end
        if (beats[b].expect_kind == "R" && fiducials[best].late) begin
          fail($sformatf("beat at %0d decided late", beats[b].tick));
        end
      end
    end
    foreach (fiducials[f]) begin
      if (!fiducials[f].matched) begin
        false_positive++;
        $display("FALSE detection at tick %0d (search-back %0d, late %0d)", fiducials[f].tick,
                 fiducials[f].search_back, fiducials[f].late);
      end
    end

    sensitivity = 100.0 * true_positive / ((true_positive + false_negative) > 0 ?
        (true_positive + false_negative) : 1);
    predictivity = 100.0 * true_positive / ((true_positive + false_positive) > 0 ?
        (true_positive + false_positive) : 1);
    $display("tb: beats %0d, detected %0d, missed %0d, false %0d, search-back %0d, late %0d",
             true_positive + false_negative, true_positive, false_negative, false_positive,
             search_back_beats, late_beats);
    $display("tb: sensitivity %.2f%%, positive predictivity %.2f%%", sensitivity, predictivity);
    if (check_apex) begin
      $display("tb: largest fiducial distance from the apex %0d ticks", worst_offset);
    end
    if (latency_max >= latency_min) begin
      $display("tb: R-sync %0d to %0d ticks after the annotated R wave", latency_min, latency_max);
    end
    if (sensitivity * 10 < min_se) begin
      fail($sformatf("sensitivity %.2f%% below %0.1f%%", sensitivity, min_se / 10.0));
    end
    if (predictivity * 10 < min_ppv) begin
      fail($sformatf("positive predictivity %.2f%% below %0.1f%%", predictivity, min_ppv / 10.0));
    end

    // Pause expiries: the watermark passes the pause length after the beat
    pauses_seen = 0;
    pause_value = clamp(pause_setting, int'(PauseMin), int'(PauseMax));
    foreach (watermark_value[w]) begin
      bit at_fiducial;
      at_fiducial = 1'b0;
      foreach (fiducials[f]) begin
        if (fiducials[f].tick == watermark_value[w] && fiducials[f].label == watermark_label[w]) begin
          at_fiducial = 1'b1;
        end
      end
      // Expiries after the last beat only mark the end of the record
      if (!at_fiducial && watermark_value[w] != watermark_label[w] && watermark_value[w] != 0
          && watermark_value[w] < beats[beats.size()-1].tick) begin
        pauses_seen++;
        $display("tb: pause expiry at tick %0d, watermark %0d", watermark_label[w],
                 watermark_value[w]);
      end
    end
    pause_cursor = 0;
    foreach (pause_after[p]) begin
      bit found;
      found = 1'b0;
      foreach (beats[b]) begin
        if (beats[b].tick == pause_after[p] && beats[b].fiducial >= 0) begin
          longint expected;
          expected = fiducials[beats[b].fiducial].tick + pause_value;
          foreach (watermark_value[w]) begin
            if (watermark_value[w] == expected) begin
              found = 1'b1;
            end
          end
          if (!found) begin
            fail($sformatf(
                 "watermark never reached %0d after the beat at %0d",
                 expected,
                 fiducials[beats[b].fiducial].tick
                 ));
          end
        end
      end
      pause_cursor++;
    end
    if (expect_pauses >= 0 && pauses_seen != expect_pauses) begin
      fail($sformatf("%0d pause expiries, expected %0d", pauses_seen, expect_pauses));
    end
  endtask

  initial begin
    errors = 0;
    drop_pulses = 0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build_qrs/out/manual";
    if (!$value$plusargs("gen=%s", spec)) spec = "seconds:30,seed:1";
    if (!$value$plusargs("delay=%d", delay_setting)) delay_setting = 24;
    if (!$value$plusargs("width=%d", width_setting)) width_setting = 10;
    if (!$value$plusargs("refractory=%d", refractory_setting)) refractory_setting = 200;
    if (!$value$plusargs("pause=%d", pause_setting)) pause_setting = 2000;
    if (!$value$plusargs("enable=%d", enable_setting)) enable_setting = 7;
    if (!$value$plusargs("change_at=%d", change_at)) change_at = -1;
    if (!$value$plusargs("delay_after=%d", delay_after)) delay_after = delay_setting;
    if (!$value$plusargs("width_after=%d", width_after)) width_after = width_setting;
    if (!$value$plusargs("refractory_after=%d", refractory_after)) begin
      refractory_after = refractory_setting;
    end
    if (!$value$plusargs("pause_after=%d", pause_after_change)) pause_after_change = pause_setting;
    if (!$value$plusargs("enable_after=%d", enable_after)) enable_after = enable_setting;
    if (!$value$plusargs("spacing_extra=%d", spacing_extra)) spacing_extra = 0;
    if (!$value$plusargs("clear_at=%d", clear_at)) clear_at = -1;
    if (!$value$plusargs("min_se=%d", min_se)) min_se = 995;
    if (!$value$plusargs("min_ppv=%d", min_ppv)) min_ppv = 995;
    if (!$value$plusargs("expect_pauses=%d", expect_pauses)) expect_pauses = -1;
    if (!$value$plusargs("score_from=%d", score_from)) score_from = 2500;
    check_apex = $test$plusargs("check_apex");
    check_kind = $test$plusargs("check_kind");
    use_reset = $test$plusargs("use_reset");

    rst_n = 1'b0;
    clear = 1'b0;
    tick_valid = 1'b0;
    tick = '0;
    usable = '0;
    blank = 1'b0;
    lead_enable = NumLeads'(enable_setting);
    rsync_delay = 6'(delay_setting);
    rsync_width = 8'(width_setting);
    refractory = 12'(refractory_setting);
    pause = 12'(pause_setting);

    load_record();
    write_settings();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    $display("tb: driving ticks %0d to %0d cycles apart", TickSpacing, TickSpacing + spacing_extra);
    run_record();
    write_results();
    check_rules();
    score();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
