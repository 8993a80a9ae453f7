// RR history of the beat tracker

module rbl_beat_rr
  import rbl_pkg::*;
#(
    parameter int unsigned RrWidth = 16,
    parameter int unsigned RrMax   = 32767
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                event_i,
    input  tick_t               tick_i,
    output logic  [RrWidth-1:0] pre_rr_o,
    output logic  [RrWidth-1:0] average_o
);

  localparam int unsigned Depth = 8;
  localparam int unsigned Shift = 3;
  localparam int unsigned SumWidth = RrWidth + Shift;

  typedef logic [RrWidth-1:0] rr_t;
  typedef logic [SumWidth-1:0] sum_t;

  logic previous_valid_q;
  tick_t previous_tick_q;
  logic filled_q;
  rr_t [Depth-1:0] history_q;
  sum_t sum_q;
  tick_t difference;
  rr_t interval;
  sum_t sum_next;

  // Measure the interval to the previous fiducial
  assign difference = tick_i - previous_tick_q;
  assign interval = (difference > tick_t'(RrMax)) ? rr_t'(RrMax) : rr_t'(difference);

  // Fill the whole history with the first interval
  assign sum_next = filled_q ? sum_q - sum_t'(history_q[Depth-1]) + sum_t'(interval)
                             : sum_t'(interval) << Shift;

  assign pre_rr_o = previous_valid_q ? interval : '0;
  assign average_o = previous_valid_q ? rr_t'(sum_next >> Shift) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_tick_q <= '0;
      filled_q <= 1'b0;
      history_q <= '0;
      sum_q <= '0;
    end else if (clear_i) begin
      previous_valid_q <= 1'b0;
      previous_tick_q <= '0;
      filled_q <= 1'b0;
      history_q <= '0;
      sum_q <= '0;
    end else if (event_i) begin
      previous_valid_q <= 1'b1;
      previous_tick_q  <= tick_i;
      if (previous_valid_q) begin
        filled_q <= 1'b1;
        sum_q <= sum_next;
        history_q <= filled_q ? {history_q[Depth-2:0], interval} : {Depth{interval}};
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  a_ticks_increase :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    event_i && previous_valid_q |-> tick_i > previous_tick_q);

  a_sum_matches :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    filled_q |-> sum_q == sum_t'(history_q[0]) + sum_t'(history_q[1]) + sum_t'(history_q[2])
      + sum_t'(history_q[3]) + sum_t'(history_q[4]) + sum_t'(history_q[5])
      + sum_t'(history_q[6]) + sum_t'(history_q[7]));
`endif

endmodule
