// Beat path model

class rbl_beat_model;

  typedef struct {
    bit busy;
    fiducial_t fiducial;
    longint tick;
    longint start;
    longint alloc_tick;
    int unsigned pause_ticks;
    bit bank;
    bit model_valid;
    int unsigned pre_rr;
    int unsigned average_rr;
    bit posted[64];
    feature_t value[64];
    bit post_rr_done;
    int unsigned post_rr;
    bit pause;
    bit verdict_done;
    rbl_tree_model::result_t verdict;
    int unsigned sequence_number;
  } beat_state_t;

  typedef struct {
    post_t post;
    longint tick;
  } expected_post_t;


  rbl_lifting_model lifting;
  rbl_feature_model features;
  rbl_tree_model banks[2];

  // Model store state
  bit active_bank;
  bit pending;
  bit loading;
  load_reason_e expected_reason;
  rbl_tree_model candidate;

  // Tracker state
  beat_state_t slots[];
  int unsigned age[$];
  fiducial_t waiting[$];
  bit have_previous;
  longint previous_tick;
  int unsigned rr_history[8];
  bit have_rr;
  int unsigned pre_fiducial = 96;
  int unsigned pause_ticks = 2000;
  int unsigned beat_count;
  int unsigned slot_overflows;
  int unsigned fiducials_taken;

  // Expectations for the scoreboard
  expected_post_t posts[$];
  alloc_t allocs[$];
  longint work_tick;
  int fresh_slot;
  bit resolved[];
  int unsigned swaps;
  string problems[$];

  function new();
    lifting = new();
    features = new(lifting);
    banks[0] = new();
    banks[1] = new();
    candidate = new();
    slots = new[DefaultCfg.Slots];
    resolved = new[DefaultCfg.Slots];
    reset(1);
  endfunction

  // Return to the state after rst_ni (hard) or clear_i
  function void reset(bit hard);
    lifting.reset();
    foreach (slots[s]) slots[s].busy = 0;
    age.delete();
    waiting.delete();
    posts.delete();
    allocs.delete();
    have_previous = 0;
    have_rr = 0;
    beat_count = 0;
    slot_overflows = 0;
    fresh_slot = -1;
    if (pending) banks[!active_bank] = new();
    pending = 0;
    if (hard) begin
      banks[0] = new();
      banks[1] = new();
      active_bank = 0;
      loading = 0;
    end
  endfunction

  function void set_pre_fiducial(int unsigned value);
    pre_fiducial = value < PreFiducialMin ? PreFiducialMin : value > PreFiducialMax ? PreFiducialMax : value;
  endfunction

  function void set_pause(int unsigned value);
    pause_ticks = value < PauseMin ? PauseMin : value > PauseMax ? PauseMax : value;
  endfunction

  function void note(string message);
    problems.push_back(message);
  endfunction

  // Take the expected load result from the image and its timing from the block
  function load_reason_e stage_load(bit [31:0] image[$], bit read_error = 0);
    int unsigned active_p[2];
    active_p = banks[active_bank].valid ? banks[active_bank].lane_p : '{0, 0};
    candidate = new();
    expected_reason = candidate.load(image, active_p);
    if (read_error) expected_reason = LoadReadError;
    return expected_reason;
  endfunction

  function void begin_load();
    if (pending) banks[!active_bank] = new();
    pending = 0;
    loading = 1;
  endfunction

  // A drain or clear ends a running load with the aborted reason
  function void abort_load();
    if (loading) expected_reason = LoadAborted;
  endfunction

  // Apply the end of a load and return the reason the model expected
  function load_reason_e end_load();
    loading = 0;
    if (expected_reason == LoadOk) begin
      banks[!active_bank] = candidate;
      pending = 1;
    end else begin
      banks[!active_bank] = new();
    end
    return expected_reason;
  endfunction

  function void tick_bus(tick_bus_t bus);
    beat_sample_t samples[NumLeads];
    quality_t flags[NumLeads];
    foreach (samples[lead]) begin
      samples[lead] = bus.beat_sample[lead];
      flags[lead] = bus.quality[lead];
    end
    lifting.push(bus.index, samples, flags);
  endfunction

  function void fiducial(fiducial_t value);
    if (waiting.size() > 0) note($sformatf("two fiducials between lift-done strobes: %0d and %0d", waiting[0].tick, value.tick));
    waiting.push_back(value);
  endfunction

  function void queue_post(int unsigned slot, int unsigned index, feature_t value, longint tick);
    expected_post_t item;
    item.post.slot = slot;
    item.post.feature = index;
    item.post.value = value;
    item.tick = tick;
    slots[slot].posted[index] = 1;
    slots[slot].value[index] = value;
    posts.push_back(item);
  endfunction

  // Descriptor of a beat's bank, or an undefined kind past the model's features
  function descriptor_t descriptor_of(int unsigned slot, int unsigned index);
    descriptor_t d;
    rbl_tree_model bank = banks[slots[slot].bank];
    if (index >= bank.feature_count) begin
      d = '0;
      d.kind = 4'hF;
      return d;
    end
    return bank.descriptors[index];
  endfunction

  // Resolve timeouts, RR and the slot of a taken fiducial
  function int begin_work(longint t, longint watermark);
    fiducial_t taken;
    int unsigned rr;
    int unsigned sum;
    int slot;

    work_tick = t;
    fresh_slot = -1;
    foreach (resolved[s]) resolved[s] = 0;

    // Post-RR timeouts
    foreach (age[k]) begin
      int unsigned s = age[k];
      if (slots[s].alloc_tick < t && !slots[s].post_rr_done && watermark >= slots[s].tick + slots[s].pause_ticks) begin
        slots[s].post_rr_done = 1;
        slots[s].post_rr = slots[s].pause_ticks;
        slots[s].pause = 1;
        resolved[s] = 1;
      end
    end
    if (waiting.size() == 0) return -1;

    // RR of the taken fiducial
    taken = waiting.pop_front();
    fiducials_taken++;
    rr = 0;
    if (have_previous) begin
      rr = taken.tick - previous_tick > 32767 ? 32767 : taken.tick - previous_tick;
      if (!have_rr) foreach (rr_history[i]) rr_history[i] = rr;
      else begin
        for (int i = 7; i > 0; i--) rr_history[i] = rr_history[i - 1];
        rr_history[0] = rr;
      end
      have_rr = 1;
    end
    have_previous = 1;
    previous_tick = taken.tick;
    sum = 0;
    foreach (rr_history[i]) sum += rr_history[i];

    // Next fiducial resolves post-RR of the beats before it
    foreach (age[k]) begin
      int unsigned s = age[k];
      if (!slots[s].post_rr_done) begin
        slots[s].post_rr_done = 1;
        slots[s].post_rr = taken.tick - slots[s].tick > 32767 ? 32767 : taken.tick - slots[s].tick;
        slots[s].pause = 0;
        resolved[s] = 1;
      end
    end

    // Lowest free slot
    slot = -1;
    foreach (slots[s]) if (!slots[s].busy && slot < 0) slot = s;
    if (slot < 0) begin
      slot_overflows++;
      note($sformatf("fiducial %0d finds no free slot", taken.tick));
      return -1;
    end
    clear_slot(slot);
    slots[slot].busy = 1;
    slots[slot].fiducial = taken;
    slots[slot].tick = taken.tick;
    slots[slot].start = taken.tick - pre_fiducial;
    slots[slot].alloc_tick = t;
    slots[slot].pause_ticks = pause_ticks;
    slots[slot].pre_rr = rr;
    slots[slot].average_rr = have_rr ? sum >> 3 : 0;
    slots[slot].sequence_number = beat_count;
    age.push_back(slot);
    beat_count++;
    fresh_slot = slot;
    return slot;
  endfunction

  function void clear_slot(int unsigned slot);
    beat_state_t empty;
    slots[slot] = empty;
    slots[slot].busy = 0;
    slots[slot].post_rr_done = 0;
    slots[slot].pause = 0;
    slots[slot].verdict_done = 0;
    foreach (slots[slot].posted[i]) slots[slot].posted[i] = 0;
  endfunction

  // Bank of the fresh beat, with the swap rule of the model store
  function alloc_t allocate();
    alloc_t alloc;
    if (pending && !loading) begin
      active_bank = !active_bank;
      pending = 0;
      swaps++;
    end
    slots[fresh_slot].bank = active_bank;
    slots[fresh_slot].model_valid = banks[active_bank].valid;
    alloc.slot = fresh_slot;
    alloc.bank = active_bank;
    alloc.model_valid = banks[active_bank].valid;
    return alloc;
  endfunction

  // Post what is due, older beats first
  function void post_work();
    longint t = work_tick;
    foreach (age[k]) begin
      int unsigned s = age[k];
      bit fresh = s == fresh_slot;
      if (!slots[s].model_valid) continue;
      for (int unsigned index = 0; index < 64; index++) begin
        descriptor_t d = descriptor_of(s, index);
        bit due = 0;
        feature_t value;
        if (slots[s].posted[index]) continue;
        case (d.kind)
          FeaturePreRr: begin
            due = fresh;
            value = slots[s].pre_rr;
          end
          FeatureAverageRr: begin
            due = fresh;
            value = slots[s].average_rr;
          end
          FeaturePostRr: begin
            due = resolved[s];
            value = slots[s].post_rr;
          end
          FeatureDetail, FeatureApprox, FeatureEnergy, FeatureQrsWidth, FeatureQrsAmplitude: begin
            longint final_at = rbl_feature_model::final_tick(d, slots[s].tick, slots[s].start);
            due = fresh ? final_at <= t : final_at == t;
            if (due) value = features.history_value(d, slots[s].tick, slots[s].start);
          end
          default: due = 0;
        endcase
        if (due) queue_post(s, index, value, t);
      end
    end
    fresh_slot = -1;
  endfunction

  // Whole tick work when the bank choice needs no outside timing
  function void work(longint t, longint watermark);
    if (begin_work(t, watermark) >= 0) allocs.push_back(allocate());
    post_work();
  endfunction

  // Oldest beat that still waits for its verdict
  function int oldest_without_verdict();
    foreach (age[k]) if (!slots[age[k]].verdict_done) return age[k];
    return -1;
  endfunction

  // Expected verdict of a slot from the features posted so far
  function rbl_tree_model::result_t expected_verdict(int unsigned slot, output string missing);
    rbl_tree_model bank;
    node_internal_t n;
    feature_t values[64];
    missing = "";
    bank = banks[slots[slot].bank];
    foreach (values[i]) values[i] = slots[slot].value[i];
    if (!slots[slot].model_valid) bank = new();

    // Every feature a walk reads must be posted
    else foreach (bank.trees[t]) begin
      int unsigned index = bank.trees[t].root;
      forever begin
        n = bank.lane_words[bank.trees[t].lane][index];
        if (n.leaf) break;
        if (!slots[slot].posted[n.feature]) begin
          missing = $sformatf("tree %0d reads feature %0d before it is posted", t, n.feature);
          break;
        end
        index = values[n.feature] < n.threshold ? index + 1 : index + n.right;
      end
    end
    return bank.evaluate(values);
  endfunction

  function void take_verdict(int unsigned slot, rbl_tree_model::result_t result);
    slots[slot].verdict_done = 1;
    slots[slot].verdict = result;
  endfunction

  // The oldest beat's record once it is complete, at work tick t
  function bit record_ready(longint t);
    int unsigned s;
    if (age.size() == 0) return 0;
    s = age[0];
    return slots[s].verdict_done && slots[s].post_rr_done && t >= slots[s].start + 255;
  endfunction

  function beat_t expected_beat(int unsigned slot);
    beat_t beat;
    beat = '0;
    beat.tick = slots[slot].tick;
    beat.class_id = slots[slot].verdict.class_id;
    foreach (beat.score[c]) beat.score[c] = slots[slot].verdict.score[c];
    beat.margin = slots[slot].verdict.margin;
    beat.version = slots[slot].verdict.no_model ? 16'h0 : slots[slot].verdict.version;
    beat.pre_rr = slots[slot].pre_rr;
    beat.post_rr = slots[slot].post_rr;
    beat.average_rr = slots[slot].average_rr;
    beat.quality = features.quality_mask(slots[slot].start);
    beat.search_back = slots[slot].fiducial.search_back;
    beat.late = slots[slot].fiducial.late;
    beat.pacer = slots[slot].fiducial.pacer;
    beat.settling = slots[slot].fiducial.settling;
    beat.fraction = slots[slot].fiducial.fraction;
    beat.no_model = slots[slot].verdict.no_model;
    beat.pause = slots[slot].pause;
    return beat;
  endfunction

  // Free the oldest slot when its record leaves
  function int unsigned retire();
    int unsigned s = age.pop_front();
    slots[s].busy = 0;
    return s;
  endfunction

  static function string format_beat(beat_t b);
    return $sformatf("tick %0d class %0d scores %0d/%0d/%0d/%0d/%0d margin %0d version %0d RR %0d/%0d/%0d quality %03x flags sb%0d late%0d pacer%0d settling%0d nomodel%0d pause%0d fraction %0d",
                     b.tick, b.class_id, b.score[0], b.score[1], b.score[2], b.score[3], b.score[4], b.margin, b.version,
                     b.pre_rr, b.post_rr, b.average_rr, b.quality, b.search_back, b.late, b.pacer, b.settling, b.no_model, b.pause, b.fraction);
  endfunction

endclass
