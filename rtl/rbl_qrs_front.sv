// QRS detector energy and peak signal

module rbl_qrs_front
  import rbl_pkg::*;
#(
    localparam int unsigned SmoothWidth = 38,
    localparam int unsigned PeakWidth   = 27
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      tick_valid_i,
    input  sample_t [   NumLeads-1:0] sample_i,
    input  logic    [   NumLeads-1:0] in_use_i,
    input  logic                      track_i,
    output logic                      done_o,
    output logic    [SmoothWidth-1:0] smooth_o,
    output logic    [  PeakWidth-1:0] peak_o
);

  localparam int unsigned JoinWidth = 8;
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

  typedef logic signed [FilterWidth-1:0] filter_t;
  typedef logic signed [FilterWidth:0] slope_difference_t;
  typedef logic signed [BaselineWidth-1:0] baseline_t;
  typedef logic signed [DeviationWidth-1:0] deviation_t;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseLead0,
    PhaseLead1,
    PhaseLead2,
    PhaseSmooth
  } phase_e;

  phase_e phase_q;
  logic [1:0] lead;

  sample_t [NumLeads-1:0] sample_q;
  logic [NumLeads-1:0] in_use_q;
  logic track_q;
  filter_t [NumLeads-1:0] filter_q;
  filter_t [NumLeads-1:0] older_q;
  logic [NumLeads-1:0][JoinWidth-1:0] use_count_q;
  baseline_t [NumLeads-1:0] baseline_q;

  logic [EnergyWidth-1:0] energy_q;
  logic [PeakWidth-1:0] peak_sum_q;
  logic [SmoothWidth-1:0] smooth_q;
  logic [PeakWidth-1:0] peak_q;
  logic done_q;

  sample_t sample;
  logic use_now;
  logic [JoinWidth-1:0] use_count_next;
  logic use_joined;
  filter_t filter;
  filter_t filter_next;
  slope_difference_t slope_difference;
  logic [FilterWidth:0] slope_magnitude;
  logic [SlopeWidth-1:0] slope;
  logic [SquareWidth-1:0] square;
  baseline_t baseline;
  logic [SampleWidth-1:0] baseline_value;
  deviation_t deviation;
  logic [DeviationWidth-1:0] deviation_magnitude;
  baseline_t baseline_next;

  always_comb begin
    unique case (phase_q)
      PhaseLead1: lead = 2'd1;
      PhaseLead2: lead = 2'd2;
      default: lead = 2'd0;
    endcase
  end

  assign sample  = sample_q[lead];
  assign use_now = in_use_q[lead];

  // Count ticks in use, so a lead joins only once its conditioning has settled
  always_comb begin
    if (!use_now) begin
      use_count_next = '0;
    end else if (use_count_q[lead] != '1) begin
      use_count_next = use_count_q[lead] + 1'b1;
    end else begin
      use_count_next = use_count_q[lead];
    end
  end

  assign use_joined = (use_count_next == '1);
  assign filter = filter_q[lead];
  assign baseline = baseline_q[lead];

  // Low-pass the lead, restarting from the sample when it joins
  always_comb begin
    if (use_joined) begin
      filter_next = filter + FilterWidth'(sample) - (filter >>> FilterShift);
    end else begin
      filter_next = FilterWidth'(sample) <<< FilterShift;
    end
  end

  // Slope energy over two ticks
  assign slope_difference = (FilterWidth + 1)'(filter_next) - (FilterWidth + 1)'($signed(
      older_q[lead]
  ));
  assign slope_magnitude = slope_difference[FilterWidth] ? -slope_difference : slope_difference;
  assign slope = SlopeWidth'(slope_magnitude >> SlopeShift);
  assign square = slope * slope;

  // Distance from the slow baseline
  assign baseline_value = SampleWidth'(baseline >>> BaselineShift);
  assign deviation = DeviationWidth'(sample) - DeviationWidth'($signed(baseline_value));
  assign deviation_magnitude = deviation[DeviationWidth-1] ? -deviation : deviation;

  // Hold the baseline while a QRS may be in progress
  always_comb begin
    if (!use_joined) begin
      baseline_next = BaselineWidth'(sample) <<< BaselineShift;
    end else if (track_q) begin
      baseline_next = baseline + BaselineWidth'(sample) - (baseline >>> BaselineShift);
    end else begin
      baseline_next = baseline;
    end
  end

  // Sequence the three leads and the smoother
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
      sample_q <= '0;
      in_use_q <= '0;
      track_q <= 1'b0;
      filter_q <= '0;
      older_q <= '0;
      use_count_q <= '0;
      baseline_q <= '0;
      energy_q <= '0;
      peak_sum_q <= '0;
      smooth_q <= '0;
      peak_q <= '0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      phase_q <= PhaseIdle;
      sample_q <= '0;
      in_use_q <= '0;
      track_q <= 1'b0;
      filter_q <= '0;
      older_q <= '0;
      use_count_q <= '0;
      baseline_q <= '0;
      energy_q <= '0;
      peak_sum_q <= '0;
      smooth_q <= '0;
      peak_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (phase_q)
        PhaseIdle: begin
          if (tick_valid_i) begin
            sample_q <= sample_i;
            in_use_q <= in_use_i;
            track_q <= track_i;
            energy_q <= '0;
            peak_sum_q <= '0;
            phase_q <= PhaseLead0;
          end
        end
        PhaseLead0, PhaseLead1, PhaseLead2: begin
          if (use_joined) begin
            energy_q <= energy_q + EnergyWidth'(square);
          end
          if (use_joined) begin
            peak_sum_q <= peak_sum_q + PeakWidth'(deviation_magnitude);
          end
          filter_q[lead] <= filter_next;
          older_q[lead] <= filter;
          baseline_q[lead] <= baseline_next;
          use_count_q[lead] <= use_count_next;
          phase_q <= phase_e'(phase_q + 3'd1);
        end
        PhaseSmooth: begin
          smooth_q <= smooth_q - (smooth_q >> SmoothShift) + SmoothWidth'(energy_q);
          peak_q   <= peak_sum_q;
          done_q   <= 1'b1;
          phase_q  <= PhaseIdle;
        end
        default: phase_q <= PhaseIdle;
      endcase
    end
  end

  assign done_o   = done_q;
  assign smooth_o = smooth_q;
  assign peak_o   = peak_q;

  // Assertions
`ifndef SYNTHESIS
  logic assert_reset;
  logic assert_off;

  assign assert_reset = !rst_ni;
  assign assert_off   = !rst_ni || clear_i;

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (assert_off) tick_valid_i |-> phase_q == PhaseIdle);

  a_done_single :
  assert property (@(posedge clk_i) disable iff (assert_reset) done_q |=> !done_q);
`endif

endmodule
