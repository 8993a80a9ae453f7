// FIFO proof harness

module rbl_fifo_formal #(
    parameter int unsigned Depth = 4
) (
    input logic       clk_i,
    input logic       clear_i,
    input logic       in_valid_i,
    input logic [1:0] in_data_i,
    input logic       out_ready_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [1:0] data_t;

  logic [1:0] cycle_q = '0;
  logic rst_ni;

  logic in_ready;
  logic out_valid;
  data_t out_data;
  logic [CountWidth-1:0] count;

  // Reference queue, oldest entry at index 0
  data_t model_q[Depth];
  logic [CountWidth-1:0] model_count_q;
  logic push;
  logic pop;

  // Hold reset for the first cycle
  always_ff @(posedge clk_i) begin
    if (cycle_q != 2'd3) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign rst_ni = (cycle_q != '0);

  rbl_fifo #(
      .data_t(data_t),
      .Depth (Depth)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // Shift the reference queue
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      model_count_q <= '0;
    end else begin
      for (int index = 0; index < Depth; index++) begin
        if (pop) begin
          model_q[index] <= (index + 1 < Depth) ? model_q[index+1] : model_q[index];
        end
      end
      if (push) begin
        model_q[32'(model_count_q)-32'(pop)] <= in_data_i;
      end
      model_count_q <= model_count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Check count, flags, overflow, underflow and order
  always_comb begin
    if (rst_ni) begin
      assert (count == model_count_q);
      assert (32'(count) <= Depth);
      assert (in_ready == (32'(model_count_q) < Depth));
      assert (out_valid == (model_count_q != '0));
      assert (!push || (32'(model_count_q) < Depth));
      assert (!pop || (model_count_q != '0));
      if (out_valid) begin
        assert (out_data == model_q[0]);
      end
    end
  end

endmodule
