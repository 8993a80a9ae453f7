// Verdict budget at 240 ms RR under model swaps

class rbl_test_budget extends rbl_test_base;

  typedef enum int {
    BudgetEdge,
    BudgetRandom
  } budget_e;

  budget_e kind;
  int unsigned rounds;
  int unsigned in_flight_max;
  int unsigned in_flight_at_swap[$];
  bit first_without_model;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               budget_e kind);
    super.new(tb, apb, memory, scoreboard);
    this.kind = kind;
    name = kind == BudgetEdge ? "budget_edge" : "budget_random";
    rounds = kind == BudgetEdge ? 2 : 4;
    seconds = 6.0;
    minimum_verdicts = 8;
    if (short_form) begin
      rounds = 1;
      minimum_verdicts = 5;
    end
  endfunction

  // Beats 240 ms apart from the start, with random stalls on every AXI channel
  virtual function void configure();
    real apexes[$];
    rbl_ecg_source::beat_class_e kinds[$];
    void'(ecg.randomize() with {
      clean_pick == 0;
      r_amplitude_uv inside {[1400:2000]};
      fixed_bpm == 0;
    });
    for (real t = 0.25; t < seconds + 4.0; t += 0.240) begin
      apexes.push_back(t);
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
    learn_over_first_beat(apexes);
    check_learning(apexes);
    script_beats(apexes, kinds);
    memory.set_stalls(30, 8);
  endfunction

  // Full trees of depth 6, 16 per lane, so F is 112 on both lanes
  function void full_trees(rbl_image_builder builder, int root_feature);
    for (int t = 0; t < 32; t++) begin
      builder.shaped_tree(t % 5, 127, 6, t % 2);
      if (root_feature >= 0) builder.nodes[builder.tree_first[t]][30:25] = root_feature;
    end
  endfunction

  // Every root tests post-RR, so P equals F and the whole walk follows the beat's last post
  function rbl_image_builder post_rr_edge(bit [15:0] version);
    rbl_image_builder builder = new(version);
    builder.random_features(12, 8'b1111_1101);
    full_trees(builder, builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr)));
    return builder;
  endfunction

  // Only allocation-time features, with every root on the last one posted, so a beat allocated
  // in the tick of an older beat's post-RR needs its whole walk after that walk
  function rbl_image_builder catch_up_edge(bit [15:0] version);
    rbl_image_builder builder = new(version);
    builder.random_features(3, 8'b0000_0101);
    full_trees(builder, builder.add_feature(rbl_image_builder::descriptor(FeatureAverageRr)));
    return builder;
  endfunction

  // Check that a model sits exactly on the budget of both lanes against the active model
  function void check_edge(rbl_image_builder builder);
    int unsigned active_p[2];
    bit active_valid = scoreboard.beat.banks[scoreboard.beat.active_bank].valid;
    active_p = active_valid ? scoreboard.beat.banks[scoreboard.beat.active_bank].lane_p : '{0, 0};
    builder.place();
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned p = builder.lane_p(lane) > active_p[lane] ? builder.lane_p(lane) : active_p[lane];
      if (p + builder.lane_f(lane) + TreeOverhead != VerdictBudget)
        scoreboard.fail("test", $sformatf("lane %0d: max(P) %0d + F %0d + %0d is not %0d", lane, p,
                                          builder.lane_f(lane), TreeOverhead, VerdictBudget));
    end
  endfunction

  // Load an image while beats run, and wait for the swap that puts it in use
  task load_and_swap(rbl_image_builder builder);
    load_reason_e expected;
    int unsigned results = scoreboard.loads_accepted + scoreboard.loads_rejected;
    int unsigned swaps = scoreboard.beat.swaps;
    load_model(builder, 0, 0, expected);
    if (expected != LoadOk) scoreboard.fail("test", $sformatf("model %0d was not expected to pass", builder.version));

    // The load waits until the beats under the target bank have retired
    wait_load(results, 16000000);
    if (scoreboard.last_reason != LoadOk) return;
    while (scoreboard.beat.swaps == swaps && scoreboard.errors == 0) wait_beat();
    in_flight_at_swap.push_back(scoreboard.beat.age.size());
    $display("test %s: version %0d in use from beat %0d, %0d beats in flight", name, builder.version,
             scoreboard.beat.slots[scoreboard.beat.age[$]].tick, scoreboard.beat.age.size());
  endtask

  // Wait for the next allocation and note the beats in flight
  task wait_beat(longint limit_cycles = 8192000);
    wait_allocation(limit_cycles);
    if (scoreboard.beat.age.size() > in_flight_max) in_flight_max = scoreboard.beat.age.size();
    $display("test %s: ECG time %.2f s, %0d beats in flight, %0d verdicts, largest verdict time %0d cycles, %0d mismatches",
             name, ecg_time(), scoreboard.beat.age.size(), scoreboard.verdicts, scoreboard.latency_max, scoreboard.errors);
    $fflush();
  endtask

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder builder;

    // Start the short record without a model, so its first beat has a verdict without one, and swap the first
    // model in under traffic
    if (short_form) begin
      set_run(1);
      wait_beat(40000000);
      first_without_model = !scoreboard.beat.banks[scoreboard.beat.active_bank].valid;
      builder = kind == BudgetEdge ? post_rr_edge(16'h0501) :
          random_model(16'h0601, $urandom_range(64, 8), $urandom_range(64, 16), 6);
      if (kind == BudgetEdge) check_edge(builder);
      load_and_swap(builder);
    end else begin
      if (kind == BudgetEdge) begin
        builder = post_rr_edge(16'h0501);
        check_edge(builder);
        load_model(builder, 1, 0, expected);
      end else begin
        load_model(random_model(16'h0601, $urandom_range(64, 8), $urandom_range(64, 16), 6), 1, 0, expected);
      end
      set_run(1);

      // Wait for the first fiducial after learning
      wait_beat(40000000);
      repeat (2) wait_beat();
    end

    // Swap models back and forth with beats in flight
    for (int round = 0; round < rounds; round++) begin
      if (kind == BudgetEdge) begin
        builder = catch_up_edge(16'h0510 + round);
        check_edge(builder);
        load_and_swap(builder);
        builder = post_rr_edge(16'h0520 + round);
        check_edge(builder);
        load_and_swap(builder);
      end else begin
        builder = random_model(16'h0602 + round, $urandom_range(64, 2), $urandom_range(64, 32), $urandom_range(6, 4));
        load_and_swap(builder);
      end
      if (scoreboard.errors != 0) break;
    end
    repeat (short_form ? 2 : 3) wait_beat();
  endtask

  virtual function bit extra_checks();
    bit passed = 1;
    $display("test %s: largest verdict time after the last post %0d cycles (budget %0d), %0d swaps, %0d beats in flight at most",
             name, scoreboard.latency_max, VerdictBudget, scoreboard.beat.swaps, in_flight_max);
    if (in_flight_max < 2) begin
      $display("test %s: no allocation while an older beat waited for its post-RR", name);
      passed = 0;
    end
    if (in_flight_at_swap.size() != (kind == BudgetEdge ? 2 * rounds : rounds) + short_form) begin
      $display("test %s: %0d swaps under traffic", name, in_flight_at_swap.size());
      passed = 0;
    end
    if (scoreboard.beat.slot_overflows != 0) passed = 0;
    if (short_form) begin
      int older[$] = in_flight_at_swap.find_index(count) with (count >= 2);
      if (older.size() == 0) begin
        $display("test %s: no swap while an older beat was in flight", name);
        passed = 0;
      end
    end
    if (short_form && !first_without_model) begin
      $display("test %s: the first beat was allocated under a model", name);
      passed = 0;
    end
    return passed;
  endfunction

endclass
