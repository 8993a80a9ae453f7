// Gate-level top test

class rbl_test_gates extends rbl_test_base;

  localparam bit [31:0] BlockId = 32'h52424C01;
  localparam bit [11:0] LearnTicksAddress = 12'h098;
  localparam int unsigned LearnTicksFloor = 674;
  localparam int unsigned HeadPollCycles = 16384;
  localparam int unsigned LoadPolls = 100000;

  // Apex times after the RUN write. The first complex falls in the settled part of the shortest
  // learning period and the second one past the refractory period after learning ends. The third,
  // at 240 bpm, only closes the post-RR of the second, whose record is the one checked.
  real apex_offsets[$] = '{0.50, 0.90, 1.15};
  real run_start_s;
  real last_apex_s;

  // Beat path model state
  tick_t watermark;
  bit run_written;
  int unsigned rsync_pulses;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "gates";
    seconds = 1.5;
    minimum_verdicts = 1;
    learn_ticks = LearnTicksFloor;
  endfunction

  // Keep the record flat until the beats are scripted from the RUN time
  virtual function void configure();
    real placeholder[$] = '{1000.0};
    rbl_ecg_source::beat_class_e kinds[$] = '{rbl_ecg_source::BeatNormal};
    void'(ecg.randomize() with {
      clean == 1;
      premature_permille == 0;
      wide_permille == 0;
      r_amplitude_uv inside {[1200:2000]};
    });
    script_beats(placeholder, kinds);
    memory.set_stalls(20, 8);
  endfunction

  // A small model of every feature kind
  function rbl_image_builder small_model(bit [15:0] version);
    rbl_image_builder builder = new(version);
    void'(builder.add_feature(rbl_image_builder::descriptor(FeaturePreRr)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureAverageRr)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureDetail, 0, 2, 100)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureDetail, 1, 3, 96)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureApprox, 2, 5, 120)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureEnergy, 0, 4, 0, 6)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureQrsWidth)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureQrsAmplitude, 1)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr)));
    for (int t = 0; t < 6; t++) builder.random_tree(t % 5, 3);
    return builder;
  endfunction

  // Registers
  function void register_fail(string message);
    scoreboard.fail("register", message);
  endfunction

  task expect_read(logic [11:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    bit error;
    apb.read(address, data, error);
    $display("test %s: read %s = 0x%08x%s", name, what, data, error ? " with pslverr" : "");
    if (error || data !== expected)
      register_fail($sformatf("%s at 0x%03x reads 0x%08x%s, expected 0x%08x", what, address, data,
                              error ? " with pslverr" : "", expected));
  endtask

  task expect_write(logic [11:0] address, logic [31:0] value, bit refused, string what,
                    logic [3:0] strobe = 4'hF);
    bit error;
    apb.write(address, value, error, strobe);
    if (error != refused)
      register_fail($sformatf("%s: write of 0x%08x to 0x%03x %s", what, value, address,
                              error ? "refused with pslverr" : "accepted"));
  endtask

  task check_registers();
    logic [31:0] data;
    bit error;
    $display("test %s: register accesses", name);
    expect_read(12'h000, BlockId, "ID");
    expect_read(12'h008, 32'h0, "STATUS");
    expect_read(12'h010, 32'h0, "TIME_LO");
    expect_read(12'h014, 32'h0, "TIME_HI");

    // Clamps read back the clamped value
    expect_read(LearnTicksAddress, LearnTicksReset, "LEARN_TICKS after reset");
    expect_write(LearnTicksAddress, 100, 0, "LEARN_TICKS below its floor");
    expect_read(LearnTicksAddress, LearnTicksFloor, "LEARN_TICKS clamped up");
    expect_write(LearnTicksAddress, 32'hFFFF_F7A5, 0, "LEARN_TICKS with high bits");
    expect_read(LearnTicksAddress, 32'h7A5, "LEARN_TICKS field");
    expect_write(12'h08C, 100, 0, "PAUSE below its range");
    expect_read(12'h08C, 400, "PAUSE clamped up");
    expect_write(12'h024, 32'h0000_0A5A, 0, "IRQ_ENABLE");
    expect_read(12'h024, 32'h0000_0A5A, "IRQ_ENABLE");

    // Refused writes change nothing
    expect_write(12'h000, 32'h0, 1, "ID is read-only");
    expect_write(12'h024, 32'h0000_0FFF, 1, "partial strobe", 4'h3);
    expect_read(12'h024, 32'h0000_0A5A, "IRQ_ENABLE after a refused write");
    expect_write(12'hFFC, 32'h0, 1, "unmapped address");
    apb.read(12'hFFC, data, error);
    if (!error) register_fail("read of unmapped 0xFFC completes without pslverr");
  endtask

  // The base setup writes the learning length of the test with its model mirror
  virtual task setup();
    apb.wait_reset();
    check_registers();
    super.setup();
    expect_read(LearnTicksAddress, learn_ticks, "LEARN_TICKS of the test");
  endtask

  // Load one image and compare the loader's verdict with the model
  task load_image(bit [31:0] image[$], string what);
    load_reason_e expected;
    load_reason_e reason;
    bit [31:0] address;
    logic [31:0] status;
    logic [31:0] pending;
    logic [31:0] irq;
    int unsigned polls = 0;
    bit accepted;

    address = next_model_address();
    memory.load(address, image);
    expected = scoreboard.beat.stage_load(image);
    $display("test %s: load %s at 0x%08x (%0d words), expecting %s", name, what, address, image.size(), expected.name());
    write_register("MODEL_ADDR", address);
    write_register("MODEL_LOAD", 1);
    scoreboard.load_started();
    do begin
      apb.get_register("MODEL_STATUS", status);
      polls++;
    end while (status[0] && polls < LoadPolls);
    if (status[0]) begin
      scoreboard.fail("load", $sformatf("%s still loading after %0d polls", what, polls));
      return;
    end

    // A pending bank means the loader accepted the image
    reason = load_reason_e'(status[11:8]);
    accepted = status[1];
    apb.get_register("MODEL_PENDING", pending);
    scoreboard.load_finished(accepted, reason, pending[15:0]);
    apb.get_register("IRQ_STATUS", irq);
    if (irq[IrqModelAccepted] != accepted || irq[IrqModelRejected] != !accepted)
      scoreboard.fail("load", $sformatf("%s: IRQ_STATUS 0x%03x after a load %s", what, irq, accepted ? "accepted" : "rejected"));
    write_register("IRQ_STATUS", irq);
  endtask

  // Start the signal path just after a rising edge of mod_clk_o, so the model takes the new
  // RUN value at exactly the capture where the block does
  task start_run();
    @(posedge tb.mod_clk);
    apb.set_run(1);
    run_written = 1;
    run_start_s = ecg_time();
    $display("test %s: RUN set at cycle %0d, ECG time %.4f s", name, tb.cycle, run_start_s);
  endtask

  virtual task scenario();
    bit [31:0] image[$];
    rbl_image_builder builder;
    real apexes[$];
    rbl_ecg_source::beat_class_e kinds[$];
    logic [31:0] head;
    longint stop;
    real next_report;

    // Two images that the loader must refuse, then the model of the test
    builder = small_model(16'h0201);
    void'(builder.build_malformed(rbl_image_builder::MalformedCrc, image));
    load_image(image, "an image with a bad CRC");
    builder = small_model(16'h0202);
    void'(builder.build_malformed(rbl_image_builder::MalformedSelfLoop, image));
    load_image(image, "an image with a node that points to itself");
    builder = small_model(16'h0203);
    builder.build(image);
    load_image(image, builder.describe());

    start_run();

    // Script the beats from the RUN time
    foreach (apex_offsets[i]) begin
      apexes.push_back(run_start_s + apex_offsets[i]);
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
    script_beats(apexes, kinds);
    check_learning(apexes);
    last_apex_s = apexes[$];

    // Run until every model record is in memory after the last beat, or the time is up
    stop = tb.cycle + longint'(seconds * 8192000.0);
    next_report = $floor(ecg_time() * 10.0) / 10.0 + 0.1;
    $display("test %s: running up to %.2f s of ECG", name, seconds);
    while (tb.cycle < stop) begin
      repeat (HeadPollCycles) @(negedge tb.clk_i);
      apb.get_register("RING_HEAD", head, 0);
      scoreboard.check_head(0, head[15:0]);
      if (ecg_time() >= next_report) begin
        $display("test %s: ECG time %.1f s, %0d ticks, %0d fiducials, %0d verdicts, %0d records in memory, %0d mismatches",
                 name, ecg_time(), scoreboard.ticks, scoreboard.fiducials, scoreboard.verdicts, scoreboard.records, scoreboard.errors);
        $fflush();
        next_report += 0.1;
      end
      if (ecg_time() > last_apex_s + 0.06 && scoreboard.records > 0 && scoreboard.rings[0].written.size() == 0) break;
    end
    final_checks();
  endtask

  // One captured modulator bit per lead, with the RUN value the block sees in this cycle
  function void capture();
    if (scoreboard.signal.run != run_written) scoreboard.signal.set_run(run_written);
    scoreboard.signal.push_bits(tb.mod_data, tb.lead_off);
    follow_model();
  endfunction

  // Run the beat path model on the model's own ticks and fiducials. A fiducial and a watermark
  // reported for a tick are taken in the tracker's work of the same tick.
  function void follow_model();
    rbl_signal_model signal = scoreboard.signal;
    rbl_beat_model beat = scoreboard.beat;
    if (signal.tick_queue.size() > 1) scoreboard.fail("model", "two ticks in one modulator bit");
    while (signal.tick_queue.size() > 0) begin
      tick_bus_t bus = signal.tick_queue.pop_front();
      scoreboard.ticks++;
      beat.tick_bus(bus);
      while (signal.watermark_queue.size() > 0 && signal.watermark_queue[0].tick <= bus.index)
        watermark = signal.watermark_queue.pop_front().watermark;
      while (signal.fiducial_queue.size() > 0) begin
        fiducial_t fiducial = signal.fiducial_queue.pop_front();
        scoreboard.fiducials++;
        scoreboard.fiducial_ticks.push_back(fiducial.tick);
        $display("%0t model fiducial at tick %0d, reported in tick %0d", $time, fiducial.tick, bus.index);
        beat.fiducial(fiducial);
      end
      beat.work(bus.index, watermark);
      beat.posts.delete();
      beat.allocs.delete();
      while (beat.problems.size() > 0) scoreboard.fail("beat model", beat.problems.pop_front());
      take_verdicts();
      take_records(bus.index);
    end
    rsync_pulses += signal.rsync_queue.size();

    // Drop the expectations that only the probes of the RTL bench can check
    signal.dec_queue.delete();
    signal.cond_queue.delete();
    signal.usable_queue.delete();
    signal.decision_queue.delete();
    signal.apex_queue.delete();
    signal.rsync_queue.delete();
    signal.rsync_edge_queue.delete();
    signal.timing_queue.delete();
    signal.mark_queue.delete();
    signal.blank_queue.delete();
  endfunction

  // Verdicts in fiducial order, each once every feature its walks read is posted
  function void take_verdicts();
    rbl_beat_model beat = scoreboard.beat;
    foreach (beat.age[k]) begin
      int unsigned slot = beat.age[k];
      string missing;
      rbl_tree_model::result_t result;
      if (beat.slots[slot].verdict_done) continue;
      result = beat.expected_verdict(slot, missing);
      if (missing != "") break;
      beat.take_verdict(slot, result);
      scoreboard.verdicts++;
      scoreboard.verdict_ticks.push_back(beat.slots[slot].tick);
      $display("%0t model verdict of beat %0d: %s", $time, beat.slots[slot].tick, rbl_tree_model::format(result));
    end
  endfunction

  // Complete beats leave the tracker for the beat ring
  function void take_records(tick_t t);
    rbl_beat_model beat = scoreboard.beat;
    while (beat.record_ready(t)) begin
      beat_t expected = beat.expected_beat(beat.age[0]);
      bit [31:0] words[BeatRecordWords];
      rbl_ring_model::record_t record;
      scoreboard.beats++;
      scoreboard.record_ticks.push_back(expected.tick);
      void'(beat.retire());
      rbl_ring_model::beat_words(expected, words);
      if (!scoreboard.rings[0].offer(words, record)) scoreboard.fail("ring", $sformatf("model drops the record of beat %0d", expected.tick));
      $display("%0t model record of beat %0d: %s", $time, expected.tick, rbl_beat_model::format_beat(expected));
    end
  endfunction

  // Counters and the last records against the model
  task final_checks();
    int unsigned pin_rsync_pulses = scoreboard.rsync_cycles.size();
    logic [31:0] data;
    $display("test %s: final register checks", name);
    apb.get_register("RING_HEAD", data, 0);
    scoreboard.check_head(0, data[15:0]);
    if (scoreboard.rings[0].written.size() != 0)
      scoreboard.fail("ring", $sformatf("%0d model records never published, RING_HEAD %0d", scoreboard.rings[0].written.size(), data[15:0]));
    if (scoreboard.records == 0) scoreboard.fail("ring", "no beat record reached memory");
    expect_read(12'h030, scoreboard.beat.beat_count, "BEAT_COUNT");
    expect_read(12'h034, 0, "SLOT_OVERFLOW");
    expect_read(12'h114, 0, "RING_DROPS of the beat ring");
    expect_read(12'h118, 0, "RING_FAILED of the beat ring");
    apb.get_register("IRQ_STATUS", data);
    if (!data[IrqBeatRecord]) register_fail($sformatf("IRQ_STATUS 0x%03x without the beat record bit", data));
    $display("test %s: %0d R-sync pulses on rsync_o, %0d in the model", name, pin_rsync_pulses, rsync_pulses);
    if (pin_rsync_pulses != rsync_pulses)
      scoreboard.fail("rsync", $sformatf("%0d pulses on rsync_o, the model expects %0d", pin_rsync_pulses, rsync_pulses));
  endtask

endclass
