// Coverage closure tests

// rst_ni in the middle of a snippet burst, with a beat window open
class rbl_test_reset_snippet extends rbl_test_records;

  bit reset_in_burst;
  int unsigned snippets_before_reset;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard, RecordsFast);
    name = "hard_reset_snippet";
  endfunction

  // Beats 300 ms apart from the start, so every learning period of 768 ticks holds a complex
  virtual function void configure();
    rbl_rhythm_images::fixed_morphology(ecg);
    learn_ticks = 768;
    heart_rate_interval = 4;
    snippet_policy = {16'd0, 8'd1, 8'd0};
    ring_sizes = '{256, 64, 8};
    first_beat = 0.25;
    add_pattern("NNNNNNNNNNNNNNNNNNNNNN", 0.3);
    seconds = short_form ? 2.9 : 5.2;
    script_beats(apexes, kinds);
    memory.set_stalls(25, 10);
  endfunction

  virtual task scenario();
    load(rbl_rhythm_images::ventricular(16'h0721, 1));
    set_run(1);

    // Reset the block and the memory port while the memory owes W beats to a snippet, with the bus
    // taken first so the software reader cannot delay the reset past the burst
    lock();
    wait_snippet_burst(16000000);
    reset_in_burst = memory.vif.req.w_valid && memory.aw_queue.size() > 0 &&
        scoreboard.rings[2].slot_of(memory.aw_queue[0].ax.addr) >= 0;
    snippets_before_reset = records.published[2];
    $display("test %s: rst_ni with a snippet burst in flight at cycle %0d, %0d beats allocated", name, tb.cycle,
             scoreboard.allocations);
    hard_reset(1);
    setup();
    begin
      load_reason_e expected;
      load_model(rbl_rhythm_images::ventricular(16'h0722, 1), 1, 0, expected);
    end
    set_run(1);
    unlock();

    run_for(seconds - ecg_time());
    settle();
  endtask

  virtual function bit extra_checks();
    bit passed = super.extra_checks();
    $display("test %s: reset %s a snippet burst, %0d snippets published before it and %0d in all", name,
             reset_in_burst ? "inside" : "outside", snippets_before_reset, records.published[2]);
    if (!reset_in_burst || records.published[2] <= snippets_before_reset) passed = 0;
    return passed;
  endfunction

endclass

// Every loader reject reason at the top, then a good model in use
class rbl_test_load_rejects extends rbl_test_base;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "load_rejects";
    seconds = 1.9;
    minimum_verdicts = 2;
  endfunction

  virtual function void configure();
    real apexes[$];
    rbl_ecg_source::beat_class_e kinds[$];
    void'(ecg.randomize() with {
      clean_pick == 0;
      r_amplitude_uv inside {[1400:2000]};
      fixed_bpm == 0;
    });
    learn_ticks = 768;
    for (real t = 0.25; t < seconds + 2.0; t += 0.300) begin
      apexes.push_back(t);
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
    script_beats(apexes, kinds);
    memory.set_stalls(30, 8);
  endfunction

  virtual task scenario();
    bit [31:0] image[$];
    rbl_image_builder builder;
    load_each_reject();

    // A good model after the rejects is the one the beats use
    builder = random_model(16'h0760, 30, 30, 6);
    builder.build(image);
    load_image("a good model after the rejects", image, LoadOk);
    set_run(1);
    run_for(seconds);
  endtask

  virtual function bit extra_checks();
    bit passed = rejects_passed();
    $display("test %s: %0d swaps", name, scoreboard.beat.swaps);
    if (scoreboard.beat.swaps != 1 || scoreboard.beat.banks[scoreboard.beat.active_bank].version != 16'h0760) begin
      $display("test %s: the last good model is not the one in use", name);
      passed = 0;
    end
    return passed;
  endfunction

endclass

// Every conditioning setting and bypass, each committed and compared sample by sample
class rbl_test_filter_settings extends rbl_test_base;

  logic [6:0] settings[$] = '{7'h00, 7'h02, 7'h04, 7'h06, 7'h03, 7'h05, 7'h07, 7'h01, 7'h11, 7'h21, 7'h41, 7'h71, 7'h01};
  int unsigned ticks_per_setting = 40;
  int unsigned commits;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "filter_settings";
    minimum_verdicts = 0;
  endfunction

  virtual function void configure();
    void'(ecg.randomize() with {
      clean_pick == 0;
      fixed_bpm == 0;
    });
  endfunction

  // Write just after a tick strobe, far from the next tick boundary
  task after_tick();
    int unsigned seen = scoreboard.ticks;
    while (scoreboard.ticks == seen) @(negedge tb.clk_i);
    #1ns;
  endtask

  task commit();
    logic [31:0] status;
    int unsigned polls = 0;
    write_register("COND_COMMIT", 1);
    scoreboard.signal.commit();
    do begin
      apb.get_register("STATUS", status);
      polls++;
    end while (status[1] && polls < 10000);
    if (status[1]) scoreboard.fail("commit", "commit still pending after 10,000 reads");
    commits++;
  endtask

  // Change one coefficient of the shadow bank by one mantissa step
  task edit_coefficient(logic [7:0] index);
    logic [31:0] value;
    apb.read_coefficient(index, value);
    value[11:0] = value[11:0] - 12'd1;
    apb.write_coefficient(index, value);
    scoreboard.signal.write_coefficient(index, value);
  endtask

  virtual task scenario();
    set_run(1);
    while (scoreboard.ticks < 60) #1ms;
    foreach (settings[i]) begin
      after_tick();
      $display("test %s: COND_SELECT 0x%02x from tick %0d", name, settings[i], scoreboard.ticks);
      write_register("COND_SELECT", settings[i]);
      if (i == settings.size() - 1) edit_coefficient(8'h10);
      commit();
      while (scoreboard.ticks < 60 + (i + 1) * ticks_per_setting) #1ms;
    end
  endtask

  virtual function bit extra_checks();
    $display("test %s: %0d commits, %0d conditioned samples compared, model commits %0d", name, commits,
             scoreboard.conds, scoreboard.signal.cond.commits);
    return commits == settings.size() && scoreboard.signal.cond.commits == settings.size() && scoreboard.conds > 500;
  endfunction

endclass

// Pacer events in the event ring, with beat events off
class rbl_test_events_pacer extends rbl_test_base;

  rbl_ecg_mixed mixed;
  rbl_record_checker records;
  int unsigned spikes_placed;
  int unsigned marks_fed;
  bit [31:0] drops_read;
  bit [31:0] head_read;

  localparam int unsigned EventRing = 1;
  localparam bit [31:0] EventRingBase = 32'h0002_0000;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "events_pacer";
    seconds = 1.5;
    minimum_verdicts = 0;
    mixed = new();
    ecg = mixed;
    records = scoreboard.record_checker;
  endfunction

  // Narrow beats and a 5 mV spike every 250 ms from 350 ms
  virtual function void configure();
    void'(mixed.randomize() with {
      fixed_bpm == 0;
      mean_rr_ms inside {[800:900]};
      variability_permille <= 30;
      r_amplitude_uv inside {[1000:2000]};
    });
    mixed.seed = 32'h5510;
    mixed.set_noise(20, 400, 100, 50);
    mixed.ventricular_share = 0;
    mixed.wide_share = 0;
    mixed.biphasic_share = 0;
    mixed.plan(seconds + 1.0);
    for (real t = 0.35; t < seconds - 0.15; t += 0.25) begin
      mixed.add_spike(t, rbl_ecg_mixed::SpikePlaced, 5000.0, 0.5e-3, 1, 0);
      spikes_placed++;
    end
    $display("test %s: %s", name, mixed.summary());
  endfunction

  // Only pacer events, so marks are the only source of event records
  virtual task setup();
    super.setup();
    apb.set_register("EVENT_ENABLE", 32'h10);
    records.rhythm.set_event_enable(32'h10);
    enable_ring(EventRing, EventRingBase, 64);
    records.ring_enabled(EventRing);
  endtask

  // Offer each mark the pacer checker has seen to the rhythm model, about one tick after its strobe
  task feed_marks();
    while (marks_fed < scoreboard.pacer_checker.mark_log.size()) begin
      records.rhythm.mark(scoreboard.pacer_checker.mark_log[marks_fed++], scoreboard.cycle - CyclesPerTick);
      while (records.rhythm.events.size() > 0) begin
        records.pending.push_back(records.rhythm.events.pop_front());
        records.pending_arrival.push_back(records.rhythm.arrivals.pop_front());
      end
    end
  endtask

  virtual task scenario();
    longint stop;
    set_run(1);
    stop = tb.cycle + longint'(seconds * 8192000.0);
    while (tb.cycle < stop) begin
      #1ms;
      feed_marks();
    end

    // Let the last records land, then read the head as software would
    #1ms;
    feed_marks();
    apb.get_register("RING_HEAD", head_read, EventRing);
    apb.get_register("RING_DROPS", drops_read, EventRing);
    scoreboard.check_head(EventRing, head_read[15:0]);
  endtask

  virtual function bit extra_checks();
    int unsigned published = records.kinds_published[EventPacer];
    $display("test %s: %0d spikes, %0d marks, %0d pacer events published, RING_DROPS %0d", name, spikes_placed,
             scoreboard.pacer_checker.marks, published, drops_read);
    return published == scoreboard.pacer_checker.marks && published == spikes_placed && drops_read == 0 &&
        records.published[EventRing] == published;
  endfunction

endclass

// Tests of this file and the reset and beats-in-flight files by name
class rbl_closure_tests;

  static function rbl_test_base create(string name, virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory,
                                       rbl_scoreboard scoreboard);
    case (name)
      "hard_reset_fiducial", "soft_reset_fiducial": begin
        rbl_test_resets test = new(tb, apb, memory, scoreboard, name == "soft_reset_fiducial",
                                   rbl_test_resets::ResetOnFiducial);
        return test;
      end
      "soft_reset_phase": begin
        rbl_test_resets test = new(tb, apb, memory, scoreboard, 1, rbl_test_resets::ResetOnPhase);
        return test;
      end
      "hard_reset_snippet": begin
        rbl_test_reset_snippet test = new(tb, apb, memory, scoreboard);
        return test;
      end
      "load_rejects": begin
        rbl_test_load_rejects test = new(tb, apb, memory, scoreboard);
        return test;
      end
      "filter_settings": begin
        rbl_test_filter_settings test = new(tb, apb, memory, scoreboard);
        return test;
      end
      "events_pacer": begin
        rbl_test_events_pacer test = new(tb, apb, memory, scoreboard);
        return test;
      end
      "inflight": begin
        rbl_test_inflight test = new(tb, apb, memory, scoreboard);
        return test;
      end
      default: return null;
    endcase
  endfunction

endclass
