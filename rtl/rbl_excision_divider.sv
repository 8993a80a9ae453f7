// Restoring divider for the excision line and decay ratio

module rbl_excision_divider #(
    parameter  int unsigned Width      = 30,
    localparam int unsigned CountWidth = $clog2(Width + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  abort_i,
    input  logic                  start_i,
    input  logic [CountWidth-1:0] steps_i,
    input  logic [     Width-1:0] numerator_i,
    input  logic [     Width-1:0] remainder_i,
    input  logic [     Width-1:0] divisor_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [     Width-1:0] quotient_o,
    output logic [     Width-1:0] remainder_o
);

  typedef logic [Width-1:0] value_t;
  typedef logic [Width:0] trial_t;

  logic [CountWidth-1:0] count_q;
  logic busy_q;
  logic done_q;
  value_t numerator_q;
  value_t divisor_q;
  value_t remainder_q;
  value_t quotient_q;
  trial_t trial;
  logic take;

  // Bring in the next numerator bit and subtract the divisor where it fits
  assign trial = {remainder_q, numerator_q[Width-1]};
  assign take  = trial >= trial_t'(divisor_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      numerator_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      quotient_q <= '0;
    end else if (abort_i) begin
      count_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else if (start_i) begin
      count_q <= steps_i;
      busy_q <= steps_i != '0;
      done_q <= steps_i == '0;
      numerator_q <= numerator_i;
      divisor_q <= divisor_i;
      remainder_q <= remainder_i;
      quotient_q <= '0;
    end else if (busy_q) begin
      remainder_q <= take ? value_t'(trial - trial_t'(divisor_q)) : value_t'(trial);
      quotient_q <= {quotient_q[Width-2:0], take};
      numerator_q <= numerator_q << 1;
      count_q <= count_q - 1'b1;
      if (count_q == CountWidth'(1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  a_remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> remainder_q < divisor_q);

  a_steps_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> steps_i <= CountWidth'(Width) && divisor_i != '0);
`endif

endmodule
