// Beat model self-tests

package rbl_beat_model_test_pkg;
  import rbl_pkg::*;

  `include "rbl_image_builder.svh"
  `include "rbl_lifting_model.svh"
  `include "rbl_tree_model.svh"
  `include "rbl_feature_model.svh"
  `include "rbl_ring_model.svh"
  `include "rbl_beat_model.svh"
endpackage

module tb_beat_model;
  import rbl_pkg::*;
  import rbl_beat_model_test_pkg::*;

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH %s", message);
    end
  endfunction

  // CRC of the standard check string and of the empty string
  task automatic test_crc();
    bit [7:0] text[$];
    string check_string = "123456789";
    bit [31:0] words[$];
    foreach (check_string[i]) text.push_back(check_string[i]);
    check(rbl_image_builder::crc32_bytes(text) == 32'hCBF4_3926, $sformatf(
          "CRC of 123456789 is 0x%08x", rbl_image_builder::crc32_bytes(text)));
    text.delete();
    check(rbl_image_builder::crc32_bytes(text) == 32'h0, "CRC of nothing");

    // Word order is little-endian: "1234" as one word
    words.push_back(32'h3433_3231);
    text = '{8'h31, 8'h32, 8'h33, 8'h34};
    check(rbl_image_builder::crc32_words(words, 1) == rbl_image_builder::crc32_bytes(text),
          "CRC byte order of words");
    $display("crc: CRC-32 of 123456789 = 0x%08x", rbl_image_builder::crc32_bytes(
             '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}));
  endtask

  // Random images parse back with the same content and figures
  task automatic test_images(int unsigned count);
    rbl_image_builder builder;
    rbl_tree_model bank;
    bit [31:0] image[$];
    load_reason_e reason;
    int unsigned accepted = 0;
    int unsigned over = 0;
    for (int unsigned i = 0; i < count; i++) begin
      builder = new(16'(i + 1));
      bank = new();
      builder.random_model($urandom_range(64, 1), $urandom_range(64, 1), $urandom_range(6));
      builder.build(image);
      reason = bank.load(image, '{0, 0});
      check(image.size() == builder.word_count(), "image length");
      if (builder.within_budget('{0, 0})) begin
        check(
            reason == LoadOk, $sformatf(
            "image %0d rejected with %s: %s (%s)", i, reason.name(), bank.detail, builder.describe()
            ));
        accepted++;
      end else begin
        check(reason == LoadOverBudget, $sformatf(
              "image %0d over budget gave %s (%s)", i, reason.name(), builder.describe()));
        over++;
      end
      if (reason != LoadOk) continue;
      check(bank.version == builder.version, "version");
      check(bank.feature_count == builder.feature_count(), "feature count");
      check(bank.tree_count == builder.tree_count(), "tree count");
      for (int lane = 0; lane < 2; lane++) begin
        check(bank.lane_f[lane] == builder.lane_f(lane), $sformatf(
              "lane %0d F %0d, builder %0d", lane, bank.lane_f[lane], builder.lane_f(lane)));
        check(bank.lane_p[lane] == builder.lane_p(lane), $sformatf(
              "lane %0d P %0d, builder %0d", lane, bank.lane_p[lane], builder.lane_p(lane)));
      end
      foreach (builder.descriptors[d])
      check(bank.descriptors[d] == builder.descriptors[d], "descriptor");
      foreach (builder.tree_first[t]) begin
        check(bank.trees[t].lane == builder.tree_lane[t], "tree lane");
        check(bank.trees[t].class_id == builder.tree_class[t], "tree class");
        for (int unsigned k = 0; k < builder.tree_size[t]; k++) begin
          int unsigned at = int'(bank.trees[t].root) + k;
          check(bank.lane_words[bank.trees[t].lane][at] == builder.nodes[builder.tree_first[t]+k],
                $sformatf(
                "image %0d tree %0d node %0d: parsed %08x, built %08x",
                i,
                t,
                k,
                bank.lane_words[bank.trees[t].lane][at],
                builder.nodes[builder.tree_first[t]+k]
                ));
        end
      end
    end
    $display("images: %0d random images parsed back, %0d accepted, %0d over budget", count,
             accepted, over);
  endtask

  // Full models at the budget edge, with and without post-RR
  task automatic test_budget();
    rbl_image_builder builder;
    rbl_tree_model bank;
    bit [31:0] image[$];
    load_reason_e reason;
    int post_rr;
    int unsigned size;

    // 64 trees of depth 6 give F = 224 per lane, exactly at the edge
    builder = new(7);
    builder.random_features(63, 8'b1111_1101);
    size = 2 * $urandom_range(31, 6) + 1;
    for (int t = 0; t < 64; t++) builder.shaped_tree(t % 5, size, 6);
    builder.build(image);
    bank   = new();
    reason = bank.load(image, '{0, 0});
    check(reason == LoadOk, $sformatf("edge model gave %s: %s", reason.name(), bank.detail));
    check(builder.lane_f(0) == 224 && builder.lane_f(1) == 224, $sformatf(
          "edge model F %0d/%0d", builder.lane_f(0), builder.lane_f(1)));
    $display("budget: edge model %s, %s", reason.name(), builder.describe());

    // The same lanes with any active P are over
    reason = bank.load(image, '{1, 0});
    check(reason == LoadOverBudget, $sformatf("edge model with active P 1 gave %s", reason.name()));

    // One post-RR root pushes a lane over by its walk
    post_rr = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
    builder.nodes[builder.tree_first[0]][30:25] = post_rr;
    builder.build(image);
    reason = bank.load(image, '{0, 0});
    check(reason == LoadOverBudget, $sformatf("post-RR edge model gave %s", reason.name()));
    check(builder.lane_p(0) == 7, $sformatf("post-RR root P %0d", builder.lane_p(0)));
    $display("budget: post-RR root over the edge %s, %s", reason.name(), builder.describe());

    // With one tree less in lane 1 the post-RR walk fits exactly
    builder = new(8);
    builder.random_features(10, 8'b1111_1101);
    for (int t = 0; t < 63; t++) builder.shaped_tree(t % 5, size, 6, t % 2);
    post_rr = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
    builder.nodes[builder.tree_first[1]][30:25] = post_rr;
    builder.build(image);
    reason = bank.load(image, '{0, 0});
    check(builder.lane_f(1) + builder.lane_p(1) == 224, $sformatf(
          "lane 1 F+P %0d", builder.lane_f(1) + builder.lane_p(1)));
    check(reason == LoadOk, $sformatf(
          "post-RR model at the edge gave %s: %s", reason.name(), bank.detail));
    $display("budget: post-RR model at the edge %s, %s", reason.name(), builder.describe());

    // The largest node count splits within the lanes
    builder = new(9);
    builder.random_features(8);
    for (int t = 0; t < 33; t++) builder.shaped_tree(0, 121, 6);
    for (int t = 0; t < 31; t++) void'(builder.add_tree(1, '{rbl_image_builder::leaf_node(5)}));
    builder.build(image);
    check(builder.lane_nodes[0] <= 2112 && builder.lane_nodes[1] <= 2112, $sformatf(
          "4,024 nodes split %0d/%0d", builder.lane_nodes[0], builder.lane_nodes[1]));
    $display("budget: 33 x 121 + 31 x 1 nodes split %0d/%0d", builder.lane_nodes[0],
             builder.lane_nodes[1]);
  endtask

  // Every malformed variant gives its reason and nothing else
  task automatic test_malformed(int unsigned rounds);
    rbl_image_builder builder;
    rbl_tree_model bank;
    bit [31:0] image[$];
    load_reason_e expected;
    load_reason_e reason;
    for (int unsigned r = 0; r < rounds; r++) begin
      for (
          int kind = rbl_image_builder::MalformedMagic;
          kind <= rbl_image_builder::MalformedCrc;
          kind++
      ) begin
        builder = new(16'(100 + r));
        builder.random_model($urandom_range(40, 2), $urandom_range(40, 2), $urandom_range(6, 2));
        builder.shaped_tree($urandom_range(4), 7, 3);
        if (kind == rbl_image_builder::MalformedDepth) builder.add_deep_tree();
        // Keep the model well inside the budget so the fault is the only reason
        while (!builder.within_budget(
            '{0, 0}
        )) begin
          builder.tree_first.pop_front();
          builder.tree_size.pop_front();
          builder.tree_class.pop_front();
          builder.tree_lane_request.pop_front();
          builder.place();
        end
        if (kind == rbl_image_builder::MalformedDepth) begin
          expected = LoadTooDeep;
          builder.build(image);
        end else begin
          expected = builder.build_malformed(rbl_image_builder::malformed_e'(kind), image);
        end
        bank   = new();
        reason = bank.load(image, '{0, 0});
        check(reason == expected, $sformatf(
              "%s gave %s, expected %s: %s",
              rbl_image_builder::malformed_e'(kind),
              reason.name(),
              expected.name(),
              bank.detail
              ));
      end
    end
    $display("malformed: %0d rounds of %0d variants", rounds, rbl_image_builder::MalformedCrc);
  endtask

  // Hand-made trees with saturation, ties and margins
  task automatic test_trees();
    rbl_image_builder builder;
    rbl_tree_model bank;
    rbl_tree_model::result_t result;
    bit [31:0] image[$];
    feature_t values[64];

    builder = new(3);
    void'(builder.add_feature(rbl_image_builder::descriptor(FeaturePreRr)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureDetail, 1, 3, 40)));

    // f0 < 500 goes to 100, else f1 < -20 goes to -7, else 20000
    void'(builder.add_tree(
        2,
        '{
            rbl_image_builder::internal_node(0, 2, 500),
            rbl_image_builder::leaf_node(100),
            rbl_image_builder::internal_node(1, 2, -20),
            rbl_image_builder::leaf_node(-7),
            rbl_image_builder::leaf_node(20000)
        }
    ));
    void'(builder.add_tree(2, '{rbl_image_builder::leaf_node(20000)}));
    void'(builder.add_tree(
        1,
        '{
            rbl_image_builder::internal_node(1, 2, 0),
            rbl_image_builder::leaf_node(-32768),
            rbl_image_builder::leaf_node(-32768)
        }
    ));
    void'(builder.add_tree(1, '{rbl_image_builder::leaf_node(-32768)}));
    void'(builder.add_tree(0, '{rbl_image_builder::leaf_node(100)}));
    builder.build(image);
    bank = new();
    check(bank.load(image, '{0, 0}) == LoadOk, "hand model accepted");

    // Left walk: class 2 has 20100, class 0 has 100
    values = '{default: 0};
    values[0] = 499;
    result = bank.evaluate(values);
    check(
        result.class_id == 2 && result.score[2] == 20100 && result.score[1] == -32768 && result.score[0] == 100 &&
          result.margin == 20000,
        $sformatf("left walk: %s", rbl_tree_model::format(result)));
    check(result.reads == 2 + 1 + 2 + 1 + 1, $sformatf("left walk reads %0d", result.reads));

    // Equal threshold goes right, class 2 saturates, margin saturates
    values[0] = 500;
    values[1] = -20;
    result = bank.evaluate(values);
    check(result.score[2] == 32767 && result.score[1] == -32768 && result.margin == 32667,
          $sformatf("right walk: %s", rbl_tree_model::format(result)));

    // Ties go to the lower class
    values[1] = -21;
    builder.nodes[builder.tree_first[4]] = rbl_image_builder::leaf_node(19993);
    builder.build(image);
    void'(bank.load(image, '{0, 0}));
    result = bank.evaluate(values);
    check(
        result.class_id == 0 && result.score[0] == 19993 && result.score[2] == 19993 && result.margin == 0,
        $sformatf("tie: %s", rbl_tree_model::format(result)));

    // No model
    bank   = new();
    result = bank.evaluate(values);
    check(result.class_id == 4 && result.no_model && result.version == 0 && result.margin == 0,
          "no model verdict");
    $display("trees: hand-made walks, saturation, ties and no-model checked");
  endtask

  // Streaming in-place lifting against the whole-array transform and its inverse
  task automatic test_lifting(string pattern, int unsigned ticks);
    rbl_lifting_model lifting;
    beat_sample_t samples[NumLeads];
    quality_t flags[NumLeads];
    int signed block[NumLeads][$];
    int signed coefs[$];
    int signed final_coefs[$];
    int signed rebuilt[$];
    longint start;
    int signed largest = 0;
    real weights[$];

    lifting = new();
    start   = $urandom_range(5000, 1);
    flags   = '{default: '0};
    if (pattern == "worst") worst_case_signs(start, ticks, weights);

    // Stream the ticks
    for (int unsigned i = 0; i < ticks; i++) begin
      foreach (samples[lead]) begin
        case (pattern)
          "alternating": samples[lead] = (i % 2) ? -16'sd32768 : 16'sd32767;
          "worst":
          samples[lead] = weights[i] * (lead == 2 ? -1 : 1) >= 0 ? 16'sd32767 : -16'sd32768;
          default: samples[lead] = $urandom();
        endcase
        block[lead].push_back(samples[lead]);
      end
      lifting.push(start + i, samples, flags);
    end

    for (int lead = 0; lead < NumLeads; lead++) begin
      // Final positions match the whole-array transform
      rbl_lifting_model::forward(block[lead], start, coefs);
      final_coefs.delete();
      for (int unsigned i = 0; i < ticks; i++) begin
        longint p = start + i;
        if (rbl_lifting_model::final_tick(p) <= start + ticks - 1) begin
          check(lifting.read_coef(lead, p) == coefs[i], $sformatf(
                "%s lead %0d position %0d: stream %0d, array %0d",
                pattern,
                lead,
                p,
                lifting.read_coef(
                    lead, p
                ),
                coefs[i]
                ));
          final_coefs.push_back(lifting.read_coef(lead, p));
          if (coefs[i] > largest) largest = coefs[i];
          if (-coefs[i] > largest) largest = -coefs[i];
        end else begin
          final_coefs.push_back(0);
        end
      end

      // The inverse gives back every sample far enough from the open end
      rbl_lifting_model::inverse(coefs, start, rebuilt);
      foreach (rebuilt[i])
      check(rebuilt[i] == block[lead][i], $sformatf("%s lead %0d inverse at %0d", pattern, lead, i
            ));
      rbl_lifting_model::inverse(final_coefs, start, rebuilt);
      for (int unsigned i = 0; i + 128 < ticks; i++)
      check(rebuilt[i] == block[lead][i], $sformatf(
            "%s lead %0d inverse of final values at %0d: %0d, sample %0d",
            pattern,
            lead,
            i,
            rebuilt[i],
            block[lead][i]
            ));
    end
    check(lifting.range_errors == 0, "coefficients within 19 bits");
    $display("lifting %s: %0d ticks from %0d, largest coefficient %0d (19-bit limit 262143)",
             pattern, ticks, start, largest);
  endtask

  // Signs of the level-5 detail filter around its positions, from a real-valued transform
  task automatic worst_case_signs(longint start, int unsigned ticks, output real weights[$]);
    real impulse[$];
    real response[$];
    longint target;
    weights = {};
    for (int unsigned i = 0; i < ticks; i++) weights.push_back(0.0);

    // Equivalent filter of d5 at each level-5 detail position, by linearity
    target = start + 200 - ((start + 200) % 32) + 16;
    for (int unsigned k = 0; k < ticks; k++) begin
      impulse = {};
      for (int unsigned i = 0; i < ticks; i++) impulse.push_back(i == k ? 1.0 : 0.0);
      real_forward(impulse, start, response);
      weights[k] = response[target-start];
      if (k > target - start + 64) break;
    end
  endtask

  function automatic void real_forward(real block[$], longint base, output real result[$]);
    real a[$];
    longint h;
    a = block;
    for (int unsigned j = 1; j <= 5; j++) begin
      h = longint'(1) << (j - 1);
      foreach (a[i])
      if ((base + i) % (2 * h) == h)
        a[i] = a[i] - 0.5 * ((i >= h ? a[i-h] : 0.0) + (i + h < a.size() ? a[i+h] : 0.0));
      foreach (a[i])
      if ((base + i) % (2 * h) == 0)
        a[i] = a[i] + 0.25 * ((i >= h ? a[i-h] : 0.0) + (i + h < a.size() ? a[i+h] : 0.0));
    end
    result = a;
  endfunction

  // Features of beats at every kind, against the whole-array transform
  task automatic test_features();
    rbl_beat_model model;
    rbl_image_builder builder;
    bit [31:0] image[$];
    tick_bus_t bus;
    fiducial_t fiducial;
    int signed block[NumLeads][$];
    int signed transform[NumLeads][$];
    longint first_tick;
    longint fiducials[$];
    int unsigned rr_values[$];
    int unsigned posted_count = 0;
    int unsigned catch_up = 0;
    int unsigned ticks;
    descriptor_t d;

    // Grid snapping and finality at a window start of 1000
    d = rbl_image_builder::descriptor(FeatureDetail, 0, 3, 0);
    check(rbl_feature_model::coefficient_position(d, 1000) == 996, "level-3 detail snaps to 996");
    check(rbl_feature_model::final_tick(d, 1096, 1000) == 1006, "level-3 detail final at 1006");
    d = rbl_image_builder::descriptor(FeatureApprox, 0, 5, 0);
    check(rbl_feature_model::coefficient_position(d, 1000) == 992, "approximation snaps to 992");
    check(rbl_feature_model::final_tick(d, 1096, 1000) == 1054, "approximation final at 1054");
    d = rbl_image_builder::descriptor(FeatureDetail, 0, 1, 5);
    check(rbl_feature_model::coefficient_position(d, 1000) == 1005, "level-1 detail at 1005");
    d = rbl_image_builder::descriptor(FeatureEnergy, 0, 2, 0, 3);
    check(rbl_feature_model::final_tick(d, 1096, 1000) == 1258, "level-2 energy final at 1258");

    // A model that reads every kind, with negative offsets at every level
    builder = new(21);
    void'(builder.add_feature(rbl_image_builder::descriptor(FeaturePreRr)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureAverageRr)));
    for (int level = 1; level <= 5; level++) begin
      void'(builder.add_feature(
          rbl_image_builder::descriptor(FeatureDetail, level % 3, level, $urandom_range(40))
      ));
      void'(builder.add_feature(
          rbl_image_builder::descriptor(FeatureDetail, (level + 1) % 3, level, $urandom_range(255))
      ));
      void'(builder.add_feature(
          rbl_image_builder::descriptor(FeatureEnergy, level % 3, level, 0, $urandom_range(20))
      ));
    end
    void'(builder.add_feature(
        rbl_image_builder::descriptor(FeatureApprox, 2, 5, $urandom_range(255))
    ));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureQrsWidth)));
    for (int lead = 0; lead < 3; lead++)
      void'(builder.add_feature(rbl_image_builder::descriptor(FeatureQrsAmplitude, lead)));
    for (int t = 0; t < 12; t++) builder.random_tree(t % 5, 4);
    builder.build(image);
    model = new();
    check(model.stage_load(image) == LoadOk, "feature model image accepted");
    model.begin_load();
    void'(model.end_load());

    // Beats 230 to 700 ticks apart, each taken 24 ticks late, one found far back
    first_tick = $urandom_range(3000, 100);
    fiducials = '{
        first_tick + 300,
        first_tick + 900,
        first_tick + 1130,
        first_tick + 1830,
        first_tick + 2300
    };
    ticks = 2500;
    for (int unsigned i = 0; i < ticks; i++) begin
      longint n = first_tick + i;
      bus = '0;
      bus.index = n;
      foreach (bus.beat_sample[lead]) begin
        bus.beat_sample[lead] = (i % 97 < 3) ? 16'sd20000 - 1000 * lead :
            16'($urandom_range(4000)) - 16'sd2000;
        bus.quality[lead] = (i == 1800 && lead == 1) ? 4'b0001 : 4'b0000;
        block[lead].push_back(bus.beat_sample[lead]);
      end
      model.tick_bus(bus);
      foreach (fiducials[k])
      if (n == fiducials[k] + (k == 3 ? 370 : 24)) begin
        fiducial = '0;
        fiducial.tick = fiducials[k];
        fiducial.search_back = k == 3;
        model.fiducial(fiducial);
      end
      model.work(n, n - 30);

      // Check each post against the whole-array transform
      while (model.posts.size() > 0) begin
        rbl_beat_model::expected_post_t item = model.posts.pop_front();
        int unsigned s = item.post.slot;
        longint f = model.slots[s].tick;
        longint start = f - 96;
        longint p;
        longint energy;
        feature_t value;
        d = builder.descriptors[item.post.feature];
        foreach (transform[lead])
        rbl_lifting_model::forward(block[lead], first_tick, transform[lead]);
        case (d.kind)
          FeaturePreRr: value = model.slots[s].pre_rr;
          FeaturePostRr: value = model.slots[s].post_rr;
          FeatureAverageRr: value = model.slots[s].average_rr;
          FeatureDetail, FeatureApprox: begin
            p = rbl_feature_model::coefficient_position(d, start);
            value = rbl_feature_model::saturate(transform[d.lead][p-first_tick]);
            check(rbl_lifting_model::final_tick(p) <= n, "coefficient read before final");
            if (item.tick == n && rbl_lifting_model::final_tick(p) < n) catch_up++;
          end
          FeatureEnergy: begin
            energy = 0;
            for (longint q = start; q <= start + 255; q++)
            if (q % (1 << d.level) == (1 << (d.level - 1)))
              energy += longint'(transform[d.lead][q-first_tick]) * transform[d.lead][q-first_tick];
            energy = energy >>> d.shift;
            value  = energy > 32767 ? 32767 : energy;
          end
          FeatureQrsWidth: value = 0;
          default: value = 0;
        endcase
        if (!(d.kind inside {FeatureQrsWidth, FeatureQrsAmplitude}))
          check(item.post.value == value, $sformatf(
                "beat %0d feature %0d kind %0d: model %0d, transform %0d",
                f,
                item.post.feature,
                d.kind,
                item.post.value,
                value
                ));
        posted_count++;
      end
      if (model.age.size() > 0 && model.slots[model.age[0]].post_rr_done && n >= model.slots[model.age[0]].start + 255 + 62) begin
        string missing;
        rbl_tree_model::result_t result = model.expected_verdict(model.age[0], missing);
        check(missing == "", missing);
        model.take_verdict(model.age[0], result);
        rr_values.push_back(model.slots[model.age[0]].post_rr);
        void'(model.retire());
      end
    end

    // RR values: the far-back beat resolves by the next fiducial, the first has no pre-RR
    check(rr_values.size() == 4, $sformatf("%0d beats retired", rr_values.size()));
    if (rr_values.size() == 4)
      check(
          rr_values[0] == 600 && rr_values[1] == 230 && rr_values[2] == 700 && rr_values[3] == 470,
          $sformatf(
          "post-RR %0d %0d %0d %0d", rr_values[0], rr_values[1], rr_values[2], rr_values[3]));
    check(model.problems.size() == 0, "model problems");
    check(catch_up > 0, "catch-up posts seen");
    $display("features: %0d posts of %0d beats checked, %0d in catch-up", posted_count,
             fiducials.size(), catch_up);
  endtask

  // Record packing and ring room
  task automatic test_rings();
    rbl_ring_model ring;
    rbl_ring_model::record_t record;
    beat_t beat;
    bit [31:0] words[BeatRecordWords];
    int unsigned accepted = 0;

    beat = '0;
    beat.tick = 48'hABCD_1234_5678;
    beat.class_id = 2;
    beat.score[0] = 1;
    beat.score[1] = -2;
    beat.score[2] = 3;
    beat.score[3] = -4;
    beat.score[4] = 5;
    beat.margin = 6;
    beat.version = 16'h0102;
    beat.pre_rr = 800;
    beat.post_rr = 810;
    beat.average_rr = 790;
    beat.quality[2] = 4'b1000;
    beat.quality[0] = 4'b0001;
    beat.search_back = 1;
    beat.pause = 1;
    rbl_ring_model::beat_words(beat, words);
    check(words[0] == 32'h1101_0000, $sformatf("word 0 %08x", words[0]));
    check(words[1] == 32'h1234_5678 && words[2] == 32'h8012_ABCD, $sformatf(
          "words 1, 2 %08x %08x", words[1], words[2]));
    check(words[3] == 32'hFFFE_0001 && words[4] == 32'hFFFC_0003 && words[5] == 32'h0006_0005,
          "score words");
    check(words[6] == 32'h0320_0102 && words[7] == 32'h0316_032A, $sformatf(
          "words 6, 7 %08x %08x", words[6], words[7]));

    // A ring of four holds three records until the tail moves
    ring = new("beats", 8);
    ring.enable(32'h8000, 4);
    for (int i = 0; i < 5; i++) accepted += ring.offer(words, record);
    check(accepted == 3 && ring.drops == 2 && ring.sequence_number == 5, $sformatf(
          "ring of 4 took %0d", accepted));
    $display("rings: beat record packing and ring room checked");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    $display("beat model self-test %s", test);
    if (test == "crc" || test == "all") test_crc();
    if (test == "image" || test == "all") begin
      test_images(200);
      test_budget();
      test_malformed(20);
    end
    if (test == "tree" || test == "all") test_trees();
    if (test == "lifting" || test == "all") begin
      test_lifting("random", 3000);
      test_lifting("alternating", 600);
      test_lifting("worst", 400);
    end
    if (test == "feature" || test == "all") test_features();
    if (test == "ring" || test == "all") test_rings();
    $display("%0d checks, %0d errors", checks, errors);
    if (checks == 0) $display("TEST FAILED: nothing checked");
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
