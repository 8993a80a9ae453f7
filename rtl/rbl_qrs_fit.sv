// QRS detector sub-tick apex fit

module rbl_qrs_fit
  import rbl_pkg::*;
#(
    parameter int unsigned PeakWidth  = 27,
    parameter int unsigned IndexWidth = 6
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       start_i,
    input  logic      [IndexWidth-1:0] age_i,
    output logic      [IndexWidth-1:0] read_a_o,
    output logic      [IndexWidth-1:0] read_b_o,
    input  logic      [ PeakWidth-1:0] value_a_i,
    input  logic      [ PeakWidth-1:0] value_b_i,
    output logic                       busy_o,
    output fraction_t                  fraction_o
);

  localparam int unsigned SlopeWidth = 34;
  localparam int unsigned CurveWidth = 36;
  localparam int unsigned DivideWidth = 37;
  localparam int unsigned QuotientWidth = FractionWidth - 1;
  localparam int unsigned StepWidth = 4;
  localparam int unsigned CentreWeight = 14;
  localparam int unsigned SlopeScale = 11;
  localparam int signed FractionMax = (1 << QuotientWidth) - 1;

  typedef logic signed [SlopeWidth-1:0] slope_t;
  typedef logic signed [CurveWidth-1:0] curve_t;
  typedef logic [DivideWidth-1:0] divide_t;

  typedef enum logic [2:0] {
    FitIdle,
    FitSum,
    FitPrepare,
    FitDivide,
    FitDone
  } fit_e;

  typedef struct packed {
    fit_e state;
    logic [IndexWidth-1:0] age;
    logic [StepWidth-1:0] step;
    slope_t slope;
    curve_t curve;
    divide_t remainder;
    divide_t divisor;
    logic [QuotientWidth:0] quotient;
    fraction_t fraction;
  } state_t;

  localparam state_t StateReset = '{state: FitIdle, default: '0};

  state_t  state_q;
  state_t  state_d;

  curve_t  later;
  curve_t  earlier;
  curve_t  offset;
  curve_t  weight;
  slope_t  negated;
  slope_t  absolute;
  divide_t magnitude;
  divide_t scaled;
  divide_t doubled;

  // Read the pair of points t ticks after and before the apex
  assign read_a_o = state_q.age - IndexWidth'(state_q.step);
  assign read_b_o = state_q.age + IndexWidth'(state_q.step);
  assign later = curve_t'(value_a_i);
  assign earlier = (state_q.step == '0) ? '0 : curve_t'(value_b_i);
  assign offset = curve_t'(state_q.step);
  assign weight = offset * offset - curve_t'(CentreWeight);

  assign negated = -state_q.slope;
  assign absolute = state_q.slope[SlopeWidth-1] ? negated : state_q.slope;
  assign magnitude = divide_t'(absolute);
  assign scaled = magnitude * divide_t'(SlopeScale);
  assign doubled = state_q.remainder << 1;

  always_comb begin
    state_d = state_q;
    unique case (state_q.state)
      FitIdle: begin
        if (start_i) begin
          state_d.state = FitSum;
          state_d.age   = age_i;
          state_d.step  = StepWidth'(FitHalf);
          state_d.slope = '0;
          state_d.curve = '0;
        end
      end

      // Sum the slope and curvature terms, one symmetric pair per cycle
      FitSum: begin
        state_d.slope = state_q.slope + SlopeWidth'(offset * (later - earlier));
        state_d.curve = state_q.curve + CurveWidth'(weight * (later + earlier));
        if (state_q.step == '0) begin
          state_d.state = FitPrepare;
        end else begin
          state_d.step = state_q.step - 1'b1;
        end
      end

      // Settle the cases without a division
      FitPrepare: begin
        state_d.remainder = scaled;
        state_d.divisor = divide_t'(-state_q.curve);
        state_d.quotient = '0;
        state_d.step = StepWidth'(QuotientWidth);
        if (!state_q.curve[CurveWidth-1]) begin
          state_d.fraction = '0;
          state_d.state = FitDone;
        end else if (scaled >= divide_t'(-state_q.curve)) begin
          state_d.quotient = (QuotientWidth + 1)'(1 << QuotientWidth);
          state_d.state = FitDivide;
          state_d.step = '0;
        end else begin
          state_d.state = FitDivide;
        end
      end

      // Restoring division, one quotient bit per cycle
      FitDivide: begin
        if (state_q.step == '0) begin
          if (state_q.slope[SlopeWidth-1]) begin
            state_d.fraction = fraction_t'(-$signed({1'b0, state_q.quotient}));
          end else if (state_q.quotient > (QuotientWidth + 1)'(FractionMax)) begin
            state_d.fraction = fraction_t'(FractionMax);
          end else begin
            state_d.fraction = fraction_t'(state_q.quotient);
          end
          state_d.state = FitDone;
        end else begin
          if (doubled >= state_q.divisor) begin
            state_d.remainder = doubled - state_q.divisor;
            state_d.quotient  = {state_q.quotient[QuotientWidth-1:0], 1'b1};
          end else begin
            state_d.remainder = doubled;
            state_d.quotient  = {state_q.quotient[QuotientWidth-1:0], 1'b0};
          end
          state_d.step = state_q.step - 1'b1;
        end
      end

      FitDone: begin
        if (start_i) begin
          state_d.state = FitSum;
          state_d.age   = age_i;
          state_d.step  = StepWidth'(FitHalf);
          state_d.slope = '0;
          state_d.curve = '0;
        end
      end

      default: state_d.state = FitIdle;
    endcase

    if (clear_i) begin
      state_d = StateReset;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateReset;
    end else if (start_i || busy_o || clear_i) begin
      state_q <= state_d;
    end
  end

  assign busy_o = state_q.state inside {FitSum, FitPrepare, FitDivide};
  assign fraction_o = state_q.fraction;

  // Assertions
`ifndef SYNTHESIS
  logic assert_off;

  assign assert_off = !rst_ni || clear_i;

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (assert_off) start_i |-> !busy_o);

  a_reads_in_line :
  assert property (@(posedge clk_i) disable iff (assert_off)
    state_q.state == FitSum |-> state_q.age >= IndexWidth'(state_q.step));
`endif

endmodule
