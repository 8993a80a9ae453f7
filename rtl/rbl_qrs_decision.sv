// QRS detector levels and decision

module rbl_qrs_decision
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    parameter  int unsigned SmoothWidth    = 38,
    parameter  int unsigned PeakWidth      = 27,
    parameter  int unsigned IndexWidth     = $clog2(RsyncDelayMax + FitHalf),
    localparam int unsigned ShortWidth     = 16,
    localparam int unsigned ZeroWidth      = 8,
    localparam int unsigned SinceWidth     = 16,
    localparam int unsigned JoinLevelWidth = SmoothWidth - JoinQuietShift
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               tick_valid_i,
    input  tick_t                              tick_index_i,
    input  rsync_delay_t                       rsync_delay_i,
    input  rsync_width_t                       rsync_width_i,
    input  period_t                            refractory_i,
    input  period_t                            pause_i,
    input  period_t                            learn_ticks_i,
    input  quiet_span_t                        join_quiet_i,
    input  logic                               energy_blank_i,
    input  logic                               mains_60_i,
    input  logic                               zero_valid_i,
    input  logic          [     ZeroWidth-1:0] zero_low_i,
    input  logic          [     ZeroWidth-1:0] zero_high_i,
    input  logic          [    SinceWidth-1:0] since_i,
    input  change_count_t                      change_count_i,
    input  logic                               step_i,
    input  logic          [   SmoothWidth-1:0] smooth_i,
    input  logic          [      NumLeads-1:0] joined_i,
    input  logic          [     PeakWidth-1:0] peak_i,
    input  logic                               span_valid_i,
    input  logic          [     PeakWidth-1:0] span_value_i,
    input  logic          [    ShortWidth-1:0] span_tick_i,
    input  logic                               held_valid_i,
    input  logic          [   SmoothWidth-1:0] held_stored_i,
    input  logic                               search_back_i,
    input  logic                               pause_expiry_i,
    input  logic          [   SmoothWidth-1:0] held_energy_i,
    input  logic          [    ShortWidth-1:0] held_tick_i,
    input  logic          [    ShortWidth-1:0] elapsed_i,
    output logic          [    ShortWidth-1:0] now_o,
    output logic                               eligible_o,
    output logic                               track_o,
    output logic                               settled_o,
    output logic                               join_allowed_o,
    output logic          [JoinLevelWidth-1:0] join_level_o,
    output logic                               polarity_learn_o,
    output logic                               polarity_vote_o,
    output logic                               polarity_forget_o,
    output logic                               learning_o,
    output logic                               learn_end_o,
    output logic                               open_o,
    output logic                               decide_o,
    output logic                               candidate_new_o,
    output logic          [   SmoothWidth-1:0] candidate_energy_o,
    output logic          [    ShortWidth-1:0] report_tick_o,
    output period_t                            pause_o,
    output logic                               span_empty_o,
    output logic                               fit_start_o,
    output logic          [    IndexWidth-1:0] fit_age_o,
    output logic                               report_o,
    output fiducial_t                          fiducial_o,
    output logic                               fit_o,
    output logic                               pulse_o,
    output logic          [    ShortWidth-1:0] rise_tick_o,
    output logic                               watermark_valid_o,
    output tick_t                              watermark_o,
    output rsync_width_t                       width_o
);

  localparam int unsigned LevelDeltaWidth = SmoothWidth + 1;
  localparam int unsigned LearnWidth = $bits(period_t);
  localparam int unsigned LearnSettleTicks = 384;
  localparam int unsigned SpanAfter = 63;
  localparam int unsigned AgeWidth = 7;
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
    rsync_delay_t delay;
    rsync_width_t width;
    period_t refractory;
    period_t pause;
    period_t learn_ticks;
  } capture_t;

  capture_t capture_q;
  capture_t capture_d;

  // Detector state
  typedef struct packed {
    logic learning;
    logic [LearnWidth-1:0] learn_count;
    logic unjoined;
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
  rsync_delay_t delay;
  rsync_width_t width;
  period_t refractory;
  period_t pause;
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
  logic report;
  short_t report_tick;
  level_t signal_next;
  level_t noise_next;
  short_t refractory_end;
  logic learn_end;
  logic learn_settled;
  level_t learned_max;
  logic unjoined;
  logic restart;
  fiducial_t result;
  tick_t watermark_next;

  // Capture tick index and settings with the strobe
  always_comb begin
    capture_d = capture_q;
    if (tick_valid_i) begin
      capture_d.index = tick_index_i;
      capture_d.energy_blank = energy_blank_i;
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
    if (capture_q.delay < rsync_delay_t'(RsyncDelayMin)) begin
      delay = rsync_delay_t'(RsyncDelayMin);
    end else if (capture_q.delay > rsync_delay_t'(RsyncDelayMax)) begin
      delay = rsync_delay_t'(RsyncDelayMax);
    end
    width = capture_q.width;
    if (capture_q.width == '0) begin
      width = rsync_width_t'(1);
    end else if (capture_q.width > rsync_width_t'(RsyncWidthMax)) begin
      width = rsync_width_t'(RsyncWidthMax);
    end
    refractory = (capture_q.refractory < period_t'(RefractoryFloor)) ? period_t'(RefractoryFloor)
                                                                     : capture_q.refractory;
    pause = capture_q.pause;
    if (capture_q.pause < period_t'(PauseMin)) begin
      pause = period_t'(PauseMin);
    end else if (capture_q.pause > period_t'(PauseMax)) begin
      pause = period_t'(PauseMax);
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
  assign timing_delay = TickWidth'(TimingDelay[mains_60_i]);

  // Classify the energy peak at the previous tick
  assign previous_eligible = !eligible_gap[ShortWidth-1] && (eligible_gap != '0);
  assign noise_peak = !detect_q.learning && (detect_q.smooth_previous > detect_q.smooth_older)
                    && (detect_q.smooth_previous >= smooth_i) && previous_eligible && !detect_q.blank_previous
                    && !detect_q.open && (detect_q.smooth_previous < threshold);
  assign candidate_new = noise_peak && (detect_q.smooth_previous >= half_threshold) && span_valid_i
                       && (!held_valid_i || detect_q.smooth_previous > held_stored_i);

  // Zero a stored candidate that a blanking window covers
  function automatic peak_t kept(peak_t value, short_t tick);
    short_t age;
    age = now - tick;
    if (zero_valid_i && age >= short_t'(zero_low_i) && age <= short_t'(zero_high_i)) begin
      return '0;
    end
    return value;
  endfunction

  assign candidate_kept = kept(detect_q.candidate_value, detect_q.candidate_tick);
  assign fallback_kept = kept(detect_q.fallback_value, detect_q.fallback_tick);

  // Follow the open detection or open a new one
  assign open_new   = !detect_q.open && eligible && !capture_q.energy_blank && detect_q.armed && (smooth_i >= threshold);
  assign open_now = detect_q.open || open_new;
  assign span_age = now - span_tick_i;
  assign span_stale = (span_age > ShortWidth'(delay)) || (since_i < SinceWidth'(span_age));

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
      candidate_value = span_value_i;
      candidate_tick = span_tick_i;
      episode_peak = smooth_i;
      fallback_valid = 1'b0;

      // Set aside a span maximum too old for R-sync or cut off by a pacer window, so a complex
      // after it gets the forward span
      if (span_stale) begin
        fallback_valid  = 1'b1;
        fallback_value  = span_value_i;
        fallback_tick   = span_tick_i;
        candidate_value = peak_i;
        candidate_tick  = now;
      end
    end else if (detect_q.open) begin
      if (detect_q.open_age <= AgeWidth'(SpanAfter)) begin
        open_age = detect_q.open_age + 1'b1;
      end
      if (smooth_i > detect_q.episode_peak) begin
        episode_peak = smooth_i;
      end
      if (open_age <= AgeWidth'(SpanAfter) && peak_i > candidate_kept) begin
        candidate_value = peak_i;
        candidate_tick  = now;
      end
    end
  end

  // Decide once the candidate has stood for the confirmation time
  assign since_candidate = now - candidate_tick;
  assign decide = open_now && (since_candidate >= ShortWidth'(ConfirmTicks));
  assign use_fallback = fallback_valid && (fallback_value >= candidate_value);

  // Report one fiducial
  assign report = decide || search_back_i;
  always_comb begin
    if (decide && use_fallback) begin
      report_tick = fallback_tick;
    end else if (decide) begin
      report_tick = candidate_tick;
    end else begin
      report_tick = held_tick_i;
    end
  end

  // Flags of a real-time beat, from its apex tick
  assign since_report = now - report_tick;
  assign late = since_report > ShortWidth'(delay - 1'b1);
  assign paced = since_i <= SinceWidth'(since_report + ShortWidth'(FitHalf));
  assign settling = short_t'(change_count_i) + ShortWidth'(FitHalf) >= since_report
                  && short_t'(change_count_i) <= since_report + ShortWidth'(FitHalf - 1);
  assign refractory_end = report_tick + ShortWidth'(refractory);
  assign refractory_gap = refractory_end - now;

  // Full tick values of the report and of a pause expiry, on the decimator time base
  assign report_full = capture_q.index - TickWidth'(short_t'(now - report_tick)) - timing_delay;
  assign pause_mark = capture_q.index - TickWidth'(short_t'(elapsed_i - ShortWidth'(pause))) - timing_delay;

  // End learning at the captured length, or at once when a smaller length was written mid-period
  assign learn_end = detect_q.learning && (detect_q.learn_count >= learn_last);

  // Skip the filter start-up transient, which would hold the threshold above every beat
  assign learn_settled = detect_q.learn_count >= LearnWidth'(LearnSettleTicks);

  // Note a settled learning tick without a joined lead
  assign unjoined = detect_q.unjoined || (detect_q.learning && learn_settled && (joined_i == '0));

  // Learn again when the period ends with no levels or with a tick that had no joined lead
  assign learned_max = (smooth_i > detect_q.smooth_max) ? smooth_i : detect_q.smooth_max;
  assign restart = learn_end && ((learned_max < ThresholdFloor) || unjoined);

  // Signal and noise levels
  always_comb begin
    level_delta_t delta;
    signal_next = detect_q.signal_level;
    delta = '0;
    if (learn_end) begin
      signal_next = learned_max >> 1;
    end else if (decide) begin
      delta = $signed({1'b0, episode_peak}) - $signed({1'b0, detect_q.signal_level});
      signal_next = SmoothWidth'($signed({1'b0, detect_q.signal_level}) + (delta >>> 3));
    end else if (search_back_i) begin
      delta = $signed({1'b0, held_energy_i}) - $signed({1'b0, detect_q.signal_level});
      signal_next = SmoothWidth'($signed({1'b0, detect_q.signal_level}) + (delta >>> 2));
    end else if (pause_expiry_i && detect_q.signal_level > detect_q.noise_level) begin
      signal_next = detect_q.noise_level + ((detect_q.signal_level - detect_q.noise_level) >> 1);
    end
  end

  always_comb begin
    level_delta_t delta;
    noise_next = detect_q.noise_level;
    delta = '0;
    if (learn_end) begin
      noise_next = learned_max >> 4;
    end else if (noise_peak) begin
      delta = $signed({1'b0, detect_q.smooth_previous}) - $signed({1'b0, detect_q.noise_level});
      noise_next = SmoothWidth'($signed({1'b0, detect_q.noise_level}) + (delta >>> 3));
    end
  end

  // Tick state
  always_comb begin
    detect_t restart_state;
    detect_d = detect_q;
    restart_state = DetectReset;
    if (step_i) begin
      detect_d.smooth_previous = smooth_i;
      detect_d.smooth_older = detect_q.smooth_previous;
      detect_d.blank_previous = capture_q.energy_blank;
      detect_d.signal_level = signal_next;
      detect_d.noise_level = noise_next;

      // Learning
      if (detect_q.learning) begin
        detect_d.learn_count = detect_q.learn_count + 1'b1;
        detect_d.unjoined = unjoined;
        if (learn_settled && smooth_i > detect_q.smooth_max) begin
          detect_d.smooth_max = smooth_i;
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
      if (!detect_q.learning && smooth_i < threshold) begin
        detect_d.armed = 1'b1;
      end

      // Pause expiry
      if (pause_expiry_i && !eligible_gap[ShortWidth-1]) begin
        detect_d.eligible_start = next_tick;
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

      // Restart learning from the reset state, keeping the smoother and blanking history and the
      // eligible start that the end of learning set.
      if (restart) begin
        restart_state.smooth_previous = detect_d.smooth_previous;
        restart_state.smooth_older = detect_d.smooth_older;
        restart_state.blank_previous = detect_d.blank_previous;
        restart_state.eligible_start = detect_d.eligible_start;
        detect_d = restart_state;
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
    result.search_back = search_back_i;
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
      if (step_i || clear_i) begin
        detect_q <= detect_d;
      end
    end
  end

  // Tick and span
  assign now_o = now;
  assign eligible_o = eligible;
  assign span_empty_o = report || pause_expiry_i;

  // Let the baselines follow only while no QRS can be in progress
  assign track_o = detect_q.learning || (!detect_q.open && detect_q.smooth_previous < half_threshold);
  assign settled_o = detect_q.learning && learn_settled;

  // Let a returning lead wait for a quiet slope once levels exist
  assign join_allowed_o = (join_quiet_i != '0) && !detect_q.learning;
  assign join_level_o = JoinLevelWidth'(threshold >> JoinQuietShift);

  // Polarity events for the front end
  assign polarity_learn_o = step_i && learn_end;
  assign polarity_vote_o = step_i && decide;
  assign polarity_forget_o = step_i && (search_back_i || pause_expiry_i);

  // Search-back
  assign learning_o = detect_q.learning;
  assign learn_end_o = learn_end;
  assign open_o = open_now;
  assign decide_o = decide;
  assign candidate_new_o = candidate_new;
  assign candidate_energy_o = detect_q.smooth_previous;
  assign report_tick_o = report_tick;
  assign pause_o = pause;

  // Apex fit and output
  assign fit_start_o = step_i && decide && !late;
  assign fit_age_o = IndexWidth'(since_report);
  assign report_o = report;
  assign fiducial_o = result;
  assign fit_o = decide && !late;
  assign pulse_o = decide && !late && !paced && !settling;
  assign rise_tick_o = report_tick + ShortWidth'(delay - 1'b1);
  assign watermark_valid_o = learn_end || pause_expiry_i || report;
  assign watermark_o = watermark_next;
  assign width_o = width;

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;
  logic [LearnWidth-1:0] learn_last_q;

  assign assert_off = !rst_ni || clear_i;

  // Keep the last learning count that the previous tick allowed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_last_q <= '1;
    end else if (clear_i) begin
      learn_last_q <= '1;
    end else if (step_i) begin
      learn_last_q <= learn_last;
    end
  end

  a_eligible_near :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && !detect_q.learning |-> eligible_gap + short_t'(1 << (ShortWidth - 2))
                                  < short_t'(1 << (ShortWidth - 1)));

  a_learn_count_no_wrap :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && detect_q.learning |-> detect_q.learn_count != '1);

  a_learn_within_length :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && detect_q.learning |-> detect_q.learn_count <= learn_last_q);

  a_levels_ordered :
  assert property (@(posedge clk_i) disable iff (assert_off) threshold >= detect_q.noise_level);

  a_restart_disarmed :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && restart |=> detect_q.learning && detect_q.learn_count == '0 && !detect_q.armed
                        && !detect_q.open && detect_q.signal_level == '0
                        && detect_q.noise_level == '0);

  a_restart_alone :
  assert property (@(posedge clk_i) disable iff (assert_off) step_i && restart |-> !report);

  a_restart_at_learn_end :
  assert property (@(posedge clk_i) disable iff (assert_off) step_i && restart |-> learn_end);

  a_unjoined_clear_unsettled :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && detect_q.learning && !learn_settled |-> !detect_q.unjoined);

  a_unjoined_clear_past_learning :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && !detect_q.learning |-> !detect_q.unjoined);

  a_level_past_learning :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i && !detect_q.learning |-> level_threshold != '0);
`endif

endmodule
