// Pacer pulse detector

module rbl_pacer_detector
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       run_i,
    input  logic                       enable_i,
    input  logic        [        15:0] slope_threshold_i,
    input  logic        [         7:0] width_min_i,
    input  logic        [         7:0] width_max_i,
    input  logic        [         7:0] blank_length_i,
    input  tick_t                      timebase_i,
    input  logic                       cic_valid_i,
    input  cic_sample_t                cic_i,
    input  logic        [NumLeads-1:0] usable_i,
    input  logic        [NumLeads-1:0] lead_enable_i,
    output logic                       mark_valid_o,
    output pacer_mark_t                mark_o,
    output logic                       blank_valid_o,
    output blank_t                     blank_o,
    output logic        [        31:0] count_o,
    output pacer_span_t                span_o
);

  localparam int unsigned PhaseWidth = $clog2(SamplesPerTick);
  localparam int unsigned DifferenceWidth = CicWidth + 1;
  localparam int unsigned GuardWidth = $clog2(PacerGuardSamples + 1);
  localparam int unsigned HoldWidth = $clog2(PacerHoldoffSamples + 1);
  localparam int unsigned AgeWidth = $clog2(PacerWidthMaxLimit + 2);
  localparam int unsigned GatherWidth = $clog2(PacerGatherSamples + 1);
  localparam int unsigned RunLimit = PacerWidthMaxLimit + 1;
  localparam int unsigned RunWidth = $clog2(RunLimit + 1);
  localparam int unsigned SpanWidth = $clog2(PacerWidthMaxLimit + PacerSettleSamples + 1);
  localparam int unsigned WidthFieldWidth = 8;
  localparam int unsigned MagnitudeWidth = CicWidth - 2;
  localparam int unsigned ShortWidth = MagnitudeWidth + PacerNoiseShortShift;
  localparam int unsigned LongWidth = MagnitudeWidth + PacerNoiseLongShift;
  localparam int unsigned ProductWidth = LongWidth + $clog2(PacerNoiseMultiple + 1);
  localparam int unsigned LimitWidth = MagnitudeWidth + $clog2(PacerNoiseMultiple + 1);
  localparam int unsigned CompareWidth =
      (LimitWidth > DifferenceWidth ? LimitWidth : DifferenceWidth) + 1;

  typedef logic signed [CicWidth-1:0] cic_value_t;
  typedef logic signed [DifferenceWidth-1:0] difference_t;
  typedef logic [GuardWidth-1:0] guard_t;
  typedef logic [HoldWidth-1:0] hold_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [GatherWidth-1:0] gather_t;
  typedef logic [RunWidth-1:0] run_t;
  typedef logic [SpanWidth-1:0] span_t;
  typedef logic [WidthFieldWidth-1:0] width_t;
  typedef logic [MagnitudeWidth-1:0] magnitude_t;
  typedef logic [ShortWidth-1:0] short_sum_t;
  typedef logic [LongWidth-1:0] long_sum_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic [LimitWidth-1:0] limit_t;
  typedef logic signed [CompareWidth-1:0] compare_t;

  // Settings that a mark holds from its first hit until it closes
  typedef struct packed {
    limit_t threshold;
    width_t width_min;
    width_t width_max;
    width_t blank_length;
  } settings_t;

  // Time stamp of one 16 kHz sample, ordered as one number
  typedef struct packed {
    tick_t tick;
    logic [PhaseWidth-1:0] phase;
  } stamp_t;

  localparam cic_value_t RailHigh = cic_value_t'(PacerRailLevel);
  localparam cic_value_t RailLow = -cic_value_t'(PacerRailLevel);

  if (Cfg.Leads != NumLeads) begin : g_lead_count
    $error("rbl_pacer_detector is built for exactly %0d leads", NumLeads);
  end

  logic running;
  logic accept;
  logic [PhaseWidth-1:0] phase_q;
  stamp_t stamp;

  // Per lead state
  cic_value_t [NumLeads-1:0] previous_q;
  run_t [NumLeads-1:0] run_q;
  guard_t [NumLeads-1:0] guard_q;
  logic [NumLeads-1:0] armed_q;
  logic [NumLeads-1:0] rising_q;
  age_t [NumLeads-1:0] age_q;
  stamp_t [NumLeads-1:0] onset_q;
  short_sum_t [NumLeads-1:0] short_sum_q;
  long_sum_t [NumLeads-1:0] long_sum_q;

  // Per lead tests of the current sample
  difference_t [NumLeads-1:0] difference;
  magnitude_t [NumLeads-1:0] magnitude;
  limit_t [NumLeads-1:0] short_limit;
  limit_t [NumLeads-1:0] long_limit;
  limit_t [NumLeads-1:0] lead_threshold;
  logic [NumLeads-1:0] noise_update;
  short_sum_t [NumLeads-1:0] short_sum_next;
  long_sum_t [NumLeads-1:0] long_sum_next;
  logic [NumLeads-1:0] rises;
  logic [NumLeads-1:0] falls;
  logic [NumLeads-1:0] railed;
  logic [NumLeads-1:0] inside_run;
  logic [NumLeads-1:0] returned;
  logic [NumLeads-1:0] long_run;
  run_t [NumLeads-1:0] run_next;
  logic [NumLeads-1:0] in_use;
  logic [NumLeads-1:0] hit;
  logic [NumLeads-1:0] keep;
  logic [NumLeads-1:0] arm;
  age_t [NumLeads-1:0] age_next;

  // Shared mark and hold state
  hold_t hold_q;
  logic open_q;
  gather_t gather_count_q;
  logic [NumLeads-1:0] gather_leads_q;
  stamp_t gather_onset_q;
  span_t span_q;
  logic mark_start;
  logic gathering;
  logic earlier_hit;
  logic decide;
  logic emit;
  logic [NumLeads-1:0] mark_leads;
  logic [NumLeads-1:0] final_leads;
  stamp_t mark_onset;
  span_t mark_span;
  logic hit_seen;
  stamp_t hit_onset;
  span_t hit_span;

  // Effective register values
  limit_t threshold;
  width_t width_min;
  width_t width_max;
  width_t blank_length;
  settings_t sampled;
  settings_t held_q;
  settings_t active;

  // Windows, whose timing copy ends PacerTimingExtra ticks after the energy copy
  logic window_valid_q;
  tick_t energy_first_q;
  tick_t timing_first_q;
  tick_t window_last_q;
  tick_t new_first;
  tick_t new_last;
  logic extend_energy;
  logic extend_timing;
  tick_t energy_first;
  tick_t timing_first;
  tick_t window_last;

  logic mark_valid_q;
  pacer_mark_t mark_q;
  logic [31:0] count_q;

  // Span message for the decimator's excision
  span_index_t sample_q;
  span_index_t last_edge_q;
  logic [NumLeads-1:0] steep;
  logic edge_seen;
  span_index_t close_edge;
  pacer_span_t span_message_q;

  assign running = run_i & ~clear_i;
  assign accept = cic_valid_i & running;

  // Clamp the register values
  assign threshold = limit_t'(slope_threshold_i);
  assign width_min = (width_min_i == '0) ? width_t'(1) : width_min_i;
  assign width_max = (width_max_i > width_t'(PacerWidthMaxLimit)) ? width_t'(PacerWidthMaxLimit)
                                                                  : width_max_i;
  assign blank_length = (blank_length_i == '0) ? width_t'(1) : blank_length_i;

  // Use the settings of the open mark, so a write while it is open acts from the next mark
  assign sampled = '{
          threshold: threshold,
          width_min: width_min,
          width_max: width_max,
          blank_length: blank_length
      };
  assign active = open_q ? held_q : sampled;

  // Count the sample phase within the tick, restarting with the decimator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (!running) begin
      phase_q <= '0;
    end else if (accept) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign stamp = '{tick: timebase_i, phase: phase_q};

  // Number the samples of the run for the span message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (!running) begin
      sample_q <= '0;
    end else if (accept) begin
      sample_q <= sample_q + 1'b1;
    end
  end

  // Take the settings at the first hit of a mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (accept && mark_start) begin
      held_q <= sampled;
    end
  end

  // Slope, rail and width tests per lead
  always_comb begin
    for (int lead = 0; lead < NumLeads; lead++) begin
      cic_value_t value;
      logic high;
      logic low;
      logic previous_high;
      logic previous_low;
      logic previous_railed;
      product_t short_product;
      product_t long_product;
      compare_t extended;
      logic opposite;
      logic early;
      value = cic_value_t'(cic_i.value[lead]);
      difference[lead] = difference_t'(value) - difference_t'(previous_q[lead]);
      magnitude[lead] = magnitude_t'(difference[lead] < 0 ? -difference[lead] : difference[lead]);

      // Raise the threshold to a multiple of the mean noise difference over either span
      short_product = product_t'(short_sum_q[lead]) * product_t'(PacerNoiseMultiple);
      long_product = product_t'(long_sum_q[lead]) * product_t'(PacerNoiseMultiple);
      short_limit[lead] = limit_t'(short_product >> PacerNoiseShortShift);
      long_limit[lead] = limit_t'(long_product >> PacerNoiseLongShift);
      lead_threshold[lead] = active.threshold;
      if (short_limit[lead] > lead_threshold[lead]) lead_threshold[lead] = short_limit[lead];
      if (long_limit[lead] > lead_threshold[lead]) lead_threshold[lead] = long_limit[lead];

      // Find railed runs and their returns
      high = value >= RailHigh;
      low = value <= RailLow;
      previous_high = previous_q[lead] >= RailHigh;
      previous_low = previous_q[lead] <= RailLow;
      railed[lead] = high || low;
      previous_railed = previous_high || previous_low;
      inside_run[lead] = (high && previous_high) || (low && previous_low);
      returned[lead] = previous_railed && !inside_run[lead];
      if (!railed[lead]) begin
        run_next[lead] = '0;
      end else if (!inside_run[lead]) begin
        run_next[lead] = run_t'(1);
      end else if (run_q[lead] == run_t'(RunLimit)) begin
        run_next[lead] = run_q[lead];
      end else begin
        run_next[lead] = run_q[lead] + 1'b1;
      end
      long_run[lead] = railed[lead] && width_t'(run_next[lead]) > active.width_max;

      // Test the slope, except between two samples at the same rail
      extended = compare_t'(difference[lead]);
      rises[lead] = extended > compare_t'(lead_threshold[lead]) && !inside_run[lead];
      falls[lead] = extended < -compare_t'(lead_threshold[lead]) && !inside_run[lead];
      in_use[lead] = enable_i && lead_enable_i[lead] && usable_i[lead] && guard_q[lead] == '0;
      steep[lead] = enable_i && lead_enable_i[lead] && usable_i[lead]
                 && (rises[lead] || falls[lead] || railed[lead]);

      // Pass over an early opposite slope, because the next sample of a trailing edge can still hit
      age_next[lead] = age_q[lead] + 1'b1;
      opposite = rising_q[lead] ? falls[lead] : rises[lead];
      early = width_t'(age_next[lead]) < active.width_min;
      hit[lead] = in_use[lead] && armed_q[lead] && opposite && !early
               && width_t'(age_next[lead]) <= active.width_max;
      keep[lead] = in_use[lead] && armed_q[lead] && (!opposite || early)
                && width_t'(age_next[lead]) <= active.width_max;
      arm[lead] = in_use[lead] && !armed_q[lead] && hold_q == '0 && (rises[lead] || falls[lead]);

      // Leave out every sample past the threshold, so a pulse cannot raise it above its own second edge,
      // and every railed sample and return, so a pulse that rails its lead leaves the sums alone
      noise_update[lead] = in_use[lead] && !(rises[lead] || falls[lead]) && !railed[lead]
                        && !previous_railed;
      short_sum_next[lead] = short_sum_q[lead] + short_sum_t'(magnitude[lead])
                          - (short_sum_q[lead] >> PacerNoiseShortShift);
      long_sum_next[lead] = long_sum_q[lead] + long_sum_t'(magnitude[lead])
                         - (long_sum_q[lead] >> PacerNoiseLongShift);
    end
  end

  // Earliest onset among the leads that hit in this sample, and its distance in samples
  always_comb begin
    hit_seen  = 1'b0;
    hit_onset = '0;
    hit_span  = '0;
    for (int lead = 0; lead < NumLeads; lead++) begin
      if (hit[lead] && (!hit_seen || onset_q[lead] < hit_onset)) begin
        hit_onset = onset_q[lead];
        hit_span  = span_t'(age_next[lead]);
      end
      hit_seen = hit_seen | hit[lead];
    end
  end

  // Gather the leads of one pulse over three samples
  assign mark_start = enable_i && !open_q && hit_seen;
  assign gathering = open_q && gather_count_q < gather_t'(PacerGatherSamples);
  assign earlier_hit = gathering && hit_seen && hit_onset < gather_onset_q;
  assign mark_leads = gathering ? (gather_leads_q | hit) : gather_leads_q;
  assign mark_onset = earlier_hit ? hit_onset : gather_onset_q;
  assign mark_span = earlier_hit ? hit_span : span_q + 1'b1;

  // Decide once the last edge has settled, and drop leads still at a rail, because they came off
  assign decide = enable_i && open_q && gather_count_q >= gather_t'(PacerGatherSamples - 1)
               && width_t'(mark_span) >= active.width_max + width_t'(PacerSettleSamples);
  assign final_leads = mark_leads & ~railed;
  assign emit = decide && final_leads != '0;

  // Move the last edge on every steep or railed sample of a lead in use, whatever its guard
  assign edge_seen = steep != '0;
  assign close_edge = edge_seen ? sample_q : last_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_edge_q <= '0;
    end else if (!running) begin
      last_edge_q <= '0;
    end else if (accept && (mark_start || (open_q && edge_seen))) begin
      last_edge_q <= sample_q;
    end
  end

  // Send the onset at the first hit, and the onset with the last edge with the mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_message_q <= '0;
    end else begin
      span_message_q <= '0;
      if (accept && mark_start) begin
        span_message_q.open  <= 1'b1;
        span_message_q.onset <= sample_q - span_index_t'(hit_span);
      end else if (accept && emit) begin
        span_message_q.close <= 1'b1;
        span_message_q.onset <= sample_q - span_index_t'(mark_span);
        span_message_q.last_edge <= close_edge;
      end
    end
  end

  assign span_o = span_message_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= '0;
      run_q <= '0;
      guard_q <= {NumLeads{guard_t'(PacerGuardSamples)}};
      armed_q <= '0;
      rising_q <= '0;
      age_q <= '0;
      onset_q <= '0;
      short_sum_q <= '0;
      long_sum_q <= '0;
      hold_q <= '0;
      open_q <= 1'b0;
      gather_count_q <= '0;
      gather_leads_q <= '0;
      gather_onset_q <= '0;
      span_q <= '0;
    end else if (!running) begin
      previous_q <= '0;
      run_q <= '0;
      guard_q <= {NumLeads{guard_t'(PacerGuardSamples)}};
      armed_q <= '0;
      rising_q <= '0;
      age_q <= '0;
      onset_q <= '0;
      short_sum_q <= '0;
      long_sum_q <= '0;
      hold_q <= '0;
      open_q <= 1'b0;
      gather_count_q <= '0;
      gather_leads_q <= '0;
      gather_onset_q <= '0;
      span_q <= '0;
    end else if (accept) begin
      for (int lead = 0; lead < NumLeads; lead++) begin
        previous_q[lead] <= cic_value_t'(cic_i.value[lead]);
        run_q[lead] <= run_next[lead];

        // Keep a lead out of use after a rail longer than a pulse
        if (long_run[lead]) begin
          guard_q[lead] <= guard_t'(PacerGuardSamples);
        end else if (guard_q[lead] != '0) begin
          guard_q[lead] <= guard_q[lead] - 1'b1;
        end

        // Arm on a steep slope, age while waiting for the opposite one
        if (arm[lead]) begin
          rising_q[lead] <= rises[lead];
          age_q[lead] <= '0;
          onset_q[lead] <= stamp;
        end else if (keep[lead]) begin
          age_q[lead] <= age_next[lead];
        end

        if (noise_update[lead]) begin
          short_sum_q[lead] <= short_sum_next[lead];
          long_sum_q[lead]  <= long_sum_next[lead];
        end
      end
      armed_q <= (enable_i && !decide) ? (keep | arm) : '0;

      // Hold off arming after the first hit of a pulse and after each return while its mark is open
      if (!enable_i) begin
        hold_q <= '0;
      end else if (mark_start || (open_q && returned != '0)) begin
        hold_q <= hold_t'(PacerHoldoffSamples);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end

      // Open a mark, gather its leads, then count its span
      if (!enable_i || decide) begin
        open_q <= 1'b0;
        gather_count_q <= '0;
        gather_leads_q <= '0;
        span_q <= '0;
      end else if (mark_start) begin
        open_q <= 1'b1;
        gather_count_q <= gather_t'(1);
        gather_leads_q <= hit;
        gather_onset_q <= hit_onset;
        span_q <= hit_span;
      end else if (open_q) begin
        if (gathering) begin
          gather_count_q <= gather_count_q + 1'b1;
        end
        gather_leads_q <= mark_leads;
        gather_onset_q <= mark_onset;
        span_q <= mark_span;
      end
    end
  end

  // Open a new window or extend the latest one, in each domain
  assign new_first = mark_onset.tick + tick_t'(PacerBlankStart);
  assign new_last = new_first + tick_t'(active.blank_length) - tick_t'(1);
  assign extend_energy = window_valid_q && new_first <= window_last_q + tick_t'(PacerMergeTicks);
  assign extend_timing = window_valid_q
                      && new_first <= window_last_q + tick_t'(PacerTimingExtra) + tick_t'(PacerMergeTicks);
  assign energy_first = extend_energy ? energy_first_q : new_first;
  assign timing_first = extend_timing ? timing_first_q : new_first;
  assign window_last = (extend_energy && window_last_q > new_last) ? window_last_q : new_last;

  // Publish the mark, the window and the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
      mark_q <= '0;
      count_q <= '0;
      window_valid_q <= 1'b0;
      energy_first_q <= '0;
      timing_first_q <= '0;
      window_last_q <= '0;
    end else if (clear_i) begin
      mark_valid_q <= 1'b0;
      mark_q <= '0;
      count_q <= '0;
      window_valid_q <= 1'b0;
      energy_first_q <= '0;
      timing_first_q <= '0;
      window_last_q <= '0;
    end else begin
      mark_valid_q <= accept && emit;
      if (accept && emit) begin
        mark_q <= '{tick: mark_onset.tick, phase: mark_onset.phase, leads: final_leads};
        count_q <= count_q + 1'b1;
        window_valid_q <= 1'b1;
        energy_first_q <= energy_first;
        timing_first_q <= timing_first;
        window_last_q <= window_last;
      end
    end
  end

  assign mark_valid_o = mark_valid_q;
  assign mark_o = mark_q;
  assign blank_valid_o = mark_valid_q;
  assign blank_o = '{
          energy: '{first: energy_first_q, last: window_last_q},
          timing: '{first: timing_first_q, last: window_last_q + tick_t'(PacerTimingExtra)}
      };
  assign count_o = count_q;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned SpacingLimit = PacerWidthMaxLimit + PacerHoldoffSamples + 1;
  localparam int unsigned SpacingWidth = $clog2(SpacingLimit + 1);
  logic [SpacingWidth-1:0] spacing_q;
  logic started_q;

  // Count accepted samples since the last first hit, saturating past the longest age plus the
  // hold-off. A run start or a sample with the detector disabled lifts the rule, because it clears
  // the hold-off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      started_q <= 1'b0;
    end else if (!running || (accept && !enable_i)) begin
      spacing_q <= '0;
      started_q <= 1'b0;
    end else if (accept && mark_start) begin
      spacing_q <= SpacingWidth'(1);
      started_q <= 1'b1;
    end else if (accept && spacing_q != SpacingWidth'(SpacingLimit)) begin
      spacing_q <= spacing_q + 1'b1;
    end
  end

  a_mark_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && mark_start && started_q
      |-> spacing_q >= SpacingWidth'(hit_span) + SpacingWidth'(PacerHoldoffSamples + 1));

  a_mark_has_leads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_q |-> mark_q.leads != '0);

  a_mark_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mark_valid_q |=> !mark_valid_q);

  a_blank_with_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blank_valid_o |-> mark_valid_o && window_valid_q);

  a_window_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blank_valid_o |-> blank_o.energy.first <= blank_o.energy.last
      && blank_o.energy.first <= mark_o.tick + tick_t'(PacerBlankStart)
      && blank_o.energy.last >= mark_o.tick + tick_t'(PacerBlankStart)
      && blank_o.timing.first <= blank_o.energy.first
      && blank_o.timing.last == blank_o.energy.last + tick_t'(PacerTimingExtra));

  a_window_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    accept && emit && extend_energy |-> window_last >= window_last_q && extend_timing);

  a_gather_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !open_q |-> gather_count_q == '0 && span_q == '0);

  a_decision_lag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q |-> span_q < span_t'(PacerWidthMaxLimit + PacerSettleSamples));

  a_decision_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && decide |-> width_t'(mark_span) >= active.width_max + width_t'(PacerSettleSamples)
      && mark_span <= span_t'(PacerWidthMaxLimit + PacerSettleSamples));

  // Slope, rail and noise checks per lead
  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_noise_check
    a_threshold_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lead_threshold[lead] >= active.threshold);

    a_magnitude_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && noise_update[lead] |-> difference[lead] < difference_t'(1 << MagnitudeWidth)
        && difference[lead] > -difference_t'(1 << MagnitudeWidth));

    a_noise_steep_sample :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && (rises[lead] || falls[lead]) |=> $stable(
        {short_sum_q[lead], long_sum_q[lead]}
    ));

    a_no_slope_inside_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && inside_run[lead] |-> !hit[lead] && !arm[lead]);

    a_run_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) run_q[lead] <= run_t'(RunLimit));

    a_guard_after_long_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && long_run[lead] |=> guard_q[lead] == guard_t'(PacerGuardSamples));

    a_railed_lead_not_marked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && emit |-> !(final_leads[lead] && railed[lead]));
  end

  a_settings_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && mark_start |=> open_q && held_q == $past(
      sampled
  ));

  a_settings_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |=> !open_q || $stable(held_q));

  a_hold_covers_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q && enable_i |-> hold_q != '0);

  a_span_with_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_message_q.close == mark_valid_q && !(span_message_q.open && span_message_q.close));

  a_span_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    span_message_q.close |-> span_index_t'(span_message_q.last_edge - span_message_q.onset) <= span_index_t'(
      PacerWidthMaxLimit + PacerSettleSamples
  ));
`endif

endmodule
