// Random models under AXI backpressure

class rbl_test_random_models extends rbl_test_base;

  localparam real SecondModelSeconds = 2.24;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "random_models";
    seconds = 5.6;
    minimum_verdicts = 4;
  endfunction

  virtual function void configure();
    real apexes[$];
    void'(ecg.randomize() with {
      fixed_bpm == 0;
      mean_rr_ms inside {[500:650]};
      premature_permille inside {[50:150]};
      pacer_permille == 0;
      noise_uv <= 10;
    });
    ecg.r_peaks(apexes, 3.0);
    learn_over_first_beat(apexes);
    check_learning(apexes);
    seconds -= learn_shift();
    memory.set_stalls(40, 12);
  endfunction

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder first;
    rbl_image_builder second;

    // A large model first, then a second one that swaps in mid-record
    first = random_model(16'h0201, $urandom_range(64, 24), $urandom_range(64, 32), 6);
    load_model(first, 1, 0, expected);

    // Models at the budget edge and just over it, with the first one pending
    load_model(edge_model(16'h0203, 0), 1, 0, expected);
    if (expected != LoadOk) scoreboard.fail("test", "the edge model was not expected to pass");
    load_model(edge_model(16'h0204, 1), 1, 0, expected);
    if (expected != LoadOverBudget) scoreboard.fail("test", "the model over the edge was not expected to fail");
    load_model(first, 1, 0, expected);
    set_run(1);
    run_for(seconds - SecondModelSeconds);
    second = random_model(16'h0202, $urandom_range(64, 8), $urandom_range(64, 8), $urandom_range(6, 3));
    load_model(second, 1, 0, expected);
    run_for(SecondModelSeconds);
  endtask

  // 64 trees of depth 6 fill both lanes to the budget; a post-RR root goes one walk over
  function rbl_image_builder edge_model(bit [15:0] version, bit over);
    rbl_image_builder builder = new(version);
    int unsigned size = 2 * $urandom_range(31, 6) + 1;
    builder.random_features(40, 8'b1111_1101);
    for (int t = 0; t < 64; t++) builder.shaped_tree(t % 5, size, 6);
    if (over) builder.nodes[builder.tree_first[0]][30:25] = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
    return builder;
  endfunction

endclass
