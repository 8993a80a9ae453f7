// APB4 testbench interface

interface rbl_apb_if (
  input logic clk_i,
  input logic rst_ni
);
  import rbl_pkg::*;

  apb_req_t req;
  apb_rsp_t rsp;

  clocking driver_cb @(posedge clk_i);
    default input #1step output #0;
    output req;
    input rsp;
  endclocking

  // Keep the bus idle until a driver takes it
  initial req = '0;

endinterface
