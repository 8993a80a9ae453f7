// Tree engine argmax and margin

module rbl_tree_verdict
  import rbl_pkg::*;
(
    input  logic                      clk_i,
    // Assertions sample rst_ni in disable iff, which Verilator reports as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                      clear_i,
    input  logic                      in_valid_i,
    input  slot_t                     in_slot_i,
    input  logic                      in_no_model_i,
    input  version_t                  in_version_i,
    input  score_t   [NumClasses-1:0] in_score_i,
    output logic                      verdict_valid_o,
    output verdict_t                  verdict_o
);

  localparam int unsigned MarginWidth = ScoreWidth + 1;
  localparam class_t UnclassifiableClass = class_t'(NumClasses - 1);
  localparam score_t ScoreMax = score_t'({1'b0, {(ScoreWidth - 1) {1'b1}}});

  logic argmax_valid_q;
  slot_t argmax_slot_q;
  logic argmax_no_model_q;
  version_t argmax_version_q;
  score_t [NumClasses-1:0] argmax_score_q;
  class_t argmax_class_q;

  class_t top_class;
  score_t second_score;
  logic second_found;
  logic signed [MarginWidth-1:0] margin_wide;
  score_t margin;

  logic verdict_valid_q;
  verdict_t verdict_q;

  // Find the top class, ties to the lower class
  always_comb begin
    top_class = '0;
    for (int unsigned k = 1; k < NumClasses; k++) begin
      if ($signed(in_score_i[k]) > $signed(in_score_i[top_class])) begin
        top_class = class_t'(k);
      end
    end
  end

  // Register the argmax
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      argmax_valid_q <= 1'b0;
    end else if (clear_i) begin
      argmax_valid_q <= 1'b0;
    end else begin
      argmax_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      argmax_slot_q <= in_slot_i;
      argmax_no_model_q <= in_no_model_i;
      argmax_version_q <= in_version_i;
      argmax_score_q <= in_score_i;
      argmax_class_q <= top_class;
    end
  end

  // Find the best score among the other classes
  always_comb begin
    second_score = '0;
    second_found = 1'b0;
    for (int unsigned k = 0; k < NumClasses; k++) begin
      if (class_t'(k) != argmax_class_q) begin
        if (!second_found || $signed(argmax_score_q[k]) > $signed(second_score)) begin
          second_score = argmax_score_q[k];
          second_found = 1'b1;
        end
      end
    end
  end

  // Saturate the margin to the positive score range
  assign margin_wide = MarginWidth'($signed(
      argmax_score_q[argmax_class_q]
  )) - MarginWidth'($signed(
      second_score
  ));
  assign margin = (margin_wide > MarginWidth'($signed(
      ScoreMax
  ))) ? ScoreMax : score_t'(margin_wide);

  // Register the margin and the verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= 1'b0;
    end else if (clear_i) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= argmax_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q <= '0;
    end else if (argmax_valid_q) begin
      verdict_q.slot <= argmax_slot_q;
      verdict_q.version <= argmax_version_q;
      verdict_q.no_model <= argmax_no_model_q;
      if (argmax_no_model_q) begin
        verdict_q.class_id <= UnclassifiableClass;
        verdict_q.score <= '0;
        verdict_q.margin <= '0;
      end else begin
        verdict_q.class_id <= argmax_class_q;
        verdict_q.score <= argmax_score_q;
        verdict_q.margin <= margin;
      end
    end
  end

  assign verdict_valid_o = verdict_valid_q;
  assign verdict_o = verdict_q;

  // Assertions
`ifndef SYNTHESIS
  a_margin_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) argmax_valid_q |-> margin_wide >= 0);

  a_no_model_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_valid_o && verdict_o.no_model |-> verdict_o.version == '0);

  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    in_valid_i |-> ##2 verdict_valid_o && (verdict_o.slot == $past(
      in_slot_i, 2
  )));

  a_no_spurious_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) verdict_valid_o |-> $past(
      in_valid_i, 2
  ));
`endif

endmodule
