// Signal path probes bound into the design

`timescale 1ns / 1ps

module rbl_pacer_probe
  import rbl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic mark_valid_o,
  input pacer_mark_t mark_o,
  input logic blank_valid_o,
  input blank_t blank_o,
  input logic [31:0] count_o
);
  import rbl_env_pkg::*;

  always @(negedge clk_i) begin
    if (rbl_pacer_checker::active != null) begin
      if (!rst_ni || clear_i) rbl_pacer_checker::active.pacer_reset();
      else begin
        if (mark_valid_o) rbl_pacer_checker::active.check_mark(mark_o, count_o);
        if (blank_valid_o) rbl_pacer_checker::active.check_blank(blank_o);
      end
    end
  end
endmodule

module rbl_timing_probe
  import rbl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic timing_valid_o,
  input sample_t [NumLeads-1:0] timing_o,
  input logic timing_mains_60_o
);
  import rbl_env_pkg::*;

  always @(negedge clk_i) begin
    if (rbl_pacer_checker::active != null && rst_ni && timing_valid_o) begin
      sample_t value[NumLeads];
      foreach (value[lead]) value[lead] = timing_o[lead];
      rbl_pacer_checker::active.check_timing(value, timing_mains_60_o);
    end
  end
endmodule

module rbl_rsync_probe
  import rbl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,
  input logic tick_valid_i,
  input tick_bus_t tick_i,
  input logic rsync_o
);
  import rbl_env_pkg::*;

  longint cycle = 0;
  logic rsync_seen = 1'b0;

  always @(posedge clk_i) cycle <= cycle + 1;

  always @(negedge clk_i) begin
    if (rbl_pacer_checker::active != null) begin
      if (!rst_ni || clear_i) rbl_pacer_checker::active.detector_reset(rst_ni, cycle);
      else begin
        if (tick_valid_i) rbl_pacer_checker::active.detector_tick(tick_i.index, cycle);
        if (rsync_o !== rsync_seen) rbl_pacer_checker::active.rsync_edge(rsync_o, cycle);
        else if (rsync_o !== 1'b0) rbl_pacer_checker::active.rsync_high(cycle);
      end
    end
    rsync_seen = rst_ni ? rsync_o : 1'b0;
  end
endmodule

bind rbl_pacer_detector rbl_pacer_probe u_pacer_probe (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .clear_i      (clear_i),
  .mark_valid_o (mark_valid_o),
  .mark_o       (mark_o),
  .blank_valid_o(blank_valid_o),
  .blank_o      (blank_o),
  .count_o      (count_o)
);

bind rbl_decimator rbl_timing_probe u_timing_probe (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .timing_valid_o   (timing_valid_o),
  .timing_o         (timing_o),
  .timing_mains_60_o(timing_mains_60_o)
);

bind rbl_qrs_detector rbl_rsync_probe u_rsync_probe (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .clear_i     (clear_i),
  .tick_valid_i(tick_valid_i),
  .tick_i      (tick_i),
  .rsync_o     (rsync_o)
);
