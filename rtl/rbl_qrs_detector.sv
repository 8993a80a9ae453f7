// QRS detector

module rbl_qrs_detector
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       timing_valid_i,
    input  sample_t   [  NumLeads-1:0] timing_i,
    input  logic                       timing_mains_60_i,
    input  logic                       tick_valid_i,
    input  tick_bus_t                  tick_i,
    input  logic      [  NumLeads-1:0] usable_i,
    input  logic                       blank_valid_i,
    input  blank_t                     blank_i,
    input  logic      [  NumLeads-1:0] lead_enable_i,
    input  logic      [2*NumLeads-1:0] polarity_mode_i,
    input  logic      [           5:0] rsync_delay_i,
    input  logic      [           7:0] rsync_width_i,
    input  logic      [          11:0] refractory_i,
    input  logic      [          11:0] pause_i,
    input  logic      [          11:0] learn_ticks_i,
    input  logic      [           7:0] join_quiet_i,
    output logic                       fiducial_valid_o,
    output fiducial_t                  fiducial_o,
    output tick_t                      watermark_o,
    output logic                       rsync_o,
    output logic      [          15:0] search_back_count_o,
    output logic      [          15:0] search_back_drop_count_o,
    output logic                       search_back_drop_o,
    output logic      [  NumLeads-1:0] joined_o,
    output logic      [          15:0] late_count_o
);

  localparam int unsigned SmoothWidth = 38;
  localparam int unsigned PeakWidth = 27;
  localparam int unsigned LevelDeltaWidth = SmoothWidth + 1;
  localparam int unsigned LevelWidth = SmoothWidth - JoinQuietShift;
  localparam int unsigned LearnWidth = 12;
  localparam int unsigned LearnSettleTicks = 384;
  localparam int unsigned SpanAfter = 63;
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned ZeroWidth = 8;
  localparam int unsigned SinceWidth = 16;
  localparam int unsigned LineLength = RsyncDelayMax + FitHalf;
  localparam int unsigned LineIndexWidth = $clog2(LineLength);
  localparam int unsigned MinTickSpacing = 32;
  localparam int unsigned SpacingWidth = 6;
  localparam int unsigned ShortWidth = 16;
  localparam int unsigned TimingDelayMax =
      (TimingDelay[0] > TimingDelay[1]) ? TimingDelay[0] : TimingDelay[1];

  typedef logic [SmoothWidth-1:0] level_t;
  localparam level_t ThresholdFloor = level_t'(16);
  typedef logic signed [LevelDeltaWidth-1:0] level_delta_t;
  typedef logic [PeakWidth-1:0] peak_t;

  // Tick differences inside the detector stay below 2^14, so the low tick bits suffice
  typedef logic [ShortWidth-1:0] short_t;

  // Tick capture
  typedef struct packed {
    tick_t index;
    logic energy_blank;
    logic [5:0] delay;
    logic [7:0] width;
    logic [11:0] refractory;
    logic [11:0] pause;
    logic [LearnWidth-1:0] learn_ticks;
  } capture_t;

  capture_t capture_q;
  capture_t capture_d;
  logic [NumLeads-1:0] in_use;
  logic track;

  // Front end, timing branch and fit
  logic front_done;
  level_t smooth;
  peak_t peak;
  logic join_allowed;
  logic [NumLeads-1:0] joined;
  sample_t [NumLeads-1:0] timing_sample;
  logic energy_blank;
  logic timing_blank;
  logic mains_60;
  logic zero_valid;
  logic [ZeroWidth-1:0] zero_low;
  logic [ZeroWidth-1:0] zero_high;
  logic [SinceWidth-1:0] since;
  logic [7:0] change_count;
  logic [LineIndexWidth-1:0] read_a;
  logic [LineIndexWidth-1:0] read_b;
  peak_t value_a;
  peak_t value_b;
  logic fit_busy;
  fraction_t fraction;

  // Detector state
  typedef struct packed {
    logic learning;
    logic [LearnWidth-1:0] learn_count;
    level_t smooth_max;
    level_t smooth_previous;
    level_t smooth_older;
    logic blank_previous;
    level_t signal_level;
    level_t noise_level;
    short_t eligible_start;
    logic armed;
    logic open;
    logic [AgeWidth-1:0] open_age;
    peak_t candidate_value;
    logic fallback_valid;
    peak_t fallback_value;
    short_t fallback_tick;
    short_t candidate_tick;
    level_t episode_peak;
  } detect_t;

  localparam detect_t DetectReset = '{learning: 1'b1, default: '0};

  detect_t detect_q;
  detect_t detect_d;

  // Clamped settings
  logic [5:0] delay;
  logic [7:0] width;
  logic [11:0] refractory;
  logic [11:0] pause;
  logic [LearnWidth-1:0] learn_last;

  // Per-tick decisions
  short_t now;
  short_t next_tick;
  short_t eligible_gap;
  short_t refractory_gap;
  tick_t report_full;
  tick_t pause_mark;
  logic [TickWidth-1:0] timing_delay;
  logic eligible;
  logic span_valid;
  peak_t span_value;
  short_t span_tick;
  level_t level_threshold;
  level_t threshold;
  level_t half_threshold;
  logic previous_eligible;
  logic noise_peak;
  logic candidate_new;
  logic open_new;
  logic span_stale;
  short_t span_age;
  peak_t candidate_kept;
  peak_t fallback_kept;
  logic fallback_valid;
  peak_t fallback_value;
  short_t fallback_tick;
  logic use_fallback;
  short_t since_report;
  logic open_now;
  logic [AgeWidth-1:0] open_age;
  peak_t candidate_value;
  short_t candidate_tick;
  level_t episode_peak;
  short_t since_candidate;
  logic decide;
  logic late;
  logic paced;
  logic settling;
  short_t elapsed;
  logic search_back;
  logic drop;
  logic pause_expiry;
  level_t held_energy;
  short_t held_tick;
  logic report;
  short_t report_tick;
  level_t signal_next;
  level_t noise_next;
  short_t refractory_end;
  logic learn_end;
  logic learn_settled;
  fiducial_t result;
  tick_t watermark_next;
  logic held_valid;
  level_t held_energy_stored;
  logic [15:0] search_back_count;
  logic [15:0] drop_count;

  // Beat-path samples and quality flags reach the detector only through usable_i
  logic unused_tick;
  assign unused_tick = ^{tick_i.beat_sample, tick_i.quality};

  // Lead selection
  assign in_use = usable_i & lead_enable_i;

  // Let a returning lead wait for a quiet slope once levels exist
  assign join_allowed = (join_quiet_i != '0) && !detect_q.learning && (level_threshold != '0);

  rbl_qrs_timing #(
      .PeakWidth (PeakWidth),
      .LineLength(LineLength)
  ) u_timing (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .timing_valid_i   (timing_valid_i),
      .timing_i         (timing_i),
      .timing_mains_60_i(timing_mains_60_i),
      .blank_valid_i    (blank_valid_i),
      .blank_i          (blank_i),
      .tick_valid_i     (tick_valid_i),
      .tick_index_i     (tick_i.index),
      .step_i           (front_done),
      .peak_i           (peak),
      .read_a_i         (read_a),
      .read_b_i         (read_b),
      .timing_o         (timing_sample),
      .energy_blank_o   (energy_blank),
      .timing_blank_o   (timing_blank),
      .mains_60_o       (mains_60),
      .zero_valid_o     (zero_valid),
      .zero_low_o       (zero_low),
      .zero_high_o      (zero_high),
      .since_o          (since),
      .change_count_o   (change_count),
      .value_a_o        (value_a),
      .value_b_o        (value_b)
  );

  rbl_qrs_front u_front (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .tick_valid_i   (tick_valid_i),
      .sample_i       (tick_i.sample),
      .timing_i       (timing_sample),
      .in_use_i       (in_use),
      .polarity_mode_i(polarity_mode_i),
      .track_i        (track),
      .settled_i      (detect_q.learning && learn_settled),
      .energy_blank_i (energy_blank),
      .timing_blank_i (timing_blank),
      .join_allowed_i (join_allowed),
      .join_span_i    (join_quiet_i),
      .join_level_i   (LevelWidth'(threshold >> JoinQuietShift)),
      .learn_end_i    (front_done && learn_end),
      .vote_i         (front_done && decide),
      .forget_i       (front_done && (search_back || pause_expiry)),
      .done_o         (front_done),
      .smooth_o       (smooth),
      .peak_o         (peak),
      .joined_o       (joined)
  );

  rbl_qrs_fit #(
      .PeakWidth (PeakWidth),
      .IndexWidth(LineIndexWidth)
  ) u_fit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .start_i   (front_done && decide && !late),
      .age_i     (LineIndexWidth'(since_report)),
      .read_a_o  (read_a),
      .read_b_o  (read_b),
      .value_a_i (value_a),
      .value_b_i (value_b),
      .busy_o    (fit_busy),
      .fraction_o(fraction)
  );

  // Capture tick index and settings with the strobe
  always_comb begin
    capture_d = capture_q;
    if (tick_valid_i) begin
      capture_d.index = tick_i.index;
      capture_d.energy_blank = energy_blank;
      capture_d.delay = rsync_delay_i;
      capture_d.width = rsync_width_i;
      capture_d.refractory = refractory_i;
      capture_d.pause = pause_i;
      capture_d.learn_ticks = learn_ticks_i;
    end
    if (clear_i) begin
      capture_d = '0;
    end
  end


  // Clamp settings
  always_comb begin
    delay = capture_q.delay;
    if (capture_q.delay < 6'(RsyncDelayMin)) begin
      delay = 6'(RsyncDelayMin);
    end else if (capture_q.delay > 6'(RsyncDelayMax)) begin
      delay = 6'(RsyncDelayMax);
    end
    width = capture_q.width;
    if (capture_q.width == '0) begin
      width = 8'd1;
    end else if (capture_q.width > 8'(RsyncWidthMax)) begin
      width = 8'(RsyncWidthMax);
    end
    refractory = (capture_q.refractory < 12'(RefractoryFloor)) ? 12'(RefractoryFloor) : capture_q.refractory;
    pause = capture_q.pause;
    if (capture_q.pause < 12'(PauseMin)) begin
      pause = 12'(PauseMin);
    end else if (capture_q.pause > 12'(PauseMax)) begin
      pause = 12'(PauseMax);
    end
    if (capture_q.learn_ticks < LearnWidth'(LearnTicksMin)) begin
      learn_last = LearnWidth'(LearnTicksMin - 1);
    end else begin
      learn_last = capture_q.learn_ticks - 1'b1;
    end
  end

  // Thresholds from the levels
  always_comb begin
    if (detect_q.signal_level > detect_q.noise_level) begin
      level_threshold = detect_q.noise_level + ((detect_q.signal_level - detect_q.noise_level) >> 2);
    end else begin
      level_threshold = detect_q.noise_level;
    end

    // Keep the threshold above 15, where the smoother settles when the energy is zero
    if (level_threshold < ThresholdFloor) begin
      threshold = ThresholdFloor;
    end else begin
      threshold = level_threshold;
    end
    half_threshold = threshold >> 1;
  end

  assign now = capture_q.index[ShortWidth-1:0];
  assign next_tick = now + 1'b1;
  assign eligible_gap = now - detect_q.eligible_start;
  assign eligible = !detect_q.learning && !eligible_gap[ShortWidth-1];
  assign timing_delay = TickWidth'(TimingDelay[mains_60]);

  // Let the baselines follow only while no QRS can be in progress
  assign track = detect_q.learning || (!detect_q.open && detect_q.smooth_previous < half_threshold);

  rbl_qrs_span #(
      .PeakWidth(PeakWidth)
  ) u_span (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .step_i      (front_done),
      .now_i       (now),
      .eligible_i  (eligible),
      .peak_i      (peak),
      .zero_valid_i(zero_valid),
      .zero_low_i  (zero_low),
      .zero_high_i (zero_high),
      .empty_i     (report || pause_expiry),
      .span_valid_o(span_valid),
      .span_value_o(span_value),
      .span_tick_o (span_tick)
  );

  // Classify the energy peak at the previous tick
  assign previous_eligible = !eligible_gap[ShortWidth-1] && (eligible_gap != '0);
  assign noise_peak = !detect_q.learning && (detect_q.smooth_previous > detect_q.smooth_older)
                    && (detect_q.smooth_previous >= smooth) && previous_eligible && !detect_q.blank_previous
                    && !detect_q.open && (detect_q.smooth_previous < threshold);
  assign candidate_new = noise_peak && (detect_q.smooth_previous >= half_threshold) && span_valid
                       && (!held_valid || detect_q.smooth_previous > held_energy_stored);

  // Zero a stored candidate that a blanking window covers
  function automatic peak_t kept(peak_t value, short_t tick);
    short_t age;
    age = now - tick;
    if (zero_valid && age >= short_t'(zero_low) && age <= short_t'(zero_high)) begin
      return '0;
    end
    return value;
  endfunction

  assign candidate_kept = kept(detect_q.candidate_value, detect_q.candidate_tick);
  assign fallback_kept = kept(detect_q.fallback_value, detect_q.fallback_tick);

  // Follow the open detection or open a new one
  assign open_new   = !detect_q.open && eligible && !capture_q.energy_blank && detect_q.armed && (smooth >= threshold);
  assign open_now = detect_q.open || open_new;
  assign span_age = now - span_tick;
  assign span_stale = (span_age > ShortWidth'(delay)) || (since < SinceWidth'(span_age));

  always_comb begin
    open_age = detect_q.open_age;
    candidate_value = candidate_kept;
    candidate_tick = detect_q.candidate_tick;
    episode_peak = detect_q.episode_peak;
    fallback_valid = detect_q.fallback_valid;
    fallback_value = fallback_kept;
    fallback_tick = detect_q.fallback_tick;
    if (open_new) begin
      open_age = '0;
      candidate_value = span_value;
      candidate_tick = span_tick;
      episode_peak = smooth;
      fallback_valid = 1'b0;

      // Set aside a span maximum too old for R-sync or cut off by a pacer window, so a complex
      // after it gets the forward span
      if (span_stale) begin
        fallback_valid  = 1'b1;
        fallback_value  = span_value;
        fallback_tick   = span_tick;
        candidate_value = peak;
        candidate_tick  = now;
      end
    end else if (detect_q.open) begin
      if (detect_q.open_age <= AgeWidth'(SpanAfter)) begin
        open_age = detect_q.open_age + 1'b1;
      end
      if (smooth > detect_q.episode_peak) begin
        episode_peak = smooth;
      end
      if (open_age <= AgeWidth'(SpanAfter) && peak > candidate_kept) begin
        candidate_value = peak;
        candidate_tick  = now;
      end
    end
  end

  // Decide once the candidate has stood for the confirmation time
  assign since_candidate = now - candidate_tick;
  assign decide = open_now && (since_candidate >= ShortWidth'(ConfirmTicks));
  assign use_fallback = fallback_valid && (fallback_value >= candidate_value);

  rbl_qrs_search #(
      .Cfg       (Cfg),
      .LevelWidth(SmoothWidth)
  ) u_search (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .step_i             (front_done),
      .now_i              (now),
      .learning_i         (detect_q.learning),
      .learn_end_i        (learn_end),
      .open_i             (open_now),
      .decide_i           (decide),
      .candidate_new_i    (candidate_new),
      .candidate_energy_i (detect_q.smooth_previous),
      .candidate_tick_i   (span_tick),
      .report_tick_i      (report_tick),
      .pause_i            (pause),
      .held_valid_o       (held_valid),
      .held_stored_o      (held_energy_stored),
      .search_back_o      (search_back),
      .drop_o             (drop),
      .pause_expiry_o     (pause_expiry),
      .held_energy_o      (held_energy),
      .held_tick_o        (held_tick),
      .elapsed_o          (elapsed),
      .search_back_count_o(search_back_count),
      .drop_count_o       (drop_count)
  );

  // Report one fiducial
  assign report = decide || search_back;
  always_comb begin
    if (decide && use_fallback) begin
      report_tick = fallback_tick;
    end else if (decide) begin
      report_tick = candidate_tick;
    end else begin
      report_tick = held_tick;
    end
  end

  // Flags of a real-time beat, from its apex tick
  assign since_report = now - report_tick;
  assign late = since_report > ShortWidth'(delay - 1'b1);
  assign paced = since <= SinceWidth'(since_report + ShortWidth'(FitHalf));
  assign settling = short_t'(change_count) + ShortWidth'(FitHalf) >= since_report
                  && short_t'(change_count) <= since_report + ShortWidth'(FitHalf - 1);
  assign refractory_end = report_tick + ShortWidth'(refractory);
  assign refractory_gap = refractory_end - now;

  // Full tick values of the report and of a pause expiry, on the decimator time base
  assign report_full = capture_q.index - TickWidth'(short_t'(now - report_tick)) - timing_delay;
  assign pause_mark = capture_q.index - TickWidth'(short_t'(elapsed - ShortWidth'(pause))) - timing_delay;

  // End learning at the captured length, or at once when a smaller length was written mid-period
  assign learn_end = detect_q.learning && (detect_q.learn_count >= learn_last);

  // Skip the filter start-up transient, which would hold the threshold above every beat
  assign learn_settled = detect_q.learn_count >= LearnWidth'(LearnSettleTicks);

  // Signal and noise levels
  always_comb begin
    level_delta_t delta;
    signal_next = detect_q.signal_level;
    delta = '0;
    if (learn_end) begin
      signal_next = ((smooth > detect_q.smooth_max) ? smooth : detect_q.smooth_max) >> 1;
    end else if (decide) begin
      delta = $signed({1'b0, episode_peak}) - $signed({1'b0, detect_q.signal_level});
      signal_next = SmoothWidth'($signed({1'b0, detect_q.signal_level}) + (delta >>> 3));
    end else if (search_back) begin
      delta = $signed({1'b0, held_energy}) - $signed({1'b0, detect_q.signal_level});
      signal_next = SmoothWidth'($signed({1'b0, detect_q.signal_level}) + (delta >>> 2));
    end else if (pause_expiry && detect_q.signal_level > detect_q.noise_level) begin
      signal_next = detect_q.noise_level + ((detect_q.signal_level - detect_q.noise_level) >> 1);
    end
  end

  always_comb begin
    level_delta_t delta;
    noise_next = detect_q.noise_level;
    delta = '0;
    if (learn_end) begin
      noise_next = ((smooth > detect_q.smooth_max) ? smooth : detect_q.smooth_max) >> 4;
    end else if (noise_peak) begin
      delta = $signed({1'b0, detect_q.smooth_previous}) - $signed({1'b0, detect_q.noise_level});
      noise_next = SmoothWidth'($signed({1'b0, detect_q.noise_level}) + (delta >>> 3));
    end
  end


  // Tick state
  always_comb begin
    detect_d = detect_q;
    if (front_done) begin
      detect_d.smooth_previous = smooth;
      detect_d.smooth_older = detect_q.smooth_previous;
      detect_d.blank_previous = capture_q.energy_blank;
      detect_d.signal_level = signal_next;
      detect_d.noise_level = noise_next;

      // Learning
      if (detect_q.learning) begin
        detect_d.learn_count = detect_q.learn_count + 1'b1;
        if (learn_settled && smooth > detect_q.smooth_max) begin
          detect_d.smooth_max = smooth;
        end
        if (learn_end) begin
          detect_d.learning = 1'b0;
          detect_d.eligible_start = next_tick;
        end
      end

      // Open detection
      detect_d.open = open_now;
      detect_d.open_age = open_age;
      detect_d.candidate_value = candidate_value;
      detect_d.fallback_valid = fallback_valid;
      detect_d.fallback_value = fallback_value;
      detect_d.fallback_tick = fallback_tick;
      detect_d.candidate_tick = candidate_tick;
      detect_d.episode_peak = episode_peak;

      // Armed bit
      if (!detect_q.learning && smooth < threshold) begin
        detect_d.armed = 1'b1;
      end

      // Pause expiry
      if (pause_expiry) begin
        if (!eligible_gap[ShortWidth-1]) begin
          detect_d.eligible_start = next_tick;
        end

        // Learn again when the levels are zero
        if (level_threshold == '0) begin
          detect_d.learning = 1'b1;
          detect_d.learn_count = '0;
          detect_d.smooth_max = '0;
        end
      end

      // Fiducial report
      if (report) begin
        if (!refractory_gap[ShortWidth-1] && refractory_gap != '0) begin
          detect_d.eligible_start = refractory_end;
        end else begin
          detect_d.eligible_start = next_tick;
        end
        detect_d.open  = 1'b0;
        detect_d.armed = 1'b0;
      end
    end
    if (clear_i) begin
      detect_d = DetectReset;
    end
  end

  // Flags and watermark of this tick
  always_comb begin
    result = '0;
    result.tick = report_full;
    result.search_back = search_back;
    result.late = decide && late;
    result.pacer = decide && paced;
    result.settling = decide && settling;
    if (learn_end) begin
      watermark_next = capture_q.index - TickWidth'(TimingDelayMax);
    end else if (report) begin
      watermark_next = report_full;
    end else begin
      watermark_next = pause_mark;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
      detect_q  <= DetectReset;
    end else begin
      if (tick_valid_i || clear_i) begin
        capture_q <= capture_d;
      end
      if (front_done || clear_i) begin
        detect_q <= detect_d;
      end
    end
  end

  rbl_qrs_output u_output (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .clear_i                 (clear_i),
      .tick_valid_i            (tick_valid_i),
      .step_i                  (front_done),
      .now_i                   (now),
      .report_i                (report),
      .fiducial_i              (result),
      .fit_i                   (decide && !late),
      .pulse_i                 (decide && !late && !paced && !settling),
      .rise_tick_i             (report_tick + ShortWidth'(delay - 1'b1)),
      .watermark_valid_i       (learn_end || pause_expiry || report),
      .watermark_i             (watermark_next),
      .drop_i                  (drop),
      .fraction_i              (fraction),
      .fit_busy_i              (fit_busy),
      .width_i                 (width),
      .search_back_count_i     (search_back_count),
      .drop_count_i            (drop_count),
      .joined_i                (joined),
      .fiducial_valid_o        (fiducial_valid_o),
      .fiducial_o              (fiducial_o),
      .watermark_o             (watermark_o),
      .rsync_o                 (rsync_o),
      .search_back_count_o     (search_back_count_o),
      .search_back_drop_count_o(search_back_drop_count_o),
      .search_back_drop_o      (search_back_drop_o),
      .joined_o                (joined_o),
      .late_count_o            (late_count_o)
  );

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;
  logic [SpacingWidth-1:0] spacing_q;
  logic seen_q;
  tick_t last_index_q;
  logic [LearnWidth-1:0] learn_last_q;

  assign assert_off = !rst_ni || clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      seen_q <= 1'b0;
      last_index_q <= '0;
    end else if (clear_i) begin
      seen_q <= 1'b0;
    end else if (tick_valid_i) begin
      spacing_q <= SpacingWidth'(1);
      seen_q <= 1'b1;
      last_index_q <= tick_i.index;
    end else if (spacing_q != '1) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  // Keep the last learning count that the previous tick allowed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_last_q <= '1;
    end else if (clear_i) begin
      learn_last_q <= '1;
    end else if (front_done) begin
      learn_last_q <= learn_last;
    end
  end

  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i && seen_q |-> spacing_q >= SpacingWidth'(MinTickSpacing));

  a_tick_index_step :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i && seen_q |-> tick_i.index == last_index_q + 1'b1);

  a_eligible_near :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && !detect_q.learning |-> eligible_gap + short_t'(1 << (ShortWidth - 2))
                                  < short_t'(1 << (ShortWidth - 1)));

  a_learn_count_no_wrap :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && detect_q.learning |-> detect_q.learn_count != '1);

  a_learn_within_length :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && detect_q.learning |-> detect_q.learn_count <= learn_last_q);

  a_levels_ordered :
  assert property (@(posedge clk_i) disable iff (assert_off) threshold >= detect_q.noise_level);
`endif

endmodule
