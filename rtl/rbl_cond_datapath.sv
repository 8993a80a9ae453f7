// Conditioning multiply-shift-accumulate datapath

module rbl_cond_datapath
  import rbl_pkg::*;
  import rbl_cond_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    input  sample_t    [      NumLeads-1:0] in_sample_i,
    input  logic                            issue_i,
    input  operation_t                      operation_i,
    input  logic                            restore_i,
    input  register_t                       restore_state_i,
    output logic       [PipelineStages-1:0] write_pending_o,
    output register_t  [PipelineStages-1:0] write_target_o,
    output logic                            busy_o,
    output logic                            result_valid_o,
    output logic       [               1:0] result_lead_o,
    output sample_t                         result_o
);

  localparam int unsigned RoundWidth = ProductWidth + 1;
  localparam state_t StateMax = {1'b0, {(StateWidth - 1) {1'b1}}};
  localparam state_t StateMin = {1'b1, {(StateWidth - 1) {1'b0}}};
  localparam sample_t SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam sample_t SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    register_t target;
  } control_t;

  // Clamp a wide signed value to the state range
  function automatic state_t saturate(logic signed [RoundWidth-1:0] value);
    if (value > RoundWidth'(StateMax)) return StateMax;
    if (value < RoundWidth'(StateMin)) return StateMin;
    return value[StateWidth-1:0];
  endfunction

  state_t working_q[NumWorking];
  state_t operand;

  control_t multiply_q;
  state_t multiply_operand_q;
  coef_t multiply_coef_q;

  control_t shift_q;
  logic signed [ProductWidth-1:0] shift_product_q;
  logic [ShiftWidth-1:0] shift_amount_q;
  logic signed [RoundWidth-1:0] rounded;

  control_t accumulate_q;
  state_t accumulate_term_q;
  state_t accumulator_q;
  logic signed [StateWidth:0] sum_wide;
  state_t sum;
  logic signed [StateWidth:0] output_wide;
  logic open_q;
  register_t restore_x2;

  assign restore_x2 = restore_state_i + 1'b1;

  // Read the operand
  always_comb begin
    operand = '0;
    if (operation_i.source < RegisterWidth'(NumWorking)) begin
      operand = working_q[operation_i.source];
    end else if (operation_i.source >= RegisterIn && operation_i.source < RegisterOut) begin
      operand = {
        {OverflowBits{in_sample_i[operation_i.source[1:0]][SampleWidth-1]}},
        in_sample_i[operation_i.source[1:0]],
        {FractionBits{1'b0}}
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiply_q <= '0;
      multiply_operand_q <= '0;
      multiply_coef_q <= '0;
    end else if (clear_i) begin
      multiply_q <= '0;
    end else begin
      multiply_q <= '{
          valid: issue_i,
          first: operation_i.first,
          last: operation_i.last,
          target: operation_i.target
      };
      if (issue_i) begin
        multiply_operand_q <= operand;
        multiply_coef_q <= operation_i.coef;
      end
    end
  end

  // Multiply
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
      shift_product_q <= '0;
      shift_amount_q <= '0;
    end else if (clear_i) begin
      shift_q <= '0;
    end else begin
      shift_q <= multiply_q;
      if (multiply_q.valid) begin
        shift_product_q <= $signed(multiply_coef_q.mantissa) * multiply_operand_q;
        shift_amount_q  <= multiply_coef_q.shift;
      end
    end
  end

  // Round half up, shift and saturate
  always_comb begin
    rounded = RoundWidth'(shift_product_q);
    if (shift_amount_q != '0) begin
      rounded = rounded + (RoundWidth'(1) <<< (shift_amount_q - 1'b1));
    end
    rounded = rounded >>> shift_amount_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulate_q <= '0;
      accumulate_term_q <= '0;
    end else if (clear_i) begin
      accumulate_q <= '0;
    end else begin
      accumulate_q <= shift_q;
      if (shift_q.valid) accumulate_term_q <= saturate(rounded);
    end
  end

  // Accumulate and write back
  always_comb begin
    sum_wide = accumulate_q.first ? (StateWidth + 1)'(accumulate_term_q)
                                  : (StateWidth + 1)'(accumulator_q) + (StateWidth + 1)'(accumulate_term_q);
    sum = saturate(RoundWidth'(sum_wide));
    output_wide = ((StateWidth + 1)'(sum) + (StateWidth + 1)'(1 << (FractionBits - 1))) >>> FractionBits;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accumulator_q <= '0;
      open_q <= 1'b0;
      for (int unsigned index = 0; index < NumWorking; index++) working_q[index] <= '0;
      result_valid_o <= 1'b0;
      result_lead_o <= '0;
      result_o <= '0;
    end else if (clear_i) begin
      accumulator_q <= '0;
      open_q <= 1'b0;
      for (int unsigned index = 0; index < NumWorking; index++) working_q[index] <= '0;
      result_valid_o <= 1'b0;
      result_lead_o <= '0;
      result_o <= '0;
    end else begin
      result_valid_o <= 1'b0;

      // Restore the section to the steady state of its input
      if (restore_i) begin
        working_q[restore_state_i] <= operand;
        working_q[restore_x2] <= '0;
      end

      if (accumulate_q.valid) begin
        accumulator_q <= sum;
        open_q <= !accumulate_q.last;
        if (accumulate_q.last) begin
          if (accumulate_q.target < RegisterWidth'(NumWorking)) begin
            working_q[accumulate_q.target] <= sum;
          end else if (accumulate_q.target >= RegisterOut) begin
            result_valid_o <= 1'b1;
            result_lead_o  <= accumulate_q.target[1:0];
            if (output_wide > (StateWidth + 1)'(SampleMax)) result_o <= SampleMax;
            else if (output_wide < (StateWidth + 1)'(SampleMin)) result_o <= SampleMin;
            else result_o <= output_wide[SampleWidth-1:0];
          end
        end
      end
    end
  end

  // Report in-flight writes to the interlock
  assign write_pending_o = {
    accumulate_q.valid && accumulate_q.last,
    shift_q.valid && shift_q.last,
    multiply_q.valid && multiply_q.last
  };
  assign write_target_o = {accumulate_q.target, shift_q.target, multiply_q.target};
  assign busy_o = multiply_q.valid || shift_q.valid || accumulate_q.valid;

`ifndef SYNTHESIS
  // Check that accumulations start and end in order
  assert property (@(posedge clk_i) disable iff (!rst_ni) accumulate_q.valid && accumulate_q.first |-> !open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) accumulate_q.valid && !accumulate_q.first |-> open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !$isunknown(operation_i));

  // Check that a restore reads V and meets no write to the states it sets
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   restore_i |-> issue_i && (operation_i.source == RegisterV));
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_i |-> restore_x2 < RegisterSigma);
  for (genvar stage = 0; stage < PipelineStages; stage++) begin : g_restore_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     restore_i && write_pending_o[stage] |->
                     (write_target_o[stage] != restore_state_i) &&
                     (write_target_o[stage] != restore_x2));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accumulate_q.valid && accumulate_q.last |->
                   (accumulate_q.target < RegisterWidth'(NumWorking)) || (accumulate_q.target >= RegisterOut));
`endif

endmodule
