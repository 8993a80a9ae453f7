// Beat record assembly and counters

module rbl_beat_record
  import rbl_pkg::*;
#(
    parameter int unsigned RrWidth = 16
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     release_i,
    input  fiducial_t                fiducial_i,
    input  verdict_t                 verdict_i,
    input  logic      [ RrWidth-1:0] pre_rr_i,
    input  logic      [ RrWidth-1:0] post_rr_i,
    input  logic      [ RrWidth-1:0] average_rr_i,
    input  quality_t  [NumLeads-1:0] quality_i,
    input  logic                     pause_i,
    input  logic                     alloc_i,
    input  logic                     overflow_i,
    output logic                     beat_valid_o,
    output beat_t                    beat_o,
    output logic      [        31:0] beat_count_o,
    output logic      [        15:0] overflow_count_o,
    output logic                     overflow_o
);

  typedef struct packed {
    logic valid;
    beat_t beat;
    logic [31:0] beat_count;
    logic [15:0] overflow_count;
    logic overflow;
  } record_state_t;

  record_state_t record_q;

  // The slot field only addressed the verdict
  logic unused_slot;
  assign unused_slot = ^verdict_i.slot;

  // Send beat records and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else if (clear_i) begin
      record_q <= '0;
    end else begin
      record_q.valid <= release_i;
      if (release_i) begin
        record_q.beat.tick <= fiducial_i.tick;
        record_q.beat.class_id <= verdict_i.class_id;
        record_q.beat.score <= verdict_i.score;
        record_q.beat.margin <= verdict_i.margin;
        record_q.beat.version <= verdict_i.version;
        record_q.beat.pre_rr <= pre_rr_i;
        record_q.beat.post_rr <= post_rr_i;
        record_q.beat.average_rr <= average_rr_i;
        record_q.beat.quality <= quality_i;
        record_q.beat.search_back <= fiducial_i.search_back;
        record_q.beat.late <= fiducial_i.late;
        record_q.beat.pacer <= fiducial_i.pacer;
        record_q.beat.settling <= fiducial_i.settling;
        record_q.beat.fraction <= fiducial_i.fraction;
        record_q.beat.no_model <= verdict_i.no_model;
        record_q.beat.pause <= pause_i;
      end
      if (alloc_i) begin
        record_q.beat_count <= record_q.beat_count + 1'b1;
      end
      record_q.overflow <= overflow_i;
      if (overflow_i && (record_q.overflow_count != '1)) begin
        record_q.overflow_count <= record_q.overflow_count + 1'b1;
      end
    end
  end

  assign beat_valid_o = record_q.valid;
  assign beat_o = record_q.beat;
  assign beat_count_o = record_q.beat_count;
  assign overflow_count_o = record_q.overflow_count;
  assign overflow_o = record_q.overflow;

  // Assertions
`ifndef SYNTHESIS
  a_record_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) beat_valid_o |-> $past(
      release_i
  ));

  a_overflow_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_count_o == '0);
`endif

endmodule
