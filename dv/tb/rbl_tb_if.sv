// Testbench control and pin interface

interface rbl_tb_if (
  input logic clk_i
);
  import rbl_pkg::*;

  logic rst_n;
  logic memory_rst_n;
  logic mod_clk;
  logic [NumLeads-1:0] mod_data;
  logic [NumLeads-1:0] lead_off;
  logic rsync;
  logic irq;
  longint cycle;
endinterface
