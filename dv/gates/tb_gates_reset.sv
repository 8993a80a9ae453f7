// Gate-level reset check from an unknown state

`timescale 1ns / 1ps

module tb_gates_reset;
  `include "rbl_gates_ports.svh"

  localparam real HalfPeriod = 61.035;
  localparam int UnknownCycles = 4;
  localparam int ResetCycles = 8;
  localparam int QuietCycles = 2;
  localparam int WatchCycles = 512;
  localparam int ReadCycle = 64;
  localparam logic [31:0] BlockId = 32'h52424C01;

  reg clk = 1'b0;
  reg rst_n = 1'bx;
  reg [2:0] mod_data = 3'b000;
  reg [2:0] lead_off = 3'b000;
  reg [ApbReqBits-1:0] apb_req = '0;
  reg [AxiRspBits-1:0] axi_rsp = '0;
  wire [ApbRspBits-1:0] apb_rsp;
  wire [AxiReqBits-1:0] axi_req;
  wire mod_clk;
  wire irq;
  wire rsync;

  integer errors = 0;
  integer printed = 0;
  integer mod_clk_rises = 0;
  reg mod_clk_seen = 1'b0;
  reg [31:0] id_read = 32'hxxxx_xxxx;
  reg id_error = 1'bx;

  always #(HalfPeriod) clk = ~clk;

  rbl_top dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .mod_clk_o (mod_clk),
    .mod_data_i(mod_data),
    .lead_off_i(lead_off),
    .apb_req_i (apb_req),
    .apb_rsp_o (apb_rsp),
    .axi_req_o (axi_req),
    .axi_rsp_i (axi_rsp),
    .irq_o     (irq),
    .rsync_o   (rsync)
  );

  function automatic bit unknown(input logic value);
    return value !== 1'b0 && value !== 1'b1;
  endfunction

  task automatic fail(input string message);
    errors = errors + 1;
    printed = printed + 1;
    if (printed <= 10) $display("gates reset: at %0t %s", $time, message);
  endtask

  // Report every control output that is X or Z
  task automatic check_known(input string when);
    string names;
    names = "";
    if (unknown(apb_rsp[ApbPready])) names = {names, " pready"};
    if (unknown(apb_rsp[ApbPslverr])) names = {names, " pslverr"};
    if (unknown(axi_req[AxiAwValid])) names = {names, " awvalid"};
    if (unknown(axi_req[AxiWValid])) names = {names, " wvalid"};
    if (unknown(axi_req[AxiBReady])) names = {names, " bready"};
    if (unknown(axi_req[AxiArValid])) names = {names, " arvalid"};
    if (unknown(axi_req[AxiRReady])) names = {names, " rready"};
    if (unknown(irq)) names = {names, " irq_o"};
    if (unknown(rsync)) names = {names, " rsync_o"};
    if (unknown(mod_clk)) names = {names, " mod_clk_o"};
    if (names != "") fail($sformatf("unknown %s:%s", when, names));
  endtask

  // Report every output that must be low in and just after reset
  task automatic check_quiet(input string when);
    string names;
    names = "";
    if (apb_rsp[ApbPready] !== 1'b0) names = {names, " pready"};
    if (axi_req[AxiAwValid] !== 1'b0) names = {names, " awvalid"};
    if (axi_req[AxiWValid] !== 1'b0) names = {names, " wvalid"};
    if (axi_req[AxiBReady] !== 1'b0) names = {names, " bready"};
    if (axi_req[AxiArValid] !== 1'b0) names = {names, " arvalid"};
    if (axi_req[AxiRReady] !== 1'b0) names = {names, " rready"};
    if (irq !== 1'b0) names = {names, " irq_o"};
    if (rsync !== 1'b0) names = {names, " rsync_o"};
    if (names != "") fail($sformatf("not low %s:%s", when, names));
  endtask

  // Read one register, sampling the access phase before its closing edge
  task automatic read_register(input logic [11:0] address, output logic [31:0] data,
                               output logic error);
    integer waited;
    apb_req[ApbPaddr+:12] = address;
    apb_req[ApbPsel] = 1'b1;
    apb_req[ApbPwrite] = 1'b0;
    @(negedge clk);
    apb_req[ApbPenable] = 1'b1;
    waited = 0;
    #(HalfPeriod / 2);
    while (apb_rsp[ApbPready] !== 1'b1 && waited < 16) begin
      @(negedge clk);
      #(HalfPeriod / 2);
      waited = waited + 1;
    end
    data = apb_rsp[ApbPrdata+:32];
    error = waited >= 16 ? 1'b1 : apb_rsp[ApbPslverr];
    @(negedge clk);
    apb_req = '0;
  endtask

  // Count mod_clk_o periods once reset has ended
  always @(negedge clk) begin
    if (rst_n === 1'b1 && mod_clk === 1'b1 && mod_clk_seen === 1'b0) mod_clk_rises = mod_clk_rises + 1;
    mod_clk_seen = mod_clk;
  end

  initial begin
    $display("gates reset: netlist from an unknown state, rst_ni unknown for %0d cycles", UnknownCycles);
    repeat (UnknownCycles) @(negedge clk);

    // Hold reset and check from the cycle after it falls
    rst_n = 1'b0;
    $display("gates reset: rst_ni low for %0d cycles", ResetCycles);
    @(negedge clk);
    repeat (ResetCycles - 1) begin
      @(negedge clk);
      check_known("while rst_ni is low");
      check_quiet("while rst_ni is low");
    end

    // Release reset and watch the outputs
    rst_n = 1'b1;
    $display("gates reset: rst_ni released, watching %0d cycles", WatchCycles);
    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(negedge clk);
      check_known($sformatf("%0d cycles after rst_ni rose", cycle));
      if (cycle < QuietCycles) check_quiet($sformatf("%0d cycles after rst_ni rose", cycle));
      if (cycle == ReadCycle) begin
        read_register(12'h000, id_read, id_error);
        $display("gates reset: ID reads 0x%08x, pslverr %b", id_read, id_error);
        if (id_read !== BlockId || id_error !== 1'b0)
          fail($sformatf("ID read 0x%08x with pslverr %b, expected 0x%08x without", id_read, id_error, BlockId));
      end
      if (cycle % 128 == 127) begin
        $display("gates reset: %0d cycles, %0d errors", cycle + 1, errors);
        $fflush();
      end
    end

    // Expect one mod_clk_o period every 16 cycles
    if (mod_clk_rises < WatchCycles / 16 - 1 || mod_clk_rises > WatchCycles / 16 + 1)
      fail($sformatf("%0d mod_clk_o periods in %0d cycles", mod_clk_rises, WatchCycles));
    $display("gates reset: %0d mod_clk_o periods, %0d errors", mod_clk_rises, errors);
    if (errors == 0) $display("gates reset: PASS");
    else $display("gates reset: FAIL");
    $finish;
  end

endmodule
