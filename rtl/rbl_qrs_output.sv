// QRS detector output cycle and R-sync

module rbl_qrs_output
  import rbl_pkg::*;
  import rbl_qrs_pkg::*;
#(
    localparam int unsigned ShortWidth = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          tick_valid_i,
    input  logic                          step_i,
    input  logic         [ShortWidth-1:0] now_i,
    input  logic                          report_i,
    input  fiducial_t                     fiducial_i,
    input  logic                          fit_i,
    input  logic                          pulse_i,
    input  logic         [ShortWidth-1:0] rise_tick_i,
    input  logic                          watermark_valid_i,
    input  tick_t                         watermark_i,
    input  logic                          drop_i,
    input  fraction_t                     fraction_i,
    input  logic                          fit_busy_i,
    input  rsync_width_t                  width_i,
    input  event_count_t                  search_back_count_i,
    input  event_count_t                  drop_count_i,
    input  logic         [  NumLeads-1:0] joined_i,
    output logic                          fiducial_valid_o,
    output fiducial_t                     fiducial_o,
    output tick_t                         watermark_o,
    output logic                          rsync_o,
    output event_count_t                  search_back_count_o,
    output event_count_t                  search_back_drop_count_o,
    output logic                          search_back_drop_o,
    output logic         [  NumLeads-1:0] joined_o,
    output event_count_t                  late_count_o
);

  localparam int unsigned OutputLatency = 28;
  localparam int unsigned LatencyWidth = 5;
  localparam int unsigned HalfTick = CyclesPerTick / 2;

  typedef logic [ShortWidth-1:0] short_t;

  // Results of a tick waiting for its output cycle
  typedef struct packed {
    logic [LatencyWidth-1:0] latency;
    logic report;
    fiducial_t fiducial;
    logic fit;
    logic pulse;
    short_t rise;
    logic watermark_valid;
    tick_t watermark;
    logic drop;
    short_t now;
    logic [NumLeads-1:0] joined;
  } pending_t;

  typedef struct packed {
    tick_t watermark;
    logic fiducial_valid;
    fiducial_t fiducial;
    event_count_t search_back_count;
    event_count_t drop_count;
    logic drop;
    logic [NumLeads-1:0] joined;
    event_count_t late_count;
  } output_t;

  pending_t pending_q;
  pending_t pending_d;
  output_t output_q;
  output_t output_d;
  logic publish;

  // Count cycles from the strobe to the output cycle
  assign publish = (pending_q.latency == LatencyWidth'(OutputLatency - 1));

  always_comb begin
    pending_d = pending_q;
    if (tick_valid_i) begin
      pending_d.latency = LatencyWidth'(1);
    end else if (pending_q.latency != '0 && !publish) begin
      pending_d.latency = pending_q.latency + 1'b1;
    end else begin
      pending_d.latency = '0;
    end
    if (step_i) begin
      pending_d.report = report_i;
      pending_d.fiducial = fiducial_i;
      pending_d.fit = fit_i;
      pending_d.pulse = pulse_i;
      pending_d.rise = rise_tick_i;
      pending_d.watermark_valid = watermark_valid_i;
      pending_d.watermark = watermark_i;
      pending_d.drop = drop_i;
      pending_d.now = now_i;
      pending_d.joined = joined_i;
    end
    if (clear_i) begin
      pending_d = '0;
    end
  end

  // Outputs change only in the output cycle of their tick
  always_comb begin
    output_d = output_q;
    output_d.fiducial_valid = 1'b0;
    output_d.drop = 1'b0;
    if (publish) begin
      output_d.fiducial_valid = pending_q.report;
      if (pending_q.report) begin
        output_d.fiducial = pending_q.fiducial;
        output_d.fiducial.fraction = pending_q.fit ? fraction_i : '0;
      end
      if (pending_q.watermark_valid) begin
        output_d.watermark = pending_q.watermark;
      end
      output_d.search_back_count = search_back_count_i;
      output_d.drop_count = drop_count_i;
      output_d.drop = pending_q.drop;
      output_d.joined = pending_q.joined;

      // Count late real-time reports, saturating
      if (pending_q.report && pending_q.fiducial.late && output_q.late_count != '1) begin
        output_d.late_count = output_q.late_count + 1'b1;
      end
    end
    if (clear_i) begin
      output_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      output_q  <= '0;
    end else begin
      if (tick_valid_i || step_i || pending_q.latency != '0 || clear_i) begin
        pending_q <= pending_d;
      end
      if (publish || output_q.fiducial_valid || output_q.drop || clear_i) begin
        output_q <= output_d;
      end
    end
  end

  rbl_qrs_rsync u_rsync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .publish_i  (publish),
      .tick_i     (pending_q.now),
      .width_i    (width_i),
      .schedule_i (publish && pending_q.pulse),
      .rise_tick_i(pending_q.rise),
      .offset_i   (FractionWidth'(HalfTick) + FractionWidth'(fraction_i)),
      .rsync_o    (rsync_o)
  );

  assign fiducial_valid_o = output_q.fiducial_valid;
  assign fiducial_o = output_q.fiducial;
  assign watermark_o = output_q.watermark;
  assign search_back_count_o = output_q.search_back_count;
  assign search_back_drop_count_o = output_q.drop_count;
  assign search_back_drop_o = output_q.drop;
  assign joined_o = output_q.joined;
  assign late_count_o = output_q.late_count;

  // Assertions
`ifndef SYNTHESIS
  logic assert_reset;
  logic assert_off;

  assign assert_reset = !rst_ni;
  assign assert_off   = !rst_ni || clear_i;

  a_fiducial_strobe :
  assert property (@(posedge clk_i) disable iff (assert_reset)
    output_q.fiducial_valid |=> !output_q.fiducial_valid);

  a_fiducial_after_watermark :
  assert property (@(posedge clk_i) disable iff (assert_off)
    publish && pending_q.report |-> pending_q.fiducial.tick > output_q.watermark);

  a_watermark_rises :
  assert property (@(posedge clk_i) disable iff (assert_off)
    publish |=> output_q.watermark >= $past(
      output_q.watermark
  ));

  a_fit_done :
  assert property (@(posedge clk_i) disable iff (assert_off) publish |-> !fit_busy_i);

  a_step_before_output :
  assert property (@(posedge clk_i) disable iff (assert_off)
    step_i |-> pending_q.latency != '0 && !publish);

  a_late_count_steps :
  assert property (@(posedge clk_i) disable iff (assert_off) 1'b1 |=> output_q.late_count == $past(
      output_q.late_count
  ) || (output_q.late_count == $past(
      output_q.late_count
  ) + 1'b1 && output_q.fiducial_valid && output_q.fiducial.late));

  a_late_only_real_time :
  assert property (@(posedge clk_i) disable iff (assert_off)
    output_q.fiducial_valid && output_q.fiducial.late |-> !output_q.fiducial.search_back);

  a_joined_at_publish :
  assert property (@(posedge clk_i) disable iff (assert_off) !publish |=> $stable(output_q.joined));
`endif

endmodule
