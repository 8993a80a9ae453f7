// Node RAM stand-in for the proofs

// The read data is left undriven, so the proofs hold for any RAM contents
module rbl_ram_sp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

endmodule
