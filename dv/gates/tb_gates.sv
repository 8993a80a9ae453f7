// Gate-level top testbench

`timescale 1ns / 1ps

module tb_gates;
  import rbl_pkg::*;
  import rbl_env_pkg::*;
  import rbl_gates_pkg::*;

  `include "rbl_gates_ports.svh"

  localparam real HalfPeriod = 61.035;

  logic clk = 0;
  longint cycle = 0;

  rbl_tb_if tb (.clk_i(clk));
  rbl_apb_if apb_if (
    .clk_i (clk),
    .rst_ni(tb.rst_n)
  );
  rbl_axi_if axi_if (.clk_i(clk));

  rbl_apb_driver apb;
  rbl_axi_memory memory;
  rbl_scoreboard scoreboard;
  rbl_test_gates test;

  // Clock and cycle count
  always #(HalfPeriod) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign tb.cycle = cycle;

  // Start with a falling reset edge
  initial begin
    tb.rst_n = 1;
    tb.memory_rst_n = 1;
    tb.mod_data = '0;
    tb.lead_off = '0;
    axi_if.rsp = '0;
    #1;
    tb.rst_n = 0;
    tb.memory_rst_n = 0;
  end

  // Hold assertions off for the first two clock edges of reset, as tb_top does, for a run of this
  // bench on the RTL. The netlist has none.
  initial begin
    $assertoff(0, dut);
    repeat (2) @(posedge clk);
    $asserton(0, dut);
  end

  // The netlist has no parameters and carries each bus struct as one vector
  rbl_top dut (
    .clk_i     (clk),
    .rst_ni    (tb.rst_n),
    .mod_clk_o (tb.mod_clk),
    .mod_data_i(tb.mod_data),
    .lead_off_i(tb.lead_off),
    .apb_req_i (apb_if.req),
    .apb_rsp_o (apb_if.rsp),
    .axi_req_o (axi_if.req),
    .axi_rsp_i (axi_if.rsp),
    .irq_o     (tb.irq),
    .rsync_o   (tb.rsync)
  );

  assign axi_if.rst_n = tb.memory_rst_n;

  // Bus field positions of the reset check, against the package
  function automatic string port_mismatches();
    string names = "";
    apb_req_t apb_request = '0;
    apb_rsp_t apb_response = '0;
    axi_req_t axi_request = '0;
    if ($bits(apb_req_t) != ApbReqBits || $bits(apb_rsp_t) != ApbRspBits ||
        $bits(axi_req_t) != AxiReqBits || $bits(axi_rsp_t) != AxiRspBits)
      names = {names, " widths"};
    apb_request.paddr = 12'hFFF;
    apb_request.psel = 1'b1;
    apb_request.penable = 1'b1;
    apb_request.pwrite = 1'b1;
    if (apb_request[ApbPaddr+:12] != 12'hFFF || !apb_request[ApbPsel] || !apb_request[ApbPenable] ||
        !apb_request[ApbPwrite] || $countones(apb_request) != 15)
      names = {names, " apb_req_t"};
    apb_response.pready = 1'b1;
    apb_response.prdata = '1;
    apb_response.pslverr = 1'b1;
    if (!apb_response[ApbPready] || apb_response[ApbPrdata+:32] != '1 || !apb_response[ApbPslverr])
      names = {names, " apb_rsp_t"};
    axi_request.aw_valid = 1'b1;
    axi_request.w_valid = 1'b1;
    axi_request.b_ready = 1'b1;
    axi_request.ar_valid = 1'b1;
    axi_request.r_ready = 1'b1;
    if (!axi_request[AxiAwValid] || !axi_request[AxiWValid] || !axi_request[AxiBReady] ||
        !axi_request[AxiArValid] || !axi_request[AxiRReady] || $countones(axi_request) != 5)
      names = {names, " axi_req_t"};
    return names;
  endfunction

  // Outputs that must be low in and just after reset
  function automatic void check_quiet(string when);
    string high = "";
    if (apb_if.rsp.pready !== 1'b0) high = {high, " pready"};
    if (tb.irq !== 1'b0) high = {high, " irq_o"};
    if (tb.rsync !== 1'b0) high = {high, " rsync_o"};
    if (axi_if.req.aw_valid !== 1'b0) high = {high, " awvalid"};
    if (axi_if.req.w_valid !== 1'b0) high = {high, " wvalid"};
    if (axi_if.req.ar_valid !== 1'b0) high = {high, " arvalid"};
    if (axi_if.req.b_ready !== 1'b0) high = {high, " bready"};
    if (axi_if.req.r_ready !== 1'b0) high = {high, " rready"};
    if (high != "") scoreboard.fail("reset", $sformatf("not low %s:%s", when, high));
  endfunction

  logic mod_clk_seen = 0;
  logic rsync_seen = 0;
  logic in_reset = 1;
  int unsigned reset_low_cycles;

  // Pin-level work of every cycle
  always @(negedge clk) if (scoreboard != null) begin
    scoreboard.cycle = cycle;

    // Memory responses for the next rising edge
    axi_if.rsp = memory.respond(axi_if.req, axi_if.rst_n);

    // Resets
    if (tb.rst_n !== 1'b1) begin
      if (!in_reset) scoreboard.hard_reset();
      if (in_reset && reset_low_cycles == 0) check_quiet("while rst_ni is low");
      in_reset = 1;
      reset_low_cycles = 0;
      mod_clk_seen = 0;
    end else begin
      if (in_reset && reset_low_cycles < 2) check_quiet($sformatf("%0d cycles after rst_ni rose", reset_low_cycles));
      reset_low_cycles++;
      if (reset_low_cycles >= 2) in_reset = 0;

      // Modulator bits, at the first falling edge after mod_clk_o rises
      if (mod_clk_seen !== 1'b1 && tb.mod_clk === 1'b1 && test != null) begin
        logic [NumLeads-1:0] bits;
        logic [NumLeads-1:0] lead_off;
        if (test.next_bits(bits, lead_off)) begin
          tb.mod_data = bits;
          tb.lead_off = lead_off;
        end
      end

      // The model takes the bits the block captures, in the first low cycle of mod_clk_o
      if (mod_clk_seen === 1'b1 && tb.mod_clk === 1'b0 && test != null) test.capture();
      mod_clk_seen = tb.mod_clk;

      // R-sync pulses
      if (tb.rsync === 1'b1 && rsync_seen !== 1'b1) begin
        scoreboard.rsync_cycles.push_back(cycle);
        $display("%0t rsync_o rises at cycle %0d", $time, cycle);
      end
      rsync_seen = tb.rsync;
    end
  end

  initial begin
    string mismatches;
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40_000_000;
    apb = new(apb_if);
    memory = new("memory", axi_if);
    memory.write_outstanding_max = DefaultCfg.WriteBursts;
    memory.read_outstanding_max = DefaultCfg.ReadBursts;
    scoreboard = new(memory);
    test = new(tb, apb, memory, scoreboard);
    mismatches = port_mismatches();
    if (mismatches != "") scoreboard.fail("ports", $sformatf("rbl_gates_ports.svh disagrees with rbl_pkg:%s", mismatches));
    fork
      begin
        repeat (max_cycles) @(posedge clk);
        $display("TEST FAILED: %0d cycles passed", max_cycles);
        $finish;
      end
    join_none
    test.run();
    $finish;
  end

endmodule
