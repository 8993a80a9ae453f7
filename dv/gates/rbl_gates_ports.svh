// Bus port fields of the netlist

// The netlist carries each bus struct as one vector with its first member at the top. The
// reset check cannot read rbl_pkg under Icarus, so tb_gates compares these positions with the
// package on every run.
localparam int ApbReqBits = 54;
localparam int ApbRspBits = 34;
localparam int AxiReqBits = 164;
localparam int AxiRspBits = 50;

localparam int ApbPaddr = 42;
localparam int ApbPsel = 38;
localparam int ApbPenable = 37;
localparam int ApbPwrite = 36;
localparam int ApbPready = 33;
localparam int ApbPrdata = 1;
localparam int ApbPslverr = 0;

localparam int AxiAwValid = 102;
localparam int AxiWValid = 64;
localparam int AxiBReady = 63;
localparam int AxiArValid = 1;
localparam int AxiRReady = 0;
