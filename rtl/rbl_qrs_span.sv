// QRS detector peak span of three 16-tick blocks

module rbl_qrs_span
  import rbl_pkg::*;
#(
    parameter  int unsigned PeakWidth  = 27,
    localparam int unsigned ShortWidth = 16,
    localparam int unsigned AgeWidth   = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  step_i,
    input  logic [ShortWidth-1:0] now_i,
    input  logic                  eligible_i,
    input  logic [ PeakWidth-1:0] peak_i,
    input  logic                  zero_valid_i,
    input  logic [  AgeWidth-1:0] zero_low_i,
    input  logic [  AgeWidth-1:0] zero_high_i,
    input  logic                  empty_i,
    output logic                  span_valid_o,
    output logic [ PeakWidth-1:0] span_value_o,
    output logic [ShortWidth-1:0] span_tick_o
);

  localparam int unsigned BlockShift = 4;
  localparam int unsigned SpanBlocks = 3;

  typedef logic [ShortWidth-1:0] short_t;

  typedef struct packed {
    logic valid;
    logic [PeakWidth-1:0] value;
    logic [BlockShift-1:0] offset;
  } block_t;

  block_t [SpanBlocks-1:0] block_q;
  block_t [SpanBlocks-1:0] block_zeroed;
  block_t [SpanBlocks-1:0] block_written;
  block_t [SpanBlocks-1:0] block_d;
  logic block_roll;

  typedef logic [ShortWidth-BlockShift-1:0] block_index_t;

  block_index_t now_block;

  // Tick of a block entry, counted back from the current block
  function automatic short_t entry_tick(block_index_t block, logic [BlockShift-1:0] offset);
    return {block, offset};
  endfunction

  assign now_block  = now_i[ShortWidth-1:BlockShift];

  assign block_roll = (now_i[BlockShift-1:0] == '0);

  // Zero the entries the blanking window covers, one block older when a new block starts
  always_comb begin
    block_zeroed = block_q;
    for (int unsigned slot = 0; slot < SpanBlocks; slot++) begin
      short_t age;
      age = now_i - entry_tick(now_block - block_index_t'(slot) - block_index_t'(block_roll),
                               block_q[slot].offset);
      if (zero_valid_i && age >= short_t'(zero_low_i) && age <= short_t'(zero_high_i)) begin
        block_zeroed[slot].value = '0;
      end
    end
  end

  // Write the peak signal into the current block
  always_comb begin
    block_written = block_zeroed;
    if (block_roll) begin
      for (int unsigned slot = SpanBlocks - 1; slot > 0; slot--) begin
        block_written[slot] = block_zeroed[slot-1];
      end
      block_written[0] = '0;
    end
    if (eligible_i && (!block_written[0].valid || peak_i > block_written[0].value)) begin
      block_written[0].valid  = 1'b1;
      block_written[0].value  = peak_i;
      block_written[0].offset = now_i[BlockShift-1:0];
    end
  end

  // Find the earliest largest value in the span
  always_comb begin
    span_valid_o = 1'b0;
    span_value_o = '0;
    span_tick_o  = '0;
    for (int slot = SpanBlocks - 1; slot >= 0; slot--) begin
      if (block_written[slot].valid && (!span_valid_o || block_written[slot].value > span_value_o))
      begin
        span_valid_o = 1'b1;
        span_value_o = block_written[slot].value;
        span_tick_o  = entry_tick(now_block - block_index_t'(slot), block_written[slot].offset);
      end
    end
  end

  always_comb begin
    block_d = block_q;
    if (step_i) begin
      block_d = empty_i ? '0 : block_written;
    end
    if (clear_i) begin
      block_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else if (step_i || clear_i) begin
      block_q <= block_d;
    end
  end

endmodule
