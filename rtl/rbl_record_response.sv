// Write response tracking

module rbl_record_response
  import rbl_pkg::*;
#(
    parameter rbl_cfg_t Cfg = DefaultCfg,
    localparam int unsigned RingSelectWidth = 2,
    localparam int unsigned BurstCountWidth = $clog2(Cfg.WriteBursts + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       push_i,
    input  logic [RingSelectWidth-1:0] ring_i,
    input  logic                       last_i,
    output logic                       ready_o,
    output logic [BurstCountWidth-1:0] outstanding_o,
    input  logic                       b_valid_i,
    input  logic [                1:0] b_resp_i,
    output logic                       b_ready_o,
    output logic [       NumRings-1:0] complete_o,
    output logic                       complete_failed_o
);

  localparam int unsigned RingSnippets = 2;

  typedef logic [RingSelectWidth-1:0] ring_select_t;

  typedef struct packed {
    ring_select_t ring;
    logic last;
  } burst_t;

  burst_t tracker_in;
  burst_t tracker_out;
  logic   tracker_valid;
  logic   b_fire;
  logic   burst_failed;
  logic   snippet_response;
  logic   record_failed_q;
  logic   record_failed_d;
  logic   snippet_failed_q;
  logic   snippet_failed_d;

  // Track every burst until its response
  assign tracker_in.ring = ring_i;
  assign tracker_in.last = last_i;

  rbl_fifo #(
      .data_t(burst_t),
      .Depth (Cfg.WriteBursts)
  ) u_tracker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push_i),
      .in_ready_o (ready_o),
      .in_data_i  (tracker_in),
      .out_valid_o(tracker_valid),
      .out_ready_i(b_fire),
      .out_data_o (tracker_out),
      .count_o    (outstanding_o)
  );

  // Collect responses into record completions
  assign b_fire = tracker_valid & b_valid_i;
  assign snippet_response = (tracker_out.ring == ring_select_t'(RingSnippets));
  assign burst_failed = (snippet_response ? snippet_failed_q : record_failed_q)
      | (b_resp_i != AxiRespOkay);

  always_comb begin
    complete_o = '0;
    if (b_fire && tracker_out.last) begin
      complete_o[tracker_out.ring] = 1'b1;
    end
  end

  // Snippet bursts sit between other records' bursts, so each kind keeps its own failure
  always_comb begin
    record_failed_d  = record_failed_q;
    snippet_failed_d = snippet_failed_q;
    if (clear_i) begin
      record_failed_d  = 1'b0;
      snippet_failed_d = 1'b0;
    end else if (b_fire && snippet_response) begin
      snippet_failed_d = tracker_out.last ? 1'b0 : burst_failed;
    end else if (b_fire) begin
      record_failed_d = tracker_out.last ? 1'b0 : burst_failed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_failed_q  <= 1'b0;
      snippet_failed_q <= 1'b0;
    end else begin
      record_failed_q  <= record_failed_d;
      snippet_failed_q <= snippet_failed_d;
    end
  end

  assign b_ready_o = tracker_valid;
  assign complete_failed_o = burst_failed;

  // Assertions
`ifndef SYNTHESIS
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_o) <= Cfg.WriteBursts);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> tracker_valid);
`endif

endmodule
