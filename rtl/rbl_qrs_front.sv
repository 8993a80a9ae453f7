// QRS detector energy and timing peak signal

module rbl_qrs_front
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    localparam int unsigned SmoothWidth = 38,
    localparam int unsigned PeakWidth   = 27,
    localparam int unsigned LevelWidth  = SmoothWidth - JoinQuietShift
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             tick_valid_i,
    input  sample_t        [   NumLeads-1:0] sample_i,
    input  sample_t        [   NumLeads-1:0] timing_i,
    input  logic           [   NumLeads-1:0] in_use_i,
    input  polarity_mode_t                   polarity_mode_i,
    input  logic                             track_i,
    input  logic                             settled_i,
    input  logic                             energy_blank_i,
    input  logic                             timing_blank_i,
    input  logic                             join_allowed_i,
    input  quiet_span_t                      join_span_i,
    input  logic           [ LevelWidth-1:0] join_level_i,
    input  logic                             learn_end_i,
    input  logic                             vote_i,
    input  logic                             forget_i,
    output logic                             done_o,
    output logic           [SmoothWidth-1:0] smooth_o,
    output logic           [  PeakWidth-1:0] peak_o,
    output logic           [   NumLeads-1:0] joined_o
);

  localparam int unsigned FilterShift = 3;
  localparam int unsigned FilterWidth = SampleWidth + FilterShift;
  localparam int unsigned SlopeShift = 8 + FilterShift;
  localparam int unsigned SlopeWidth = 16;
  localparam int unsigned SquareWidth = 2 * SlopeWidth;
  localparam int unsigned EnergyWidth = 34;
  localparam int unsigned SmoothShift = 4;
  localparam int unsigned BaselineShift = 6;
  localparam int unsigned BaselineWidth = SampleWidth + BaselineShift;
  localparam int unsigned DeviationWidth = SampleWidth + 1;
  localparam int unsigned PolarityWidth = 30;
  localparam int unsigned PolarityShift = 3;

  typedef logic signed [FilterWidth-1:0] filter_t;
  typedef logic signed [FilterWidth:0] slope_difference_t;
  typedef logic signed [BaselineWidth-1:0] baseline_t;
  typedef logic signed [DeviationWidth-1:0] deviation_t;
  typedef logic [DeviationWidth-1:0] extreme_t;
  typedef logic signed [PolarityWidth-1:0] polarity_t;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseLead0,
    PhaseLead1,
    PhaseLead2,
    PhaseSmooth
  } phase_e;

  typedef enum logic [1:0] {
    PolarityLearned = 2'd0,
    PolarityPositive = 2'd1,
    PolarityNegative = 2'd2,
    PolarityLearnedToo = 2'd3
  } polarity_e;

  typedef struct packed {
    phase_e phase;
    sample_t [NumLeads-1:0] sample;
    sample_t [NumLeads-1:0] timing;
    logic [NumLeads-1:0] in_use;
    polarity_mode_t polarity_mode;
    logic track;
    logic settled;
    logic energy_blank;
    logic timing_blank;
    logic blank_previous;
    logic join_allowed;
    quiet_span_t join_span;
    logic [LevelWidth-1:0] join_level;
    logic [NumLeads-1:0] joined_before;
    filter_t [NumLeads-1:0] filter;
    filter_t [NumLeads-1:0] older;
    logic [SquareWidth-1:0] square;
    baseline_t [NumLeads-1:0] baseline;
    extreme_t [NumLeads-1:0] high;
    extreme_t [NumLeads-1:0] low;
    polarity_t [NumLeads-1:0] score;
    logic [EnergyWidth-1:0] energy;
    logic [PeakWidth-1:0] peak_sum;
    logic [SmoothWidth-1:0] smooth;
    logic [PeakWidth-1:0] peak;
    logic done;
  } state_t;

  localparam state_t StateReset = '{phase: PhaseIdle, default: '0};

  state_t state_q;
  state_t state_d;
  lead_index_t lead;
  lead_index_t lead_b;
  logic step_b;

  sample_t sample;
  sample_t timing;
  logic running;
  logic use_joined;
  logic [NumLeads-1:0] joined;
  logic [SquareWidth-1:0] energy_term;
  logic [PeakWidth-1:0] peak_term;
  logic [EnergyWidth-1:0] energy_total;
  logic [PeakWidth-1:0] peak_total;
  filter_t filter;
  filter_t filter_next;
  slope_difference_t slope_difference;
  logic [FilterWidth:0] slope_magnitude;
  logic [SlopeWidth-1:0] slope;
  logic [SquareWidth-1:0] square;
  baseline_t baseline;
  logic [SampleWidth-1:0] baseline_value;
  deviation_t deviation;
  deviation_t oriented;
  polarity_e mode;
  logic negative;
  baseline_t baseline_next;

  // Take the slope of one lead per cycle and join the lead before it on the registered square
  always_comb begin
    unique case (state_q.phase)
      PhaseLead1: lead = lead_index_t'(1);
      PhaseLead2: lead = lead_index_t'(2);
      default: lead = lead_index_t'(0);
    endcase
    unique case (state_q.phase)
      PhaseLead2: lead_b = lead_index_t'(1);
      PhaseSmooth: lead_b = lead_index_t'(2);
      default: lead_b = lead_index_t'(0);
    endcase
  end

  assign step_b = state_q.phase inside {PhaseLead1, PhaseLead2, PhaseSmooth};

  rbl_qrs_join #(
      .SquareWidth(SquareWidth),
      .LevelWidth (LevelWidth)
  ) u_join (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .in_use_i       (state_q.in_use),
      .joined_before_i(state_q.joined_before),
      .allowed_i      (state_q.join_allowed),
      .track_i        (state_q.track),
      .energy_blank_i (state_q.energy_blank),
      .near_blank_i   (state_q.energy_blank || state_q.timing_blank || state_q.blank_previous),
      .span_i         (state_q.join_span),
      .level_i        (state_q.join_level),
      .lead_a_i       (lead),
      .running_o      (running),
      .step_i         (step_b),
      .lead_b_i       (lead_b),
      .square_i       (state_q.square),
      .join_o         (use_joined),
      .joined_o       (joined)
  );

  assign sample = state_q.sample[lead];
  assign filter = state_q.filter[lead];

  // Low-pass the lead, restarting from the sample until it joins or waits
  always_comb begin
    if (running) begin
      filter_next = filter + FilterWidth'(sample) - (filter >>> FilterShift);
    end else begin
      filter_next = FilterWidth'(sample) <<< FilterShift;
    end
  end

  // Slope energy over two ticks
  assign slope_difference = (FilterWidth + 1)'(filter_next) - (FilterWidth + 1)'($signed(
      state_q.older[lead]
  ));
  assign slope_magnitude = slope_difference[FilterWidth] ? -slope_difference : slope_difference;
  assign slope = SlopeWidth'(slope_magnitude >> SlopeShift);
  assign square = slope * slope;

  // Timing deviation from the held baseline, in the lead's polarity
  assign timing = state_q.timing[lead_b];
  assign baseline = state_q.baseline[lead_b];
  assign baseline_value = SampleWidth'(baseline >>> BaselineShift);
  assign deviation = DeviationWidth'(timing) - DeviationWidth'($signed(baseline_value));
  assign mode = polarity_e'(state_q.polarity_mode[2*lead_b+:2]);

  always_comb begin
    unique case (mode)
      PolarityPositive: negative = 1'b0;
      PolarityNegative: negative = 1'b1;
      default: negative = state_q.score[lead_b][PolarityWidth-1];
    endcase
  end

  assign oriented = negative ? -deviation : deviation;

  // Hold the baseline while a QRS may be in progress
  always_comb begin
    if (!use_joined) begin
      baseline_next = BaselineWidth'(timing) <<< BaselineShift;
    end else if (state_q.track) begin
      baseline_next = baseline + BaselineWidth'(timing) - (baseline >>> BaselineShift);
    end else begin
      baseline_next = baseline;
    end
  end

  // Energy and peak terms of a joined lead
  assign energy_term = (use_joined && !state_q.energy_blank) ? state_q.square : '0;
  assign peak_term = (use_joined && !oriented[DeviationWidth-1]) ? PeakWidth'(oriented) : '0;
  assign energy_total = state_q.energy + EnergyWidth'(energy_term);
  assign peak_total = state_q.peak_sum + peak_term;

  // Sequence the three leads and the smoother
  always_comb begin
    state_d = state_q;
    state_d.done = 1'b0;
    unique case (state_q.phase)
      PhaseIdle: begin
        if (tick_valid_i) begin
          state_d.sample = sample_i;
          state_d.timing = timing_i;
          state_d.in_use = in_use_i;
          state_d.polarity_mode = polarity_mode_i;
          state_d.track = track_i;
          state_d.settled = settled_i;
          state_d.energy_blank = energy_blank_i;
          state_d.timing_blank = timing_blank_i;
          state_d.blank_previous = state_q.energy_blank || state_q.timing_blank;
          state_d.join_allowed = join_allowed_i;
          state_d.join_span = join_span_i;
          state_d.join_level = join_level_i;
          state_d.joined_before = joined;
          state_d.energy = '0;
          state_d.peak_sum = '0;
          state_d.phase = PhaseLead0;
        end
      end
      PhaseLead0, PhaseLead1, PhaseLead2, PhaseSmooth: begin
        if (state_q.phase != PhaseSmooth) begin
          state_d.filter[lead] = filter_next;
          state_d.older[lead] = filter;
          state_d.square = square;
        end

        if (step_b) begin
          state_d.energy   = energy_total;
          state_d.peak_sum = peak_total;

          // Take the extremes while the baseline is held and over settled learning
          if (use_joined && (!state_q.track || state_q.settled)) begin
            if (!deviation[DeviationWidth-1] && extreme_t'(deviation) > state_q.high[lead_b]) begin
              state_d.high[lead_b] = extreme_t'(deviation);
            end
            if (deviation[DeviationWidth-1] && extreme_t'(-deviation) > state_q.low[lead_b]) begin
              state_d.low[lead_b] = extreme_t'(-deviation);
            end
          end
          if (!use_joined) begin
            state_d.score[lead_b] = '0;
          end
          state_d.baseline[lead_b] = baseline_next;
        end

        if (state_q.phase == PhaseSmooth) begin
          state_d.smooth = state_q.smooth - (state_q.smooth >> SmoothShift)
                         + SmoothWidth'(energy_total);
          state_d.peak = state_q.timing_blank ? '0 : peak_total;
          state_d.done = 1'b1;
          state_d.phase = PhaseIdle;
        end else begin
          state_d.phase = phase_e'(state_q.phase + 3'd1);
        end
      end
      default: state_d.phase = PhaseIdle;
    endcase

    // Learn the polarity at the end of learning and at each real-time report
    for (int unsigned index = 0; index < NumLeads; index++) begin
      polarity_t difference;
      difference = polarity_t'(state_q.high[index]) - polarity_t'(state_q.low[index]);
      if (learn_end_i) begin
        state_d.score[index] = difference;
      end else if (vote_i && joined[index]) begin
        state_d.score[index] = state_q.score[index] - (state_q.score[index] >>> PolarityShift)
                             + difference;
      end
      if (learn_end_i || vote_i || forget_i) begin
        state_d.high[index] = '0;
        state_d.low[index]  = '0;
      end
    end

    if (clear_i) begin
      state_d = StateReset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateReset;
    end else if (tick_valid_i || state_q.phase != PhaseIdle || state_q.done || learn_end_i || vote_i || forget_i || clear_i) begin
      state_q <= state_d;
    end
  end

  assign done_o   = state_q.done;
  assign smooth_o = state_q.smooth;
  assign peak_o   = state_q.peak;
  assign joined_o = joined;

  // Assertions
`ifndef SYNTHESIS
  logic assert_reset;
  logic assert_off;

  assign assert_reset = !rst_ni;
  assign assert_off   = !rst_ni || clear_i;

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (assert_off)
    tick_valid_i |-> state_q.phase == PhaseIdle);

  a_done_single :
  assert property (@(posedge clk_i) disable iff (assert_reset) state_q.done |=> !state_q.done);

  a_joined_in_use :
  assert property (@(posedge clk_i) disable iff (assert_off)
    state_q.done |-> (joined & ~state_q.in_use) == '0);

  a_events_idle :
  assert property (@(posedge clk_i) disable iff (assert_off)
    learn_end_i || vote_i || forget_i |-> state_q.phase == PhaseIdle && !tick_valid_i);
`endif

endmodule
