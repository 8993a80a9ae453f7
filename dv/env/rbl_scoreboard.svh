// Top-level scoreboard

class rbl_scoreboard;

  rbl_signal_model signal;
  rbl_beat_model beat;
  rbl_ring_model rings[NumRings];
  rbl_axi_memory memory;
  rbl_record_checker record_checker;
  rbl_pacer_checker pacer_checker;
  rbl_access_model access;

  // Results
  int unsigned errors;
  int unsigned printed[string];
  int unsigned print_limit = 10;
  longint progress_cycle;

  // Counts
  int unsigned conds;
  int unsigned ticks;
  int unsigned fiducials;
  int unsigned allocations;
  int unsigned posts;
  int unsigned posts_past_count;
  int unsigned verdicts;
  int unsigned beats;
  int unsigned records;
  int unsigned search_back_beats;
  int unsigned pause_beats;
  int unsigned loads_accepted;
  int unsigned loads_rejected;
  int unsigned clears;
  int unsigned hard_resets;
  load_reason_e last_reason;

  // Tick work state
  longint work_tick = -1;
  longint clear_cycle = -1;
  bit awaiting_alloc;
  longint cycle;

  // Verdict latency from the last post of the beat
  longint last_post_cycle[DefaultCfg.Slots];
  int unsigned latency_max;
  int unsigned latency_count;
  longint latency_sum;
  bit print_latency = 1;

  // Wakes tests that wait for an allocation or a beat record admitted to its ring
  event allocated;
  event beat_admitted;

  // Latest tick bus strobe, for reads that must fall between two ticks
  event ticked;
  tick_t last_tick;
  bit tick_since_reset;

  // R-sync rising edges, in cycles
  longint rsync_cycles[$];

  // Fiducial order bookkeeping
  tick_t fiducial_ticks[$];
  tick_t verdict_ticks[$];
  tick_t record_ticks[$];

  function new(rbl_axi_memory memory);
    this.memory = memory;
    signal = new();
    beat = new();
    rings[0] = new("beats", BeatRecordWords);
    rings[1] = new("events", EventRecordWords);
    rings[2] = new("snippets", rbl_snippet_model::Words);
    record_checker = new(this, memory, beat.lifting);
    pacer_checker = new(this);
    access = new();
    access.memory = memory;
  endfunction

  // Report one mismatch as a short case
  function void fail(string category, string message);
    errors++;
    if (!printed.exists(category)) printed[category] = 0;
    printed[category]++;
    if (printed[category] <= print_limit) $display("%0t MISMATCH %s: %s", $time, category, message);
    else if (printed[category] == print_limit + 1) $display("%0t MISMATCH %s: further mismatches not printed", $time, category);
  endfunction

  function void advance();
    progress_cycle = cycle;
  endfunction

  // Reset of the whole block
  function void hard_reset();
    hard_resets++;
    signal.reset(0);
    beat.reset(1);
    record_checker.hard_reset();
    foreach (rings[r]) begin
      rings[r].disable_ring();
      rings[r].restart();
    end
    work_tick = -1;
    awaiting_alloc = 0;
    tick_since_reset = 0;
    forget_beats_in_flight();
    access.hard_reset();
  endfunction

  // Soft reset clear pulse
  function void soft_clear();
    clears++;
    clear_cycle = cycle;
    signal.reset(1);
    beat.abort_load();
    beat.reset(0);
    record_checker.soft_clear(cycle);
    access.clear(cycle);
    take_access_problems();
    work_tick = -1;
    awaiting_alloc = 0;
    tick_since_reset = 0;
    forget_beats_in_flight();

    // Unpublished records are dropped, though a completed one can still be published
    foreach (rings[r]) begin
      while (rings[r].written.size() > 0) rings[r].orphans.push_back(rings[r].written.pop_front());
      rings[r].next = rings[r].head;
    end
  endfunction

  // Beats cut by a reset leave no verdict or record
  function void forget_beats_in_flight();
    while (fiducial_ticks.size() > record_ticks.size()) void'(fiducial_ticks.pop_back());
    while (verdict_ticks.size() > record_ticks.size()) void'(verdict_ticks.pop_back());
  endfunction

  // Signal path
  function void check_cond(cond_sample_t got);
    cond_sample_t expected;
    conds++;
    if (signal.cond_queue.size() == 0) begin
      fail("cond", $sformatf("unexpected conditioned sample at tick %0d", got.index));
      return;
    end
    expected = signal.cond_queue.pop_front();
    if (got != expected)
      fail("cond", $sformatf("tick %0d: expected samples %0d/%0d/%0d beat %0d/%0d/%0d sat %b, got %0d/%0d/%0d beat %0d/%0d/%0d sat %b at tick %0d",
           expected.index, expected.sample[0], expected.sample[1], expected.sample[2], expected.beat_sample[0],
           expected.beat_sample[1], expected.beat_sample[2], expected.saturated, got.sample[0], got.sample[1],
           got.sample[2], got.beat_sample[0], got.beat_sample[1], got.beat_sample[2], got.saturated, got.index));
  endfunction

  function void check_tick(tick_bus_t got);
    tick_bus_t expected;
    ticks++;
    advance();
    if (signal.tick_queue.size() == 0) fail("tick", $sformatf("unexpected tick bus entry %0d", got.index));
    else begin
      expected = signal.tick_queue.pop_front();
      if (got != expected)
        fail("tick", $sformatf("tick %0d: expected beat samples %0d/%0d/%0d quality %03x, got tick %0d beat samples %0d/%0d/%0d quality %03x",
             expected.index, expected.beat_sample[0], expected.beat_sample[1], expected.beat_sample[2], expected.quality,
             got.index, got.beat_sample[0], got.beat_sample[1], got.beat_sample[2], got.quality));
    end

    // The beat path runs on the tick bus as the block saw it
    beat.tick_bus(got);
    last_tick = got.index;
    tick_since_reset = 1;
    ->ticked;
  endfunction

  function void check_fiducial(fiducial_t got);
    fiducial_t expected;
    fiducials++;
    if (signal.fiducial_queue.size() == 0) fail("fiducial", $sformatf("unexpected fiducial at tick %0d", got.tick));
    else begin
      expected = signal.fiducial_queue.pop_front();
      if (got != expected)
        fail("fiducial", $sformatf("expected tick %0d fraction %0d sb%0d late%0d pacer%0d settling%0d, got tick %0d fraction %0d sb%0d late%0d pacer%0d settling%0d",
             expected.tick, int'(expected.fraction), expected.search_back, expected.late, expected.pacer, expected.settling,
             got.tick, int'(got.fraction), got.search_back, got.late, got.pacer, got.settling));
    end

    // Skip a fiducial presented with the clear, which the cleared tracker never takes
    if (cycle == clear_cycle) return;
    fiducial_ticks.push_back(got.tick);
    beat.fiducial(got);
  endfunction

  // Start the tracker's work of tick t at its lift-done strobe
  function void lift_done(tick_t t, tick_t watermark);
    int slot;
    finish_tick();
    slot = beat.begin_work(t, watermark);
    work_tick = t;
    if (slot >= 0) awaiting_alloc = 1;
    else beat.post_work();
  endfunction

  // Everything the previous work owed must have appeared
  function void finish_tick();
    if (awaiting_alloc) begin
      fail("alloc", $sformatf("no allocation in the work of tick %0d", work_tick));
      awaiting_alloc = 0;
      void'(beat.allocate());
      beat.post_work();
    end
    while (beat.posts.size() > 0 && beat.posts[0].tick < work_tick + 1 && work_tick >= 0) begin
      rbl_beat_model::expected_post_t item = beat.posts.pop_front();
      fail("post", $sformatf("missing post in the work of tick %0d: slot %0d feature %0d value %0d",
                             item.tick, item.post.slot, item.post.feature, item.post.value));
    end
    while (beat.problems.size() > 0) fail("beat model", beat.problems.pop_front());
  endfunction

  function void check_alloc(alloc_t got);
    alloc_t expected;
    allocations++;
    ->allocated;
    if (!awaiting_alloc) begin
      fail("alloc", $sformatf("unexpected allocation of slot %0d in the work of tick %0d", got.slot, work_tick));
      return;
    end
    awaiting_alloc = 0;
    expected = beat.allocate();
    if (got != expected)
      fail("alloc", $sformatf("fiducial %0d: expected slot %0d bank %0d model %0d, got slot %0d bank %0d model %0d",
           beat.slots[expected.slot].tick, expected.slot, expected.bank, expected.model_valid, got.slot, got.bank, got.model_valid));
    beat.post_work();
  endfunction

  function void check_post(post_t got);
    rbl_beat_model::expected_post_t item;
    int unsigned count;
    if (awaiting_alloc) fail("post", $sformatf("post of slot %0d feature %0d before the allocation of tick %0d", got.slot, got.feature, work_tick));
    if (!beat.slots[got.slot].busy) begin
      fail("post", $sformatf("post to free slot %0d feature %0d", got.slot, got.feature));
      return;
    end

    // Only descriptors below the bank's feature count are posted
    count = beat.banks[beat.slots[got.slot].bank].feature_count;
    if (got.feature >= count) begin
      posts_past_count++;
      fail("post", $sformatf("beat %0d: post of feature %0d, the model has %0d", beat.slots[got.slot].tick, got.feature, count));
      return;
    end
    posts++;
    last_post_cycle[got.slot] = cycle;
    if (beat.posts.size() == 0) begin
      fail("post", $sformatf("unexpected post in the work of tick %0d: slot %0d feature %0d value %0d", work_tick, got.slot, got.feature, got.value));
      return;
    end
    item = beat.posts.pop_front();
    if (got != item.post || item.tick != work_tick)
      fail("post", $sformatf("beat %0d: expected slot %0d feature %0d value %0d in tick %0d, got slot %0d feature %0d value %0d in tick %0d",
           beat.slots[item.post.slot].tick, item.post.slot, item.post.feature, item.post.value, item.tick,
           got.slot, got.feature, got.value, work_tick));
  endfunction

  function void check_verdict(verdict_t got);
    rbl_tree_model::result_t expected;
    string missing;
    int oldest;
    longint latency;
    verdicts++;
    advance();
    oldest = beat.oldest_without_verdict();
    if (oldest < 0 || oldest != got.slot) begin
      fail("verdict", $sformatf("verdict for slot %0d, oldest beat waiting is in slot %0d", got.slot, oldest));
      if (!beat.slots[got.slot].busy) return;
    end
    verdict_ticks.push_back(beat.slots[got.slot].tick);
    expected = beat.expected_verdict(got.slot, missing);
    if (missing != "") fail("verdict", $sformatf("beat %0d: %s", beat.slots[got.slot].tick, missing));
    if (got.class_id != expected.class_id || got.margin != expected.margin || got.version != expected.version ||
        got.no_model != expected.no_model || got.score[0] != expected.score[0] || got.score[1] != expected.score[1] ||
        got.score[2] != expected.score[2] || got.score[3] != expected.score[3] || got.score[4] != expected.score[4])
      fail("verdict", $sformatf("beat %0d: expected %s, got class %0d scores %0d/%0d/%0d/%0d/%0d margin %0d version %0d%s",
           beat.slots[got.slot].tick, rbl_tree_model::format(expected), got.class_id, got.score[0], got.score[1],
           got.score[2], got.score[3], got.score[4], got.margin, got.version, got.no_model ? " no-model" : ""));
    beat.take_verdict(got.slot, expected);

    // Cycles after the beat's last post
    if (expected.no_model) return;
    latency = cycle - last_post_cycle[got.slot];
    if (latency > latency_max) latency_max = latency;
    latency_count++;
    latency_sum += latency;
    if (print_latency)
      $display("%0t verdict of beat %0d (slot %0d, %0d node reads): %0d cycles after its last post", $time,
               beat.slots[got.slot].tick, got.slot, expected.reads, latency);
    if (latency > VerdictBudget)
      fail("latency", $sformatf("beat %0d: verdict %0d cycles after its last post, budget %0d", beat.slots[got.slot].tick, latency, VerdictBudget));
  endfunction

  function void check_beat(beat_t got);
    beat_t expected;
    bit [31:0] words[BeatRecordWords];
    rbl_ring_model::record_t record;
    beats++;
    if (beat.age.size() == 0) begin
      fail("beat", $sformatf("record of beat %0d with no beat in flight", got.tick));
      return;
    end
    if (!beat.record_ready(work_tick))
      fail("beat", $sformatf("record of beat %0d before it is complete (verdict %0d, post-RR %0d, work tick %0d)", got.tick,
           beat.slots[beat.age[0]].verdict_done, beat.slots[beat.age[0]].post_rr_done, work_tick));
    expected = beat.expected_beat(beat.age[0]);
    if (got != expected)
      fail("beat", $sformatf("expected %s, got %s", rbl_beat_model::format_beat(expected), rbl_beat_model::format_beat(got)));
    record_ticks.push_back(expected.tick);
    if (expected.search_back) search_back_beats++;
    if (expected.pause) pause_beats++;
    void'(beat.retire());

    // Records go to the beat ring
    rbl_ring_model::beat_words(expected, words);
    if (rings[0].offer(words, record)) ->beat_admitted;
    record_checker.beat_record(expected, beat.pre_fiducial, record.sequence_number, cycle);
  endfunction

  // Check the records that a head move published
  function void check_head(int unsigned ring, int unsigned head);
    rbl_ring_model model = rings[ring];
    if (ring != 0) begin
      record_checker.check_head(ring, head, cycle);
      return;
    end
    // Records admitted before ENABLE was cleared are still published, so follow the head while disabled too
    while (model.size > 0 && model.head != head) begin
      rbl_ring_model::record_t record;
      if (model.written.size() == 0 && !(model.orphans.size() > 0 && model.orphans[0].index == model.head)) begin
        fail("ring", $sformatf("%s head moved to %0d past the records written", model.name, head));
        model.head = head;
        return;
      end
      if (model.orphans.size() > 0 && model.orphans[0].index == model.head) record = model.orphans.pop_front();
      else record = model.written.pop_front();
      if (record.index != model.head)
        fail("ring", $sformatf("%s record %0d published at index %0d, expected %0d", model.name, record.sequence_number, model.head, record.index));
      if (!record_checker.take_failed(ring, model.head))
      for (int word = 0; word < model.record_words && word < BeatRecordWords; word++) begin
        bit [31:0] got = memory.read_word(model.address_of(model.head, word));
        if (got != record.words[word])
          fail("record", $sformatf("%s index %0d word %0d at 0x%08x: expected 0x%08x, got 0x%08x", model.name,
               model.head, word, model.address_of(model.head, word), record.words[word], got));
      end
      records++;
      model.head = (model.head + 1) % model.size;
    end
  endfunction

  // Register accesses against the access model
  function void check_access(apb_req_t request, apb_rsp_t response, logic [NumRings-1:0] error_valid,
                             logic [NumRings-1:0][RingIndexWidth-1:0] head);
    int unsigned unpublished[NumRings];
    foreach (rings[r]) unpublished[r] = rings[r].written.size();
    access.access(cycle, request, response, error_valid, head, unpublished);
    take_access_problems();
  endfunction

  function void access_step(bit load_pulse, bit load_result);
    access.step(cycle, load_pulse, load_result);
    take_access_problems();
  endfunction

  function void ring_head_moved(int unsigned ring, int unsigned head);
    access.head_moved(ring, cycle, head);
    take_access_problems();
  endfunction

  function void take_access_problems();
    while (access.problems.size() > 0) fail("apb", access.problems.pop_front());
  endfunction

  // Loads
  function void load_started();
    beat.begin_load();
  endfunction

  function void load_finished(bit accepted, load_reason_e reason, version_t pending_version);
    load_reason_e expected;
    expected = beat.end_load();
    last_reason = reason;
    if (accepted) loads_accepted++;
    else loads_rejected++;
    if (reason != expected || accepted != (expected == LoadOk))
      fail("load", $sformatf("expected %s, got %s (%s): %s", expected.name(), accepted ? "accepted" : "rejected",
           reason.name(), beat.candidate.detail));
    if (accepted && pending_version != beat.candidate.version)
      fail("load", $sformatf("pending version %0d, image version %0d", pending_version, beat.candidate.version));
    $display("%0t model load %s with reason %0d (%s), expected %s", $time, accepted ? "accepted" : "rejected",
             reason, reason.name(), expected.name());
  endfunction

  // Every fiducial has one verdict and one record, in fiducial order
  function void check_order();
    int unsigned in_flight = beat.age.size();
    for (int i = 0; i < verdict_ticks.size() && i < fiducial_ticks.size(); i++)
      if (verdict_ticks[i] != fiducial_ticks[i]) begin
        fail("order", $sformatf("verdict %0d is for beat %0d, fiducial %0d is %0d", i, verdict_ticks[i], i, fiducial_ticks[i]));
        break;
      end
    for (int i = 0; i < record_ticks.size() && i < fiducial_ticks.size(); i++)
      if (record_ticks[i] != fiducial_ticks[i]) begin
        fail("order", $sformatf("record %0d is for beat %0d, fiducial %0d is %0d", i, record_ticks[i], i, fiducial_ticks[i]));
        break;
      end
    if (record_ticks.size() + in_flight != fiducial_ticks.size())
      fail("order", $sformatf("%0d fiducials, %0d records and %0d beats in flight", fiducial_ticks.size(), record_ticks.size(), in_flight));
  endfunction

  // Status registers read between two ticks against the model after the last tick
  function void check_status(logic [31:0] joined, logic [31:0] late, logic [31:0] restores, bit read_error);
    logic [31:0] expected_joined = 32'(signal.qrs.joined_mask);
    logic [31:0] expected_late = 32'(signal.qrs.late_count);
    logic [31:0] expected_restores = {8'h0, signal.quality.restore_count[2], signal.quality.restore_count[1],
                                      signal.quality.restore_count[0]};

    // The model must stand at the design's last tick, or the comparison means nothing
    if (tick_since_reset && (signal.status_queue.size() == 0 || signal.status_queue[$].tick != last_tick)) begin
      fail("status", $sformatf("model not at the design's last tick %0d", last_tick));
      return;
    end
    $display("scoreboard: LEAD_JOINED %0x, RSYNC_LATE %0d, LEAD_RESTORES %06x, model %0x, %0d, %06x%s", joined, late,
             restores, expected_joined, expected_late, expected_restores,
             tick_since_reset ? $sformatf(" after tick %0d", last_tick) : " with no tick since the reset");
    if (read_error) fail("status", "pslverr on a status register read");
    if (joined != expected_joined) fail("status", $sformatf("LEAD_JOINED read %0x, model %0x", joined, expected_joined));
    if (late != expected_late) fail("status", $sformatf("RSYNC_LATE read %0d, model %0d", late, expected_late));
    if (restores != expected_restores)
      fail("status", $sformatf("LEAD_RESTORES read %06x, model %06x", restores, expected_restores));
  endfunction

  // Nothing the signal model expected may be left behind at the end
  function void check_leftovers();
    if (signal.cond_queue.size() > 2)
      fail("cond", $sformatf("%0d expected conditioned samples never appeared, first at tick %0d",
           signal.cond_queue.size(), signal.cond_queue[0].index));
    if (signal.tick_queue.size() > 2)
      fail("tick", $sformatf("%0d expected tick bus entries never appeared, first at tick %0d",
           signal.tick_queue.size(), signal.tick_queue[0].index));
    foreach (signal.fiducial_queue[i])
      fail("fiducial", $sformatf("expected fiducial at tick %0d never appeared", signal.fiducial_queue[i].tick));
  endfunction

  function void report();
    $display("scoreboard: %0d conditioned samples, %0d ticks, %0d fiducials, %0d allocations, %0d posts (%0d past the feature count), %0d verdicts, %0d beat records, %0d records in memory",
             conds, ticks, fiducials, allocations, posts, posts_past_count, verdicts, beats, records);
    $display("scoreboard: %0d loads accepted, %0d rejected, %0d swaps, %0d soft resets, %0d hard resets",
             loads_accepted, loads_rejected, beat.swaps, clears, hard_resets);
    if (latency_count > 0)
      $display("scoreboard: verdict after last post: max %0d cycles, mean %0d cycles over %0d verdicts (budget %0d)",
               latency_max, latency_sum / latency_count, latency_count, VerdictBudget);
    access.finish(cycle);
    take_access_problems();
    access.report();
    record_checker.report();
    pacer_checker.report();
    $display("scoreboard: %0d mismatches", errors);
  endfunction

endclass
