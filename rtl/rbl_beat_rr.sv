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

  typedef struct packed {
    logic previous_valid;
    tick_t previous_tick;
    logic filled;
    rr_t [Depth-1:0] history;
    sum_t total;
  } state_t;

  state_t state_q;
  tick_t difference;
  rr_t interval;
  sum_t sum_next;

  // Measure the interval to the previous fiducial
  assign difference = tick_i - state_q.previous_tick;
  assign interval = (difference > tick_t'(RrMax)) ? rr_t'(RrMax) : rr_t'(difference);

  // Fill the whole history with the first interval
  assign sum_next = state_q.filled
                  ? state_q.total - sum_t'(state_q.history[Depth-1]) + sum_t'(interval)
                  : sum_t'(interval) << Shift;

  assign pre_rr_o = state_q.previous_valid ? interval : '0;
  assign average_o = state_q.previous_valid ? rr_t'(sum_next >> Shift) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (clear_i) begin
      state_q <= '0;
    end else if (event_i) begin
      state_q.previous_valid <= 1'b1;
      state_q.previous_tick  <= tick_i;
      if (state_q.previous_valid) begin
        state_q.filled <= 1'b1;
        state_q.total <= sum_next;
        state_q.history <= state_q.filled ? {state_q.history[Depth-2:0], interval}
                                          : {Depth{interval}};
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
    event_i && state_q.previous_valid |-> tick_i > state_q.previous_tick);

  a_sum_matches :
  assert property (@(posedge clk_i) disable iff (!checking_q || clear_i)
    state_q.filled |-> state_q.total == sum_t'(state_q.history[0]) + sum_t'(state_q.history[1])
      + sum_t'(state_q.history[2]) + sum_t'(state_q.history[3]) + sum_t'(state_q.history[4])
      + sum_t'(state_q.history[5]) + sum_t'(state_q.history[6]) + sum_t'(state_q.history[7]));
`endif

endmodule
