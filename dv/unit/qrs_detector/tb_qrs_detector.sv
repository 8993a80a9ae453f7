// QRS detector unit testbench

module tb_qrs_detector;
  import rbl_pkg::*;

  localparam int unsigned TickSpacing = 32;
  localparam int unsigned OutputLatency = 28;
  localparam int unsigned TimingLead = 3;
  localparam int MatchWindow = 100;
  localparam longint LearnScoreGap = 40;
  localparam longint TopOffset = 72569 + longint'(ExcisionDepth) * 512;
  localparam longint LatencyLimit = 50 * 8192;

  typedef struct {
    longint tick;
    longint apex;
    string kind;
    string expect_kind;
    longint source;
    int fiducial;
  } beat_entry_t;

  typedef struct {
    longint label;
    longint tick;
    bit search_back;
    bit late;
    bit pacer;
    bit settling;
    int fraction;
    bit matched;
  } fiducial_entry_t;

  typedef struct {
    longint arrival;
    longint energy_first;
    longint energy_last;
    longint timing_first;
    longint timing_last;
  } window_entry_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic timing_valid;
  sample_t [NumLeads-1:0] timing;
  logic timing_mains_60;
  logic tick_valid;
  tick_bus_t tick;
  logic [NumLeads-1:0] usable;
  logic blank_valid;
  blank_t blank;
  logic [NumLeads-1:0] lead_enable;
  logic [2*NumLeads-1:0] polarity_mode;
  logic [5:0] rsync_delay;
  logic [7:0] rsync_width;
  logic [11:0] refractory;
  logic [11:0] pause;
  logic [11:0] learn_ticks;
  logic [7:0] join_quiet;
  logic fiducial_valid;
  fiducial_t fiducial;
  tick_t watermark;
  logic rsync;
  logic [15:0] search_back_count;
  logic [15:0] drop_count;
  logic drop;
  logic [NumLeads-1:0] joined;
  logic [15:0] late_count;

  rbl_qrs_detector u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .clear_i                 (clear),
      .timing_valid_i          (timing_valid),
      .timing_i                (timing),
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
      .search_back_drop_count_o(drop_count),
      .search_back_drop_o      (drop),
      .joined_o                (joined),
      .late_count_o            (late_count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Record, annotations and results
  longint stim_index[$];
  int stim_sample[NumLeads][$];
  int stim_usable[$];
  int stim_timing[NumLeads][$];
  int stim_mains[$];
  window_entry_t windows[$];
  beat_entry_t beats[$];
  longint pause_after[$];
  fiducial_entry_t fiducials[$];
  longint watermark_label[$];
  longint watermark_value[$];
  longint join_label[$];
  int join_value[$];
  longint late_label[$];
  int late_value[$];
  longint rise_cycle[$];
  longint fall_cycle[$];
  longint strobe_cycle[longint];
  bit slow_tick[longint];
  int errors;
  int drop_pulses;

  // Latest strobe
  longint last_strobe;
  longint last_label;
  longint clear_cycle;
  bit running;
  bit rsync_seen;
  tick_t watermark_seen;
  logic [NumLeads-1:0] joined_seen;
  logic [15:0] late_seen;

  string outdir;
  string spec;
  int delay_setting;
  int width_setting;
  int refractory_setting;
  int pause_setting;
  int enable_setting;
  int polarity_setting;
  longint change_at;
  int delay_after;
  int width_after;
  int refractory_after;
  int pause_after_change;
  int enable_after;
  int learn_setting;
  int join_quiet_setting;
  int join_quiet_after;
  string join_spans;
  bit join_after_decision;
  bit join_not_blanked;
  bit no_late;
  longint learn_write_tick[$];
  int learn_write_value[$];
  longint expect_learn_ends[$];
  int early_false_min;
  int spacing;
  int spacing_extra;
  longint clear_at;
  int min_se;
  int min_ppv;
  bit check_apex;
  bit check_kind;
  bit use_reset;
  bit measure_latency;
  int expect_pauses;
  int expect_learning;
  int expect_settling;
  int score_from;
  int near_apex;
  longint detect_after;
  int expect_fiducials;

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
    return clamp(value, 1, int'(RsyncWidthMax));
  endfunction

  function automatic int mains_at(longint index);
    longint position;
    position = index - stim_index[0];
    if (position < 0 || position >= stim_index.size()) return 0;
    return stim_mains[position];
  endfunction

  // Split a list of items separated by slashes
  function automatic void split_list(string text, ref string items[$]);
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "/") begin
        if (i > start) items.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Learning length options: +learn_writes=tick:value/... and +expect_learn_ends=tick/...
  task automatic read_learn_options();
    string text;
    string items[$];
    longint tick_value;
    int value;

    if (!$value$plusargs("learn=%d", learn_setting)) learn_setting = 2560;
    if (!$value$plusargs("early_false_min=%d", early_false_min)) early_false_min = -1;
    if ($value$plusargs("learn_writes=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        if ($sscanf(items[i], "%d:%d", tick_value, value) != 2) begin
          $display("TEST FAILED: cannot read learn_writes item %s", items[i]);
          $finish;
        end
        learn_write_tick.push_back(tick_value);
        learn_write_value.push_back(value);
      end
    end
    items.delete();
    if ($value$plusargs("expect_learn_ends=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        if ($sscanf(items[i], "%d", tick_value) != 1) begin
          $display("TEST FAILED: cannot read expect_learn_ends item %s", items[i]);
          $finish;
        end
        expect_learn_ends.push_back(tick_value);
      end
    end
  endtask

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
    longint source;
    string kind;
    string expect_kind;
    longint fields[9];
    longint window[5];

    command = $sformatf("python3 dv/unit/qrs_detector/make_record.py '%s' --out %s", spec, outdir);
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
        "%d %d %d %d %d %d %d %d %d\n",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8]
    ) == 9) begin
      stim_index.push_back(fields[0]);
      for (int lead = 0; lead < NumLeads; lead++) begin
        stim_sample[lead].push_back(int'(fields[lead+1]));
        stim_timing[lead].push_back(int'(fields[lead+5]));
      end
      stim_usable.push_back(int'(fields[4]));
      stim_mains.push_back(int'(fields[8]));
    end
    $fclose(handle);

    handle = $fopen({outdir, "/blank.txt"}, "r");
    if (handle != 0) begin
      while ($fscanf(
          handle, "%d %d %d %d %d\n", window[0], window[1], window[2], window[3], window[4]
      ) == 5) begin
        windows.push_back('{window[0], window[1], window[2], window[3], window[4]});
      end
      $fclose(handle);
    end

    handle = $fopen({outdir, "/ann.txt"}, "r");
    if (handle == 0) begin
      $display("TEST FAILED: cannot open %s/ann.txt", outdir);
      $finish;
    end
    while ($fscanf(
        handle, "%s %d %d %s %s %d\n", word, first, second, kind, expect_kind, source
    ) == 6) begin
      if (word == "beat") begin
        beats.push_back('{first, second, kind, expect_kind, source, -1});
      end else begin
        pause_after.push_back(first);
      end
    end
    $fclose(handle);
    $display("tb: %0d ticks, %0d annotated beats, %0d blanking windows", stim_index.size(),
             beats.size(), windows.size());
  endtask

  task automatic write_settings(bit final_values);
    int handle;
    handle = $fopen({outdir, "/settings.txt"}, "w");
    $fdisplay(handle, "delay %0d", delay_setting);
    $fdisplay(handle, "width %0d", width_setting);
    $fdisplay(handle, "refractory %0d", refractory_setting);
    $fdisplay(handle, "pause %0d", pause_setting);
    $fdisplay(handle, "enable %0d", enable_setting);
    $fdisplay(handle, "polarity %0d", polarity_setting);
    $fdisplay(handle, "clear_at %0d", clear_at);
    $fdisplay(handle, "change_at %0d", change_at);
    $fdisplay(handle, "delay_after %0d", delay_after);
    $fdisplay(handle, "width_after %0d", width_after);
    $fdisplay(handle, "refractory_after %0d", refractory_after);
    $fdisplay(handle, "pause_after %0d", pause_after_change);
    $fdisplay(handle, "enable_after %0d", enable_after);
    $fdisplay(handle, "learn %0d", learn_setting);
    $fdisplay(handle, "join_quiet %0d", join_quiet_setting);
    $fdisplay(handle, "join_quiet_after %0d", join_quiet_after);
    foreach (learn_write_tick[i]) begin
      $fdisplay(handle, "learn_write %0d %0d", learn_write_tick[i], learn_write_value[i]);
    end
    if (final_values) begin
      $fdisplay(handle, "clear_cycle %0d", clear_cycle);
    end
    $fclose(handle);
  endtask

  // Cycle number from the time, counting rising edges so far
  function automatic longint cycle_now();
    return longint'(($time + 5) / 10);
  endfunction

  // Watch the outputs on their changes only, to keep long records fast
  always @(posedge fiducial_valid) begin
    @(negedge clk);
    if (running) begin
      if (cycle_now() != last_strobe + OutputLatency) begin
        fail($sformatf(
             "fiducial strobe %0d cycles after the strobe of tick %0d",
             cycle_now() - last_strobe,
             last_label
             ));
      end
      fiducials.push_back('{last_label, longint'(fiducial.tick), fiducial.search_back,
                          fiducial.late, fiducial.pacer, fiducial.settling, int'(fiducial.fraction),
                          1'b0});
      if (fiducial_valid) begin
        @(negedge clk);
        if (fiducial_valid) begin
          fail("fiducial strobe longer than one cycle");
        end
      end
    end
  end

  always @(watermark) begin
    @(negedge clk);
    if (running && watermark != watermark_seen) begin
      if (clear_cycle >= 0 && cycle_now() >= clear_cycle && cycle_now() <= clear_cycle + 3) begin
        watermark_label.push_back(clear_at);
      end else begin
        if (cycle_now() != last_strobe + OutputLatency) begin
          fail($sformatf(
               "watermark change %0d cycles after the strobe of tick %0d",
               cycle_now() - last_strobe,
               last_label
               ));
        end
        watermark_label.push_back(last_label);
      end
      watermark_value.push_back(longint'(watermark));
      watermark_seen = watermark;
    end
  end

  // Label an output change with its tick, or with the clear that caused it
  task automatic change_label(string what, output longint label);
    if (clear_cycle >= 0 && cycle_now() >= clear_cycle && cycle_now() <= clear_cycle + 3) begin
      label = clear_at;
      return;
    end
    if (cycle_now() != last_strobe + OutputLatency) begin
      fail($sformatf(
           "%s change %0d cycles after the strobe of tick %0d", what, cycle_now() - last_strobe, last_label
           ));
    end
    label = last_label;
  endtask

  always @(joined) begin
    @(negedge clk);
    if (running && joined != joined_seen) begin
      longint label;
      change_label("joined_o", label);
      join_label.push_back(label);
      join_value.push_back(int'(joined));
      joined_seen = joined;
    end
  end

  always @(late_count) begin
    @(negedge clk);
    if (running && late_count != late_seen) begin
      longint label;
      change_label("late_count_o", label);
      late_label.push_back(label);
      late_value.push_back(int'(late_count));
      late_seen = late_count;
    end
  end

  always @(rsync) begin
    @(negedge clk);
    if (running && rsync != rsync_seen) begin
      if (rsync) begin
        rise_cycle.push_back(cycle_now());
        fall_cycle.push_back(-1);
      end else begin
        if (clear_cycle >= 0 && cycle_now() >= clear_cycle && cycle_now() <= clear_cycle + 3) begin
          fall_cycle[fall_cycle.size()-1] = -2;
        end else begin
          fall_cycle[fall_cycle.size()-1] = cycle_now();
        end
      end
      rsync_seen = rsync;
    end
  end

  always @(posedge drop) begin
    if (running) begin
      drop_pulses++;
    end
  end

  // Wait a number of cycles from one falling edge to another
  task automatic wait_cycles(int count);
    if (count > 0) begin
      #(10 * count - 1);
      @(negedge clk);
    end
  endtask

  // Drive every tick: window, timing sample, then the strobe
  task automatic run_record();
    int window_next;
    int gap;
    int phase;

    window_next = 0;
    running = 1'b1;
    for (int position = 0; position < stim_index.size(); position++) begin
      longint index;
      index = stim_index[position];
      gap   = spacing + ((spacing_extra > 0) ? int'($urandom_range(0, spacing_extra)) : 0);
      if (slow_tick.exists(index)) begin
        gap = int'(CyclesPerTick);
      end

      // Windows in force from this tick arrive just after the previous strobe
      phase = 1;
      while (window_next < windows.size() && windows[window_next].arrival <= index) begin
        if (!(clear_at >= 0 && index == clear_at)) begin
          blank_valid = 1'b1;
          blank.energy.first = tick_t'(windows[window_next].energy_first);
          blank.energy.last = tick_t'(windows[window_next].energy_last);
          blank.timing.first = tick_t'(windows[window_next].timing_first);
          blank.timing.last = tick_t'(windows[window_next].timing_last);
          wait_cycles(1);
          blank_valid = 1'b0;
          phase++;
        end
        window_next++;
      end

      // Clear, or a reset that ends, just before the timing sample of this tick
      if (clear_at >= 0 && index == clear_at) begin
        wait_cycles(gap - int'(TimingLead) - phase - 2);
        if (use_reset) begin
          rst_n = 1'b0;
          clear_cycle = cycle_now();
        end
        wait_cycles(1);
        if (use_reset) begin
          rst_n = 1'b1;
        end else begin
          clear = 1'b1;
          clear_cycle = cycle_now();
        end
        wait_cycles(1);
        clear = 1'b0;
      end else begin
        wait_cycles(gap - int'(TimingLead) - phase);
      end

      // Timing sample of this tick, a few cycles before its strobe
      timing_valid = 1'b1;
      for (int lead = 0; lead < NumLeads; lead++) begin
        timing[lead] = sample_t'(stim_timing[lead][position]);
      end
      timing_mains_60 = stim_mains[position][0];
      wait_cycles(1);
      timing_valid = 1'b0;
      wait_cycles(int'(TimingLead) - 1);

      // Strobe
      tick_valid = 1'b1;
      tick.index = tick_t'(index);
      for (int lead = 0; lead < NumLeads; lead++) begin
        tick.sample[lead] = sample_t'(stim_sample[lead][position]);
      end
      usable = NumLeads'(stim_usable[position]);
      if (change_at >= 0 && index >= change_at) begin
        lead_enable = NumLeads'(enable_after);
        join_quiet = 8'(join_quiet_after);
        rsync_delay = 6'(delay_after);
        rsync_width = 8'(width_after);
        refractory = 12'(refractory_after);
        pause = 12'(pause_after_change);
      end
      foreach (learn_write_tick[i]) begin
        if (learn_write_tick[i] == index) begin
          learn_ticks = 12'(learn_write_value[i]);
          $display("tb: LEARN_TICKS %0d from the strobe of tick %0d", learn_write_value[i], index);
        end
      end
      last_strobe = cycle_now();
      last_label = index;
      strobe_cycle[index] = cycle_now();
      wait_cycles(1);
      tick_valid = 1'b0;
      if (position > 0 && position % 20000 == 0) begin
        $display("tb: tick %0d of %0d, %0d fiducials", position, stim_index.size(),
                 fiducials.size());
      end
    end

    // Let the last events happen
    wait_cycles(spacing + 8192 + int'(OutputLatency));
    running = 1'b0;
  endtask

  task automatic write_results();
    int handle;
    handle = $fopen({outdir, "/fid_rtl.txt"}, "w");
    foreach (fiducials[i]) begin
      $fdisplay(handle, "%0d %0d %0d %0d %0d %0d %0d", fiducials[i].label, fiducials[i].tick,
                fiducials[i].search_back, fiducials[i].late, fiducials[i].pacer,
                fiducials[i].settling, fiducials[i].fraction);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/wm_rtl.txt"}, "w");
    foreach (watermark_label[i]) begin
      $fdisplay(handle, "%0d %0d", watermark_label[i], watermark_value[i]);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/rsync_rtl.txt"}, "w");
    foreach (rise_cycle[i]) begin
      if (fall_cycle[i] == -2) begin
        $fdisplay(handle, "%0d clear", rise_cycle[i]);
      end else begin
        $fdisplay(handle, "%0d %0d", rise_cycle[i], fall_cycle[i]);
      end
    end
    $fclose(handle);
    handle = $fopen({outdir, "/count_rtl.txt"}, "w");
    $fdisplay(handle, "%0d %0d", search_back_count, drop_count);
    $fclose(handle);
    handle = $fopen({outdir, "/join_rtl.txt"}, "w");
    foreach (join_label[i]) begin
      $fdisplay(handle, "%0d %0d", join_label[i], join_value[i]);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/late_rtl.txt"}, "w");
    foreach (late_label[i]) begin
      $fdisplay(handle, "%0d %0d", late_label[i], late_value[i]);
    end
    $fclose(handle);
    handle = $fopen({outdir, "/cycles.txt"}, "w");
    foreach (strobe_cycle[index]) begin
      $fdisplay(handle, "%0d %0d", index, strobe_cycle[index]);
    end
    $fclose(handle);
  endtask

  // Rise cycle of an R-sync event at tick k with offset o
  function automatic longint event_cycle(longint k, int offset);
    longint result;
    if (!strobe_cycle.exists(k)) return -1;
    result = strobe_cycle[k] + OutputLatency + offset;
    if (strobe_cycle.exists(k + 1) && strobe_cycle[k+1] + OutputLatency < result) begin
      result = strobe_cycle[k+1] + OutputLatency;
    end
    return result;
  endfunction

  function automatic bit pin_high_at(longint at);
    foreach (rise_cycle[i]) begin
      if (rise_cycle[i] <= at && (fall_cycle[i] < 0 || fall_cycle[i] > at)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit pulsed(fiducial_entry_t entry);
    return !entry.search_back && !entry.late && !entry.pacer && !entry.settling;
  endfunction

  // Order, watermark promise and R-sync timing
  task automatic check_rules();
    longint last_tick;
    int mark;
    int pulse;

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
      if (fiducials[i].search_back && (fiducials[i].fraction != 0 || fiducials[i].pacer
                                       || fiducials[i].settling || fiducials[i].late)) begin
        fail($sformatf("search-back fiducial %0d carries flags or a fraction", fiducials[i].tick));
      end
    end
    for (int i = 1; i < watermark_value.size(); i++) begin
      if (watermark_value[i] < watermark_value[i-1] && watermark_label[i] != clear_at) begin
        fail($sformatf("watermark fell from %0d to %0d", watermark_value[i-1], watermark_value[i]));
      end
    end

    // Every pulsed beat rises D ticks minus half a tick plus its fraction after the apex tick
    pulse = 0;
    foreach (fiducials[i]) begin
      longint apex;
      longint expected;
      int delay;
      if (!pulsed(fiducials[i])) begin
        continue;
      end
      delay = delay_at(fiducials[i].label);
      apex  = fiducials[i].tick + longint'(TimingDelay[mains_at(fiducials[i].label)]);
      if (fiducials[i].label - apex > delay - 1) begin
        fail($sformatf(
             "beat %0d decided %0d ticks after its apex without the late flag",
             fiducials[i].tick,
             fiducials[i].label - apex
             ));
      end
      expected = event_cycle(apex + delay - 1, 4096 + fiducials[i].fraction);
      if (expected < 0 || (clear_at >= 0 && apex + delay - 1 >= clear_at - 1
                           && fiducials[i].label < clear_at)) begin
        continue;
      end
      while (pulse < rise_cycle.size() && rise_cycle[pulse] < expected) begin
        pulse++;
      end
      if (pulse < rise_cycle.size() && rise_cycle[pulse] == expected) begin
        pulse++;
      end else if (!pin_high_at(expected)) begin
        fail($sformatf(
             "no R-sync rise at cycle %0d for fiducial %0d (fraction %0d)",
             expected,
             fiducials[i].tick,
             fiducials[i].fraction
             ));
      end
    end
    if (drop_count != 0 || drop_pulses != 0) begin
      fail($sformatf("%0d search-back candidates dropped", drop_count));
    end
  endtask

  // Window in force for a tick: the latest one that arrived before its strobe
  function automatic bit tick_blanked(longint index);
    int chosen;
    chosen = -1;
    foreach (windows[w]) begin
      if (windows[w].arrival <= index) chosen = w;
    end
    if (chosen < 0) return 1'b0;
    return (index >= windows[chosen].energy_first && index <= windows[chosen].energy_last)
        || (index >= windows[chosen].timing_first && index <= windows[chosen].timing_last);
  endfunction

  // Late count against the fiducial stream, and where each returning lead joined
  task automatic check_joins();
    int late_expected;
    int late_total;
    string items[$];

    late_expected = 0;
    late_total = 0;
    foreach (fiducials[i]) begin
      if (fiducials[i].late && !fiducials[i].search_back) begin
        late_total++;
        if (!(clear_at >= 0 && fiducials[i].label < clear_at)) late_expected++;
      end
    end
    $display("tb: %0d late real-time fiducials (target 0), late_count_o %0d", late_total, late_count);
    if (late_count != 16'(late_expected)) begin
      fail($sformatf("late_count_o %0d, %0d late real-time fiducials since the last clear",
                     late_count, late_expected));
    end
    if (late_total != 0 && no_late) begin
      fail($sformatf("%0d late real-time fiducials, the target is none", late_total));
    end

    // Every return of a lead and the join after it
    split_list(join_spans, items);
    for (int lead = 0; lead < NumLeads; lead++) begin
      int span_min;
      int span_max;
      span_min = -1;
      span_max = -1;
      foreach (items[i]) begin
        int which;
        int low;
        int high;
        if ($sscanf(items[i], "%d:%d:%d", which, low, high) == 3 && which == lead) begin
          span_min = low;
          span_max = high;
        end
      end
      for (int position = 1; position < stim_index.size(); position++) begin
        longint back;
        longint join_tick;
        int value;
        if (!stim_usable[position][lead] || stim_usable[position-1][lead] || !enable_setting[lead]) begin
          continue;
        end
        back = stim_index[position];
        join_tick = -1;
        value = 0;
        foreach (join_label[i]) begin
          if (join_label[i] >= back && join_value[i][lead] && !value[lead]) begin
            join_tick = join_label[i];
            break;
          end
          value = join_value[i];
        end
        $display("tb: lead %0d back at tick %0d, joined at %0d", lead, back, join_tick);
        if (span_min >= 0 && (join_tick < back + span_min || join_tick > back + span_max)) begin
          fail($sformatf("lead %0d back at %0d joined at %0d, expected %0d to %0d ticks later", lead,
                         back, join_tick, span_min, span_max));
        end
        if (join_tick >= 0 && join_after_decision) begin
          bit found;
          found = 1'b0;
          foreach (fiducials[f]) begin
            if (fiducials[f].label >= back + 254 && fiducials[f].label < join_tick) found = 1'b1;
          end
          if (!found) fail($sformatf("lead %0d joined at %0d with no decision since its join fell due",
                                     lead, join_tick));
        end
        if (join_tick >= 0 && join_not_blanked && (tick_blanked(join_tick) || tick_blanked(join_tick - 1))) begin
          fail($sformatf("lead %0d joined at %0d on or after a blanked tick", lead, join_tick));
        end
      end
    end
  endtask

  // Find the rise of the pulse of one fiducial
  function automatic longint rise_of(fiducial_entry_t entry);
    longint apex;
    apex = entry.tick + longint'(TimingDelay[mains_at(entry.label)]);
    return event_cycle(apex + delay_at(entry.label) - 1, 4096 + entry.fraction);
  endfunction

  // Watermark change that a fiducial made
  function automatic bit fiducial_watermark(int w);
    foreach (fiducials[f]) begin
      if (fiducials[f].tick == watermark_value[w] && fiducials[f].label == watermark_label[w]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Learning periods and the 40 ticks after each, which are not scored. A period starts with the
  // record, at a clear or reset, or on the tick after the pause expiry that restarts learning.
  task automatic find_learning_spans(ref longint span_first[$], ref longint span_last[$]);
    longint period_start;
    period_start = stim_index[0];
    foreach (watermark_value[w]) begin
      if (watermark_value[w] == 0) begin
        if (clear_at >= 0 && watermark_label[w] == clear_at) period_start = clear_at;
        continue;
      end
      if (fiducial_watermark(w)) begin
        continue;
      end
      if (watermark_value[w] == watermark_label[w] - longint'(TimingDelay[0])) begin
        span_first.push_back(period_start);
        span_last.push_back(watermark_label[w] + LearnScoreGap);
        $display("tb: learning from tick %0d to %0d, beats scored from tick %0d", period_start,
                 watermark_label[w], watermark_label[w] + LearnScoreGap + 1);
      end else begin
        period_start = watermark_label[w] + 1;
      end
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
    int late_beats;
    int paced_beats;
    int settling_beats;
    real worst_offset;
    real sensitivity;
    real predictivity;
    int pauses_seen;
    int learning_ends;
    longint learn_end_ticks[$];
    longint span_first[$];
    longint span_last[$];
    int early_false;
    int pause_value;
    longint latency_min;
    longint latency_max;
    int latency_count;

    latency_min = 1 << 40;
    latency_max = -(1 << 40);
    latency_count = 0;
    start = stim_index[0] + score_from;
    find_learning_spans(span_first, span_last);
    finish = stim_index[stim_index.size()-1];
    true_positive = 0;
    false_negative = 0;
    false_positive = 0;
    early_false = 0;
    search_back_beats = 0;
    late_beats = 0;
    paced_beats = 0;
    settling_beats = 0;
    worst_offset = 0.0;

    foreach (beats[b]) begin
      int best;
      longint best_distance;
      bit scored;
      scored = beats[b].tick >= start
          && !(clear_at >= 0 && beats[b].tick >= clear_at && beats[b].tick < clear_at + score_from);
      foreach (span_first[i]) begin
        if (beats[b].tick >= span_first[i] && beats[b].tick <= span_last[i]) scored = 1'b0;
      end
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
      search_back_beats += fiducials[best].search_back;
      late_beats += fiducials[best].late;
      paced_beats += fiducials[best].pacer;
      settling_beats += fiducials[best].settling;

      // R-sync latency from the apex at the source, on a grid of 8,192 cycles per tick
      if (measure_latency && pulsed(fiducials[best])) begin
        longint rise;
        longint rise_tick;
        longint latency;
        rise = rise_of(fiducials[best]);
        rise_tick = fiducials[best].tick + longint'(TimingDelay[mains_at(fiducials[best].label)]) +
            longint'(delay_at(fiducials[best].label)) - 1;
        if (!strobe_cycle.exists(
                rise_tick + 1
            ) || rise_cycle.size() == 0 || strobe_cycle[rise_tick+1] - strobe_cycle[rise_tick] !=
                longint'(CyclesPerTick)) begin
          fail($sformatf("R-sync of the beat at %0d outside the real-time spacing", beats[b].tick));
        end else begin
          bit seen;
          seen = 1'b0;
          foreach (rise_cycle[r]) begin
            if (rise_cycle[r] == rise) seen = 1'b1;
          end
          if (!seen) begin
            fail($sformatf("no rising edge of rsync_o for the beat at %0d", beats[b].tick));
          end
          latency = longint'(CyclesPerTick) * rise_tick + (rise - strobe_cycle[rise_tick])
                  - beats[b].source;
          latency_min = (latency < latency_min) ? latency : latency_min;
          latency_max = (latency > latency_max) ? latency : latency_max;
          latency_count++;
          if (latency + TopOffset >= LatencyLimit) begin
            fail($sformatf(
                 "R-sync latency %0d cycles (%.3f ms) for the beat at %0d reaches 50 ms",
                 latency + TopOffset,
                 real'(latency + TopOffset) / 8192.0,
                 beats[b].tick
                 ));
          end
        end
      end

      if (check_apex) begin
        real offset;
        offset = real'(fiducials[best].tick) - real'(beats[b].source) / 8192.0;
        if (offset < 0) begin
          offset = -offset;
        end
        if (offset > worst_offset) begin
          worst_offset = offset;
        end
        if (offset > 1.0) begin
          fail($sformatf(
               "fiducial %0d is %.2f ticks from the source apex at %.2f",
               fiducials[best].tick,
               real'(fiducials[best].tick) - real'(beats[b].source) / 8192.0,
               real'(beats[b].source) / 8192.0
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
      if (fiducials[f].matched) begin
        continue;
      end

      // With a learning period that missed every complex, a P or T wave before scoring is expected
      if (early_false_min >= 0 && fiducials[f].tick < start) begin
        longint previous;
        longint following;
        previous  = -1;
        following = -1;
        foreach (beats[b]) begin
          if (beats[b].tick <= fiducials[f].tick) previous = beats[b].tick;
          else if (following < 0) following = beats[b].tick;
        end
        early_false++;
        $display("tb: early false detection at tick %0d, %0d ticks after the beat at %0d and %0d before the next",
                 fiducials[f].tick, fiducials[f].tick - previous, previous, following - fiducials[f].tick);
        continue;
      end
      false_positive++;
      $display("FALSE detection at tick %0d (search-back %0d, late %0d)", fiducials[f].tick,
               fiducials[f].search_back, fiducials[f].late);
    end
    if (early_false_min >= 0 && early_false < early_false_min) begin
      fail($sformatf("%0d early false detections, at least %0d expected", early_false,
                     early_false_min));
    end

    sensitivity = 100.0 * true_positive / ((true_positive + false_negative) > 0 ?
        (true_positive + false_negative) : 1);
    predictivity = 100.0 * true_positive / ((true_positive + false_positive) > 0 ?
        (true_positive + false_positive) : 1);
    $display("tb: beats %0d, detected %0d, missed %0d, false %0d, search-back %0d, late %0d",
             true_positive + false_negative, true_positive, false_negative, false_positive,
             search_back_beats, late_beats);
    $display("tb: paced %0d, settling %0d", paced_beats, settling_beats);
    $display("tb: sensitivity %.2f%%, positive predictivity %.2f%%", sensitivity, predictivity);
    if (check_apex) begin
      $display("tb: largest fiducial distance from the source apex %.2f ticks", worst_offset);
    end
    if (measure_latency) begin
      if (latency_count == 0) begin
        fail("no pulsed beat to measure");
      end else begin
        $display("tb: R-sync latency over %0d beats: %0d to %0d cycles, spread %0d cycles",
                 latency_count, latency_min + TopOffset, latency_max + TopOffset,
                 latency_max - latency_min);
        $display("tb: R-sync latency from the modulator input %.3f to %.3f ms, spread %.3f ms",
                 real'(latency_min + TopOffset) / 8192.0, real'(latency_max + TopOffset) / 8192.0,
                 real'(latency_max - latency_min) / 8192.0);
        if (latency_max - latency_min > 8192) begin
          fail($sformatf(
               "R-sync spread %0d cycles (%.3f ms) exceeds one tick",
               latency_max - latency_min,
               real'(latency_max - latency_min) / 8192.0
               ));
        end
      end
    end
    if (expect_settling >= 0 && settling_beats != expect_settling) begin
      fail($sformatf("%0d settling beats, expected %0d", settling_beats, expect_settling));
    end
    if (sensitivity * 10 < min_se) begin
      fail($sformatf("sensitivity %.2f%% below %0.1f%%", sensitivity, min_se / 10.0));
    end
    if (predictivity * 10 < min_ppv) begin
      fail($sformatf("positive predictivity %.2f%% below %0.1f%%", predictivity, min_ppv / 10.0));
    end

    // Pause expiries and learning ends: watermark changes away from a fiducial
    pauses_seen   = 0;
    learning_ends = 0;
    pause_value   = clamp(pause_setting, int'(PauseMin), int'(PauseMax));
    foreach (watermark_value[w]) begin
      bit at_fiducial;
      at_fiducial = 1'b0;
      foreach (fiducials[f]) begin
        if (fiducials[f].tick == watermark_value[w] && fiducials[f].label == watermark_label[w]) begin
          at_fiducial = 1'b1;
        end
      end
      if (at_fiducial || watermark_value[w] == 0) begin
        continue;
      end
      if (watermark_value[w] == watermark_label[w] - longint'(TimingDelay[0])) begin
        learning_ends++;
        learn_end_ticks.push_back(watermark_label[w]);
        $display("tb: learning ends at tick %0d", watermark_label[w]);
      end else if (watermark_value[w] < beats[beats.size()-1].tick) begin
        // Expiries after the last beat only mark the end of the record
        pauses_seen++;
        $display("tb: pause expiry at tick %0d, watermark %0d", watermark_label[w],
                 watermark_value[w]);
      end
    end
    foreach (pause_after[p]) begin
      foreach (beats[b]) begin
        if (beats[b].tick == pause_after[p] && beats[b].fiducial >= 0) begin
          longint expected;
          bit found;
          found = 1'b0;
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
    end
    if (expect_pauses >= 0 && pauses_seen != expect_pauses) begin
      fail($sformatf("%0d pause expiries, expected %0d", pauses_seen, expect_pauses));
    end
    if (expect_learning >= 0 && learning_ends != expect_learning) begin
      fail($sformatf("%0d learning periods ended, expected %0d", learning_ends, expect_learning));
    end
    if (expect_learn_ends.size() > 0 && learn_end_ticks != expect_learn_ends) begin
      fail($sformatf("learning ended at ticks %p, expected %p", learn_end_ticks, expect_learn_ends));
    end
  endtask

  // Ticks from a fiducial to the nearest input apex, as a real number
  function automatic real apex_distance(longint tick);
    real best;
    best = 1.0e9;
    foreach (beats[b]) begin
      real distance;
      distance = real'(tick) - real'(beats[b].source) / real'(CyclesPerTick);
      if (distance < 0) distance = -distance;
      if (distance < best) best = distance;
    end
    return best;
  endfunction

  // Fiducials and R-sync pulses only at R waves, and every beat after a given tick detected. These
  // checks use the record's input apexes alone, not the model.
  task automatic check_apexes();
    longint finish;

    if (expect_fiducials >= 0 && fiducials.size() != expect_fiducials) begin
      fail($sformatf("%0d fiducials, expected %0d", fiducials.size(), expect_fiducials));
    end
    if (near_apex < 0) return;
    $display("tb: checking fiducials and R-sync rises within %0d ticks of an input apex", near_apex);
    foreach (fiducials[f]) begin
      real distance;
      distance = apex_distance(fiducials[f].tick);
      $display("tb: fiducial %0d reported at %0d, %.2f ticks from the nearest input apex",
               fiducials[f].tick, fiducials[f].label, distance);
      if (distance > real'(near_apex)) begin
        fail($sformatf("fiducial %0d lies %.2f ticks from the nearest input apex", fiducials[f].tick,
                       distance));
      end
    end

    // A rise event at tick Ft + D - 1 lands in the output cycle of that tick or the next one
    foreach (rise_cycle[r]) begin
      longint rise_tick;
      real distance;
      rise_tick = -1;
      foreach (strobe_cycle[index]) begin
        if (strobe_cycle[index] + OutputLatency <= rise_cycle[r]) rise_tick = index;
      end
      distance = apex_distance(rise_tick - longint'(TimingDelay[mains_at(rise_tick)]) -
                               longint'(delay_at(rise_tick)) + 1);
      $display("tb: R-sync rise at cycle %0d in tick %0d", rise_cycle[r], rise_tick);
      if (distance > real'(near_apex + 1)) begin
        fail($sformatf("R-sync rise in tick %0d lies %.2f ticks from the pulse of every input apex",
                       rise_tick, distance));
      end
    end

    // Every beat after the given tick, and decided before the record ends, has a fiducial
    finish = stim_index[stim_index.size()-1];
    foreach (beats[b]) begin
      real apex;
      bit found;
      apex = real'(beats[b].source) / real'(CyclesPerTick);
      if (detect_after < 0 || beats[b].tick <= detect_after
          || beats[b].tick + longint'(RsyncDelayMax + TimingDelay[0] + 8) >= finish) begin
        continue;
      end
      found = 1'b0;
      foreach (fiducials[f]) begin
        real distance;
        distance = real'(fiducials[f].tick) - apex;
        if (distance < 0) distance = -distance;
        if (distance <= real'(near_apex)) found = 1'b1;
      end
      if (!found) begin
        fail($sformatf("no fiducial within %0d ticks of the input apex at %.2f", near_apex, apex));
      end
    end
  endtask

  initial begin
    errors = 0;
    drop_pulses = 0;
    last_strobe = 0;
    last_label = -1;
    clear_cycle = -1;
    running = 1'b0;
    rsync_seen = 1'b0;
    watermark_seen = '0;
    joined_seen = '0;
    late_seen = '0;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = "build/out/manual";
    if (!$value$plusargs("gen=%s", spec)) spec = "seconds:30,seed:1";
    if (!$value$plusargs("delay=%d", delay_setting)) delay_setting = 25;
    if (!$value$plusargs("width=%d", width_setting)) width_setting = 10;
    if (!$value$plusargs("refractory=%d", refractory_setting)) refractory_setting = 200;
    if (!$value$plusargs("pause=%d", pause_setting)) pause_setting = 2000;
    if (!$value$plusargs("enable=%d", enable_setting)) enable_setting = 7;
    if (!$value$plusargs("polarity=%d", polarity_setting)) polarity_setting = 0;
    if (!$value$plusargs("change_at=%d", change_at)) change_at = -1;
    if (!$value$plusargs("delay_after=%d", delay_after)) delay_after = delay_setting;
    if (!$value$plusargs("width_after=%d", width_after)) width_after = width_setting;
    if (!$value$plusargs("refractory_after=%d", refractory_after)) begin
      refractory_after = refractory_setting;
    end
    if (!$value$plusargs("pause_after=%d", pause_after_change)) pause_after_change = pause_setting;
    if (!$value$plusargs("enable_after=%d", enable_after)) enable_after = enable_setting;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = TickSpacing;
    if (!$value$plusargs("spacing_extra=%d", spacing_extra)) spacing_extra = 0;
    if (!$value$plusargs("clear_at=%d", clear_at)) clear_at = -1;
    if (!$value$plusargs("min_se=%d", min_se)) min_se = 995;
    if (!$value$plusargs("min_ppv=%d", min_ppv)) min_ppv = 995;
    if (!$value$plusargs("expect_pauses=%d", expect_pauses)) expect_pauses = -1;
    if (!$value$plusargs("expect_learning=%d", expect_learning)) expect_learning = -1;
    if (!$value$plusargs("expect_settling=%d", expect_settling)) expect_settling = -1;
    if (!$value$plusargs("score_from=%d", score_from)) score_from = 0;
    if (!$value$plusargs("near_apex=%d", near_apex)) near_apex = -1;
    if (!$value$plusargs("detect_after=%d", detect_after)) detect_after = -1;
    if (!$value$plusargs("expect_fiducials=%d", expect_fiducials)) expect_fiducials = -1;
    read_learn_options();
    if (!$value$plusargs("join_quiet=%d", join_quiet_setting)) join_quiet_setting = 64;
    if (!$value$plusargs("join_quiet_after=%d", join_quiet_after)) join_quiet_after = join_quiet_setting;
    if (!$value$plusargs("join_span=%s", join_spans)) join_spans = "";
    join_after_decision = $test$plusargs("join_after_decision");
    join_not_blanked = $test$plusargs("join_not_blanked");
    no_late = $test$plusargs("no_late");
    check_apex = $test$plusargs("check_apex");
    check_kind = $test$plusargs("check_kind");
    use_reset = $test$plusargs("use_reset");
    measure_latency = $test$plusargs("measure_latency");
    if (spacing < int'(TickSpacing)) begin
      $display("TEST FAILED: tick spacing %0d below %0d", spacing, TickSpacing);
      $finish;
    end

    rst_n = 1'b0;
    clear = 1'b0;
    timing_valid = 1'b0;
    timing = '0;
    timing_mains_60 = 1'b0;
    tick_valid = 1'b0;
    tick = '0;
    usable = '0;
    blank_valid = 1'b0;
    blank = '0;
    lead_enable = NumLeads'(enable_setting);
    polarity_mode = (2 * NumLeads)'(polarity_setting);
    rsync_delay = 6'(delay_setting);
    rsync_width = 8'(width_setting);
    refractory = 12'(refractory_setting);
    pause = 12'(pause_setting);
    learn_ticks = 12'(learn_setting);
    join_quiet = 8'(join_quiet_setting);

    load_record();
    write_settings(1'b0);

    // Space the ticks around each expected R-sync rise as in real time
    if (measure_latency) begin
      foreach (beats[b]) begin
        longint rise_tick;
        rise_tick = beats[b].tick + longint'(TimingDelay[0]) + longint'(delay_at(beats[b].tick)) -
            1;
        for (longint index = rise_tick - 4; index <= rise_tick + 6; index++) begin
          slow_tick[index] = 1'b1;
        end
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    $display("tb: driving ticks %0d to %0d cycles apart", spacing, spacing + spacing_extra);
    run_record();
    write_results();
    write_settings(1'b1);
    check_rules();
    check_joins();
    score();
    check_apexes();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
