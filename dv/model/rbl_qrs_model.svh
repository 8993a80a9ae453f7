// QRS detector reference model

class rbl_qrs_model;

  localparam int unsigned LearnTicksMin = 674;
  localparam int unsigned LearnSettleTicks = 384;
  localparam int unsigned JoinTicks = 255;
  localparam int unsigned JoinWaitTicks = 4095;
  localparam int unsigned JoinQuietShift = 5;
  localparam int unsigned QuietMax = 255;
  localparam int unsigned LateMax = 65535;
  localparam int unsigned SpanTicks = 64;
  localparam longint unsigned HistoryReach = 3967;
  localparam longint unsigned ThresholdFloor = 16;
  localparam int unsigned DelayMin = 25;
  localparam int unsigned DelayMax = 25;
  localparam int unsigned WidthMax = 191;
  localparam int unsigned TimingDelayTicks = 10;
  localparam int unsigned FitReach = 6;
  localparam int unsigned DelayLineTicks = DelayMax + FitReach;
  localparam int unsigned SettleBefore = 6;
  localparam int unsigned SettleAfter = 5;
  localparam int unsigned OutputLatency = 28;
  localparam int unsigned HalfTick = 4096;
  localparam int unsigned SinceMax = 65535;
  localparam int unsigned ChangeMax = 255;

  typedef struct {
    bit valid;
    longint unsigned value;
    tick_t tick;
  } entry_t;

  typedef struct {
    tick_t tick;
    tick_t watermark;
  } watermark_t;

  // Pin edge in the output cycle of a tick plus an offset
  typedef struct {
    tick_t tick;
    int unsigned offset;
    bit level;
  } edge_t;

  typedef struct {
    tick_t tick;
    int unsigned offset;
  } event_t;

  // Joined leads and late count after a tick
  typedef struct {
    tick_t tick;
    logic [NumLeads-1:0] joined;
    logic [15:0] late_count;
  } status_t;

  // Registers
  logic [5:0] rsync_delay = 6'd25;
  logic [7:0] rsync_width = 8'd10;
  logic [11:0] refractory = 12'd200;
  logic [11:0] pause = 12'd2000;
  logic [11:0] learn_ticks = 12'd2560;
  logic [NumLeads-1:0] lead_enable = '1;
  logic [2*NumLeads-1:0] polarity_mode = '0;
  logic [7:0] join_quiet = 8'd64;

  // Per-lead state
  int unsigned use_count[NumLeads];
  int unsigned quiet_count[NumLeads];
  bit joined_lead[NumLeads];
  longint lowpass[NumLeads][2];
  longint baseline[NumLeads];
  longint high_extreme[NumLeads];
  longint low_extreme[NumLeads];
  longint polarity_score[NumLeads];
  longint unsigned smoothed;
  longint unsigned smoothed_history[2];
  bit previous_blank;
  bit previous_timing_blank;
  bit previous_learning;

  // Levels and learning
  bit learning_active;
  int unsigned learning_count;
  longint unsigned learning_max;
  bit unjoined;
  longint unsigned signal_level;
  longint unsigned noise_level;
  tick_t eligible_start;
  bit armed;

  // Peak span and delay line
  entry_t blocks[3];
  entry_t delay_line[$];

  // Open detection
  bit open;
  tick_t detection_tick;
  entry_t candidate;
  entry_t fallback;
  longint unsigned energy_peak;

  // Search-back
  tick_t anchor;
  bit anchor_real;
  bit anchor_valid;
  bit stage;
  int unsigned rr_history[8];
  bit held;
  longint unsigned held_energy;
  tick_t held_tick;

  // Blanking and mains setting
  bit window_valid;
  blank_t window;
  int unsigned since;
  bit mains_seen;
  bit previous_mains;
  int unsigned change_count;

  // R-sync events and pin
  bit rise_pending;
  event_t rise;
  bit fall_pending;
  event_t fall;
  bit pin;

  // Trace window, printed tick by tick
  tick_t trace_from = '1;
  tick_t trace_to = '0;
  bit trace_fits;

  // Outputs
  tick_t watermark = '0;
  int unsigned search_back_count;
  int unsigned search_back_drop_count;
  int unsigned late_count;
  logic [NumLeads-1:0] joined_mask;
  status_t statuses[$];
  fiducial_t fiducials[$];
  tick_t apex_ticks[$];
  tick_t decision_ticks[$];
  watermark_t watermarks[$];
  edge_t rsync_edges[$];
  tick_t rsync_starts[$];
  longint unsigned last_energy;
  longint unsigned last_peak;

  function new();
    reset();
  endfunction

  // Return to the state after rst_ni or clear_i
  function void reset();
    foreach (use_count[lead]) begin
      use_count[lead] = 0;
      quiet_count[lead] = 0;
      joined_lead[lead] = 1'b0;
      lowpass[lead][0] = 0;
      lowpass[lead][1] = 0;
      baseline[lead] = 0;
      high_extreme[lead] = 0;
      low_extreme[lead] = 0;
      polarity_score[lead] = 0;
    end
    smoothed = 0;
    smoothed_history[0] = 0;
    smoothed_history[1] = 0;
    previous_blank = 1'b0;
    previous_timing_blank = 1'b0;
    previous_learning = 1'b1;
    learning_active = 1'b1;
    learning_count = 0;
    learning_max = 0;
    unjoined = 1'b0;
    signal_level = 0;
    noise_level = 0;
    eligible_start = '0;
    armed = 1'b0;
    empty_blocks();
    delay_line.delete();
    open = 1'b0;
    candidate = '{default: 0};
    fallback = '{default: 0};
    energy_peak = 0;
    anchor = '0;
    anchor_real = 1'b0;
    anchor_valid = 1'b0;
    stage = 1'b0;
    foreach (rr_history[i]) rr_history[i] = 1000;
    held = 1'b0;
    held_energy = 0;
    held_tick = '0;
    window_valid = 1'b0;
    window = '0;
    since = SinceMax;
    mains_seen = 1'b0;
    previous_mains = 1'b0;
    change_count = ChangeMax;
    rise_pending = 1'b0;
    fall_pending = 1'b0;
    pin = 1'b0;
    set_watermark('0, '0);
    search_back_count = 0;
    search_back_drop_count = 0;
    late_count = 0;
    joined_mask = '0;
  endfunction

  function void empty_blocks();
    foreach (blocks[i]) blocks[i] = '{default: 0};
  endfunction

  // Clamped register values
  function int unsigned delay_value();
    return (rsync_delay < DelayMin) ? DelayMin : (rsync_delay > DelayMax) ? DelayMax : rsync_delay;
  endfunction

  function int unsigned width_value();
    return (rsync_width == 0) ? 1 : (rsync_width > WidthMax) ? WidthMax : rsync_width;
  endfunction

  function int unsigned refractory_value();
    return (refractory < RefractoryFloor) ? RefractoryFloor : refractory;
  endfunction

  function int unsigned pause_value();
    return (pause < PauseMin) ? PauseMin : (pause > PauseMax) ? PauseMax : pause;
  endfunction

  function int unsigned learn_ticks_value();
    return (learn_ticks < LearnTicksMin) ? LearnTicksMin : learn_ticks;
  endfunction

  // Level threshold before the floor
  function longint unsigned level_threshold();
    if (signal_level > noise_level) return noise_level + ((signal_level - noise_level) >> 2);
    return noise_level;
  endfunction

  // Floor the threshold, because s rests at 15 between beats and could never fall below a lower one
  function longint unsigned threshold();
    longint unsigned level_limit = level_threshold();
    return (level_limit < ThresholdFloor) ? ThresholdFloor : level_limit;
  endfunction

  function int unsigned average_rr();
    int unsigned sum = 0;
    foreach (rr_history[i]) sum += rr_history[i];
    return sum >> 3;
  endfunction

  function int unsigned rr166();
    int unsigned average = average_rr();
    return average + (average >> 1) + (average >> 3) + (average >> 5) + (average >> 7);
  endfunction

  // Level step of (target - level) >>> shift on 39-bit signed differences
  static function longint unsigned approach(longint unsigned level, longint unsigned target, int shift);
    longint difference = longint'(target) - longint'(level);
    return longint'(level) + (difference >>> shift);
  endfunction

  // Earliest largest entry of the span
  function entry_t span_maximum();
    entry_t best = '{default: 0};
    for (int i = 2; i >= 0; i--)
      if (blocks[i].valid && (!best.valid || blocks[i].value > best.value)) best = blocks[i];
    return best;
  endfunction

  function bit in_range(tick_t index, blank_window_t range);
    return index >= range.first && index <= range.last;
  endfunction

  // Stored peak of a tick, or 0 when it has left the delay line
  function longint unsigned stored_peak(tick_t index);
    foreach (delay_line[i]) if (delay_line[i].tick == index) return delay_line[i].value;
    return 0;
  endfunction

  // Least-squares fit over Ft-6..Ft+6, as a restoring divider gives it
  function fraction_t fit_fraction(tick_t apex);
    longint s1 = 0;
    longint s2 = 0;
    longint numerator;
    longint denominator;
    longint quotient;
    longint remainder;

    for (int t = -int'(FitReach); t <= int'(FitReach); t++) begin
      longint value = longint'(stored_peak(tick_t'(longint'(apex) + t)));
      s1 += t * value;
      s2 += (t * t - 14) * value;
    end
    if (trace_fits) begin
      string points = "";
      for (int t = -int'(FitReach); t <= int'(FitReach); t++) points = {points, $sformatf(" %0d", stored_peak(tick_t'(longint'(apex) + t)))};
      $display("qrs fit at %0d: S1 %0d S2 %0d points%s", apex, s1, s2, points);
    end
    if (s2 >= 0) return '0;
    numerator = 11 * ((s1 < 0) ? -s1 : s1);
    denominator = -s2;
    if (numerator >= denominator) quotient = HalfTick;
    else begin
      // One quotient bit per step, 12 bits below 4096
      quotient = 0;
      remainder = numerator;
      for (int bit_index = 11; bit_index >= 0; bit_index--) begin
        remainder = remainder << 1;
        quotient = quotient << 1;
        if (remainder >= denominator) begin
          remainder -= denominator;
          quotient |= 1;
        end
      end
    end
    if (s1 >= 0) return fraction_t'((quotient > HalfTick - 1) ? HalfTick - 1 : quotient);
    return fraction_t'(-quotient);
  endfunction

  // Report a fiducial and apply its side effects
  function void report(tick_t apex, tick_t decision, bit search_back, bit late, bit paced, bit settling,
                       fraction_t fraction, bit mains_60);
    fiducial_t fiducial;
    int unsigned rr;
    tick_t refractory_end;

    fiducial.tick = apex - TimingDelayTicks;
    fiducial.fraction = fraction;
    fiducial.search_back = search_back;
    fiducial.late = late;
    fiducial.pacer = paced;
    fiducial.settling = settling;
    fiducials.push_back(fiducial);
    apex_ticks.push_back(apex);
    decision_ticks.push_back(decision);

    set_watermark(decision, fiducial.tick);
    if (anchor_real) begin
      rr = (apex - anchor > 4095) ? 4095 : int'(apex - anchor);
      for (int i = 7; i > 0; i--) rr_history[i] = rr_history[i-1];
      rr_history[0] = rr;
    end
    anchor = apex;
    anchor_real = 1'b1;
    stage = 1'b0;
    refractory_end = apex + refractory_value();
    eligible_start = (refractory_end > decision + 1) ? refractory_end : decision + 1;
    empty_blocks();
    held = 1'b0;
    armed = 1'b0;
  endfunction

  function void set_watermark(tick_t tick, tick_t value);
    watermark_t update;
    if (value == watermark) return;
    watermark = value;
    update.tick = tick;
    update.watermark = value;
    watermarks.push_back(update);
  endfunction

  function void reset_extremes();
    foreach (high_extreme[lead]) begin
      high_extreme[lead] = 0;
      low_extreme[lead] = 0;
    end
  endfunction

  // Zero the stored peaks of a window's timing range and update the ticks since a marked tick
  function void apply_window(tick_t n);
    blank_window_t ranges[2];
    if (!window_valid) return;
    foreach (delay_line[i]) if (in_range(delay_line[i].tick, window.timing)) delay_line[i].value = 0;
    foreach (blocks[i]) if (blocks[i].valid && in_range(blocks[i].tick, window.timing)) blocks[i].value = 0;
    if (candidate.valid && in_range(candidate.tick, window.timing)) candidate.value = 0;
    if (fallback.valid && in_range(fallback.tick, window.timing)) fallback.value = 0;

    ranges[0] = window.energy;
    ranges[1] = window.timing;
    foreach (ranges[r])
      if (ranges[r].first <= n) begin
        tick_t last = (ranges[r].last < n) ? ranges[r].last : n;
        longint unsigned age = n - last;
        if (age > SinceMax) age = SinceMax;
        if (age < since) since = int'(age);
      end
  endfunction

  // Take the window the pacer detector sent last, in force from the next tick
  function void set_window(blank_t value);
    window_valid = 1'b1;
    window = value;
  endfunction

  // Timing polarity of a lead: forced by its mode, else learned from the sign of its score
  function bit negative_polarity(int lead);
    case (polarity_mode[2*lead+:2])
      2'd1: return 1'b0;
      2'd2: return 1'b1;
      default: return polarity_score[lead] < 0;
    endcase
  endfunction

  // Process one tick: the tick bus, its timing samples and the mains setting latched with them
  function void process(tick_bus_t bus, logic [NumLeads-1:0] usable, sample_t timing[NumLeads], bit mains_60);
    tick_t n = bus.index;
    bit joined[NumLeads];
    longint deviation[NumLeads];
    longint unsigned energy = 0;
    longint unsigned peak_sum = 0;
    longint lead_term;
    longint unsigned peak;
    longint unsigned slope;
    longint sample;
    longint filtered;
    longint level;
    longint unsigned smoothed_now;
    longint unsigned level_limit = level_threshold();
    longint unsigned limit = threshold();
    longint unsigned next_signal = signal_level;
    longint unsigned next_noise = noise_level;
    tick_t start_before = eligible_start;
    bit learning = learning_active;
    bit settled_learning = learning && (learning_count >= LearnSettleTicks);
    bit track = learning || (!open && smoothed_history[0] < (limit >> 1));
    bit energy_blank;
    bit timing_blank;
    bit eligible;
    bit decided = 1'b0;
    bit reported = 1'b0;
    bit restart = 1'b0;
    bit real_time_report = 1'b0;
    bit was_open = open;
    bit joined_before[NumLeads] = joined_lead;
    bit levels_known = (join_quiet != 0) && !learning && (level_limit != 0);
    bit quiet_rule;
    bit join_allowed;
    longint unsigned quiet_limit = limit >> JoinQuietShift;
    bit waiting;
    longint running;
    int unsigned delay = delay_value();
    int unsigned deadline;
    entry_t delayed;

    // Window in force, ticks since a marked tick, mains change counter
    since = (since < SinceMax) ? since + 1 : SinceMax;
    apply_window(n);
    energy_blank = window_valid && in_range(n, window.energy);
    timing_blank = window_valid && in_range(n, window.timing);
    if (mains_seen && mains_60 != previous_mains) change_count = 0;
    else if (change_count < ChangeMax) change_count++;
    mains_seen = 1'b1;
    previous_mains = mains_60;

    // Use counts, quiet counts and joins, then the energy and peak signal, then the low-pass,
    // baseline and extreme updates. Under the quiet rule a lead joins only where no complex is in
    // progress and neither this tick nor the one before is blanked.
    join_allowed = track && !energy_blank && !timing_blank && !previous_blank && !previous_timing_blank;
    foreach (joined[lead]) begin
      sample = longint'(bus.sample[lead]);
      running = lowpass[lead][0] + sample - (lowpass[lead][0] >>> 3);
      waiting = 1'b0;

      // The rule applies only while another lead was joined before the tick
      quiet_rule = 1'b0;
      foreach (joined_before[other]) if (other != lead && joined_before[other]) quiet_rule = levels_known;
      if (!(usable[lead] && lead_enable[lead])) begin
        use_count[lead] = 0;
        quiet_count[lead] = 0;
        joined_lead[lead] = 1'b0;
      end else begin
        use_count[lead] = (use_count[lead] < JoinWaitTicks) ? use_count[lead] + 1 : JoinWaitTicks;
        if (joined_lead[lead]) begin
          quiet_count[lead] = 0;
        end else begin
          waiting = quiet_rule;
          slope = (running > lowpass[lead][1]) ? running - lowpass[lead][1] : lowpass[lead][1] - running;
          slope = slope >> 11;
          if (!quiet_rule) quiet_count[lead] = 0;
          else if (!energy_blank)
            quiet_count[lead] = (slope * slope > quiet_limit) ? 0 : (quiet_count[lead] < QuietMax) ? quiet_count[lead] + 1 : QuietMax;
          if (use_count[lead] >= JoinTicks &&
              (!quiet_rule || (join_allowed &&
                               (quiet_count[lead] >= join_quiet || use_count[lead] == JoinWaitTicks))))
            joined_lead[lead] = 1'b1;
        end
      end
      joined[lead] = joined_lead[lead];
      joined_mask[lead] = joined[lead];
      filtered = (joined[lead] || waiting) ? running : sample <<< 3;
      level = baseline[lead] >>> 6;
      deviation[lead] = longint'(timing[lead]) - level;
      if (joined[lead]) begin
        slope = (filtered > lowpass[lead][1]) ? filtered - lowpass[lead][1] : lowpass[lead][1] - filtered;
        slope = slope >> 11;
        energy += slope * slope;
        lead_term = negative_polarity(lead) ? -deviation[lead] : deviation[lead];
        if (lead_term > 0) peak_sum += lead_term;
        if (track) baseline[lead] = baseline[lead] + longint'(timing[lead]) - level;
        if (!track || settled_learning) begin
          if (deviation[lead] > high_extreme[lead]) high_extreme[lead] = deviation[lead];
          if (-deviation[lead] > low_extreme[lead]) low_extreme[lead] = -deviation[lead];
        end
      end else begin
        baseline[lead] = longint'(timing[lead]) <<< 6;

        // A lead that has not joined learns its polarity again when it returns
        polarity_score[lead] = 0;
      end
      lowpass[lead][1] = lowpass[lead][0];
      lowpass[lead][0] = filtered;
      if (n >= trace_from && n <= trace_to)
        $display("qrs trace %0d: lead %0d x %0d z %0d B %0d d %0d use %0d hi %0d lo %0d Q %0d", n, lead, sample,
                 timing[lead], level, deviation[lead], use_count[lead], high_extreme[lead], low_extreme[lead],
                 polarity_score[lead]);
    end
    if (energy_blank) energy = 0;
    peak = timing_blank ? 0 : peak_sum;
    smoothed_now = smoothed - (smoothed >> 4) + energy;
    smoothed = smoothed_now;
    last_energy = smoothed_now;
    last_peak = peak;

    // Block shift and write, and the delay line
    eligible = !learning && (n >= start_before);
    if (n % 16 == 0) begin
      blocks[2] = blocks[1];
      blocks[1] = blocks[0];
      blocks[0] = '{default: 0};
    end
    if (eligible && (!blocks[0].valid || peak > blocks[0].value)) begin
      blocks[0].valid = 1'b1;
      blocks[0].value = peak;
      blocks[0].tick = n;
    end
    delayed.valid = 1'b1;
    delayed.value = peak;
    delayed.tick = n;
    delay_line.push_back(delayed);
    while (delay_line.size() > DelayLineTicks) void'(delay_line.pop_front());

    if (!learning && level_limit == 0) $error("qrs model: level threshold zero at tick %0d, past learning", n);

    // Learning
    if (learning) begin
      // Leave out the first ticks, where the filters still ring from their zero start
      if (settled_learning && smoothed_now > learning_max) learning_max = smoothed_now;
      if (settled_learning && joined_mask == '0) unjoined = 1'b1;

      // Compare with the length of this tick, so a length at or below the count ends learning now
      if (learning_count + 1 >= learn_ticks_value()) learning_active = 1'b0;
      learning_count++;
      if (!learning_active) begin
        signal_level = learning_max >> 1;
        noise_level = learning_max >> 4;
        foreach (polarity_score[lead]) polarity_score[lead] = high_extreme[lead] - low_extreme[lead];
        reset_extremes();
        anchor = n;
        anchor_real = 1'b0;
        anchor_valid = 1'b1;
        stage = 1'b0;
        eligible_start = n + 1;
        set_watermark(n, n - TimingDelayTicks);

        // Learn again when no level came from a lead in use
        restart = (learning_max < ThresholdFloor) || unjoined;
      end
      finish_tick(n, smoothed_now, energy_blank, timing_blank, 1'b1);
      if (restart) restart_learning();
      return;
    end

    // Noise peak and search-back candidate at n-1
    if (smoothed_history[0] > smoothed_history[1] && smoothed_history[0] >= smoothed_now &&
        !previous_learning && (n - 1 >= start_before) && !previous_blank && !was_open &&
        smoothed_history[0] < limit) begin
      next_noise = approach(noise_level, smoothed_history[0], 3);
      if (smoothed_history[0] >= (limit >> 1) && (!held || smoothed_history[0] > held_energy)) begin
        entry_t span = span_maximum();
        held = 1'b1;
        held_energy = smoothed_history[0];
        held_tick = span.tick;
        if (!span.valid) $error("qrs model: search-back candidate at %0d with an empty span", n);
      end
    end

    // Open detection update, or a new detection
    if (was_open) begin
      if (smoothed_now > energy_peak) energy_peak = smoothed_now;
      if (eligible && n <= detection_tick + SpanTicks - 1 && peak > candidate.value) begin
        candidate.value = peak;
        candidate.tick = n;
      end
    end else if (eligible && !energy_blank && armed && smoothed_now >= limit) begin
      open = 1'b1;
      detection_tick = n;
      candidate = span_maximum();
      fallback = '{default: 0};
      energy_peak = smoothed_now;

      // Set aside an old span maximum, or one with a marked tick after it, so the complex after the crossing can take over
      if (n - candidate.tick > delay || longint'(since) < longint'(n - candidate.tick)) begin
        fallback = candidate;
        candidate.valid = 1'b1;
        candidate.value = peak;
        candidate.tick = n;
      end
    end

    // Real-time decision, its fit and its report
    if (open && n - candidate.tick >= ConfirmTicks) begin
      entry_t chosen = (fallback.valid && fallback.value >= candidate.value) ? fallback : candidate;
      longint unsigned age = n - chosen.tick;
      bit late = (age > delay - 1);
      bit paced = (since <= age + FitReach);
      bit settling = (change_count + SettleBefore >= age) && (change_count <= age + SettleAfter);
      fraction_t fraction = late ? '0 : fit_fraction(chosen.tick);
      open = 1'b0;
      decided = 1'b1;
      reported = 1'b1;
      real_time_report = 1'b1;
      report(chosen.tick, n, 1'b0, late, paced, settling, fraction, mains_60);
      if (late) late_count = (late_count < LateMax) ? late_count + 1 : LateMax;
      next_signal = approach(signal_level, energy_peak, 3);
      if (!late && !paced && !settling) begin
        rise_pending = 1'b1;
        rise.tick = chosen.tick + delay - 1;
        rise.offset = HalfTick + int'(fraction);
        rsync_starts.push_back(rise.tick);
      end
    end

    // Search-back deadline
    deadline = (stage == 1'b0) ? ((rr166() < pause_value()) ? rr166() : pause_value()) + ConfirmTicks
                               : pause_value() + ConfirmTicks;
    if (anchor_valid && !open && !decided && n - anchor >= deadline) begin
      if (held && n - held_tick > HistoryReach) begin
        held = 1'b0;
        search_back_drop_count = (search_back_drop_count < 65535) ? search_back_drop_count + 1 : 65535;
      end
      if (held) begin
        reported = 1'b1;
        report(held_tick, n, 1'b1, 1'b0, 1'b0, 1'b0, '0, mains_60);
        next_signal = approach(signal_level, held_energy, 2);
        search_back_count = (search_back_count < 65535) ? search_back_count + 1 : 65535;
      end else if (stage == 1'b0 && rr166() < pause_value()) begin
        stage = 1'b1;
      end else begin
        set_watermark(n, anchor + pause_value() - TimingDelayTicks);
        anchor = anchor + pause_value();
        anchor_real = 1'b0;
        stage = 1'b0;
        if (n + 1 > eligible_start) eligible_start = n + 1;
        empty_blocks();
        reset_extremes();
        if (signal_level > noise_level)
          next_signal = noise_level + ((signal_level - noise_level) >> 1);
      end
    end

    // Armed bit, levels and polarity scores
    if (reported) armed = 1'b0;
    else if (smoothed_now < limit) armed = 1'b1;
    if (n >= trace_from && n <= trace_to)
      $display("qrs trace %0d: joined %b e %0d s %0d thr %0d p %0d spk %0d npk %0d armed %0b open %0b cand %0d/%0d E %0d held %0b stage %0b anchor %0d since %0d",
               n, joined_mask, energy, smoothed_now, limit, peak, signal_level, noise_level,
               armed, open, candidate.tick, candidate.value, eligible_start, held, stage, anchor, since);
    signal_level = next_signal;
    noise_level = next_noise;
    if (real_time_report)
      foreach (polarity_score[lead])
        if (joined[lead])
          polarity_score[lead] = polarity_score[lead] - (polarity_score[lead] >>> 3) + (high_extreme[lead] - low_extreme[lead]);
    if (reported) reset_extremes();
    finish_tick(n, smoothed_now, energy_blank, timing_blank, 1'b0);
  endfunction

  // Learning restart at a learning end that does not count, the last step of its tick: the detection
  // state returns to its reset value, while the anchor, E, watermark, signal path, history and
  // outputs keep the values of the learning end
  function void restart_learning();
    learning_active = 1'b1;
    learning_count = 0;
    learning_max = 0;
    unjoined = 1'b0;
    signal_level = 0;
    noise_level = 0;
    armed = 1'b0;
    open = 1'b0;
    candidate = '{default: 0};
    fallback = '{default: 0};
    energy_peak = 0;
    empty_blocks();
    reset_extremes();
    held = 1'b0;
    held_energy = 0;
    held_tick = '0;
    stage = 1'b0;
  endfunction

  // R-sync events of the tick and the short histories
  function void finish_tick(tick_t n, longint unsigned smoothed_now, bit blank, bit timing_blank, bit learning);
    bit fall_now = fall_pending && fall.tick == n;
    bit rise_now = rise_pending && rise.tick == n;
    status_t status;

    status.tick = n;
    status.joined = joined_mask;
    status.late_count = 16'(late_count);
    statuses.push_back(status);

    // A rise cancels a fall still pending; a fall earlier in the tick happens first
    if (fall_now && (!rise_now || fall.offset < rise.offset)) begin
      fall_pending = 1'b0;
      if (pin) add_edge(n, fall.offset, 1'b0);
    end
    if (rise_now) begin
      rise_pending = 1'b0;
      fall_pending = 1'b1;
      fall.tick = n + width_value();
      fall.offset = rise.offset;
      if (!pin) add_edge(n, rise.offset, 1'b1);
    end

    smoothed_history[1] = smoothed_history[0];
    smoothed_history[0] = smoothed_now;
    previous_blank = blank;
    previous_timing_blank = timing_blank;
    previous_learning = learning;
  endfunction

  function void add_edge(tick_t n, int unsigned offset, bit level);
    edge_t item;
    item.tick = n;
    item.offset = offset;
    item.level = level;
    rsync_edges.push_back(item);
    pin = level;
  endfunction

endclass
