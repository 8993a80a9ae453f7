// Event ring enabled again under a held response

class rbl_test_ring_enable extends rbl_test_base;

  localparam int unsigned EventRing = 1;
  localparam bit [31:0] EventRingBase = 32'h0002_0000;
  localparam int unsigned EventRingSize = 6;
  localparam int unsigned Spikes = EventRingSize;
  localparam int unsigned ResponseDelayMin = 60000;
  localparam int unsigned ResponseDelayMax = 120000;

  // Spikes closer than the shortest response delay, so the first record of the new enable is on the bus
  // when the response of the earlier one returns
  localparam real FirstSpike = 0.15;
  localparam real SpikeSpacing = 6.0e-3;

  rbl_ecg_mixed mixed;
  rbl_record_checker records;
  int unsigned marks_fed;

  // Record of the first enable and its write burst
  int unsigned old_burst;
  bit [31:0] old_address;
  longint old_sent_cycle;
  int unsigned owed_at_enable;

  // Figures read at the end
  logic [31:0] head_read;
  logic [31:0] drops_read;
  logic [31:0] control_read;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "ring_enable";
    seconds = 0.5;
    minimum_verdicts = 0;
    mixed = new();
    ecg = mixed;
    records = scoreboard.record_checker;
  endfunction

  virtual function void configure();
    void'(mixed.randomize() with {
      fixed_bpm == 0;
      mean_rr_ms inside {[800 : 900]};
      variability_permille <= 30;
      r_amplitude_uv inside {[1000 : 2000]};
    });
    mixed.seed = 32'h5520;
    mixed.set_noise(20, 400, 100, 50);
    mixed.ventricular_share = 0;
    mixed.wide_share = 0;
    mixed.biphasic_share = 0;
    mixed.plan(seconds + 1.0);
    for (int unsigned i = 0; i < Spikes; i++) begin
      mixed.add_spike(FirstSpike + i * SpikeSpacing, rbl_ecg_mixed::SpikePlaced, 5000.0, 0.5e-3, 1, 0);
    end
    memory.b_latency_min = ResponseDelayMin;
    memory.b_latency_max = ResponseDelayMax;
    $display("test %s: %0d spikes %.1f ms apart from %.3f s, write responses held %0d to %0d cycles", name, Spikes,
             SpikeSpacing * 1.0e3, FirstSpike, ResponseDelayMin, ResponseDelayMax);
  endfunction

  // Pacer events only, in an event ring of six slots that software never reads
  virtual task setup();
    super.setup();
    apb.set_register("EVENT_ENABLE", 32'h10);
    records.rhythm.set_event_enable(32'h10);
    enable_ring(EventRing, EventRingBase, EventRingSize);
    records.ring_enabled(EventRing);
  endtask

  // Offer each mark the pacer checker has seen to the rhythm model
  function void feed_marks();
    while (marks_fed < scoreboard.pacer_checker.mark_log.size()) begin
      records.rhythm.mark(scoreboard.pacer_checker.mark_log[marks_fed++], scoreboard.cycle - CyclesPerTick);
      while (records.rhythm.events.size() > 0) begin
        records.pending.push_back(records.rhythm.events.pop_front());
        records.pending_arrival.push_back(records.rhythm.arrivals.pop_front());
      end
    end
  endfunction

  function int unsigned responses_taken();
    return memory.write_bursts - memory.writes_open;
  endfunction

  // Clear and set ENABLE, after numbering the events that reached the writer under the earlier enable
  task enable_again(string step);
    feed_marks();
    records.catch_up(tb.cycle);
    write_register("RING_CTRL", 0, EventRing);
    write_register("RING_CTRL", 1, EventRing);
    scoreboard.rings[EventRing].enable(EventRingBase, EventRingSize);
    records.ring_enabled(EventRing);
    $display("test %s: %s, ring enabled again at cycle %0d, %0d responses taken", name, step, tb.cycle,
             responses_taken());
    if (responses_taken() > old_burst) begin
      scoreboard.fail("test", $sformatf("%s: the response to burst %0d was taken before the enable", step, old_burst));
    end else owed_at_enable++;
  endtask

  // Wait for the last data beat of the first event record
  task wait_first_record(longint limit_cycles);
    int unsigned scanned = memory.write_log.size();
    longint stop = tb.cycle + limit_cycles;
    while (tb.cycle < stop) begin
      repeat (8) @(negedge tb.clk_i);
      while (scanned < memory.write_log.size()) begin
        rbl_axi_memory::write_beat_t beat = memory.write_log[scanned++];
        if (scoreboard.rings[EventRing].slot_of(beat.addr) < 0) continue;
        if (old_sent_cycle < 0) begin
          old_burst   = beat.burst;
          old_address = beat.addr;
        end
        old_sent_cycle = tb.cycle;
        if (beat.last) return;
      end
    end
    old_sent_cycle = -1;
  endtask

  virtual task scenario();
    longint stop;
    int unsigned gap;

    set_run(1);

    // First record on the bus with its response owed
    old_sent_cycle = -1;
    wait_first_record(longint'((FirstSpike + 0.1) * 8192000.0));
    if (old_sent_cycle < 0) begin
      scoreboard.fail("test", "no event record written");
      return;
    end
    $display("test %s: event record of the first enable sent in burst %0d at 0x%08x by cycle %0d", name, old_burst,
             old_address, old_sent_cycle);
    enable_again("first record sent");

    // Enable once more while the same response is owed
    gap = $urandom_range(20000, 100);
    repeat (gap) @(negedge tb.clk_i);
    enable_again($sformatf("%0d cycles later", gap));

    // Let the records of the new enable and every response come
    stop = tb.cycle + longint'(seconds * 8192000.0);
    while (tb.cycle < stop && !(scoreboard.pacer_checker.marks >= Spikes && memory.writes_open == 0 &&
                                responses_taken() > old_burst + Spikes - 1)) begin
      repeat (1024) @(negedge tb.clk_i);
      feed_marks();
    end
    repeat (64) @(negedge tb.clk_i);
    feed_marks();

    // Read the ring as software would and compare every published record
    apb.get_register("RING_HEAD", head_read, EventRing);
    apb.get_register("RING_DROPS", drops_read, EventRing);
    apb.get_register("RING_CTRL", control_read, EventRing);
    $display("test %s: RING_HEAD %0d, RING_DROPS %0d, RING_CTRL 0x%0x at cycle %0d, %0d write responses taken", name,
             head_read, drops_read, control_read, tb.cycle, responses_taken());
    scoreboard.check_head(EventRing, head_read[15:0]);
  endtask

  virtual function bit extra_checks();
    bit ok = 1;
    int unsigned published = records.published[EventRing];
    int unsigned checked = scoreboard.access.slots_checked[EventRing];
    $display("test %s: %0d marks, %0d events published, %0d slots checked at head moves, response owed at %0d enables",
             name, scoreboard.pacer_checker.marks, published, checked, owed_at_enable);
    if (scoreboard.pacer_checker.marks != Spikes) begin
      $display("test %s: %0d marks, expected one per spike", name, scoreboard.pacer_checker.marks);
      ok = 0;
    end
    if (old_address != EventRingBase) begin
      $display("test %s: first record written at 0x%08x, expected slot 0 at 0x%08x", name, old_address, EventRingBase);
      ok = 0;
    end
    if (owed_at_enable != 2) ok = 0;

    // The records of the new enable fill the ring, and the earlier one is neither published nor dropped
    if (head_read != EventRingSize - 1 || drops_read != 0 || control_read != 32'h1) begin
      $display("test %s: expected RING_HEAD %0d, RING_DROPS 0 and RING_CTRL 0x1", name, EventRingSize - 1);
      ok = 0;
    end
    if (published != EventRingSize - 1 || checked != EventRingSize - 1) begin
      $display("test %s: expected %0d records published and checked", name, EventRingSize - 1);
      ok = 0;
    end
    return ok;
  endfunction

endclass
