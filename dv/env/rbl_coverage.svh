// Test plan cover points

class rbl_coverage;

  localparam int unsigned BeatRing = 0;
  localparam int unsigned EventRing = 1;
  localparam int unsigned SnippetRing = 2;
  localparam int unsigned ShortRrTicks = 260;
  localparam int unsigned WindowLast = DefaultCfg.WindowTicks - 1;

  rbl_scoreboard scoreboard;
  rbl_axi_memory memory;
  longint cycle;

  typedef enum int {
    MeetsNothing,
    HardOnFiducial,
    ClearOnFiducial,
    ClearAfterFiducial
  } reset_meets_e;

  // Beats between allocation and record, oldest first
  typedef struct {
    tick_t tick;
    longint window_end;
    bit bank;
    bit model_valid;
  } beat_entry_t;

  beat_entry_t in_flight[$];
  fiducial_t last_fiducial;
  longint last_fiducial_cycle = -100;
  bit have_fiducial;
  bit have_previous;
  tick_t previous_tick;
  longint work_tick = -1;
  longint last_post_cycle[DefaultCfg.Slots];
  bit slot_bank[DefaultCfg.Slots];

  // Model banks at the budget edge, set when a load is accepted
  bit bank_at_edge[2];
  bit accepted_in_window;

  // Lead-off onset per lead, from the tick bus
  bit lead_off_seen[NumLeads];
  longint lead_off_onset[NumLeads];

  // Register and status state of the previous cycle
  reg2hw_t last_reg2hw;
  hw2reg_t last_hw2reg;
  bit have_last;
  logic [6:0] shadow_select = 7'h01;
  bit coefficient_edited;
  int unsigned write_log_seen;

  // Requirement corner cases
  covergroup cg_in_flight with function sample(int unsigned count, bit short_rr);
    beats: coverpoint count {
      bins one = {1};
      bins two = {2};
    }
    rr240: coverpoint count iff (short_rr) {bins two_in_flight = {2};}
  endgroup

  covergroup cg_swap with function sample(bit older_beat, bit accept_in_window);
    older: coverpoint older_beat {bins beat_in_flight = {1};}
    window: coverpoint accept_in_window {bins accepted_in_window = {1};}
  endgroup

  covergroup cg_pacer with function sample(bit on_qrs, bit in_refractory);
    qrs: coverpoint on_qrs {bins spike_on_qrs = {1};}
    refractory: coverpoint in_refractory {bins spike_in_refractory = {1};}
  endgroup

  // Beat records
  covergroup cg_beat with function sample(beat_t beat, bit lead_off_in_window);
    pause: coverpoint beat.pause {bins post_rr_timeout = {1};}
    search_back: coverpoint beat.search_back {bins search_back = {1};}
    paced: coverpoint beat.pacer {bins paced = {1};}
    lead_off: coverpoint lead_off_in_window {bins lead_off_in_window = {1};}
  endgroup

  // Verdicts
  covergroup cg_verdict with function sample(class_t class_id, bit no_model, bit edge_model, int unsigned latency);
    beat_class: coverpoint class_id iff (!no_model) {
      bins normal = {0};
      bins supraventricular = {1};
      bins ventricular = {2};
      bins fusion = {3};
      bins unclassifiable = {4};
    }
    without_model: coverpoint no_model {bins no_model = {1};}
    cycles: coverpoint latency iff (!no_model) {
      bins short_walk = {[0 : 127]};
      bins long_walk = {[128 : VerdictBudget]};
    }
    edge_cycles: coverpoint latency iff (!no_model && edge_model) {bins near_budget = {[192 : VerdictBudget]};}
  endgroup

  // Records in memory and ring accounting
  covergroup cg_event with function sample(bit [7:0] kind);
    kinds: coverpoint kind {
      bins heart_rate = {EventHeartRate};
      bins pause = {EventPause};
      bins ventricular_run = {EventVentricularRun};
      bins bigeminy = {EventBigeminy};
      bins pacer = {EventPacer};
    }
  endgroup

  covergroup cg_ring with function sample(int unsigned ring, bit failed);
    which: coverpoint ring {
      bins beats = {BeatRing};
      bins events = {EventRing};
      bins snippets = {SnippetRing};
    }
    outcome: coverpoint failed {
      bins drop = {0};
      bins error = {1};
    }
    ring_x_outcome: cross which, outcome;
  endgroup

  // Model loads
  covergroup cg_load with function sample(load_reason_e reason);
    result: coverpoint reason {
      bins accepted = {LoadOk};
      bins read_error = {LoadReadError};
      bins bad_header = {LoadBadHeader};
      bins bad_counts = {LoadBadCounts};
      bins bad_descriptor = {LoadBadDescriptor};
      bins bad_tree_table = {LoadBadTreeTable};
      bins bad_child = {LoadBadChild};
      bins too_deep = {LoadTooDeep};
      bins bad_feature = {LoadBadFeature};
      bins unclosed = {LoadUnclosed};
      bins bad_crc = {LoadBadCrc};
      bins over_budget = {LoadOverBudget};
      bins aborted = {LoadAborted};
    }
  endgroup

  // Resets against the traffic they cut
  covergroup cg_reset with function sample(bit soft_reset, bit idle, bit loading, bit beat_write, bit snippet_write,
                                            bit window_open);
    kind: coverpoint soft_reset {
      bins hard_reset = {0};
      bins soft_reset = {1};
    }
    alone: coverpoint idle {bins idle = {1};}
    load: coverpoint loading {bins model_load = {1};}
    beat_burst: coverpoint beat_write {bins beat_record_burst = {1};}
    snippet_burst: coverpoint snippet_write {bins snippet_burst = {1};}
    window: coverpoint window_open {bins beat_window_open = {1};}
    kind_x_alone: cross kind, alone;
    kind_x_load: cross kind, load;
    kind_x_beat_burst: cross kind, beat_burst;
    kind_x_snippet_burst: cross kind, snippet_burst;
    kind_x_window: cross kind, window;
  endgroup

  // A reset that meets a fiducial on its way to the beat tracker
  covergroup cg_reset_fiducial with function sample(reset_meets_e meeting);
    meets: coverpoint meeting {
      bins hard_reset_on_fiducial = {HardOnFiducial};
      bins clear_on_fiducial = {ClearOnFiducial};
      bins clear_after_fiducial = {ClearAfterFiducial};
    }
  endgroup

  // Conditioning settings as committed
  covergroup cg_filter with function sample(logic [6:0] select, bit edited);
    high_pass: coverpoint select[0] {
      bins hp_005 = {0};
      bins hp_05 = {1};
    }
    notch: coverpoint select[1] {
      bins notch_50 = {0};
      bins notch_60 = {1};
    }
    low_pass: coverpoint select[2] {
      bins lp_40 = {0};
      bins lp_150 = {1};
    }
    hp_bypass: coverpoint select[4] {bins bypassed = {1};}
    notch_bypass: coverpoint select[5] {bins bypassed = {1};}
    lp_bypass: coverpoint select[6] {bins bypassed = {1};}
    coefficients: coverpoint edited {bins edited = {1};}
    setting: cross high_pass, notch, low_pass;
  endgroup

  function new(rbl_scoreboard scoreboard, rbl_axi_memory memory);
    this.scoreboard = scoreboard;
    this.memory = memory;
    cg_in_flight = new();
    cg_swap = new();
    cg_pacer = new();
    cg_beat = new();
    cg_verdict = new();
    cg_event = new();
    cg_ring = new();
    cg_load = new();
    cg_reset = new();
    cg_reset_fiducial = new();
    cg_filter = new();
  endfunction

  // Beat window start, with the clamp of the register
  static function int unsigned pre_fiducial_of(logic [7:0] value);
    if (value < PreFiducialMin) return PreFiducialMin;
    if (value > PreFiducialMax) return PreFiducialMax;
    return value;
  endfunction

  static function int unsigned refractory_of(logic [11:0] value);
    return value < RefractoryFloor ? RefractoryFloor : value;
  endfunction

  function bit window_open();
    foreach (in_flight[i]) if (in_flight[i].window_end > work_tick) return 1;
    return 0;
  endfunction

  // Write bursts of a ring that are accepted or waiting for their address phase
  function bit ring_write_open(int unsigned ring);
    rbl_ring_model model = scoreboard.rings[ring];
    if (!model.enabled) return 0;
    if (memory.vif.req.aw_valid && model.slot_of(memory.vif.req.aw.addr) >= 0) return 1;
    foreach (memory.aw_queue[i]) if (model.slot_of(memory.aw_queue[i].ax.addr) >= 0) return 1;
    foreach (memory.b_queue[i]) if (model.slot_of(memory.b_queue[i].ax.addr) >= 0) return 1;
    return 0;
  endfunction

  // Bus traffic of one cycle
  typedef struct packed {
    bit reads;
    bit beat_write;
    bit event_write;
    bit snippet_write;
  } traffic_t;

  traffic_t last_traffic;

  // Scan the write queues only while a write is under way, to keep the idle cycles cheap
  function traffic_t traffic_now();
    traffic_t traffic = '0;
    traffic.reads = memory.reads_open > 0 || memory.vif.req.ar_valid;
    if (memory.writes_open > 0 || memory.aw_queue.size() > 0 || memory.vif.req.aw_valid) begin
      traffic.beat_write = ring_write_open(BeatRing);
      traffic.event_write = ring_write_open(EventRing);
      traffic.snippet_write = ring_write_open(SnippetRing);
    end
    return traffic;
  endfunction

  function void sample_reset(bit soft_reset, traffic_t traffic);
    bit loading = have_last && last_hw2reg.model_loading;
    bit beat_write = traffic.beat_write;
    bit event_write = traffic.event_write;
    bit snippet_write = traffic.snippet_write;
    bit reads = traffic.reads;
    bit open = window_open();
    bit idle = !loading && !reads && !beat_write && !event_write && !snippet_write && in_flight.size() == 0;
    cg_reset.sample(soft_reset, idle, loading || reads, beat_write, snippet_write, open);
    $display("%0t coverage: %s reset at cycle %0d with %0d beats in flight%s%s%s%s%s", $time, soft_reset ? "soft" : "hard",
             scoreboard.cycle, in_flight.size(), loading || reads ? ", a model load" : "",
             beat_write ? ", a beat record burst" : "", event_write ? ", an event burst" : "",
             snippet_write ? ", a snippet burst" : "", open ? ", a window open" : "");
  endfunction

  // Units return to reset at rst_ni and at the soft reset clear
  function void forget();
    in_flight.delete();
    have_fiducial = 0;
    have_previous = 0;
    work_tick = -1;
    foreach (lead_off_seen[lead]) lead_off_seen[lead] = 0;
  endfunction

  // Called in the first cycle that rst_ni is seen low, when the memory model has already dropped its
  // bursts, so the traffic comes from the cycle before
  function void hard_reset();
    sample_reset(0, last_traffic);

    // The fiducial of the cycle before rst_ni was seen low is never taken
    if (scoreboard.cycle - last_fiducial_cycle == 1) cg_reset_fiducial.sample(HardOnFiducial);
    forget();
    have_last = 0;
    last_traffic = '0;
    shadow_select = 7'h01;
    coefficient_edited = 0;
    bank_at_edge = '{0, 0};
    accepted_in_window = 0;
  endfunction

  // Budget edge of a bank just accepted, against the active bank's P
  function bit at_edge(rbl_tree_model candidate, rbl_tree_model active);
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned p = candidate.lane_p[lane];
      if (active.valid && active.lane_p[lane] > p) p = active.lane_p[lane];
      if (p + candidate.lane_f[lane] + TreeOverhead == VerdictBudget) return 1;
    end
    return 0;
  endfunction

  // Records written to the rings, from the memory's write log
  function void scan_writes();
    rbl_ring_model events = scoreboard.rings[EventRing];
    while (write_log_seen < memory.write_log.size()) begin
      rbl_axi_memory::write_beat_t beat = memory.write_log[write_log_seen++];
      int slot;
      if (!events.enabled || beat.strb == 4'h0) continue;
      slot = events.slot_of(beat.addr);
      if (slot >= 0 && beat.addr == events.address_of(slot, 0)) cg_event.sample(beat.data[31:24]);
    end
  endfunction

  // Every cycle outside rst_ni, after the scoreboard has seen the same cycle
  function void sample_cycle(reg2hw_t reg2hw, hw2reg_t hw2reg, logic tick_valid, tick_bus_t tick,
                             logic fiducial_valid, fiducial_t fiducial, logic alloc_valid, alloc_t alloc,
                             logic post_valid, post_t post, logic verdict_valid, verdict_t verdict,
                             logic beat_valid, beat_t beat, logic lift_done_valid, tick_t lift_done_tick,
                             logic model_accepted, logic model_rejected, logic mark_valid, pacer_mark_t mark);
    cycle = scoreboard.cycle;

    // Soft reset: the traffic when the drain starts, the units at the clear
    if (reg2hw.drain && !(have_last && last_reg2hw.drain)) sample_reset(1, traffic_now());
    if (reg2hw.clear) begin
      if (fiducial_valid) cg_reset_fiducial.sample(ClearOnFiducial);
      else if (cycle - last_fiducial_cycle == 1) cg_reset_fiducial.sample(ClearAfterFiducial);
      forget();
    end

    // Tick bus and tick work
    if (tick_valid)
      foreach (tick.quality[lead]) begin
        if (tick.quality[lead].lead_off && !lead_off_seen[lead]) lead_off_onset[lead] = tick.index;
        lead_off_seen[lead] = tick.quality[lead].lead_off;
      end
    if (lift_done_valid) work_tick = lift_done_tick;

    // Fiducials and allocations
    if (fiducial_valid && !reg2hw.clear) begin
      if (have_fiducial) begin
        previous_tick = last_fiducial.tick;
        have_previous = 1;
      end
      last_fiducial = fiducial;
      have_fiducial = 1;
      if (fiducial.pacer) cg_pacer.sample(1, 0);
    end
    if (fiducial_valid) last_fiducial_cycle = cycle;
    if (alloc_valid) begin
      beat_entry_t entry;
      bit short_rr = have_previous && last_fiducial.tick - previous_tick <= ShortRrTicks;
      entry.tick = last_fiducial.tick;
      entry.window_end = longint'(last_fiducial.tick) - pre_fiducial_of(reg2hw.pre_fiducial) + WindowLast;
      entry.bank = alloc.bank;
      entry.model_valid = alloc.model_valid;
      in_flight.push_back(entry);
      slot_bank[alloc.slot] = alloc.bank;
      cg_in_flight.sample(in_flight.size(), short_rr);
      if (in_flight.size() >= DefaultCfg.Slots)
        $display("%0t coverage: %0d beats in flight at the allocation of beat %0d", $time, in_flight.size(), entry.tick);
    end
    if (mark_valid && have_fiducial && mark.tick > last_fiducial.tick &&
        mark.tick - last_fiducial.tick <= refractory_of(reg2hw.refractory))
      cg_pacer.sample(0, 1);

    // Posts and verdicts
    if (post_valid) last_post_cycle[post.slot] = cycle;
    if (verdict_valid) begin
      longint latency = cycle - last_post_cycle[verdict.slot];
      cg_verdict.sample(verdict.class_id, verdict.no_model, bank_at_edge[slot_bank[verdict.slot]],
                        latency < 0 ? 0 : latency > 100000 ? 100000 : int'(latency));
    end

    // Beat records, oldest beat first
    if (beat_valid) begin
      bit lead_off_in_window = 0;
      longint start = longint'(beat.tick) - pre_fiducial_of(reg2hw.pre_fiducial);
      foreach (beat.quality[lead])
        if (beat.quality[lead].lead_off && lead_off_onset[lead] > start && lead_off_onset[lead] <= start + WindowLast)
          lead_off_in_window = 1;
      cg_beat.sample(beat, lead_off_in_window);
      if (in_flight.size() > 0) void'(in_flight.pop_front());
    end

    // Model loads and swaps
    if (model_accepted || model_rejected) cg_load.sample(hw2reg.model_reason);
    if (model_accepted) begin
      rbl_beat_model model = scoreboard.beat;
      bank_at_edge[!model.active_bank] = at_edge(model.banks[!model.active_bank], model.banks[model.active_bank]);
      accepted_in_window = window_open();
    end
    if (hw2reg.irq_event[IrqModelSwapped]) begin
      cg_swap.sample(in_flight.size() > 1, accepted_in_window);
      accepted_in_window = 0;
    end

    // Ring drops and failed records
    if (have_last)
      for (int ring = 0; ring < NumRings; ring++) begin
        if (hw2reg.ring_drops[ring] > last_hw2reg.ring_drops[ring]) cg_ring.sample(ring, 0);
        if (hw2reg.ring_failed[ring] > last_hw2reg.ring_failed[ring]) cg_ring.sample(ring, 1);
      end
    scan_writes();

    // Filter settings at each commit
    if (reg2hw.cond_select_write) begin
      shadow_select = reg2hw.cond_select;
      coefficient_edited = 0;
    end
    if (reg2hw.cond_coef_write) coefficient_edited = 1;
    if (hw2reg.irq_event[IrqCondCommitted]) begin
      cg_filter.sample(shadow_select, coefficient_edited);
      $display("%0t coverage: commit of filter select 0x%02x%s", $time, shadow_select,
               coefficient_edited ? " with edited coefficients" : "");
    end

    last_reg2hw = reg2hw;
    last_hw2reg = hw2reg;
    last_traffic = traffic_now();
    have_last = 1;
  endfunction
endclass
