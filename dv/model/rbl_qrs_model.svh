// QRS detector reference model

class rbl_qrs_model;

  localparam int unsigned LearningTicks = 2048;
  localparam int unsigned LearnSettleTicks = 384;
  localparam int unsigned JoinTicks = 255;
  localparam int unsigned SpanTicks = 64;
  localparam longint unsigned HistoryReach = 3967;
  localparam longint unsigned ThresholdFloor = 16;

  typedef struct {
    bit valid;
    longint unsigned value;
    tick_t tick;
    bit blank;
  } entry_t;

  typedef struct {
    tick_t tick;
    tick_t watermark;
  } watermark_t;

  // Registers
  logic [5:0] rsync_delay = 6'd24;
  logic [7:0] rsync_width = 8'd10;
  logic [11:0] refractory = 12'd200;
  logic [11:0] pause = 12'd2000;
  logic [NumLeads-1:0] lead_enable = '1;

  // Per-lead state
  int unsigned use_count[NumLeads];
  longint lowpass[NumLeads][2];
  longint baseline[NumLeads];
  longint unsigned smoothed;
  longint unsigned smoothed_history[2];
  bit previous_blank;
  bit previous_learning;

  // Levels and learning
  int unsigned learning_count;
  longint unsigned learning_max;
  longint unsigned signal_level;
  longint unsigned noise_level;
  tick_t eligible_start;
  bit armed;

  // Peak span
  entry_t blocks[3];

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
  entry_t held_peak;

  // R-sync
  bit rsync_scheduled;
  tick_t rsync_tick;
  int unsigned rsync_counter;

  // Trace window, printed tick by tick
  tick_t trace_from = '1;
  tick_t trace_to = '0;

  // Outputs
  tick_t watermark = '0;
  int unsigned search_back_count;
  int unsigned search_back_drop_count;
  fiducial_t fiducials[$];
  tick_t decision_ticks[$];
  watermark_t watermarks[$];
  tick_t rsync_starts[$];
  bit rsync_levels[$];
  longint unsigned last_energy;
  longint unsigned last_peak;

  function new();
    reset();
  endfunction

  // Return to the state after rst_ni or clear_i
  function void reset();
    foreach (use_count[lead]) begin
      use_count[lead] = 0;
      lowpass[lead][0] = 0;
      lowpass[lead][1] = 0;
      baseline[lead] = 0;
    end
    smoothed = 0;
    smoothed_history[0] = 0;
    smoothed_history[1] = 0;
    previous_blank = 1'b0;
    previous_learning = 1'b1;
    learning_count = 0;
    learning_max = 0;
    signal_level = 0;
    noise_level = 0;
    eligible_start = '0;
    armed = 1'b0;
    empty_blocks();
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
    held_peak = '{default: 0};
    rsync_scheduled = 1'b0;
    rsync_tick = '0;
    rsync_counter = 0;
    set_watermark('0, '0);
    search_back_count = 0;
    search_back_drop_count = 0;
  endfunction

  function void empty_blocks();
    foreach (blocks[i]) blocks[i] = '{default: 0};
  endfunction

  // Clamped register values
  function int unsigned delay_value();
    return (rsync_delay < RsyncDelayMin) ? RsyncDelayMin :
           (rsync_delay > RsyncDelayMax) ? RsyncDelayMax : rsync_delay;
  endfunction

  function int unsigned width_value();
    return (rsync_width == 0) ? 1 : rsync_width;
  endfunction

  function int unsigned refractory_value();
    return (refractory < RefractoryFloor) ? RefractoryFloor : refractory;
  endfunction

  function int unsigned pause_value();
    return (pause < PauseMin) ? PauseMin : (pause > PauseMax) ? PauseMax : pause;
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

  // Report a fiducial and apply its side effects
  function void report(entry_t peak, tick_t decision, bit search_back, bit late);
    fiducial_t fiducial;
    int unsigned rr;
    tick_t refractory_end;

    fiducial.tick = peak.tick;
    fiducial.search_back = search_back;
    fiducial.late = late;
    fiducial.pacer = peak.blank;
    fiducials.push_back(fiducial);
    decision_ticks.push_back(decision);

    set_watermark(decision, peak.tick);
    if (anchor_real) begin
      rr = (peak.tick - anchor > 4095) ? 4095 : int'(peak.tick - anchor);
      for (int i = 7; i > 0; i--) rr_history[i] = rr_history[i-1];
      rr_history[0] = rr;
    end
    anchor = peak.tick;
    anchor_real = 1'b1;
    stage = 1'b0;
    refractory_end = peak.tick + refractory_value();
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

  // Process one tick of the tick bus
  function void process(tick_bus_t bus, logic [NumLeads-1:0] usable, bit blank = 1'b0);
    tick_t n = bus.index;
    bit joined[NumLeads];
    longint unsigned energy = 0;
    longint unsigned peak = 0;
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
    bit learning = (learning_count < LearningTicks);
    bit following = learning || (!open && smoothed_history[0] < (limit >> 1));
    bit eligible;
    bit decided = 1'b0;
    bit reported = 1'b0;
    bit was_open = open;
    entry_t span;
    int unsigned deadline;
    int unsigned delay = delay_value();

    // Energy, peak signal, then the low-pass and baseline updates
    foreach (joined[lead]) begin
      if (usable[lead] && lead_enable[lead]) use_count[lead] = (use_count[lead] < JoinTicks) ? use_count[lead] + 1 : JoinTicks;
      else use_count[lead] = 0;
      joined[lead] = (use_count[lead] == JoinTicks);
      sample = longint'(bus.sample[lead]);
      filtered = joined[lead] ? lowpass[lead][0] + sample - (lowpass[lead][0] >>> 3) : sample <<< 3;
      level = baseline[lead] >>> 6;
      if (n >= trace_from && n <= trace_to)
        $display("qrs trace %0d: lead %0d x %0d f %0d B %0d use %0d", n, lead, sample, filtered, level, use_count[lead]);
      if (joined[lead]) begin
        slope = (filtered > lowpass[lead][1]) ? filtered - lowpass[lead][1] : lowpass[lead][1] - filtered;
        slope = slope >> 11;
        energy += slope * slope;
        peak += (sample > level) ? sample - level : level - sample;
        if (following) baseline[lead] = baseline[lead] + sample - level;
      end else begin
        baseline[lead] = sample <<< 6;
      end
      lowpass[lead][1] = lowpass[lead][0];
      lowpass[lead][0] = filtered;
    end
    smoothed_now = smoothed - (smoothed >> 4) + energy;
    smoothed = smoothed_now;
    last_energy = smoothed_now;
    last_peak = peak;

    // Block shift and write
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
      blocks[0].blank = blank;
    end

    // Learning
    if (learning) begin
      // Leave out the first ticks, where the filters still ring from their zero start
      if (learning_count >= LearnSettleTicks && smoothed_now > learning_max)
        learning_max = smoothed_now;
      learning_count++;
      if (learning_count == LearningTicks) begin
        signal_level = learning_max >> 1;
        noise_level = learning_max >> 4;
        anchor = n;
        anchor_real = 1'b0;
        anchor_valid = 1'b1;
        stage = 1'b0;
        eligible_start = n + 1;
        set_watermark(n, n);
      end
      finish_tick(n, smoothed_now, blank, 1'b1);
      return;
    end

    // Noise peak and search-back candidate at n-1
    if (smoothed_history[0] > smoothed_history[1] && smoothed_history[0] >= smoothed_now &&
        !previous_learning && (n - 1 >= start_before) && !previous_blank && !was_open &&
        smoothed_history[0] < limit) begin
      next_noise = approach(noise_level, smoothed_history[0], 3);
      if (smoothed_history[0] >= (limit >> 1) && (!held || smoothed_history[0] > held_energy)) begin
        held = 1'b1;
        held_energy = smoothed_history[0];
        held_peak = span_maximum();
        if (!held_peak.valid) $error("qrs model: search-back candidate at %0d with an empty span", n);
      end
    end

    // Open detection update, or a new detection
    if (was_open) begin
      if (smoothed_now > energy_peak) energy_peak = smoothed_now;
      if (eligible && n <= detection_tick + SpanTicks - 1 && peak > candidate.value) begin
        candidate.value = peak;
        candidate.tick = n;
        candidate.blank = blank;
      end
    end else if (eligible && !blank && armed && smoothed_now >= limit) begin
      open = 1'b1;
      detection_tick = n;
      candidate = span_maximum();
      fallback = '{default: 0};
      energy_peak = smoothed_now;

      // Set an old span maximum aside, so the complex after the crossing can take over
      if (n - candidate.tick > delay) begin
        fallback = candidate;
        candidate.valid = 1'b1;
        candidate.value = peak;
        candidate.tick = n;
        candidate.blank = blank;
      end
    end

    // Real-time decision
    if (open && n - candidate.tick >= ConfirmTicks) begin
      entry_t chosen = (fallback.valid && fallback.value >= candidate.value) ? fallback : candidate;
      bit late = (n - chosen.tick > delay);
      open = 1'b0;
      decided = 1'b1;
      reported = 1'b1;
      report(chosen, n, 1'b0, late);
      next_signal = approach(signal_level, energy_peak, 3);
      if (!late) begin
        rsync_scheduled = 1'b1;
        rsync_tick = chosen.tick + delay;
        rsync_starts.push_back(rsync_tick);
      end
    end

    // Search-back deadline
    deadline = (stage == 1'b0) ? ((rr166() < pause_value()) ? rr166() : pause_value()) + ConfirmTicks
                               : pause_value() + ConfirmTicks;
    if (anchor_valid && !open && !decided && n - anchor >= deadline) begin
      if (held && n - held_peak.tick > HistoryReach) begin
        held = 1'b0;
        search_back_drop_count = (search_back_drop_count < 65535) ? search_back_drop_count + 1 : 65535;
      end
      if (held) begin
        reported = 1'b1;
        report(held_peak, n, 1'b1, 1'b0);
        next_signal = approach(signal_level, held_energy, 2);
        search_back_count = (search_back_count < 65535) ? search_back_count + 1 : 65535;
      end else if (stage == 1'b0 && rr166() < pause_value()) begin
        stage = 1'b1;
      end else begin
        anchor = anchor + pause_value();
        anchor_real = 1'b0;
        set_watermark(n, anchor);
        stage = 1'b0;
        if (n + 1 > eligible_start) eligible_start = n + 1;
        empty_blocks();
        if (signal_level > noise_level)
          next_signal = noise_level + ((signal_level - noise_level) >> 1);

        // Learn again when the levels are zero, so they are not left at the floor
        if (level_limit == 0) begin
          learning_count = 0;
          learning_max = 0;
        end
      end
    end

    // Armed bit and levels
    if (reported) armed = 1'b0;
    else if (smoothed_now < limit) armed = 1'b1;
    if (n >= trace_from && n <= trace_to)
      $display("qrs trace %0d: joined %b%b%b e %0d s %0d thr %0d p %0d spk %0d npk %0d armed %0b open %0b cand %0d E %0d held %0b stage %0b anchor %0d",
               n, joined[2], joined[1], joined[0], energy, smoothed_now, limit, peak, signal_level, noise_level,
               armed, open, candidate.tick, eligible_start, held, stage, anchor);
    signal_level = next_signal;
    noise_level = next_noise;
    finish_tick(n, smoothed_now, blank, 1'b0);
  endfunction

  // Advance the R-sync counter and the short histories
  function void finish_tick(tick_t n, longint unsigned smoothed_now, bit blank, bit learning);
    if (!learning) begin
      if (rsync_scheduled && rsync_tick == n) begin
        rsync_counter = width_value();
        rsync_scheduled = 1'b0;
      end else if (rsync_counter != 0) begin
        rsync_counter--;
      end
    end
    rsync_levels.push_back(rsync_counter != 0);
    smoothed_history[1] = smoothed_history[0];
    smoothed_history[0] = smoothed_now;
    previous_blank = blank;
    previous_learning = learning;
  endfunction

endclass
