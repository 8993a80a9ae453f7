// Beats in flight at 240 ms RR

class rbl_test_inflight extends rbl_test_base;

  // Cycles from an allocation to the record of the beat before it: the tick work, the verdict budget
  // and the cycle the record leaves in
  localparam longint RecordBound = 1024 + VerdictBudget + 1;

  // Ticks from a fiducial to the work that takes it, and from the one before it, that the slot limit
  // of the beat tracker page counts on: the confirmation span and the timing branch delay, and the
  // refractory floor on top
  localparam longint TakenAfter = ConfirmTicks + TimingDelay[0];
  localparam longint AllocationGap = RefractoryFloor + TakenAfter;

  int unsigned peak;
  int unsigned allocations_seen;
  int unsigned allocations_at_two;
  longint stay_max;
  int unsigned late_records;
  longint taken_min = -1;
  longint gap_min = -1;
  int unsigned early_allocations;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "inflight";
    seconds = 2.4;
    minimum_verdicts = 5;
  endfunction

  // Beats 240 ms apart from the start, heavy stalls on every AXI channel
  virtual function void configure();
    real apexes[$];
    rbl_ecg_source::beat_class_e kinds[$];
    void'(ecg.randomize() with {
      clean_pick == 0;
      r_amplitude_uv inside {[1400:2000]};
      fixed_bpm == 0;
    });
    learn_ticks = 768;
    for (real t = 0.25; t < seconds + 2.0; t += 0.240) begin
      apexes.push_back(t);
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
    script_beats(apexes, kinds);
    memory.set_stalls(60, 24);
  endfunction

  // Full trees whose roots test post-RR, so the whole walk follows the last post, and an
  // approximation at the window's last position, the latest static feature a model can ask for
  function rbl_image_builder latest_features(bit [15:0] version);
    rbl_image_builder builder = new(version);
    int post_rr;
    builder.random_features(8, 8'b1111_1101);
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureApprox, 2, 5, 255)));
    post_rr = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
    for (int t = 0; t < 32; t++) begin
      builder.shaped_tree(t % 5, 127, 6, t % 2);
      builder.nodes[builder.tree_first[t]][30:25] = post_rr;
    end
    return builder;
  endfunction

  // Count the beats in flight at an allocation, then time the record of the beat before it
  task watch_allocation();
    int unsigned records = scoreboard.beats;
    int unsigned in_flight;
    longint allocated;
    wait_allocation(16000000);
    allocated = tb.cycle;
    in_flight = scoreboard.allocations - scoreboard.beats;
    check_spacing();
    allocations_seen++;
    if (in_flight > peak) peak = in_flight;
    if (in_flight == 2) allocations_at_two++;
    if (in_flight > 2) scoreboard.fail("in flight", $sformatf("%0d beats in flight at cycle %0d", in_flight, tb.cycle));
    if (in_flight < 2) return;

    // The older beat has its post-RR now and leaves within the tick
    while (scoreboard.beats == records && tb.cycle - allocated < CyclesPerTick) @(negedge tb.clk_i);
    if (scoreboard.beats == records) begin
      scoreboard.fail("in flight", $sformatf("no record within a tick of the allocation at cycle %0d", allocated));
      return;
    end
    if (tb.cycle - allocated > stay_max) stay_max = tb.cycle - allocated;
    if (tb.cycle - allocated > RecordBound) late_records++;
    $display("test %s: allocation at cycle %0d with 2 beats in flight, older record %0d cycles later", name, allocated,
             tb.cycle - allocated);
  endtask

  // Ticks from the newest fiducial and from the one before it to the work that allocates it
  function void check_spacing();
    longint work = longint'(scoreboard.work_tick);
    longint taken;
    longint gap;
    if (scoreboard.fiducial_ticks.size() < 2) return;
    taken = work - longint'(scoreboard.fiducial_ticks[$]);
    gap = work - longint'(scoreboard.fiducial_ticks[$-1]);
    if (taken_min < 0 || taken < taken_min) taken_min = taken;
    if (gap_min < 0 || gap < gap_min) gap_min = gap;
    if (taken < TakenAfter || gap < AllocationGap) begin
      early_allocations++;
      scoreboard.fail("in flight", $sformatf("allocation in tick %0d, %0d ticks after its fiducial and %0d after the one before",
                                             work, taken, gap));
    end
  endfunction

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder builder = latest_features(16'h0901);
    load_model(builder, 1, 0, expected);
    if (expected != LoadOk) scoreboard.fail("test", $sformatf("the model was expected to pass, got %s", expected.name()));
    $display("test %s: %s", name, builder.describe());
    set_run(1);
    while (ecg_time() < seconds && scoreboard.errors == 0) watch_allocation();
  endtask

  virtual function bit extra_checks();
    $display("test %s: %0d allocations, %0d with 2 beats in flight, peak %0d, older record at most %0d cycles after the allocation (bound %0d)",
             name, allocations_seen, allocations_at_two, peak, stay_max, RecordBound);
    $display("test %s: largest verdict time after the last post %0d cycles (budget %0d)", name, scoreboard.latency_max,
             VerdictBudget);
    $display("test %s: allocations at least %0d ticks after their fiducial (limit %0d) and %0d after the one before (limit %0d)",
             name, taken_min, TakenAfter, gap_min, AllocationGap);
    return peak == 2 && allocations_at_two + 1 >= allocations_seen && allocations_seen >= minimum_verdicts &&
        late_records == 0 && scoreboard.beat.slot_overflows == 0 && early_allocations == 0 && taken_min >= 0;
  endfunction

endclass
