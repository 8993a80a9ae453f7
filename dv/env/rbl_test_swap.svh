// Model swap while a beat window is open

class rbl_test_swap extends rbl_test_base;

  int unsigned versions_seen[$];

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "swap";
    seconds = 0.3;
    minimum_verdicts = 4;
  endfunction

  virtual function void configure();
    real apexes[$];
    void'(ecg.randomize() with {
      clean == 1;
      fixed_bpm == 0;
      mean_rr_ms inside {[550:650]};
      variability_permille <= 20;
      premature_permille == 0;
    });
    ecg.r_peaks(apexes, 3.0);
    learn_over_first_beat(apexes);
    check_learning(apexes);
    memory.set_stalls(20, 4);
  endfunction

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder bad;
    int unsigned results;

    // The first model becomes active at the first beat
    load_model(random_model(16'h0301, 24, 20, 5), 1, 0, expected);
    set_run(1);
    wait_allocation();

    // Load as soon as the next beat is allocated, so the accept lands inside its window
    wait_allocation();
    $display("test %s: beat %0d allocated, loading while its window is open", name, scoreboard.beat.slots[scoreboard.beat.age[$]].tick);
    load_model(random_model(16'h0302, 40, 40, 6), 1, 0, expected);
    if (scoreboard.beat.age.size() == 0) scoreboard.fail("test", "no beat in flight when the new model was accepted");

    // A second load clears the pending bank, then fails its CRC, so no swap follows
    wait_allocation();
    load_model(random_model(16'h0303, 16, 16, 4), 1, 0, expected);
    results = scoreboard.loads_accepted + scoreboard.loads_rejected;
    bad = random_model(16'h0304, 16, 16, 4);
    begin
      bit [31:0] image[$];
      bit [31:0] address = next_model_address();
      void'(bad.build_malformed(rbl_image_builder::MalformedCrc, image));
      memory.load(address, image);
      expected = scoreboard.beat.stage_load(image);
      write_register("MODEL_ADDR", address);
      write_register("MODEL_LOAD", 1);
      wait_load(results);
    end
    if (scoreboard.last_reason != LoadBadCrc) scoreboard.fail("test", "the bad-CRC load was not rejected for its CRC");

    // A read error on the second burst rejects the load
    memory.read_error_burst[memory.read_bursts + 1] = 1;
    load_model(random_model(16'h0306, 30, 30, 6), 1, 1, expected);
    if (scoreboard.last_reason != LoadReadError) scoreboard.fail("test", "the load with a read error was not rejected for it");
    wait_allocation();

    // A good load after the rejections swaps in at the next beat
    load_model(random_model(16'h0305, 30, 30, 6), 1, 0, expected);
    wait_allocation();
    run_for(0.3);
  endtask

  virtual function bit extra_checks();
    if (scoreboard.beat.swaps != 3) begin
      $display("test %s: %0d swaps, 3 expected", name, scoreboard.beat.swaps);
      return 0;
    end
    return 1;
  endfunction

endclass
