// Post-RR and pause of one beat slot

module rbl_beat_post_rr
  import rbl_pkg::*;
#(
    parameter int unsigned RrWidth = 16,
    parameter int unsigned RrMax   = 32767
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                setup_i,
    input  logic                resolve_i,
    input  logic                start_i,
    input  logic                finish_i,
    input  logic                occupied_i,
    input  tick_t               fiducial_tick_i,
    input  logic  [       11:0] pause_i,
    input  tick_t               watermark_i,
    input  tick_t               next_tick_i,
    output logic  [RrWidth-1:0] post_rr_o,
    output logic                done_o,
    output logic                now_o,
    output logic                pause_o
);

  typedef logic [RrWidth-1:0] rr_t;

  typedef struct packed {
    rr_t  post_rr;
    logic done;
    logic now;
    logic pause;
  } state_t;

  state_t state_q;

  // Difference of two ticks limited to the RR range
  function automatic rr_t rr_between(tick_t later, tick_t earlier);
    tick_t difference;
    difference = later - earlier;
    return (difference > tick_t'(RrMax)) ? rr_t'(RrMax) : rr_t'(difference);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (clear_i) begin
      state_q <= '0;
    end else begin
      // Time out post-RR at the pause limit
      if (setup_i && occupied_i && !state_q.done
          && (watermark_i >= fiducial_tick_i + tick_t'(pause_i))) begin
        state_q.post_rr <= rr_t'(pause_i);
        state_q.done <= 1'b1;
        state_q.now <= 1'b1;
        state_q.pause <= 1'b1;
      end

      // Resolve a pending post-RR with the next fiducial
      if (resolve_i && occupied_i && !state_q.done) begin
        state_q.post_rr <= rr_between(next_tick_i, fiducial_tick_i);
        state_q.done <= 1'b1;
        state_q.now <= 1'b1;
      end

      // Start a new beat
      if (start_i) begin
        state_q <= '0;
      end

      // Close the work
      if (finish_i) begin
        state_q.now <= 1'b0;
      end
    end
  end

  assign post_rr_o = state_q.post_rr;
  assign done_o = state_q.done;
  assign now_o = state_q.now;
  assign pause_o = state_q.pause;

  // Assertions
`ifndef SYNTHESIS
  a_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) $onehot0(
      {setup_i, resolve_i || start_i, finish_i}
  ));

  a_pause_implies_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q.pause |-> state_q.done);
`endif

endmodule
