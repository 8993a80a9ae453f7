// Excision mains tracker weights

module rbl_excision_tracker
  import rbl_pkg::*;
#(
    localparam int unsigned WordWidth     = CicWidth,
    localparam int unsigned EstimateWidth = 26,
    localparam int unsigned ProductWidth  = 55,
    localparam int unsigned WeightWidth   = 36,
    localparam int unsigned ErrorWidth    = 28
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            running_i,
    input  logic        [              1:0] lead_i,
    input  logic        [              1:0] job_lead_i,
    input  logic signed [    WordWidth-1:0] word_i,
    input  logic signed [EstimateWidth-1:0] estimate_i,
    input  logic signed [ ProductWidth-1:0] product_i,
    input  logic                            mean_i,
    input  logic                            error_i,
    input  logic                            cos_update_i,
    input  logic                            sin_update_i,
    input  logic                            copy_i,
    output logic signed [  WeightWidth-1:0] weight_cos_o,
    output logic signed [  WeightWidth-1:0] weight_sin_o,
    output logic signed [  WeightWidth-1:0] copy_cos_o,
    output logic signed [  WeightWidth-1:0] copy_sin_o,
    output logic signed [   ErrorWidth-1:0] error_o,
    output logic signed [   ErrorWidth-1:0] error_q_o
);

  localparam int unsigned MeanWidth = 34;
  localparam int unsigned MeanShift = 12;
  localparam int unsigned SineBits = 15;
  localparam int unsigned LevelWidth = 30;

  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [MeanWidth-1:0] mean_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic signed [LevelWidth-1:0] level_t;

  weight_t [NumLeads-1:0] weight_cos_q;
  weight_t [NumLeads-1:0] weight_sin_q;
  mean_t [NumLeads-1:0] mean_q;
  weight_t [NumLeads-1:0] copy_cos_q;
  weight_t [NumLeads-1:0] copy_sin_q;
  error_t error_q;
  weight_t weight_step;

  // Error of the leaving word against the updated mean and the estimate
  assign error_o = error_t'(level_t'(word_i) - level_t'(mean_q[lead_i] >>> MeanShift) - level_t'(estimate_i));
  assign weight_step = weight_t'(product_i >>> SineBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_cos_q <= '0;
      weight_sin_q <= '0;
      mean_q <= '0;
      copy_cos_q <= '0;
      copy_sin_q <= '0;
      error_q <= '0;
    end else if (!running_i) begin
      weight_cos_q <= '0;
      weight_sin_q <= '0;
      mean_q <= '0;
    end else begin
      if (mean_i) begin
        mean_q[lead_i] <= mean_q[lead_i] + mean_t'(word_i) - (mean_q[lead_i] >>> MeanShift);
      end
      if (error_i) begin
        error_q <= error_o;
      end
      if (cos_update_i) begin
        weight_cos_q[lead_i] <= weight_cos_q[lead_i] + weight_step;
      end
      if (sin_update_i) begin
        weight_sin_q[lead_i] <= weight_sin_q[lead_i] + weight_step;
      end

      // Keep the weights of a trigger strobe for the jobs it starts
      if (copy_i) begin
        copy_cos_q <= weight_cos_q;
        copy_sin_q <= weight_sin_q;
      end
    end
  end

  assign weight_cos_o = weight_cos_q[lead_i];
  assign weight_sin_o = weight_sin_q[lead_i];
  assign copy_cos_o = copy_cos_q[job_lead_i];
  assign copy_sin_o = copy_sin_q[job_lead_i];
  assign error_q_o = error_q;

  // Assertions
`ifndef SYNTHESIS
  a_weight_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cos_update_i || sin_update_i |-> (product_i >>> SineBits) == ProductWidth'(weight_step));

  a_error_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_i |-> level_t'(error_o) == level_t'(word_i) - level_t'(mean_q[lead_i] >>> MeanShift)
      - level_t'(estimate_i));

  a_copy_outside_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_i |-> !(cos_update_i || sin_update_i || mean_i));

  // Ranges the recursions can reach, with every word within 2^20
  localparam mean_t MeanLimit = mean_t'(1) <<< (MeanWidth - 2);
  localparam weight_t WeightLimit = weight_t'(1) <<< (WeightWidth - 2);

  for (genvar lead = 0; lead < NumLeads; lead++) begin : g_range
    // The mean settles at 4,096 times the word, so it stays within 2^32
    a_mean_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mean_q[lead] >= -MeanLimit && mean_q[lead] <= MeanLimit);

    // The update moves the estimate 2^-12 of the way to the word less its mean, which is within
    // 2^21, and a weight is about 2^12 times its share of the estimate, so the weights stay near
    // 2^33. The limit leaves a factor of two for the truncated steps.
    a_weight_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      weight_cos_q[lead] >= -WeightLimit && weight_cos_q[lead] <= WeightLimit
        && weight_sin_q[lead] >= -WeightLimit && weight_sin_q[lead] <= WeightLimit);
  end
`endif

endmodule
