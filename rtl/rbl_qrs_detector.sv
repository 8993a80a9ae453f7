// QRS detector

module rbl_qrs_detector
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     tick_valid_i,
    input  tick_bus_t                tick_i,
    input  logic      [NumLeads-1:0] usable_i,
    input  logic                     blank_i,
    input  logic      [NumLeads-1:0] lead_enable_i,
    input  logic      [         5:0] rsync_delay_i,
    input  logic      [         7:0] rsync_width_i,
    input  logic      [        11:0] refractory_i,
    input  logic      [        11:0] pause_i,
    output logic                     fiducial_valid_o,
    output fiducial_t                fiducial_o,
    output tick_t                    watermark_o,
    output logic                     rsync_o,
    output logic      [        15:0] search_back_count_o,
    output logic      [        15:0] search_back_drop_count_o,
    output logic                     search_back_drop_o
);

  localparam int unsigned SmoothWidth = 38;
  localparam int unsigned PeakWidth = 27;
  localparam int unsigned LevelDeltaWidth = SmoothWidth + 1;
  localparam int unsigned LearnTicks = 2048;
  localparam int unsigned LearnWidth = $clog2(LearnTicks);
  localparam int unsigned LearnSettleTicks = 384;
  localparam int unsigned BlockShift = 4;
  localparam int unsigned SpanBlocks = 3;
  localparam int unsigned SpanAfter = 63;
  localparam int unsigned AgeWidth = 7;
  localparam int unsigned RrWidth = 12;
  localparam int unsigned RrCount = 8;
  localparam int unsigned RrSumWidth = RrWidth + 3;
  localparam int unsigned RrInitial = 1000;
  localparam int unsigned DeadlineWidth = 14;
  localparam int unsigned DropAge = Cfg.HistoryDepth - 1 - PreFiducialMax;
  localparam int unsigned MinTickSpacing = 8;
  localparam int unsigned SpacingWidth = 4;
  localparam int unsigned ShortWidth = 16;

  typedef logic [SmoothWidth-1:0] level_t;
  localparam level_t ThresholdFloor = level_t'(16);
  typedef logic signed [LevelDeltaWidth-1:0] level_delta_t;
  typedef logic [PeakWidth-1:0] peak_t;

  // Tick differences inside the detector stay below 2^14, so the low tick bits suffice
  typedef logic [ShortWidth-1:0] short_t;

  typedef struct packed {
    logic valid;
    peak_t value;
    logic [BlockShift-1:0] offset;
    logic blank;
  } block_t;

  // Tick capture
  tick_t index_q;
  logic blank_q;
  logic [5:0] delay_q;
  logic [7:0] width_q;
  logic [11:0] refractory_q;
  logic [11:0] pause_q;
  logic [NumLeads-1:0] in_use;
  logic track;

  // Front end results
  logic front_done;
  level_t smooth;
  peak_t peak;

  // Detector state
  logic learning_q;
  logic [LearnWidth-1:0] learn_count_q;
  level_t smooth_max_q;
  level_t smooth_previous_q;
  level_t smooth_older_q;
  logic blank_previous_q;
  level_t signal_level_q;
  level_t noise_level_q;
  short_t eligible_start_q;
  logic armed_q;
  block_t [SpanBlocks-1:0] block_q;

  logic open_q;
  logic [AgeWidth-1:0] open_age_q;
  peak_t candidate_value_q;
  logic fallback_valid_q;
  peak_t fallback_value_q;
  short_t fallback_tick_q;
  logic fallback_blank_q;
  short_t candidate_tick_q;
  logic candidate_blank_q;
  level_t episode_peak_q;

  logic held_q;
  level_t held_energy_q;
  short_t held_tick_q;
  logic held_blank_q;

  short_t anchor_q;
  logic anchor_real_q;
  logic stage_q;
  logic [RrCount-1:0][RrWidth-1:0] rr_q;
  logic [$clog2(RrCount)-1:0] rr_pointer_q;
  logic [RrSumWidth-1:0] rr_sum_q;

  tick_t watermark_q;
  logic fiducial_valid_q;
  fiducial_t fiducial_q;
  logic rsync_pending_q;
  short_t rsync_tick_q;
  logic [7:0] rsync_count_q;
  logic rsync_q;
  logic [15:0] search_back_count_q;
  logic [15:0] drop_count_q;
  logic drop_q;

  // Clamped settings
  logic [5:0] delay;
  logic [7:0] width;
  logic [11:0] refractory;
  logic [11:0] pause;

  // Per-tick decisions
  short_t now;
  short_t next_tick;
  short_t eligible_gap;
  short_t refractory_gap;
  tick_t report_full;
  tick_t pause_mark;
  logic eligible;
  logic block_roll;
  block_t [SpanBlocks-1:0] block_written;
  logic span_valid;
  peak_t span_value;
  short_t span_tick;
  logic span_blank;
  level_t level_threshold;
  level_t threshold;
  level_t half_threshold;
  logic previous_eligible;
  logic noise_peak;
  logic candidate_new;
  logic held;
  level_t held_energy;
  short_t held_tick;
  logic held_blank;
  logic open_new;
  logic span_stale;
  logic fallback_valid;
  peak_t fallback_value;
  short_t fallback_tick;
  logic fallback_blank;
  logic use_fallback;
  short_t since_report;
  logic open_now;
  logic [AgeWidth-1:0] open_age;
  peak_t candidate_value;
  short_t candidate_tick;
  logic candidate_blank;
  level_t episode_peak;
  short_t since_candidate;
  logic decide;
  logic late;
  short_t elapsed;
  logic [RrSumWidth-4:0] rr_average;
  logic [DeadlineWidth-1:0] rr_long;
  logic [DeadlineWidth-1:0] deadline;
  logic due;
  logic drop;
  logic search_back;
  logic stage_advance;
  logic pause_expiry;
  logic report;
  short_t report_tick;
  logic report_blank;
  short_t rr_interval;
  logic [RrWidth-1:0] rr_new;
  level_t signal_next;
  level_t noise_next;
  short_t refractory_end;
  logic rsync_now;
  logic rsync_start;
  logic [7:0] rsync_count_next;
  logic learn_end;
  logic learn_settled;

  // Beat-path samples and quality flags reach the detector only through usable_i
  logic unused_tick;
  assign unused_tick = ^{tick_i.beat_sample, tick_i.quality};

  // Lead selection
  assign in_use = usable_i & lead_enable_i;

  rbl_qrs_front u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .tick_valid_i(tick_valid_i),
      .sample_i    (tick_i.sample),
      .in_use_i    (in_use),
      .track_i     (track),
      .done_o      (front_done),
      .smooth_o    (smooth),
      .peak_o      (peak)
  );

  // Capture tick index and settings with the strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      blank_q <= 1'b0;
      delay_q <= '0;
      width_q <= '0;
      refractory_q <= '0;
      pause_q <= '0;
    end else if (clear_i) begin
      index_q <= '0;
      blank_q <= 1'b0;
      delay_q <= '0;
      width_q <= '0;
      refractory_q <= '0;
      pause_q <= '0;
    end else if (tick_valid_i) begin
      index_q <= tick_i.index;
      blank_q <= blank_i;
      delay_q <= rsync_delay_i;
      width_q <= rsync_width_i;
      refractory_q <= refractory_i;
      pause_q <= pause_i;
    end
  end

  // Clamp settings
  always_comb begin
    delay = delay_q;
    if (delay_q < 6'(RsyncDelayMin)) begin
      delay = 6'(RsyncDelayMin);
    end else if (delay_q > 6'(RsyncDelayMax)) begin
      delay = 6'(RsyncDelayMax);
    end
    width = (width_q == '0) ? 8'd1 : width_q;
    refractory = (refractory_q < 12'(RefractoryFloor)) ? 12'(RefractoryFloor) : refractory_q;
    pause = pause_q;
    if (pause_q < 12'(PauseMin)) begin
      pause = 12'(PauseMin);
    end else if (pause_q > 12'(PauseMax)) begin
      pause = 12'(PauseMax);
    end
  end

  // Thresholds from the levels
  always_comb begin
    if (signal_level_q > noise_level_q) begin
      level_threshold = noise_level_q + ((signal_level_q - noise_level_q) >> 2);
    end else begin
      level_threshold = noise_level_q;
    end

    // Keep the threshold above 15, where the smoother settles when the energy is zero
    if (level_threshold < ThresholdFloor) begin
      threshold = ThresholdFloor;
    end else begin
      threshold = level_threshold;
    end
    half_threshold = threshold >> 1;
  end

  assign now = index_q[ShortWidth-1:0];
  assign next_tick = now + 1'b1;
  assign eligible_gap = now - eligible_start_q;
  assign eligible = !learning_q && !eligible_gap[ShortWidth-1];

  // Let the baselines follow only while no QRS can be in progress
  assign track = learning_q || (!open_q && smooth_previous_q < half_threshold);

  // Write the peak signal into the current block
  assign block_roll = (index_q[BlockShift-1:0] == '0);

  always_comb begin
    block_written = block_q;
    if (block_roll) begin
      for (int unsigned slot = SpanBlocks - 1; slot > 0; slot--) begin
        block_written[slot] = block_q[slot-1];
      end
      block_written[0] = '0;
    end
    if (eligible && (!block_written[0].valid || peak > block_written[0].value)) begin
      block_written[0].valid  = 1'b1;
      block_written[0].value  = peak;
      block_written[0].offset = index_q[BlockShift-1:0];
      block_written[0].blank  = blank_q;
    end
  end

  // Find the earliest largest value in the span
  always_comb begin
    span_valid = 1'b0;
    span_value = '0;
    span_tick  = '0;
    span_blank = 1'b0;
    for (int slot = SpanBlocks - 1; slot >= 0; slot--) begin
      if (block_written[slot].valid && (!span_valid || block_written[slot].value > span_value))
      begin
        span_valid = 1'b1;
        span_value = block_written[slot].value;
        span_tick = {
          now[ShortWidth-1:BlockShift] - (ShortWidth - BlockShift)'(slot),
          block_written[slot].offset
        };
        span_blank = block_written[slot].blank;
      end
    end
  end

  // Classify the energy peak at the previous tick
  assign previous_eligible = !eligible_gap[ShortWidth-1] && (eligible_gap != '0);
  assign noise_peak = !learning_q && (smooth_previous_q > smooth_older_q)
                    && (smooth_previous_q >= smooth) && previous_eligible && !blank_previous_q
                    && !open_q && (smooth_previous_q < threshold);
  assign candidate_new = noise_peak && (smooth_previous_q >= half_threshold) && span_valid
                       && (!held_q || smooth_previous_q > held_energy_q);

  always_comb begin
    held = held_q;
    held_energy = held_energy_q;
    held_tick = held_tick_q;
    held_blank = held_blank_q;
    if (candidate_new) begin
      held = 1'b1;
      held_energy = smooth_previous_q;
      held_tick = span_tick;
      held_blank = span_blank;
    end
  end

  // Follow the open detection or open a new one
  assign open_new   = !open_q && eligible && !blank_q && armed_q && (smooth >= threshold);
  assign open_now   = open_q || open_new;
  assign span_stale = (short_t'(now - span_tick) > ShortWidth'(delay));

  always_comb begin
    open_age = open_age_q;
    candidate_value = candidate_value_q;
    candidate_tick = candidate_tick_q;
    candidate_blank = candidate_blank_q;
    episode_peak = episode_peak_q;
    fallback_valid = fallback_valid_q;
    fallback_value = fallback_value_q;
    fallback_tick = fallback_tick_q;
    fallback_blank = fallback_blank_q;
    if (open_new) begin
      open_age = '0;
      candidate_value = span_value;
      candidate_tick = span_tick;
      candidate_blank = span_blank;
      episode_peak = smooth;
      fallback_valid = 1'b0;

      // Set aside a span maximum too old for R-sync, so a complex after it gets the forward span
      if (span_stale) begin
        fallback_valid  = 1'b1;
        fallback_value  = span_value;
        fallback_tick   = span_tick;
        fallback_blank  = span_blank;
        candidate_value = peak;
        candidate_tick  = now;
        candidate_blank = blank_q;
      end
    end else if (open_q) begin
      if (open_age_q <= AgeWidth'(SpanAfter)) begin
        open_age = open_age_q + 1'b1;
      end
      if (smooth > episode_peak_q) begin
        episode_peak = smooth;
      end
      if (open_age <= AgeWidth'(SpanAfter) && peak > candidate_value_q) begin
        candidate_value = peak;
        candidate_tick  = now;
        candidate_blank = blank_q;
      end
    end
  end

  // Decide once the candidate has stood for the confirmation time
  assign since_candidate = now - candidate_tick;
  assign decide = open_now && (since_candidate >= ShortWidth'(ConfirmTicks));
  assign use_fallback = fallback_valid && (fallback_value >= candidate_value);

  // Search-back deadline
  assign elapsed = now - anchor_q;
  assign rr_average = rr_sum_q[RrSumWidth-1:3];
  assign rr_long = DeadlineWidth'(rr_average) + DeadlineWidth'(rr_average >> 1)
                 + DeadlineWidth'(rr_average >> 3) + DeadlineWidth'(rr_average >> 5)
                 + DeadlineWidth'(rr_average >> 7);

  always_comb begin
    if (stage_q || rr_long >= DeadlineWidth'(pause)) begin
      deadline = DeadlineWidth'(pause) + DeadlineWidth'(ConfirmTicks);
    end else begin
      deadline = rr_long + DeadlineWidth'(ConfirmTicks);
    end
  end

  assign due = !learning_q && (elapsed >= ShortWidth'(deadline)) && !open_now;
  assign drop = due && held && ((now - held_tick) > ShortWidth'(DropAge));
  assign search_back = due && held && !drop;
  assign stage_advance = due && !search_back && !stage_q && (rr_long < DeadlineWidth'(pause));
  assign pause_expiry = due && !search_back && !stage_advance;

  // Report one fiducial
  assign report = decide || search_back;
  always_comb begin
    if (decide && use_fallback) begin
      report_tick  = fallback_tick;
      report_blank = fallback_blank;
    end else if (decide) begin
      report_tick  = candidate_tick;
      report_blank = candidate_blank;
    end else begin
      report_tick  = held_tick;
      report_blank = held_blank;
    end
  end

  assign since_report = now - report_tick;
  assign late = since_report > ShortWidth'(delay);
  assign rr_interval = report_tick - anchor_q;
  assign rr_new = (rr_interval > ShortWidth'({RrWidth{1'b1}})) ? '1 : RrWidth'(rr_interval);
  assign refractory_end = report_tick + ShortWidth'(refractory);
  assign refractory_gap = refractory_end - now;

  // Full tick values of the report and of a pause expiry
  assign report_full = index_q - TickWidth'(short_t'(now - report_tick));
  assign pause_mark = index_q - TickWidth'(short_t'(elapsed - ShortWidth'(pause)));
  assign learn_end = learning_q && (learn_count_q == LearnWidth'(LearnTicks - 1));

  // Skip the filter start-up transient, which would hold the threshold above every beat
  assign learn_settled = learn_count_q >= LearnWidth'(LearnSettleTicks);

  // Signal and noise levels
  always_comb begin
    level_delta_t delta;
    signal_next = signal_level_q;
    delta = '0;
    if (learn_end) begin
      signal_next = ((smooth > smooth_max_q) ? smooth : smooth_max_q) >> 1;
    end else if (decide) begin
      delta = $signed({1'b0, episode_peak}) - $signed({1'b0, signal_level_q});
      signal_next = SmoothWidth'($signed({1'b0, signal_level_q}) + (delta >>> 3));
    end else if (search_back) begin
      delta = $signed({1'b0, held_energy}) - $signed({1'b0, signal_level_q});
      signal_next = SmoothWidth'($signed({1'b0, signal_level_q}) + (delta >>> 2));
    end else if (pause_expiry && signal_level_q > noise_level_q) begin
      signal_next = noise_level_q + ((signal_level_q - noise_level_q) >> 1);
    end
  end

  always_comb begin
    level_delta_t delta;
    noise_next = noise_level_q;
    delta = '0;
    if (learn_end) begin
      noise_next = ((smooth > smooth_max_q) ? smooth : smooth_max_q) >> 4;
    end else if (noise_peak) begin
      delta = $signed({1'b0, smooth_previous_q}) - $signed({1'b0, noise_level_q});
      noise_next = SmoothWidth'($signed({1'b0, noise_level_q}) + (delta >>> 3));
    end
  end

  // R-sync start and width counter
  assign rsync_now   = decide && !late && (since_report == ShortWidth'(delay));
  assign rsync_start = rsync_now || (rsync_pending_q && now == rsync_tick_q);

  always_comb begin
    if (rsync_start) begin
      rsync_count_next = width;
    end else if (rsync_count_q != '0) begin
      rsync_count_next = rsync_count_q - 1'b1;
    end else begin
      rsync_count_next = '0;
    end
  end

  // Tick state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learning_q <= 1'b1;
      learn_count_q <= '0;
      smooth_max_q <= '0;
      smooth_previous_q <= '0;
      smooth_older_q <= '0;
      blank_previous_q <= 1'b0;
      signal_level_q <= '0;
      noise_level_q <= '0;
      eligible_start_q <= '0;
      armed_q <= 1'b0;
      block_q <= '0;
      open_q <= 1'b0;
      open_age_q <= '0;
      candidate_value_q <= '0;
      fallback_valid_q <= 1'b0;
      fallback_value_q <= '0;
      fallback_tick_q <= '0;
      fallback_blank_q <= 1'b0;
      candidate_tick_q <= '0;
      candidate_blank_q <= 1'b0;
      episode_peak_q <= '0;
      held_q <= 1'b0;
      held_energy_q <= '0;
      held_tick_q <= '0;
      held_blank_q <= 1'b0;
      anchor_q <= '0;
      anchor_real_q <= 1'b0;
      stage_q <= 1'b0;
      rr_q <= {RrCount{RrWidth'(RrInitial)}};
      rr_pointer_q <= '0;
      rr_sum_q <= RrSumWidth'(RrCount * RrInitial);
      watermark_q <= '0;
      fiducial_valid_q <= 1'b0;
      fiducial_q <= '0;
      rsync_pending_q <= 1'b0;
      rsync_tick_q <= '0;
      rsync_count_q <= '0;
      rsync_q <= 1'b0;
      search_back_count_q <= '0;
      drop_count_q <= '0;
      drop_q <= 1'b0;
    end else if (clear_i) begin
      learning_q <= 1'b1;
      learn_count_q <= '0;
      smooth_max_q <= '0;
      smooth_previous_q <= '0;
      smooth_older_q <= '0;
      blank_previous_q <= 1'b0;
      signal_level_q <= '0;
      noise_level_q <= '0;
      eligible_start_q <= '0;
      armed_q <= 1'b0;
      block_q <= '0;
      open_q <= 1'b0;
      open_age_q <= '0;
      candidate_value_q <= '0;
      fallback_valid_q <= 1'b0;
      fallback_value_q <= '0;
      fallback_tick_q <= '0;
      fallback_blank_q <= 1'b0;
      candidate_tick_q <= '0;
      candidate_blank_q <= 1'b0;
      episode_peak_q <= '0;
      held_q <= 1'b0;
      held_energy_q <= '0;
      held_tick_q <= '0;
      held_blank_q <= 1'b0;
      anchor_q <= '0;
      anchor_real_q <= 1'b0;
      stage_q <= 1'b0;
      rr_q <= {RrCount{RrWidth'(RrInitial)}};
      rr_pointer_q <= '0;
      rr_sum_q <= RrSumWidth'(RrCount * RrInitial);
      watermark_q <= '0;
      fiducial_valid_q <= 1'b0;
      fiducial_q <= '0;
      rsync_pending_q <= 1'b0;
      rsync_tick_q <= '0;
      rsync_count_q <= '0;
      rsync_q <= 1'b0;
      search_back_count_q <= '0;
      drop_count_q <= '0;
      drop_q <= 1'b0;
    end else begin
      fiducial_valid_q <= 1'b0;
      drop_q <= 1'b0;

      if (front_done) begin
        smooth_previous_q <= smooth;
        smooth_older_q <= smooth_previous_q;
        blank_previous_q <= blank_q;
        signal_level_q <= signal_next;
        noise_level_q <= noise_next;
        block_q <= block_written;
        rsync_count_q <= rsync_count_next;
        rsync_q <= (rsync_count_next != '0);

        // Learning
        if (learning_q) begin
          learn_count_q <= learn_count_q + 1'b1;
          if (learn_settled && smooth > smooth_max_q) begin
            smooth_max_q <= smooth;
          end
          if (learn_end) begin
            learning_q <= 1'b0;
            anchor_q <= now;
            anchor_real_q <= 1'b0;
            eligible_start_q <= next_tick;
            watermark_q <= index_q;
          end
        end

        // Open detection and search-back candidate
        open_q <= open_now;
        open_age_q <= open_age;
        candidate_value_q <= candidate_value;
        fallback_valid_q <= fallback_valid;
        fallback_value_q <= fallback_value;
        fallback_tick_q <= fallback_tick;
        fallback_blank_q <= fallback_blank;
        candidate_tick_q <= candidate_tick;
        candidate_blank_q <= candidate_blank;
        episode_peak_q <= episode_peak;
        held_q <= held;
        held_energy_q <= held_energy;
        held_tick_q <= held_tick;
        held_blank_q <= held_blank;

        // Armed bit
        if (!learning_q && smooth < threshold) begin
          armed_q <= 1'b1;
        end

        // Stage change and pause expiry
        if (stage_advance) begin
          stage_q <= 1'b1;
        end
        if (drop) begin
          drop_q <= 1'b1;
          held_q <= 1'b0;
          if (drop_count_q != '1) begin
            drop_count_q <= drop_count_q + 1'b1;
          end
        end
        if (pause_expiry) begin
          anchor_q <= anchor_q + ShortWidth'(pause);
          anchor_real_q <= 1'b0;
          stage_q <= 1'b0;
          watermark_q <= pause_mark;
          block_q <= '0;
          if (!eligible_gap[ShortWidth-1]) begin
            eligible_start_q <= next_tick;
          end

          // Learn again when the levels are zero
          if (level_threshold == '0) begin
            learning_q <= 1'b1;
            learn_count_q <= '0;
            smooth_max_q <= '0;
          end
        end

        // Fiducial report
        if (report) begin
          fiducial_valid_q <= 1'b1;
          fiducial_q.tick <= report_full;
          fiducial_q.search_back <= search_back;
          fiducial_q.late <= decide && late;
          fiducial_q.pacer <= report_blank;
          watermark_q <= report_full;
          if (anchor_real_q) begin
            rr_q[rr_pointer_q] <= rr_new;
            rr_pointer_q <= rr_pointer_q + 1'b1;
            rr_sum_q <= rr_sum_q + RrSumWidth'(rr_new) - RrSumWidth'(rr_q[rr_pointer_q]);
          end
          anchor_q <= report_tick;
          anchor_real_q <= 1'b1;
          stage_q <= 1'b0;
          if (!refractory_gap[ShortWidth-1] && refractory_gap != '0) begin
            eligible_start_q <= refractory_end;
          end else begin
            eligible_start_q <= next_tick;
          end
          block_q <= '0;
          open_q  <= 1'b0;
          held_q  <= 1'b0;
          armed_q <= 1'b0;
        end
        if (search_back && search_back_count_q != '1) begin
          search_back_count_q <= search_back_count_q + 1'b1;
        end

        // R-sync schedule
        if (rsync_start) begin
          rsync_pending_q <= 1'b0;
        end
        if (decide && !late && !rsync_now) begin
          rsync_pending_q <= 1'b1;
          rsync_tick_q <= report_tick + ShortWidth'(delay);
        end
      end
    end
  end

  assign fiducial_valid_o = fiducial_valid_q;
  assign fiducial_o = fiducial_q;
  assign watermark_o = watermark_q;
  assign rsync_o = rsync_q;
  assign search_back_count_o = search_back_count_q;
  assign search_back_drop_count_o = drop_count_q;
  assign search_back_drop_o = drop_q;

  // Assertions
`ifndef SYNTHESIS
  logic assert_reset;
  logic assert_off;
  logic [SpacingWidth-1:0] spacing_q;
  logic seen_q;
  tick_t last_index_q;

  assign assert_reset = !rst_ni;
  assign assert_off   = !rst_ni || clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      seen_q <= 1'b0;
      last_index_q <= '0;
    end else if (clear_i) begin
      spacing_q <= '0;
      seen_q <= 1'b0;
      last_index_q <= '0;
    end else if (tick_valid_i) begin
      spacing_q <= SpacingWidth'(1);
      seen_q <= 1'b1;
      last_index_q <= tick_i.index;
    end else if (spacing_q != '1) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i && seen_q |-> spacing_q >= SpacingWidth'(MinTickSpacing));

  a_tick_index_step :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i && seen_q |-> tick_i.index == last_index_q + 1'b1);

  a_fiducial_strobe :
  assert property (@(posedge clk_i) disable iff (assert_reset) fiducial_valid_q |=> !fiducial_valid_q);

  a_fiducial_after_watermark :
  assert property (@(posedge clk_i) disable iff (assert_off)
    report && front_done |-> report_full > watermark_q);

  a_watermark_rises :
  assert property (@(posedge clk_i) disable iff (assert_off) front_done |=> watermark_q >= $past(
      watermark_q
  ));

  a_elapsed_short :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && !learning_q |-> elapsed < short_t'(1 << (ShortWidth - 2)));

  a_eligible_near :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && !learning_q |-> eligible_gap + short_t'(1 << (ShortWidth - 2))
                                  < short_t'(1 << (ShortWidth - 1)));

  a_one_decision :
  assert property (@(posedge clk_i) disable iff (assert_off) front_done |-> !(decide && due));

  a_rsync_single :
  assert property (@(posedge clk_i) disable iff (assert_off)
    front_done && decide && !late |-> !rsync_pending_q);

  a_levels_ordered :
  assert property (@(posedge clk_i) disable iff (assert_off) threshold >= noise_level_q);
`endif

endmodule
