// Hard and soft resets in mid-traffic

class rbl_test_resets extends rbl_test_base;

  bit use_soft_reset;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard, bit use_soft_reset);
    super.new(tb, apb, memory, scoreboard);
    this.use_soft_reset = use_soft_reset;
    name = use_soft_reset ? "soft_reset" : "hard_reset";
    seconds = 3.0;
    minimum_verdicts = 1;
  endfunction

  virtual function void configure();
    void'(ecg.randomize() with {
      clean == 1;
      fixed_bpm == 0;
      mean_rr_ms inside {[450:550]};
      premature_permille == 0;
    });
    memory.set_stalls(50, 20);
  endfunction

  // Wait for a bus phase to be under way, with a cycle limit
  task wait_for_read();
    int unsigned waited = 0;
    while (!(tb.rst_n && memory.reads_open > 0) && waited < 200000) begin
      @(negedge tb.clk_i);
      waited++;
    end
    if (waited >= 200000) scoreboard.fail("test", "no read burst to interrupt");
  endtask

  task wait_for_write();
    int unsigned waited = 0;
    while (!(memory.writes_open > 0 || memory.w_queue.size() > 0) && waited < 40000000) begin
      @(negedge tb.clk_i);
      waited++;
    end
    if (waited >= 40000000) scoreboard.fail("test", "no write burst to interrupt");
  endtask

  // Access the registers in the first cycle the reset allows
  task first_access();
    logic [31:0] data;
    bit error;
    apb.read(apb.address_of("ID"), data, error);
    $display("test %s: first access after reset reads ID 0x%08x%s", name, data, error ? " with pslverr" : "");
    if (error || data != 32'h5242_4C01) scoreboard.fail("reset", $sformatf("first access after reset read 0x%08x, error %0d", data, error));
  endtask

  task soft_reset_now();
    bit error;
    logic [31:0] status;
    int unsigned polls = 0;
    $display("test %s: soft reset at cycle %0d (%0d reads and %0d writes open)", name, tb.cycle, memory.reads_open, memory.writes_open);
    apb.write(apb.address_of("CTRL"), 32'h3, error);
    while (!dut_cleared && polls < 100000) begin
      @(negedge tb.clk_i);
      polls++;
    end
    first_access();
    if (polls >= 100000) scoreboard.fail("reset", "use_soft_reset reset never cleared the units");
  endtask

  // The clear pulse as the scoreboard saw it
  function bit dut_cleared();
    return scoreboard.clears != clears_before;
  endfunction

  int unsigned clears_before;

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder big = random_model(16'h0701, 64, 64, 6);

    // A reset in the middle of a model load
    load_model(big, 0, 0, expected);
    wait_for_read();
    if (use_soft_reset) begin
      clears_before = scoreboard.clears;
      soft_reset_now();
    end else begin
      hard_reset(1);
      first_access();
      setup();
    end

    // A reset while a beat record is on the bus
    load_model(random_model(16'h0702, 24, 24, 5), 1, 0, expected);
    set_run(1);
    wait_for_write();
    if (use_soft_reset) begin
      clears_before = scoreboard.clears;
      soft_reset_now();
    end else begin
      hard_reset(1, 3);
      first_access();
      setup();
      load_model(random_model(16'h0703, 24, 24, 5), 1, 0, expected);
      set_run(1);
    end
    run_for(seconds);
  endtask

endclass
