// AXI4 testbench interface

interface rbl_axi_if (
  input logic clk_i
);
  import rbl_pkg::*;

  logic rst_n;
  axi_req_t req;
  axi_rsp_t rsp;
endinterface
