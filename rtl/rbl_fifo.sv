// Synchronous FIFO in flops

module rbl_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o
);

  data_t storage_q[Depth];
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountWidth'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = storage_q[read_pointer_q];
  assign count_o = count_q;
  assign push = in_valid_i & in_ready_o;
  assign pop = out_valid_o & out_ready_i;

  // Advance a pointer with wrap at the depth
  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    return (32'(pointer) == Depth - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q <= '0;
      write_pointer_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      read_pointer_q <= '0;
      write_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= next_pointer(write_pointer_q);
      end
      if (pop) begin
        read_pointer_q <= next_pointer(read_pointer_q);
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Storage holds data only, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_pointer_q] <= in_data_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));

  a_output_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  a_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> 32'(count_q) < Depth);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    1'b1 |=> 32'(count_q) == 32'($past(
      count_q
  )) + 32'($past(
      push
  )) - 32'($past(
      pop
  )));

  // The pointers stay exactly count entries apart, so entries leave in the order they came
  a_pointer_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(write_pointer_q) + Depth - 32'(read_pointer_q)) % Depth == 32'(count_q) % Depth);

  cp_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) == Depth);
`endif

endmodule
