// Excision mains estimate and shared multiplier

module rbl_excision_mains
  import rbl_pkg::*;
#(
    localparam int unsigned WordWidth     = CicWidth,
    localparam int unsigned TailWidth     = ExcisionTailWidth,
    localparam int unsigned EstimateWidth = 26,
    localparam int unsigned MulAWidth     = 36,
    localparam int unsigned MulBWidth     = 19,
    localparam int unsigned ProductWidth  = MulAWidth + MulBWidth,
    localparam int unsigned FactorWidth   = 18,
    localparam int unsigned BoundWidth    = 16,
    localparam int unsigned TableWidth    = 6
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             running_i,
    input  logic                             advance_i,
    input  logic        [SpanIndexWidth-1:0] distance_i,
    input  logic                             sixty_i,
    input  logic                             cosine_i,
    input  logic        [    TableWidth-1:0] factor_index_i,
    input  logic        [               1:0] bound_gap_i,
    input  logic        [    TableWidth-1:0] bound_index_i,
    input  logic        [               1:0] lead_i,
    input  logic        [               1:0] job_lead_i,
    input  logic signed [     WordWidth-1:0] word_i,
    input  logic                             track_cos_i,
    input  logic                             track_sin_i,
    input  logic                             track_error_i,
    input  logic                             cos_update_i,
    input  logic                             sin_update_i,
    input  logic                             copy_i,
    input  logic                             job_cosine_i,
    input  logic                             job_sine_i,
    input  logic                             tail_i,
    input  logic signed [     MulAWidth-1:0] tail_a_i,
    input  logic signed [     MulBWidth-1:0] tail_b_i,
    input  logic                             start_i,
    input  logic signed [     TailWidth-1:0] start_tail_i,
    output logic        [   FactorWidth-1:0] factor_o,
    output logic        [    BoundWidth-1:0] bound_o,
    output logic signed [  ProductWidth-1:0] product_o,
    output logic signed [ EstimateWidth-1:0] estimate_o
);

  localparam int unsigned SineWidth = 15;
  localparam int unsigned EstimateShift = 27;
  localparam int unsigned WeightWidth = 36;
  localparam int unsigned ErrorWidth = 28;

  typedef logic signed [MulAWidth-1:0] mul_a_t;
  typedef logic signed [MulBWidth-1:0] mul_b_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [EstimateWidth-1:0] estimate_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [ErrorWidth-1:0] error_t;

  logic signed [SineWidth+1:0] rom_sine;
  weight_t weight_cos;
  weight_t weight_sin;
  weight_t copy_cos;
  weight_t copy_sin;
  error_t track_error;
  error_t error_q;
  mul_a_t mul_a;
  mul_b_t mul_b;
  product_t product_q;
  product_t estimate_acc_q;

  rbl_excision_phase u_phase (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .running_i     (running_i),
      .advance_i     (advance_i),
      .distance_i    (distance_i),
      .sixty_i       (sixty_i),
      .cosine_i      (cosine_i),
      .sine_o        (rom_sine),
      .factor_index_i(factor_index_i),
      .factor_o      (factor_o),
      .bound_gap_i   (bound_gap_i),
      .bound_index_i (bound_index_i),
      .bound_o       (bound_o)
  );

  rbl_excision_tracker u_tracker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .running_i   (running_i),
      .lead_i      (lead_i),
      .job_lead_i  (job_lead_i),
      .word_i      (word_i),
      .estimate_i  (estimate_o),
      .product_i   (product_q),
      .mean_i      (track_cos_i),
      .error_i     (track_error_i),
      .cos_update_i(cos_update_i),
      .sin_update_i(sin_update_i),
      .copy_i      (copy_i),
      .weight_cos_o(weight_cos),
      .weight_sin_o(weight_sin),
      .copy_cos_o  (copy_cos),
      .copy_sin_o  (copy_sin),
      .error_o     (track_error),
      .error_q_o   (error_q)
  );

  // Multiplier operands, with a zero operand in the cycles that take no product
  always_comb begin
    mul_a = '0;
    mul_b = mul_b_t'(rom_sine);
    if (tail_i) begin
      mul_a = tail_a_i;
      mul_b = tail_b_i;
    end
    if (track_cos_i) mul_a = mul_a_t'(weight_cos);
    if (track_sin_i) mul_a = mul_a_t'(weight_sin);
    if (track_error_i) mul_a = mul_a_t'(track_error);
    if (cos_update_i) mul_a = mul_a_t'(error_q);
    if (job_cosine_i) mul_a = mul_a_t'(copy_cos);
    if (job_sine_i) mul_a = mul_a_t'(copy_sin);

    // Take the tail-width magnitude of a starting tail, which is exact because the tail is at most
    // 2^30 in size
    if (start_i) begin
      mul_a = mul_a_t'(tail_magnitude(start_tail_i));
      mul_b = mul_b_t'({1'b0, factor_o});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      estimate_acc_q <= '0;
    end else begin
      product_q <= mul_a * mul_b;
      estimate_acc_q <= product_q;
    end
  end

  // Mains estimate from the products of the last two cycles
  always_comb begin
    product_t sum;
    sum = estimate_acc_q + product_q;
    estimate_o = estimate_t'(sum >>> EstimateShift);
  end

  assign product_o = product_q;

  // Assertions
`ifndef SYNTHESIS
  a_one_operand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        tail_i,
        track_cos_i,
        track_sin_i,
        track_error_i,
        cos_update_i,
        job_cosine_i,
        job_sine_i,
        start_i
      }
  ));

  // The estimate fits its width
  a_estimate_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (estimate_acc_q + product_q) >>> EstimateShift == product_t'(estimate_o));
`endif

endmodule
