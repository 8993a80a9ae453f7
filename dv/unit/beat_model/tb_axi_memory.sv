// AXI memory model self-test

`timescale 1ns / 1ps

package rbl_axi_memory_test_pkg;
  import rbl_pkg::*;

  `include "rbl_axi_memory.svh"
endpackage

module tb_axi_memory;
  import rbl_pkg::*;
  import rbl_axi_memory_test_pkg::*;

  logic clk = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  rbl_axi_if axi_if (.clk_i(clk));
  rbl_axi_memory memory;

  always #5 clk = ~clk;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH %s", message);
    end
  endfunction

  // Drive one request field set just after a rising edge
  task automatic drive(axi_req_t req);
    @(posedge clk);
    #1 axi_if.req = req;
  endtask

  // Write a burst and return its response
  task automatic write_burst(bit [31:0] address, bit [31:0] data[$], output logic [1:0] resp,
                             input bit drop_valid = 0);
    axi_req_t req;
    int unsigned sent = 0;
    bit aw_done = 0;
    req = axi_if.req;
    req.aw = '0;
    req.aw.addr = address;
    req.aw.len = data.size() - 1;
    req.aw.size = 3'd2;
    req.aw.burst = AxiBurstIncr;
    req.aw_valid = 1;
    req.w.data = data[0];
    req.w.strb = 4'hF;
    req.w.last = data.size() == 1;
    req.w_valid = 1;
    req.b_ready = 1;
    drive(req);
    while (!aw_done || sent < data.size()) begin
      @(posedge clk);
      if (req.aw_valid && axi_if.rsp.aw_ready) aw_done = 1;
      if (req.w_valid && axi_if.rsp.w_ready) sent++;
      #1;
      req.aw_valid = !aw_done;
      if (drop_valid && !aw_done) req.aw_valid = 0;
      req.w_valid = sent < data.size();
      if (sent < data.size()) begin
        req.w.data = data[sent];
        req.w.last = sent == data.size() - 1;
      end
      axi_if.req = req;
      if (drop_valid && !aw_done) break;
    end
    // Take the response at the edge where it is valid
    do @(posedge clk); while (!axi_if.rsp.b_valid);
    resp = axi_if.rsp.b.resp;
    #1 req.b_ready = 0;
    axi_if.req = req;
  endtask

  // Read a burst
  task automatic read_burst(bit [31:0] address, int unsigned beats, output bit [31:0] data[$],
                            output logic [1:0] resp);
    axi_req_t req;
    data.delete();
    resp = AxiRespOkay;
    req = axi_if.req;
    req.ar = '0;
    req.ar.addr = address;
    req.ar.len = beats - 1;
    req.ar.size = 3'd2;
    req.ar.burst = AxiBurstIncr;
    req.ar_valid = 1;
    req.r_ready = 1;
    drive(req);
    do @(posedge clk); while (!axi_if.rsp.ar_ready);
    #1 req.ar_valid = 0;
    axi_if.req = req;
    while (data.size() < beats) begin
      @(posedge clk);
      if (axi_if.rsp.r_valid && req.r_ready) begin
        data.push_back(axi_if.rsp.r.data);
        if (axi_if.rsp.r.resp != AxiRespOkay) resp = axi_if.rsp.r.resp;
        check(axi_if.rsp.r.last == (data.size() == beats), "RLAST on the last beat only");
      end
    end
    #1 req.r_ready = 0;
    axi_if.req = req;
  endtask

  initial begin
    bit [31:0] data[$];
    bit [31:0] back[$];
    logic [1:0] resp;
    int unsigned protocol_errors;

    axi_if.req = '0;
    axi_if.rst_n = 0;
    memory = new("memory", axi_if);
    memory.set_stalls(50, 6);
    fork
      memory.run();
    join_none
    repeat (3) @(posedge clk);
    #1 axi_if.rst_n = 1;
    $display("axi memory self-test");

    // Write and read back under stalls
    for (int i = 0; i < 8; i++) data.push_back(32'hA000_0000 + i);
    write_burst(32'h1000, data, resp);
    check(resp == AxiRespOkay, "write response OKAY");
    read_burst(32'h1000, 8, back, resp);
    check(back == data && resp == AxiRespOkay, "read back the written burst");
    check(memory.read_word(32'h101C) == 32'hA000_0007, "backdoor read");
    $display("write and read back: %0d beats", back.size());

    // Injected errors: the write is not applied and the read returns SLVERR
    memory.write_error_burst[memory.write_bursts] = 1;
    data = '{32'h1, 32'h2};
    write_burst(32'h2000, data, resp);
    check(resp == AxiRespSlvErr, "injected write error");
    check(memory.read_word(32'h2000) != 32'h1, "failed write left memory alone");
    memory.read_error_burst[memory.read_bursts] = 1;
    read_burst(32'h1000, 4, back, resp);
    check(resp == AxiRespSlvErr, "injected read error");
    check(memory.errors == 0, "no protocol errors so far");
    $display("error injection: write and read SLVERR");

    // A burst across 4 KB is flagged
    protocol_errors = memory.errors;
    data = '{32'h5, 32'h6, 32'h7, 32'h8};
    write_burst(32'h2FF8, data, resp);
    check(memory.errors == protocol_errors + 1, "4 KB crossing flagged");

    // A dropped AW valid is flagged
    protocol_errors = memory.errors;
    memory.aw_stall = 100;
    fork
      begin
        fork
          write_burst(32'h3000, data, resp, 1);
          repeat (40) @(posedge clk);
        join_any
        disable fork;
      end
    join
    check(memory.errors > protocol_errors, "AW valid dropped before ready flagged");

    // Reset clears every channel
    #1 axi_if.req = '0;
    axi_if.rst_n = 0;
    repeat (3) @(posedge clk);
    #1 axi_if.rst_n = 1;
    memory.aw_stall = 0;
    repeat (2) @(posedge clk);
    check(memory.idle(), "channels empty after reset");
    data = '{32'h9};
    write_burst(32'h4000, data, resp);
    check(resp == AxiRespOkay && memory.read_word(32'h4000) == 32'h9, "write after reset");
    memory.report();

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
