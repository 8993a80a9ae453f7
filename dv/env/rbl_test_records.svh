// Event and snippet ring tests

class rbl_test_records extends rbl_test_base;

  typedef enum int {
    RecordsPauseModel,
    RecordsPausePlain,
    RecordsPauseNone,
    RecordsRuns,
    RecordsBigeminy,
    RecordsRate,
    RecordsRandom,
    RecordsSnippetStall,
    RecordsSnippetOvertaken,
    RecordsBusy,
    RecordsFast,
    RecordsShort
  } records_e;

  records_e kind;
  int unsigned bpm;
  rbl_record_checker records;

  // Scripted beats, placed for the detector's reset learning length and moved forward by the time a
  // shorter one saves
  real apexes[$];
  rbl_ecg_source::beat_class_e kinds[$];
  real first_beat;
  real warm_up[$];

  // Scripts that count every beat start after the learning ticks
  real first_detected;

  // Register fields
  int unsigned heart_rate_interval = 60;
  int unsigned run_length = 3;
  int unsigned bigeminy_length = 6;
  bit [31:0] snippet_policy = 0;
  int unsigned ring_sizes[NumRings] = '{256, 64, 16};
  bit [31:0] ring_bases[NumRings] = '{32'h0001_0000, 32'h0002_0000, 32'h0003_0000};

  // Software reader
  bit bus_busy;
  bit reader_on;
  bit reader_stopped[NumRings];
  int unsigned poll_cycles = 4096;
  int unsigned error_clears;

  // Error injection, one burst per ring when armed
  bit inject[NumRings];
  int unsigned injected[NumRings];

  // Figures read at the end
  bit [31:0] drops_read[NumRings];
  bit [31:0] failed_read[NumRings];
  bit [31:0] heart_rate_read;
  bit [31:0] event_drops_read;
  bit [31:0] truncated_read;
  int unsigned soft_resets;
  int unsigned snippet_holds;

  // Beat ring moved in mid-traffic, and the first write burst that may use its new place
  bit [31:0] moved_base = 32'h0001_8FC0;
  int unsigned moved_size = 3;
  bit [31:0] old_base;
  int unsigned old_size;
  bit moved;
  int unsigned moved_burst;
  int unsigned moves_refused;
  int unsigned busy_polls;
  int unsigned records_at_move;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory,
               rbl_scoreboard scoreboard, records_e kind, int unsigned bpm = 60);
    super.new(tb, apb, memory, scoreboard);
    this.kind = kind;
    this.bpm  = bpm;
    records   = scoreboard.record_checker;
    case (kind)
      RecordsPauseModel: name = "events_pause_model";
      RecordsPausePlain: name = "events_pause_plain";
      RecordsPauseNone: name = "events_pause_none";
      RecordsRuns: name = "events_runs";
      RecordsBigeminy: name = "events_bigeminy";
      RecordsRate: name = $sformatf("events_rate_%0d", bpm);
      RecordsRandom: name = "records_random";
      RecordsSnippetStall: name = "snippet_stall";
      RecordsSnippetOvertaken: name = "snippet_overtaken";
      RecordsBusy: name = "records_busy";
      RecordsShort: name = "events_short";
      default: name = "snippet_rr240";
    endcase
  endfunction

  // Test of a name, or null
  static function rbl_test_records create(string name, virtual rbl_tb_if tb, rbl_apb_driver apb,
                                          rbl_axi_memory memory, rbl_scoreboard scoreboard);
    rbl_test_records test;
    records_e kind;
    int unsigned bpm = 60;
    case (name)
      "events_pause_model": kind = RecordsPauseModel;
      "events_pause_plain": kind = RecordsPausePlain;
      "events_pause_none": kind = RecordsPauseNone;
      "events_runs": kind = RecordsRuns;
      "events_bigeminy": kind = RecordsBigeminy;
      "records_random": kind = RecordsRandom;
      "snippet_stall": kind = RecordsSnippetStall;
      "snippet_overtaken": kind = RecordsSnippetOvertaken;
      "records_busy": kind = RecordsBusy;
      "snippet_rr240": kind = RecordsFast;
      "events_short": kind = RecordsShort;
      default: begin
        if ($sscanf(name, "events_rate_%d", bpm) != 1) return null;
        kind = RecordsRate;
      end
    endcase
    test = new(tb, apb, memory, scoreboard, kind, bpm);
    return test;
  endfunction

  // Shortest learning length whose settled ticks still hold a beat of the script at its RR
  function int unsigned script_learn_ticks();
    case (kind)
      RecordsRuns, RecordsBigeminy, RecordsSnippetStall, RecordsBusy, RecordsFast, RecordsShort: return 680;
      RecordsRate: return bpm <= 30 ? 2330 : bpm <= 60 ? 1340 : bpm <= 120 ? 840 : 680;
      default: return 800;
    endcase
  endfunction

  // Beats at a fixed RR from a pattern of N and V letters, after normal beats at that RR in the learning ticks
  function void add_pattern(string pattern, real rr);
    real at = apexes.size() > 0 ? apexes[$] + rr : first_beat;
    if (apexes.size() == 0)
      for (real warm = first_beat - rr; warm > 0.3; warm -= rr) warm_up.push_front(warm);
    foreach (pattern[i]) begin
      apexes.push_back(at);
      kinds.push_back(
          pattern[i] == "V" ? rbl_ecg_source::BeatVentricular : rbl_ecg_source::BeatNormal);
      at += rr;
    end
  endfunction

  virtual function void configure();
    rbl_rhythm_images::fixed_morphology(ecg);

    learn_ticks = script_learn_ticks();
    first_detected = 2.65 - learn_shift();
    first_beat = 2.15 - learn_shift();
    case (kind)
      // Beats before the learning ticks end are never reported, so every script starts after them
      RecordsPauseModel, RecordsPausePlain, RecordsPauseNone: begin
        pause_ticks = 500;
        add_pattern("NNNN", 0.3);
        apexes.push_back(apexes[$] + 1.3);
        kinds.push_back(rbl_ecg_source::BeatNormal);
        seconds = apexes[3] + 0.9;
      end
      RecordsRuns: begin
        first_beat = first_detected;
        add_pattern("NVVNVVVNVVVVNN", 0.25);
        seconds = apexes[$] + 0.4;
      end
      RecordsBigeminy: begin
        first_beat = first_detected;
        add_pattern("NVNVNVNVNNN", 0.25);
        seconds = apexes[$] + 0.4;
      end

      // A bigeminy pattern of four, a couplet and a heart-rate event on every beat, then a pause
      RecordsShort: begin
        first_beat = first_detected;
        pause_ticks = 500;
        heart_rate_interval = 1;
        run_length = 2;
        bigeminy_length = 4;
        add_pattern("NVNVVN", 0.25);
        apexes.push_back(apexes[$] + 1.3);
        kinds.push_back(rbl_ecg_source::BeatNormal);
        seconds = apexes[$-1] + 0.8;
      end
      RecordsRate: begin
        real rr = 60.0 / bpm;
        int unsigned count = bpm <= 60 ? 3 : bpm <= 120 ? 5 : 8;
        string pattern = "";
        first_beat = first_detected;
        pause_ticks = 3000;
        heart_rate_interval = 1;
        repeat (count) pattern = {pattern, "N"};
        add_pattern(pattern, rr);
        seconds = apexes[$] + 0.4;
      end
      RecordsRandom: begin
        real at;
        string script = "";
        pause_ticks = 600;
        first_beat = first_detected;
        add_pattern("N", 0.4);
        at = apexes[$] + 0.4;
        heart_rate_interval = 2;
        snippet_policy = {16'd0, 8'd3, 3'd0, 5'b00100};

        // Random classes and RR, with a pause, then a ventricular run that a normal beat ends
        while (at < 6.2 - learn_shift()) begin
          bit pause = apexes.size() == 4 || (apexes.size() > 8 && ecg.uniform() < 0.1);
          bit run = apexes.size() >= 5 && apexes.size() <= 7;
          bit run_end = apexes.size() == 8;
          apexes.push_back(at);
          kinds.push_back(run || (!run_end && ecg.uniform() < 0.45) ?
                              rbl_ecg_source::BeatVentricular : rbl_ecg_source::BeatNormal);
          at += pause ? 0.9 : ecg.uniform(0.25, 0.35);
        end
        foreach (kinds[i])
        script = {
          script,
          kinds[i] == rbl_ecg_source::BeatVentricular ? "V" : "N",
          i + 1 < apexes.size() && apexes[i+1] - apexes[i] > 0.8 ? "-" : ""
        };
        $display("test %s: scripted beats %s, a dash for a pause", name, script);
        seconds = 6.6 - learn_shift();
        memory.set_stalls(20, 8);
      end
      RecordsSnippetStall: begin
        heart_rate_interval = 2;
        snippet_policy = {16'd0, 8'd1, 8'd0};
        ring_sizes[2] = 3;
        add_pattern("NNVNNVNNNVNN", 0.24);
        seconds = apexes[$] + 0.4;
      end
      RecordsSnippetOvertaken: begin
        first_beat = first_detected;
        snippet_policy = {16'd0, 8'd1, 8'd0};
        pause_ticks = 3000;
        add_pattern("NNN", 0.3);
        seconds = apexes[$] + 4.7;
      end
      RecordsBusy: begin
        heart_rate_interval = 1;
        snippet_policy = {16'd0, 8'd1, 8'd0};
        ring_sizes = '{4, 3, 2};
        if (short_form) begin
          add_pattern("NVVVNVNVNN", 0.24);
          seconds = first_beat + 2.2;
        end else begin
          add_pattern("NVVVNVNVNNVVNN", 0.24);
          seconds = apexes[$] + 0.3;
        end
        memory.set_stalls(30, 12);
      end
      default: begin
        heart_rate_interval = 4;
        snippet_policy = {16'd0, 8'd1, 8'd0};
        add_pattern("NNVNNNVVNNNNVN", 0.24);
        seconds = apexes[$] + 0.4;
        memory.set_stalls(25, 10);
      end
    endcase
    begin
      real all_apexes[$] = {warm_up, apexes};
      rbl_ecg_source::beat_class_e all_kinds[$] = kinds;
      foreach (warm_up[i]) all_kinds.push_front(rbl_ecg_source::BeatNormal);
      check_learning(all_apexes);
      script_beats(all_apexes, all_kinds);
    end
  endfunction

  // Rhythm and snippet fields with their model mirrors
  task write_field(string field, bit [31:0] value);
    bit error;
    apb.write_register(field, value, error);
    if (error) scoreboard.fail("apb", $sformatf("write of 0x%08x to %s refused", value, field));
    case (field)
      "EVENT_ENABLE": records.rhythm.set_event_enable(value);
      "HEART_RATE_INTERVAL": records.rhythm.set_heart_rate_interval(value);
      "RUN_LENGTH": records.rhythm.set_run_length(value);
      "BIGEMINY_LENGTH": records.rhythm.set_bigeminy_length(value);
      "SNIPPET_POLICY": records.snippet.set_policy(value);
      "SNIPPET_REQUEST": if (value[0]) records.snippet.set_request();
      default: ;
    endcase
  endtask

  task read_field(string field, output bit [31:0] value);
    bit error;
    logic [31:0] data;
    apb.read_register(field, data, error);
    if (error) scoreboard.fail("apb", $sformatf("read of %s refused", field));
    value = data;
  endtask

  // Rings, rhythm fields and the snippet policy after a hard reset
  virtual task setup();
    super.setup();
    write_register("PAUSE", pause_ticks);
    for (int r = 1; r < NumRings; r++) begin
      enable_ring(r, ring_bases[r], ring_sizes[r]);
      records.ring_enabled(r);
    end
    if (ring_sizes[0] != ring_size) begin
      enable_ring(0, ring_bases[0], ring_sizes[0]);
      records.ring_enabled(0);
    end
    write_field("HEART_RATE_INTERVAL", heart_rate_interval);
    write_field("RUN_LENGTH", run_length);
    write_field("BIGEMINY_LENGTH", bigeminy_length);
    write_field("EVENT_ENABLE", 32'h1F);
    write_field("SNIPPET_POLICY", snippet_policy);
    $display(
        "test %s: rings of %0d, %0d and %0d records, heart-rate interval %0d, run length %0d, bigeminy length %0d, snippet policy 0x%04x",
        name, ring_sizes[0], ring_sizes[1], ring_sizes[2], heart_rate_interval, run_length,
        bigeminy_length, snippet_policy);
    fork
      reader();
      injector();
    join_none
  endtask

  // Software: check what each head move published, free the slots and clear the error register
  task poll();
    logic [31:0] value;
    for (int r = 0; r < NumRings; r++) begin
      apb.get_register("RING_HEAD", value, r);
      if (r > 0) scoreboard.check_head(r, value[15:0]);
      if (!reader_stopped[r] && (r > 0 || ring_sizes[0] != ring_size))
        write_register("RING_TAIL", value[15:0], r);
      apb.get_register("RING_ERROR", value, r);
      if (value[31]) begin
        write_register("RING_ERROR", 32'h8000_0000, r);
        error_clears++;
      end
    end
  endtask

  task reader();
    reader_on = 1;
    forever begin
      wait_cycles(poll_cycles);
      if (!reader_on) continue;
      lock();
      poll();
      unlock();
    end
  endtask

  // Arm an error response on the next address burst of a ring
  task injector();
    forever begin
      // Watch every cycle only while an error is armed, to keep the bench fast
      if (!(inject[0] || inject[1] || inject[2])) begin
        wait_cycles(256);
        continue;
      end
      @(negedge tb.clk_i);
      #1ns;
      if (memory.vif.req.aw_valid && memory.vif.rsp.aw_ready)
        for (int r = 0; r < NumRings; r++)
        if (inject[r] && scoreboard.rings[r].slot_of(memory.vif.req.aw.addr) >= 0) begin
          memory.write_error_burst[memory.write_bursts] = 1;
          inject[r] = 0;
          injected[r]++;
          $display("test %s: error response armed on %s burst at 0x%08x", name,
                   scoreboard.rings[r].name, memory.vif.req.aw.addr);
        end
    end
  endtask

  // APB ownership between the software reader and the test steps
  task lock();
    forever begin
      if (!bus_busy) begin
        bus_busy = 1;
        break;
      end
      wait (!bus_busy);
    end
  endtask

  function void unlock();
    bus_busy = 0;
  endfunction

  // Load a model under the bus lock
  task load(rbl_image_builder builder);
    load_reason_e expected;
    lock();
    load_model(builder, 1, 0, expected);
    unlock();
  endtask

  task wait_until(real time_s);
    while (ecg_time() < time_s) #1ms;
  endtask

  // Wait a number of clock cycles by time, not by edges
  task wait_cycles(longint cycles);
    #(122.07 * cycles);
  endtask

  // Hold WREADY low for a number of cycles
  task hold_w(int unsigned cycles);
    int unsigned saved = memory.w_stall;
    memory.w_stall = 100;
    wait_cycles(cycles);
    memory.w_stall = saved;
  endtask

  // Wait until the memory owes W beats to a snippet burst
  task wait_snippet_burst(longint limit_cycles = 4000000);
    longint stop = tb.cycle + limit_cycles;
    while (tb.cycle < stop && !(memory.vif.req.w_valid && memory.aw_queue.size() > 0 &&
                                scoreboard.rings[2].slot_of(
        memory.aw_queue[0].ax.addr
    ) >= 0))
      wait_cycles(4);
    if (tb.cycle >= stop) scoreboard.fail("test", "no snippet burst to wait for");
  endtask

  // A soft reset in the middle of a snippet burst
  task soft_reset_in_snippet();
    wait_snippet_burst();
    lock();
    $display("test %s: soft reset with a snippet burst in flight at cycle %0d", name, tb.cycle);
    apb.soft_reset(1);
    soft_resets++;
    unlock();
  endtask

  // Disable the beat ring with a record held on the bus, try to move it while BUSY reads 1, wait for BUSY 0,
  // then move and enable it
  task move_beat_ring(real limit_s);
    rbl_ring_model model = scoreboard.rings[0];
    int unsigned saved_w = memory.w_stall;
    int unsigned saved_b = memory.b_stall;
    longint stop;
    logic [31:0] value;
    bit admitted = 0;
    bit error;

    // Hold the next admitted beat record on the bus
    fork
      begin
        fork
          begin
            @(scoreboard.beat_admitted);
            admitted = 1;
          end
          wait_until(limit_s);
        join_any
        disable fork;
      end
    join
    if (!admitted) begin
      scoreboard.fail("ring move", "no beat record admitted to hold on the bus");
      return;
    end
    memory.w_stall = 100;
    memory.b_stall = 100;
    lock();
    old_base = ring_bases[0];
    old_size = ring_sizes[0];
    $display("test %s: WREADY and BVALID held with %0d beat records admitted and unpublished at cycle %0d", name,
             model.written.size(), tb.cycle);

    // Clear ENABLE and try the move while the record is in flight
    apb.write_register("RING_CTRL", 0, error, 0);
    model.disable_ring();
    if (error) scoreboard.fail("ring move", "RING_CTRL write of 0 refused");
    apb.read_register("RING_CTRL", value, error, 0);
    $display("test %s: RING_CTRL reads 0x%08x with %0d beat records unpublished", name, value, model.written.size());
    if (value[1] != (model.written.size() > 0))
      scoreboard.fail("ring move", $sformatf("RING_CTRL reads 0x%08x with %0d admitted beat records unpublished", value,
                                             model.written.size()));
    apb.write_register("RING_BASE", moved_base, error, 0);
    if (error) moves_refused++;
    else scoreboard.fail("ring move", $sformatf("RING_BASE write of 0x%08x accepted with %0d beat records unpublished",
                                                moved_base, model.written.size()));
    apb.write_register("RING_SIZE", moved_size, error, 0);
    if (error) moves_refused++;
    else scoreboard.fail("ring move", $sformatf("RING_SIZE write of %0d accepted with %0d beat records unpublished",
                                                moved_size, model.written.size()));

    // Release the bus and poll until BUSY falls, clearing RING_ERROR when it is set
    memory.w_stall = saved_w;
    memory.b_stall = saved_b;
    stop = tb.cycle + 400000;
    do begin
      apb.read_register("RING_CTRL", value, error, 0);
      busy_polls++;
      if (value[1]) begin
        logic [31:0] latched;
        apb.read_register("RING_ERROR", latched, error, 0);
        if (latched[31]) begin
          write_register("RING_ERROR", 32'h8000_0000, 0);
          error_clears++;
        end
      end
    end while (value[1] && tb.cycle < stop);
    $display("test %s: BUSY read 0 after %0d polls at cycle %0d, RING_HEAD at %0d, %0d beat records unpublished", name,
             busy_polls, tb.cycle, model.head, model.written.size());
    if (value[1]) scoreboard.fail("ring move", "BUSY still 1 400,000 cycles after the bus was released");

    // Move the ring and enable it
    moved_burst = memory.write_bursts;
    apb.write_register("RING_BASE", moved_base, error, 0);
    if (error) scoreboard.fail("ring move", "RING_BASE write refused after BUSY read 0");
    apb.write_register("RING_SIZE", moved_size, error, 0);
    if (error) scoreboard.fail("ring move", "RING_SIZE write refused after BUSY read 0");
    write_register("RING_CTRL", 1, 0);
    ring_bases[0] = moved_base;
    ring_sizes[0] = moved_size;
    model.enable(moved_base, moved_size);
    memory.fill(moved_base, moved_size * model.record_words, 32'hDEAD_BEEF);
    records.ring_enabled(0);
    records_at_move = scoreboard.records;
    moved = 1;
    $display("test %s: beat ring moved from 0x%08x (%0d slots) to 0x%08x (%0d slots) at cycle %0d", name, old_base,
             old_size, moved_base, moved_size, tb.cycle);
    unlock();
  endtask

  function bit in_ring(bit [31:0] address, bit [31:0] base, int unsigned size, int unsigned words);
    return address >= base && longint'(address) < longint'(base) + longint'(size) * words * 4;
  endfunction

  // Every data beat written lies in a ring, and the beat ring's old place is never written after the move
  function bit check_write_places();
    int unsigned outside = 0;
    int unsigned old_place = 0;
    int unsigned new_place = 0;
    foreach (memory.write_log[i]) begin
      rbl_axi_memory::write_beat_t beat = memory.write_log[i];
      bit [31:0] address = beat.addr;
      bit place;
      if (beat.strb == 4'h0) continue;
      place = in_ring(address, ring_bases[1], ring_sizes[1], EventRecordWords) ||
          in_ring(address, ring_bases[2], ring_sizes[2], rbl_snippet_model::Words);
      if (beat.burst < moved_burst && in_ring(address, old_base, old_size, BeatRecordWords)) place = 1;
      if (beat.burst >= moved_burst && in_ring(address, moved_base, moved_size, BeatRecordWords)) begin
        place = 1;
        new_place++;
      end
      if (beat.burst >= moved_burst && in_ring(address, old_base, old_size, BeatRecordWords)) old_place++;
      if (!place) begin
        outside++;
        if (outside <= 5)
          $display("test %s: write burst %0d wrote 0x%08x at 0x%08x, outside every ring", name, beat.burst,
                   beat.data, address);
      end
    end
    $display("test %s: %0d beats written in the moved beat ring, %0d in its old place after the move, %0d outside every ring",
             name, new_place, old_place, outside);
    return outside == 0 && old_place == 0 && new_place > 0;
  endfunction

  virtual task scenario();
    case (kind)
      RecordsPauseModel: load(rbl_rhythm_images::ventricular(16'h0501, 1));
      RecordsPausePlain: load(rbl_rhythm_images::ventricular(16'h0502, 0));
      RecordsPauseNone: ;
      RecordsRate: load(rbl_rhythm_images::ventricular(16'h0503, 0));
      default:
      load(rbl_rhythm_images::ventricular(16'h0504, kind == RecordsRandom || kind == RecordsFast || kind == RecordsShort));
    endcase
    set_run(1);
    fork
      run_for(seconds);
      actions();
    join
    settle();
  endtask

  // Mid-run actions of each test
  task actions();
    case (kind)
      RecordsRandom: begin
        wait_until(first_beat + 1.0);
        lock();
        write_field("SNIPPET_REQUEST", 1);
        unlock();
        wait_until(first_beat + 2.5);
        lock();
        write_field("EVENT_ENABLE", 32'h1B);
        unlock();
        wait_until(first_beat + 3.2);
        lock();
        write_field("EVENT_ENABLE", 32'h1F);
        write_field("SNIPPET_REQUEST", 1);
        unlock();
      end
      RecordsSnippetStall: begin
        wait_until(first_beat + 0.5);
        repeat (3) begin
          int unsigned cycles = $urandom_range(800, 200);
          wait_snippet_burst();
          $display("test %s: WREADY low for %0d cycles in a snippet burst at cycle %0d", name, cycles,
                   tb.cycle);
          hold_w(cycles);
          snippet_holds++;
          wait_cycles(200000);
        end
        wait_until(first_beat + 1.25);
        reader_stopped[2] = 1;
        $display("test %s: software stops reading the snippet ring", name);
        wait_until(first_beat + 2.2);
        reader_stopped[2] = 0;
        $display("test %s: software reads the snippet ring again", name);
      end
      RecordsSnippetOvertaken: begin
        wait_until(apexes[2] + 0.05);
        $display("test %s: WREADY low for 4.3 s from %.3f s", name, ecg_time());
        hold_w(4300 * 8192);
      end
      RecordsBusy: begin
        real stop_reading = short_form ? 0.7 : 0.8;
        wait_until(first_beat + 0.3);
        for (int r = 0; r < NumRings; r++) inject[r] = 1;
        if (short_form) move_beat_ring(first_beat + 1.2);
        wait_until(first_beat + stop_reading);
        reader_stopped = '{1, 1, 1};
        $display("test %s: software stops reading every ring", name);
        wait_until(first_beat + stop_reading + 1.0);
        reader_stopped = '{0, 0, 0};
        $display("test %s: software reads again", name);
        wait_until(first_beat + (short_form ? 1.8 : 2.5));
        soft_reset_in_snippet();
      end
      default: ;
    endcase
  endtask

  // Let the writes finish, read the last heads and the counters
  task settle();
    bit [31:0] value;
    wait_cycles(3 * poll_cycles);
    lock();
    reader_on = 0;
    reader_stopped = '{0, 0, 0};
    poll();
    wait_cycles(20000);
    poll();
    for (int r = 0; r < NumRings; r++) begin
      apb.get_register("RING_DROPS", drops_read[r], r);
      apb.get_register("RING_FAILED", failed_read[r], r);
    end
    read_field("HEART_RATE", heart_rate_read);
    read_field("EVENT_DROPS", event_drops_read);
    read_field("SNIPPET_TRUNCATED", truncated_read);
    unlock();
  endtask

  // Published events of one kind
  function int unsigned published(event_kind_e event_kind);
    return records.kinds_published[event_kind];
  endfunction

  function bit expect_count(string what, int unsigned got, int unsigned low, int unsigned high);
    if (got >= low && got <= high) return 1;
    $display("test %s: %0d %s, expected %0d to %0d", name, got, what, low, high);
    return 0;
  endfunction

  function int unsigned ventricular_records();
    int unsigned count = 0;
    foreach (records.classes[i]) if (records.classes[i].class_id == 2 && !records.classes[i].no_model) count++;
    return count;
  endfunction

  // Scripted kinds against the classes the model gave
  function bit classes_match();
    int unsigned wrong = 0;
    foreach (records.classes[i]) begin
      int  nearest = -1;
      real at = (records.classes[i].tick - scoreboard.signal.path_delay_ticks) / 1000.0;
      foreach (apexes[k])
      if (nearest < 0 || (apexes[k] - at) * (apexes[k] - at) < (apexes[nearest] - at) * (apexes[nearest] - at))
        nearest = k;
      if (nearest < 0 || records.classes[i].no_model) continue;

      // A fiducial far from every scripted apex is the detector's choice, not a class error
      if ((apexes[nearest] - at) * (apexes[nearest] - at) > 0.06 * 0.06) begin
        $display("test %s: beat %0d is %.3f s from the nearest scripted apex", name,
                 records.classes[i].tick, apexes[nearest] - at);
        continue;
      end
      if ((kinds[nearest] == rbl_ecg_source::BeatVentricular) != (records.classes[i].class_id == 2)) begin
        wrong++;
        $display("test %s: beat %0d near the %s beat at %.3f s has class %0d", name,
                 records.classes[i].tick,
                 kinds[nearest] == rbl_ecg_source::BeatVentricular ? "ventricular" : "normal",
                 apexes[nearest], records.classes[i].class_id);
      end
    end
    return wrong == 0;
  endfunction

  virtual function bit extra_checks();
    bit ok = 1;
    int unsigned expected_pauses;

    // Every record produced is published, dropped or failed
    for (int r = 1; r < NumRings; r++) begin
      int unsigned unpublished = scoreboard.rings[r].produced_records.num();
      records.check_counts(r, drops_read[r], failed_read[r]);
      if (unpublished != drops_read[r] + failed_read[r]) begin
        $display(
            "test %s: %s ring has %0d records unaccounted for: %0d unpublished, RING_DROPS %0d, RING_FAILED %0d",
            name, scoreboard.rings[r].name, unpublished - drops_read[r] - failed_read[r],
            unpublished, drops_read[r], failed_read[r]);
        ok = 0;
      end
      if (failed_read[r] != records.failed[r]) begin
        $display("test %s: %s ring RING_FAILED %0d, %0d failed records published", name,
                 scoreboard.rings[r].name, failed_read[r], records.failed[r]);
        ok = 0;
      end
    end
    if (heart_rate_read[15:0] != records.rhythm.heart_rate || event_drops_read[15:0] != records.rhythm.drops) begin
      $display("test %s: HEART_RATE %0d, EVENT_DROPS %0d, model %0d and %0d", name,
               heart_rate_read[15:0], event_drops_read[15:0], records.rhythm.heart_rate,
               records.rhythm.drops);
      ok = 0;
    end
    if (truncated_read[15:0] != records.truncated) begin
      $display("test %s: SNIPPET_TRUNCATED %0d, %0d truncated snippets published", name,
               truncated_read[15:0], records.truncated);
      ok = 0;
    end
    if (scoreboard.beat.slot_overflows != 0) begin
      $display("test %s: %0d slot overflows", name, scoreboard.beat.slot_overflows);
      ok = 0;
    end
    if (!classes_match()) ok = 0;
    $display(
        "test %s: %0d events and %0d snippets published, %0d pause beats, %0d soft resets, %0d error clears",
        name, records.published[1], records.published[2], scoreboard.pause_beats, soft_resets,
        error_clears);

    case (kind)
      RecordsPauseModel, RecordsPausePlain, RecordsPauseNone: begin
        ok &= expect_count("pause beat records", scoreboard.pause_beats, 1, 1);
        ok &= expect_count("pause events", published(EventPause), 1, 1);
        ok &= expect_count("beat records", scoreboard.beats, 1, 5);
      end
      RecordsRuns: begin
        int unsigned wanted[3] = '{2, run_length, run_length + 1};
        $display("test %s: runs ended with lengths %p", name, records.rhythm.runs_ended);

        // A couplet, a run of the register length and one beat longer, each ended by a normal beat
        foreach (wanted[i]) begin
          int found[$] = records.rhythm.runs_ended.find_index(x) with (x == wanted[i]);
          ok &= expect_count($sformatf("runs of %0d beats", wanted[i]), found.size(), 1, 1);
        end
        ok &= expect_count("ventricular run events", published(EventVentricularRun), 4, 4);
        ok &= expect_count(
            "ventricular run events expected", records.rhythm.due_events[EventVentricularRun], 4, 4
        );
      end
      RecordsShort: begin
        ok &= expect_count("pause beat records", scoreboard.pause_beats, 1, 1);
        ok &= expect_count("pause events", published(EventPause), 1, 1);
        ok &= expect_count("ventricular run events", published(EventVentricularRun), 2, 2);
        ok &= expect_count("bigeminy events", published(EventBigeminy), 2, 2);
        ok &= expect_count("ventricular run events expected", records.rhythm.due_events[EventVentricularRun], 2, 2);
        ok &= expect_count("bigeminy events expected", records.rhythm.due_events[EventBigeminy], 2, 2);
        ok &= expect_count("heart-rate events", published(EventHeartRate), 1, scoreboard.beats);
      end
      RecordsBigeminy: begin
        ok &= expect_count("bigeminy events", published(EventBigeminy), 2, 2);
        ok &= expect_count(
            "bigeminy events expected", records.rhythm.due_events[EventBigeminy], 2, 2
        );
      end
      RecordsRate: begin
        int unsigned target = 16 * bpm;
        ok &= expect_count(
            "heart-rate events", published(EventHeartRate), apexes.size() - 1, apexes.size()
        );
        ok &= expect_count("heart-rate events against beat records", published(EventHeartRate),
                           scoreboard.beats, scoreboard.beats);
        ok &= expect_count(
            "HEART_RATE in 1/16 bpm",
            heart_rate_read[15:0],
            target - target / 100 - 1,
            target + target / 100 + 1
        );
      end
      RecordsRandom: begin
        ok &= expect_count("snippets published", records.published[2], 6, 1000);
        ok &= expect_count("events published", records.published[1], 5, 1000);
        ok &= expect_count("pause events", published(EventPause), 1, 1000);
        ok &= expect_count("ventricular beat records", ventricular_records(), 3, 1000);
        begin
          int long_runs[$] = records.rhythm.runs_ended.find_index(x) with (x >= run_length);
          ok &= expect_count("ended runs of RUN_LENGTH or more", long_runs.size(), 1, 1000);
        end
      end
      RecordsSnippetStall: begin
        ok &= expect_count("WREADY holds in a snippet burst", snippet_holds, 3, 3);
        ok &= expect_count("snippets published", records.published[2], 5, 1000);
        ok &= expect_count("snippet drops", drops_read[2], 1, 1000);
      end
      RecordsSnippetOvertaken: begin
        ok &= expect_count("truncated snippets", records.truncated, 1, 2);
        ok &= expect_count("snippets published", records.published[2], 2, 1000);
      end
      RecordsBusy: begin
        for (int r = 0; r < NumRings; r++) begin
          ok &= expect_count($sformatf("errors armed on ring %0d", r), injected[r], 1, 1);
          ok &= expect_count($sformatf("drops on ring %0d", r), drops_read[r], 1, 100000);
        end
        ok &= expect_count("failed events", records.failed[1], 1, 1);
        ok &= expect_count("failed snippets", records.failed[2], 1, 1);
        ok &= expect_count("soft resets", soft_resets, 1, 1);
        ok &= expect_count("zero-strobe beats", memory.zero_strobe_beats, 0, 100000);
        if (short_form) begin
          $display("test %s: beat ring move refused %0d times, %0d BUSY polls, %0d beat records published after the move",
                   name, moves_refused, busy_polls, scoreboard.records - records_at_move);
          ok &= expect_count("ring moves", moved, 1, 1);
          ok &= expect_count("refused base and size writes while BUSY", moves_refused, 2, 2);
          ok &= expect_count("beat records published after the move", scoreboard.records - records_at_move, 1, 1000);
          ok &= check_write_places();
        end
      end
      // The short reset record needs a snippet after the reset, which its own class checks, rather than eight
      default: ok &= expect_count("snippets published", records.published[2], short_form ? 1 : 8, 1000);
    endcase
    return ok;
  endfunction

endclass
