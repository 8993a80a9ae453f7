// Beat tracker reference model and stimulus

`timescale 1ns / 1ps

package beat_model_pkg;
  import rbl_pkg::*;
  import lifting_model_pkg::*;

  localparam int Entries = 64;
  localparam int WindowLast = 255;
  localparam int QrsBefore = 32;
  localparam int QrsAfter = 31;
  localparam longint RrLimit = 32767;

  typedef struct {
    longint tick;
    longint report;
    int offset;
    bit search_back;
    bit late;
    bit pacer;
  } fiducial_plan_t;

  typedef struct {
    longint tick;
    int active_bank;
    bit valid0;
    bit valid1;
  } bank_event_t;

  // One beat as the model sees it
  class beat_entry;
    fiducial_plan_t plan;
    longint alloc_tick;
    int slot;
    bit bank;
    bit model_valid;
    int pre;
    int pause;
    longint pre_rr;
    longint average_rr;
    longint post_rr;
    longint post_tick;
    bit post_done;
    bit pause_flag;
    bit allocated;
    bit lost;
    bit recorded;
    longint record_tick;
    int posts_seen;
    bit posted[Entries];
    longint ready_cycle;
    longint ready_tick;
    bit verdict_sent;
    verdict_t verdict;

    function new(fiducial_plan_t plan);
      this.plan = plan;
      alloc_tick = -1;
      slot = -1;
      post_tick = -1;
      ready_cycle = -1;
      ready_tick = -1;
      foreach (posted[index]) posted[index] = 1'b0;
    endfunction

    function longint window_start();
      return plan.tick - pre;
    endfunction
  endclass

  function automatic longint saturate(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  class tracker_model;
    string test;
    fiducial_plan_t plans[$];
    int plan_next;
    bank_event_t bank_events[$];
    longint first_tick;
    longint next_tick;
    longint total_ticks;
    longint clear_tick;
    int clear_offset;
    longint reset_tick;
    int reset_offset;
    int pre_register;
    int pause_register;
    int pre_choices[$];
    descriptor_t descriptors[2][Entries];
    int feature_count[2];
    bit bank_valid[2];
    int active_bank;
    int verdict_delay_min;
    int verdict_delay_max;
    int verdict_ticks_min;
    int verdict_ticks_max;
    longint sample[3][];
    logic [3:0] flags[3][];

    // Reference transform of the samples since the last reset or clear
    longint segment_first;
    lifting_model lift;

    beat_entry beats[$];
    beat_entry pending_alloc;
    fiducial_plan_t arrivals[$];
    longint work_tick;
    longint watermark;
    longint watermark_driven;
    post_t dut_posts[$];
    bit previous_valid;
    longint previous_tick;
    bit rr_filled;
    longint rr_history[8];

    longint earliest_verdict;
    int errors;
    int rest_checks;
    int posts_checked;
    int saturated_posts;
    int low_limit_coefs;
    int high_limit_coefs;
    int records;
    int allocations;
    int max_work_cycles;
    int max_in_flight;
    bit three_with_pending;

    function new(string test);
      this.test = test;
      errors = 0;
      rest_checks = 0;
      posts_checked = 0;
      saturated_posts = 0;
      low_limit_coefs = 0;
      high_limit_coefs = 0;
      records = 0;
      allocations = 0;
      max_work_cycles = 0;
      max_in_flight = 0;
      three_with_pending = 1'b0;
      plan_next = 0;
      clear_tick = -1;
      clear_offset = -1;
      reset_tick = -1;
      reset_offset = -1;
      pre_register = 96;
      pause_register = 2000;
      active_bank = 0;
      bank_valid[0] = 1'b1;
      bank_valid[1] = 1'b1;
      verdict_delay_min = 1;
      verdict_delay_max = 300;
      verdict_ticks_min = 0;
      verdict_ticks_max = 0;
      work_tick = -1;
      earliest_verdict = 0;
      watermark_driven = 0;
      pending_alloc = null;
      previous_valid = 1'b0;
      rr_filled = 1'b0;
      first_tick = longint'(48'h0000_1234_5000_0000) + longint'($urandom_range(1000));
      next_tick = first_tick;
      feature_count[0] = Entries;
      feature_count[1] = 40 + $urandom_range(Entries - 40);
      build_table(0, 1'b1);
      build_table(1, test == "no_model" || test == "random" ? 1'b0 : 1'b1);
      plan_test();
      build_signal();
      segment_first = first_tick;
      transform_segment();
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 30) $display("ERROR %s", message);
    endfunction

    // Descriptor tables: early and late coefficients of every level, energies, RR and QRS
    function void build_table(int bank, bit with_post_rr);
      int index = 0;
      descriptor_t entry;
      for (int slot = 0; slot < Entries; slot++) descriptors[bank][slot] = '0;

      entry = '0;
      entry.kind = FeaturePreRr;
      descriptors[bank][index++] = entry;
      entry.kind = FeatureAverageRr;
      descriptors[bank][index++] = entry;
      entry.kind = with_post_rr ? FeaturePostRr : FeatureQrsWidth;
      descriptors[bank][index++] = entry;
      for (int level = 1; level <= 5; level++) begin
        entry = '0;
        entry.kind = FeatureDetail;
        entry.lead = 2'($urandom_range(2));
        entry.level = 3'(level);
        entry.position = 8'($urandom_range(20));
        descriptors[bank][index++] = entry;
        entry.position = 8'(150 + $urandom_range(105));
        descriptors[bank][index++] = entry;
      end
      for (int place = 0; place < 3; place++) begin
        entry = '0;
        entry.kind = FeatureApprox;
        entry.level = 3'd5;
        entry.lead = 2'(place);
        entry.position = (place == 0) ? 8'd0 : (place == 1) ? 8'd100 : 8'd255;
        descriptors[bank][index++] = entry;
      end
      for (int lead = 0; lead < 3; lead++) begin
        for (int level = 1; level <= 5; level++) begin
          entry = '0;
          entry.kind = FeatureEnergy;
          entry.lead = 2'(lead);
          entry.level = 3'(level);
          entry.shift = 5'(10 + $urandom_range(21));
          descriptors[bank][index++] = entry;
        end
      end
      entry = '0;
      entry.kind = FeatureQrsWidth;
      descriptors[bank][index++] = entry;
      for (int lead = 0; lead < 3; lead++) begin
        entry = '0;
        entry.kind = FeatureQrsAmplitude;
        entry.lead = 2'(lead);
        descriptors[bank][index++] = entry;
      end
      while (index < feature_count[bank]) begin
        int kind = $urandom_range(7);
        if (kind == FeaturePostRr && !with_post_rr) continue;
        entry = '0;
        entry.kind = 4'(kind);
        entry.lead = 2'($urandom_range(2));
        entry.level = (kind == FeatureApprox) ? 3'd5 : 3'(1 + $urandom_range(4));
        entry.position = 8'($urandom);
        entry.shift = 5'($urandom);
        descriptors[bank][index++] = entry;
      end

      // Entries past the feature count hold anything and are never posted
      while (index < Entries) descriptors[bank][index++] = descriptor_t'($urandom);
    endfunction

    function descriptor_t table_entry(logic bank, feature_index_t index);
      return descriptors[bank][index];
    endfunction

    // Add a fiducial reported a number of ticks after it
    function void add_plan(longint tick, longint delay, bit search_back);
      fiducial_plan_t plan;
      plan.tick = tick;
      plan.report = tick + delay;
      plan.offset = $urandom_range(100);
      plan.search_back = search_back;
      plan.late = search_back || ($urandom_range(9) == 0);
      plan.pacer = ($urandom_range(9) == 0);
      plans.push_back(plan);
    endfunction

    // Fiducial schedule of each test
    function void plan_test();
      longint tick = first_tick + 60;
      int count;
      pre_choices = '{80, 96, 110, 128, 140};
      case (test)
        "rr240": begin
          pause_register = 400;
          verdict_ticks_min = 250;
          verdict_ticks_max = 300;
          for (int beat = 0; beat < 14; beat++) begin
            add_plan(tick, 24, 1'b0);
            tick += 240;
          end
        end
        "pause": begin
          add_plan(tick, 24, 1'b0);
          add_plan(tick + 800, 25, 1'b0);
          add_plan(tick + 800 + 2600, 24, 1'b0);
          add_plan(tick + 800 + 2600 + 800, 26, 1'b0);

          // A gap past the RR range saturates pre-RR and the average
          add_plan(tick + 800 + 2600 + 800 + 33000, 24, 1'b0);
          add_plan(tick + 800 + 2600 + 800 + 33000 + 700, 24, 1'b0);
        end
        "search_back": begin
          add_plan(tick, 24, 1'b0);
          add_plan(tick + 800, 24, 1'b0);
          add_plan(tick + 1700, 650, 1'b1);
          add_plan(tick + 2400, 24, 1'b0);
          add_plan(tick + 3200, 27, 1'b0);
        end
        "lead_off": begin
          for (int beat = 0; beat < 5; beat++) add_plan(tick + 800 * beat, 24, 1'b0);
        end
        "no_model": begin
          bank_valid[0] = 1'b0;
          for (int beat = 0; beat < 8; beat++) add_plan(tick + 600 * beat, 24, 1'b0);
          bank_events.push_back('{tick + 1000, 0, 1'b1, 1'b1});
          bank_events.push_back('{tick + 2200, 1, 1'b1, 1'b1});
          bank_events.push_back('{tick + 3400, 0, 1'b1, 1'b1});
        end
        "clear": begin
          for (int beat = 0; beat < 5; beat++) add_plan(tick + 300 * beat, 24, 1'b0);
          verdict_ticks_min = 150;
          verdict_ticks_max = 250;
          clear_tick = tick + 4 * 300 + 24 + 100;
          clear_offset = 150;
          add_plan(clear_tick - 24, 24, 1'b0);
          plans[$].offset = clear_offset + 1;
          for (int beat = 1; beat < 4; beat++) add_plan(clear_tick - 24 + 300 * beat, 24, 1'b0);

          // Then a reset in the middle of a tick's work, and a fiducial right after it
          reset_tick   = clear_tick + 900 + 100;
          reset_offset = 200;
          add_plan(reset_tick - 24, 24, 1'b0);
          plans[$].offset = reset_offset + 2;
          for (int beat = 1; beat < 3; beat++) add_plan(reset_tick - 24 + 300 * beat, 24, 1'b0);
        end
        "random": begin
          count = 40;
          for (int beat = 0; beat < count; beat++) begin
            bit search_back = ($urandom_range(9) == 0);
            longint delay = search_back ? 100 + $urandom_range(600) : 24 + $urandom_range(3);
            add_plan(tick, delay, search_back);
            if ($urandom_range(7) == 0) tick += 2100 + $urandom_range(900);
            else tick += 240 + $urandom_range(1200);
            if (tick + 24 <= plans[$].report) tick = plans[$].report + 240;
            if ($urandom_range(4) == 0) begin
              bank_events.push_back('{tick - 100, $urandom_range(1), 1'b1, $urandom_range(3) != 0});
            end
          end

          // One clear somewhere in the middle of a tick's work
          clear_tick   = plans[count/2].report + $urandom_range(300);
          clear_offset = 40 + $urandom_range(400);
        end
        default: begin
          for (int beat = 0; beat < 6; beat++) begin
            add_plan(tick, 24 + $urandom_range(3), 1'b0);
            tick += 700 + $urandom_range(200);
          end
        end
      endcase
      total_ticks = plans[$].tick - first_tick + 3400;
      if (test != "random") begin
        total_ticks = plans[$].tick - first_tick + clamp(pause_register, 400, 3000) + 300 +
            verdict_ticks_max;
      end
    endfunction

    // Samples with a QRS-like bump at each fiducial, rare flags and full-scale bursts
    function void build_signal();
      longint count = total_ticks + 10;
      for (int lead = 0; lead < 3; lead++) begin
        sample[lead] = new[count];
        flags[lead]  = new[count];
        for (longint index = 0; index < count; index++) begin
          sample[lead][index] = longint'($urandom_range(1000)) - 500;
          flags[lead][index]  = ($urandom_range(399) == 0) ? 4'($urandom) : 4'd0;
          if (test == "lead_off") flags[lead][index] = 4'd0;
          if ($urandom_range(299) == 0) begin
            sample[lead][index] = ($urandom_range(1) == 0) ? 32767 : -32768;
          end
        end

        // Alternating full-scale bursts drive coefficients past the feature range
        for (longint index = 0; index + 16 < count; index++) begin
          if ($urandom_range(1499) == 0) begin
            for (int step = 0; step < 16; step++) begin
              sample[lead][index+step] = (step % 2 == 0) ? 32767 : -32768;
            end
          end
        end
      end
      foreach (plans[beat]) begin
        longint center = plans[beat].tick - first_tick;
        int half = 4 + $urandom_range(16);
        for (int lead = 0; lead < 3; lead++) begin
          int height = 3000 + $urandom_range(20000);
          for (int offset = -half; offset <= half; offset++) begin
            int magnitude = (offset < 0) ? -offset : offset;
            sample[lead][center+offset] += longint'(height) * (half - magnitude) / half;
          end
          for (int offset = half + 1; offset <= 2 * half; offset++) begin
            sample[lead][center+offset] -= longint'(height) / 4;
          end
        end
      end
      if (test == "full_scale") begin
        // Alternate full scale every tick and turn the phase every 64 ticks, so level-1 details
        // run past both feature limits
        for (int lead = 0; lead < 3; lead++) begin
          foreach (sample[lead][index]) begin
            sample[lead][index] = ((index + (index + 21 * lead) / 64) % 2 == 0) ? 32767 : -32768;
          end
        end
      end
      if (test == "lead_off") begin
        longint center = plans[2].tick - first_tick;
        // Lead 1 is off and railed, so its QRS maximum is a tie over the span
        for (longint offset = -20; offset <= 10; offset++) begin
          flags[1][center+offset]  = 4'b0001;
          sample[1][center+offset] = 32767;
        end
      end
      for (int lead = 0; lead < 3; lead++) begin
        foreach (sample[lead][index]) sample[lead][index] = saturate(sample[lead][index]);
      end
    endfunction

    function void transform_segment();
      lift = new(3, segment_first, int'(first_tick + total_ticks - segment_first));
      for (int lead = 0; lead < 3; lead++) begin
        foreach (lift.sample[lead][index]) begin
          lift.sample[lead][index] = sample[lead][segment_first-first_tick+index];
        end
      end
      lift.transform();
    endfunction

    // Driven values
    function longint sample_of(int lead, longint tick);
      return sample[lead][tick-first_tick];
    endfunction

    function logic [3:0] flags_of(int lead, longint tick);
      return flags[lead][tick-first_tick];
    endfunction

    // History as the read port returns it: zero before the segment
    function longint history_sample(int lead, longint position);
      return (position < segment_first) ? 0 : sample[lead][position-first_tick];
    endfunction

    function logic [3:0] history_flags(int lead, longint position);
      return (position < segment_first) ? 4'd0 : flags[lead][position-first_tick];
    endfunction

    function longint history_coef(int lead, longint position);
      return (position < segment_first) ? 0 : lift.coefficient(lead, position);
    endfunction

    // Watermark, register values and bank events driven with each tick
    function longint next_watermark(longint tick, int lag);
      longint value = tick - lag;
      if (plan_next < plans.size() && plans[plan_next].tick - 1 < value) begin
        value = plans[plan_next].tick - 1;
      end
      if (value < watermark_driven) value = watermark_driven;
      watermark_driven = value;
      if ((test == "basic" || test == "random") && (tick - first_tick) % 500 == 0) begin
        pre_register = pre_choices[$urandom_range(pre_choices.size()-1)];
      end
      if (test == "random" && (tick - first_tick) % 700 == 0) begin
        pause_register = 300 + $urandom_range(3200);
      end
      while (bank_events.size() > 0 && bank_events[0].tick <= tick) begin
        active_bank   = bank_events[0].active_bank;
        bank_valid[0] = bank_events[0].valid0;
        bank_valid[1] = bank_events[0].valid1;
        void'(bank_events.pop_front());
      end
      return value;
    endfunction

    function bit fiducial_to_report(longint tick, output fiducial_plan_t plan);
      if (plan_next < plans.size() && plans[plan_next].report == tick) begin
        plan = plans[plan_next];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void fiducial_driven(fiducial_plan_t plan);
      plan_next++;
    endfunction

    function void fiducial_arrived(fiducial_t fiducial);
      fiducial_plan_t plan = plans[plan_next-1];
      if (fiducial.tick != tick_t'(plan.tick)) fail("fiducial monitor out of step");
      arrivals.push_back(plan);
    endfunction

    // Beats that still hold a slot
    function int in_flight(output bit [3:0] used, output bit pending);
      int count = 0;
      used = '0;
      pending = 1'b0;
      foreach (beats[index]) begin
        if (beats[index].allocated && !beats[index].recorded && !beats[index].lost) begin
          count++;
          used[beats[index].slot] = 1'b1;
          if (!beats[index].post_done) pending = 1'b1;
        end
      end
      return count;
    endfunction

    // Start of the tick work: finish the last tick, then timeouts and the fiducial
    function void work_start(longint tick, longint watermark_value, longint cycle,
                             logic [1:0] bank_busy);
      bit [3:0] used;
      bit pending;
      logic [1:0] busy_expected = '0;
      if (work_tick >= 0) finalize();
      work_tick = tick;
      watermark = watermark_value;

      foreach (beats[index]) begin
        beat_entry beat = beats[index];
        if (beat.allocated && !beat.lost && !beat.recorded) busy_expected[beat.bank] = 1'b1;
      end
      if (bank_busy !== busy_expected) begin
        fail($sformatf("tick %0d bank_busy %b expected %b", tick, bank_busy, busy_expected));
      end

      // Timeouts first
      foreach (beats[index]) begin
        beat_entry beat = beats[index];
        if (beat.allocated && !beat.lost && !beat.post_done && beat.alloc_tick < tick
            && watermark_value >= beat.plan.tick + beat.pause) begin
          beat.post_done = 1'b1;
          beat.post_tick = tick;
          beat.post_rr = beat.pause;
          beat.pause_flag = 1'b1;
        end
      end

      if (arrivals.size() > 1) fail("two fiducials in one tick");
      if (arrivals.size() > 0) begin
        fiducial_plan_t plan = arrivals.pop_front();
        beat_entry beat = new(plan);
        longint rr = 0;
        longint sum = 0;
        int count_before = in_flight(used, pending);
        if (count_before == 2 && pending) three_with_pending = 1'b1;
        foreach (beats[index]) begin
          beat_entry older = beats[index];
          if (older.allocated && !older.lost && !older.post_done) begin
            older.post_done = 1'b1;
            older.post_tick = tick;
            older.post_rr = (plan.tick - older.plan.tick > RrLimit) ? RrLimit
                                                                     : plan.tick - older.plan.tick;
          end
        end

        // RR history
        if (previous_valid) begin
          rr = (plan.tick - previous_tick > RrLimit) ? RrLimit : plan.tick - previous_tick;
          if (!rr_filled) foreach (rr_history[entry]) rr_history[entry] = rr;
          else begin
            for (int entry = 7; entry > 0; entry--) rr_history[entry] = rr_history[entry-1];
            rr_history[0] = rr;
          end
          rr_filled = 1'b1;
          foreach (rr_history[entry]) sum += rr_history[entry];
          beat.pre_rr = rr;
          beat.average_rr = sum >>> 3;
        end else begin
          beat.pre_rr = 0;
          beat.average_rr = 0;
        end
        previous_valid = 1'b1;
        previous_tick  = plan.tick;

        if (in_flight(used, pending) >= 3) begin
          fail($sformatf("fiducial %0d finds no free slot", plan.tick));
        end else begin
          beat.alloc_tick = tick;
          beat.pre = clamp(pre_register, 96, 128);
          beat.pause = clamp(pause_register, 400, 3000);
          pending_alloc = beat;
          beats.push_back(beat);
        end
      end
    endfunction

    // Allocation from the tracker
    function void allocated(alloc_t alloc, longint cycle, logic [1:0] bank_busy);
      bit [3:0] used;
      bit pending;
      int lowest = 0;
      int count;
      if (pending_alloc == null) begin
        fail($sformatf("allocation of slot %0d with no fiducial", alloc.slot));
        return;
      end
      count = in_flight(used, pending);
      while (lowest < 3 && used[lowest]) lowest++;
      if (int'(alloc.slot) != lowest) begin
        fail($sformatf(
             "fiducial %0d got slot %0d, lowest free is %0d",
             pending_alloc.plan.tick,
             alloc.slot,
             lowest
             ));
      end
      if (alloc.bank != 1'(active_bank) || alloc.model_valid != bank_valid[active_bank]) begin
        fail($sformatf(
             "allocation bank %0d valid %0d expected %0d %0d",
             alloc.bank,
             alloc.model_valid,
             active_bank,
             bank_valid[active_bank]
             ));
      end
      pending_alloc.slot = alloc.slot;
      pending_alloc.bank = alloc.bank;
      pending_alloc.model_valid = alloc.model_valid;
      pending_alloc.allocated = 1'b1;
      if (!alloc.model_valid) begin
        pending_alloc.ready_cycle = cycle + $urandom_range(1, 20);
        if (pending_alloc.ready_cycle < earliest_verdict)
          earliest_verdict = pending_alloc.ready_cycle;
      end
      pending_alloc = null;
      allocations++;
      if (count + 1 > max_in_flight) max_in_flight = count + 1;
    endfunction

    // Posts are checked per tick; the stand-in counts them per beat
    function void posted(post_t post, longint cycle);
      beat_entry owner = null;
      dut_posts.push_back(post);
      foreach (beats[index]) begin
        if (beats[index].allocated && !beats[index].lost && !beats[index].recorded
            && beats[index].slot == int'(post.slot)) begin
          owner = beats[index];
        end
      end
      if (owner == null) begin
        fail($sformatf("post to free slot %0d", post.slot));
        return;
      end
      if (owner.posted[post.feature]) begin
        fail($sformatf("feature %0d posted twice to fiducial %0d", post.feature, owner.plan.tick));
      end
      owner.posted[post.feature] = 1'b1;
      owner.posts_seen++;
      if (int'(post.feature) >= feature_count[owner.bank]) begin
        fail($sformatf("feature %0d posted past the feature count", post.feature));
      end
      if (owner.posts_seen == feature_count[owner.bank]) begin
        owner.ready_cycle = cycle + $urandom_range(verdict_delay_min, verdict_delay_max);
        owner.ready_tick  = work_tick + $urandom_range(verdict_ticks_min, verdict_ticks_max);
        if (owner.ready_cycle < earliest_verdict) earliest_verdict = owner.ready_cycle;
      end
    endfunction

    // Ready once every entry is posted, so a model without post-RR answers early
    function bit stand_in_ready(beat_entry beat, longint cycle);
      return beat.ready_cycle >= 0 && beat.ready_cycle <= cycle && beat.ready_tick <= work_tick;
    endfunction

    // Verdicts leave in fiducial order
    function bit verdict_due(longint cycle, output verdict_t verdict);
      if (cycle < earliest_verdict) return 1'b0;
      earliest_verdict = longint'(1) << 62;
      foreach (beats[index]) begin
        beat_entry beat = beats[index];
        if (!beat.allocated || beat.lost || beat.verdict_sent) continue;
        if (!stand_in_ready(beat, cycle)) begin
          if (beat.ready_cycle >= 0) begin
            earliest_verdict = (beat.ready_cycle > cycle) ? beat.ready_cycle : cycle + 1;
          end
          return 1'b0;
        end
        earliest_verdict = cycle + 1;
        verdict = '0;
        verdict.slot = slot_t'(beat.slot);
        verdict.class_id = class_t'($urandom_range(4));
        for (int score = 0; score < NumClasses; score++) verdict.score[score] = score_t'($urandom);
        verdict.margin = score_t'($urandom);
        verdict.version = beat.model_valid ? version_t'(16'h100 + beat.bank) : '0;
        verdict.no_model = !beat.model_valid;
        beat.verdict = verdict;
        beat.verdict_sent = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Feature finality and value
    function longint detail_position(longint start, int position, int level);
      longint half = longint'(1) << (level - 1);
      longint span = longint'(1) << level;
      longint target = start + position;
      return target - ((target - half) % span);
    endfunction

    function longint approx_position(longint start, int position);
      longint target = start + position;
      return target - (target % 32);
    endfunction

    function longint energy_sum(int lead, int level, longint start, output longint last);
      longint half = longint'(1) << (level - 1);
      longint span = longint'(1) << level;
      longint sum = 0;
      for (longint position = start; position <= start + WindowLast; position++) begin
        if (position % span == half) begin
          longint value = history_coef(lead, position);
          sum += value * value;
          last = position;
        end
      end
      return sum;
    endfunction

    function void qrs_measure(beat_entry beat, output longint amplitude[3], output longint width);
      width = 0;
      for (int lead = 0; lead < 3; lead++) begin
        longint high = -40000;
        longint low = 40000;
        longint high_at = 0;
        longint low_at = 0;
        longint spread;
        for (
            longint position = beat.plan.tick - QrsBefore;
            position <= beat.plan.tick + QrsAfter;
            position++
        ) begin
          longint value = history_sample(lead, position);
          if (value > high) begin
            high = value;
            high_at = position;
          end
          if (value < low) begin
            low = value;
            low_at = position;
          end
        end
        amplitude[lead] = saturate(high - low);
        spread = (high_at > low_at) ? high_at - low_at : low_at - high_at;
        if (spread > width) width = spread;
      end
    endfunction

    // Is a descriptor due at a tick, and with which value
    function bit due(beat_entry beat, descriptor_t entry, longint tick, output longint value);
      longint start = beat.window_start();
      bit fresh = (beat.alloc_tick == tick);
      int lead = (entry.lead > 2) ? 2 : int'(entry.lead);
      int level = (entry.level == 0) ? 1 : (entry.level > 5) ? 5 : int'(entry.level);
      longint final_tick;
      longint position;
      longint last;
      longint amplitude[3];
      longint width;
      value = 0;
      case (entry.kind)
        FeaturePreRr: begin
          value = beat.pre_rr;
          return fresh;
        end
        FeatureAverageRr: begin
          value = beat.average_rr;
          return fresh;
        end
        FeaturePostRr: begin
          value = beat.post_rr;
          return beat.post_done && beat.post_tick == tick;
        end
        FeatureDetail: begin
          position   = detail_position(start, int'(entry.position), level);
          final_tick = position + DetailDelay[level];
        end
        FeatureApprox: begin
          position   = approx_position(start, int'(entry.position));
          final_tick = position + ApproxDelay;
        end
        FeatureEnergy: begin
          last = start + WindowLast;
          last = last - ((last - (longint'(1) << (level - 1))) % (longint'(1) << level));
          final_tick = last + DetailDelay[level];
        end
        FeatureQrsWidth, FeatureQrsAmplitude: final_tick = beat.plan.tick + QrsAfter;
        default: return 1'b0;
      endcase
      if (fresh ? (final_tick > tick) : (final_tick != tick)) return 1'b0;
      case (entry.kind)
        FeatureDetail, FeatureApprox: value = saturate(history_coef(lead, position));
        FeatureEnergy: begin
          value = energy_sum(lead, level, start, last) >> entry.shift;
          if (value > 32767) value = 32767;
        end
        default: begin
          qrs_measure(beat, amplitude, width);
          value = (entry.kind == FeatureQrsWidth) ? width : amplitude[lead];
        end
      endcase
      return 1'b1;
    endfunction

    // Compare the posts of the finished tick with the model, in order
    function void finalize();
      post_t expected[$];
      if (pending_alloc != null) begin
        fail($sformatf(
             "fiducial %0d was not allocated in tick %0d", pending_alloc.plan.tick, work_tick));
        pending_alloc.lost = 1'b1;
        pending_alloc = null;
      end
      foreach (beats[index]) begin
        beat_entry beat = beats[index];
        if (!beat.allocated || beat.lost || !beat.model_valid) continue;
        if (beat.alloc_tick > work_tick) continue;
        if (beat.recorded && beat.record_tick < work_tick) continue;
        for (int entry = 0; entry < feature_count[beat.bank]; entry++) begin
          longint value;
          if (due(beat, descriptors[beat.bank][entry], work_tick, value)) begin
            post_t item;
            item.slot = slot_t'(beat.slot);
            item.feature = feature_index_t'(entry);
            item.value = feature_t'(value);
            expected.push_back(item);
            if (value == 32767 || value == -32768) saturated_posts++;

            // Count coefficient features at each limit
            if (descriptors[beat.bank][entry].kind inside {FeatureDetail, FeatureApprox}) begin
              if (value == -32768) low_limit_coefs++;
              if (value == 32767) high_limit_coefs++;
            end
          end
        end
      end
      if (expected.size() != dut_posts.size()) begin
        fail($sformatf(
             "tick %0d: %0d posts, expected %0d", work_tick, dut_posts.size(), expected.size()));
      end
      foreach (expected[index]) begin
        if (index >= dut_posts.size()) break;
        if (dut_posts[index] != expected[index]) begin
          fail($sformatf(
               "tick %0d post %0d: slot %0d feature %0d value %0d, expected slot %0d feature %0d value %0d",
               work_tick,
               index,
               dut_posts[index].slot,
               dut_posts[index].feature,
               dut_posts[index].value,
               expected[index].slot,
               expected[index].feature,
               expected[index].value
               ));
        end
      end
      posts_checked += expected.size();
      dut_posts.delete();
    endfunction

    // Beat record of the oldest beat still holding a slot
    function void recorded(beat_t beat, longint cycle);
      beat_entry oldest = null;
      logic [3:0] mask[3];
      foreach (beats[index]) begin
        if (beats[index].allocated && !beats[index].lost && !beats[index].recorded) begin
          oldest = beats[index];
          break;
        end
      end
      if (oldest == null) begin
        fail("beat record with no beat in flight");
        return;
      end
      for (int lead = 0; lead < 3; lead++) begin
        mask[lead] = '0;
        for (
            longint position = oldest.window_start();
            position <= oldest.window_start() + WindowLast;
            position++
        ) begin
          mask[lead] |= history_flags(lead, position);
        end
      end
      if (!oldest.verdict_sent)
        fail($sformatf("record of %0d before its verdict", oldest.plan.tick));
      if (!oldest.post_done) fail($sformatf("record of %0d before its post-RR", oldest.plan.tick));
      if (oldest.window_start() + WindowLast > work_tick) begin
        fail($sformatf("record of %0d before its window ends", oldest.plan.tick));
      end
      if (beat.tick != tick_t'(oldest.plan.tick) || beat.search_back != oldest.plan.search_back
          || beat.late != oldest.plan.late || beat.pacer != oldest.plan.pacer
          || beat.class_id != oldest.verdict.class_id || beat.score != oldest.verdict.score
          || beat.margin != oldest.verdict.margin || beat.version != oldest.verdict.version
          || beat.no_model != oldest.verdict.no_model
          || beat.pre_rr != 16'(oldest.pre_rr) || beat.post_rr != 16'(oldest.post_rr)
          || beat.average_rr != 16'(oldest.average_rr) || beat.pause != oldest.pause_flag
          || beat.quality[0] != mask[0] || beat.quality[1] != mask[1]
          || beat.quality[2] != mask[2]) begin
        fail($sformatf(
             "record %0d: pre %0d post %0d avg %0d pause %0d mask %h, expected tick %0d pre %0d post %0d avg %0d pause %0d mask %h%h%h",
             beat.tick,
             beat.pre_rr,
             beat.post_rr,
             beat.average_rr,
             beat.pause,
             beat.quality,
             oldest.plan.tick,
             oldest.pre_rr,
             oldest.post_rr,
             oldest.average_rr,
             oldest.pause_flag,
             mask[2],
             mask[1],
             mask[0]
             ));
      end
      if (test == "lead_off" && oldest.plan.tick == plans[2].tick) begin
        $display("  lead-off beat %0d mask %h", beat.tick, beat.quality);
        if (mask[1][0] != 1'b1) fail("lead-off span missed the window");
      end
      if (oldest.pause_flag)
        $display("  beat %0d post-RR timed out at %0d", beat.tick, oldest.post_tick);
      oldest.recorded = 1'b1;
      oldest.record_tick = work_tick;
      records++;
    endfunction

    // Clear or reset: every beat in flight is lost and the history restarts at the next tick
    function void cleared(string which);
      $display("  %s in tick %0d with %0d beats in flight", which, work_tick, count_in_flight());
      foreach (beats[index]) begin
        if (beats[index].allocated && !beats[index].recorded) beats[index].lost = 1'b1;
      end
      if (pending_alloc != null) pending_alloc.lost = 1'b1;
      pending_alloc = null;
      arrivals.delete();
      dut_posts.delete();
      work_tick = -1;
      earliest_verdict = 0;
      previous_valid = 1'b0;
      rr_filled = 1'b0;
      allocations = 0;
      segment_first = next_tick;
      transform_segment();
    endfunction

    function int count_in_flight();
      bit [3:0] used;
      bit pending;
      return in_flight(used, pending);
    endfunction

    // End of test checks
    function void finish(logic [31:0] beat_count, logic [15:0] overflow_count);
      if (work_tick >= 0) finalize();
      work_tick = -1;
      foreach (beats[index]) begin
        if (beats[index].allocated && !beats[index].lost && !beats[index].recorded) begin
          fail($sformatf("fiducial %0d never got a record", beats[index].plan.tick));
        end
      end
      if (plan_next != plans.size()) begin
        fail($sformatf(
             "fiducial %0d due at tick %0d was never reported",
             plans[plan_next].tick,
             plans[plan_next].report
             ));
      end
      if (beat_count != 32'(allocations))
        fail($sformatf("beat count %0d expected %0d", beat_count, allocations));
      if (overflow_count != '0) fail($sformatf("slot overflow count %0d", overflow_count));
      if (test == "rr240" && !three_with_pending) begin
        fail("never three beats in flight with post-RR pending");
      end
      if (test == "full_scale" && (low_limit_coefs == 0 || high_limit_coefs == 0)) begin
        fail($sformatf(
             "coefficient features at the limits: %0d low, %0d high, expected both",
             low_limit_coefs,
             high_limit_coefs
             ));
      end
      if (posts_checked == 0) fail("no post was checked");
      if (rest_checks == 0) fail("outputs were never checked after a reset");
    endfunction
  endclass

endpackage
