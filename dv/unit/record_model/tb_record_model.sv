// Rhythm and snippet model self-tests

package rbl_record_model_test_pkg;
  import rbl_pkg::*;

  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_image_builder.svh"
  `include "rbl_rhythm_images.svh"
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_pacer_model.svh"
  `include "rbl_excision_model.svh"
  `include "rbl_signal_model.svh"
  `include "rbl_lifting_model.svh"
  `include "rbl_feature_model.svh"
  `include "rbl_tree_model.svh"
  `include "rbl_ring_model.svh"
  `include "rbl_rhythm_model.svh"
  `include "rbl_snippet_model.svh"
endpackage

module tb_record_model;
  import rbl_pkg::*;
  import rbl_record_model_test_pkg::*;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // Rhythm unit against the model
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  longint cycle = 0;
  logic beat_valid = 1'b0;
  beat_t beat_in = '0;
  logic mark_valid = 1'b0;
  pacer_mark_t mark_in = '0;
  logic [NumEventKinds-1:0] event_enable = 5'h1F;
  logic [7:0] heart_rate_interval = 8'd60;
  logic [7:0] run_length = 8'd3;
  logic [7:0] bigeminy_length = 8'd6;
  logic event_valid;
  event_t event_out;
  logic [15:0] heart_rate;
  logic [15:0] drop_count;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  rbl_rhythm #(
      .Cfg(DefaultCfg)
  ) u_rhythm (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (clear),
      .beat_valid_i         (beat_valid),
      .beat_i               (beat_in),
      .mark_valid_i         (mark_valid),
      .mark_i               (mark_in),
      .event_enable_i       (event_enable),
      .heart_rate_interval_i(heart_rate_interval),
      .run_length_i         (run_length),
      .bigeminy_length_i    (bigeminy_length),
      .event_valid_o        (event_valid),
      .event_o              (event_out),
      .heart_rate_o         (heart_rate),
      .drop_count_o         (drop_count)
  );

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH %s", message);
    end
  endfunction

  // A good-quality beat of a class
  function automatic beat_t make_beat(longint tick, int unsigned class_id,
                                      int unsigned average_rr = 1000);
    beat_t beat;
    beat = '0;
    beat.tick = tick;
    beat.class_id = class_id;
    beat.average_rr = average_rr;
    beat.pre_rr = average_rr;
    beat.post_rr = average_rr;
    return beat;
  endfunction

  // Feed a pattern of N, V and other letters and collect the event words
  function automatic void feed(rbl_rhythm_model model, string pattern, ref event_t events[$]);
    longint tick = 10000;
    foreach (pattern[i]) begin
      beat_t beat;
      case (pattern[i])
        "N": beat = make_beat(tick, 0);
        "V": beat = make_beat(tick, 2);
        "S": beat = make_beat(tick, 1);
        "F": beat = make_beat(tick, 3);
        "Q": beat = make_beat(tick, 4);
        "P": begin
          beat = make_beat(tick, 2);
          beat.pacer = 1;
        end
        "L": begin
          beat = make_beat(tick, 2);
          beat.quality[1].lead_off = 1;
        end
        "M": begin
          beat = make_beat(tick, 2);
          beat.no_model = 1;
        end
        "W": begin
          beat = make_beat(tick, 2);
          beat.quality[0].flat = 1;
          beat.quality[2].noise = 1;
        end
        default: beat = make_beat(tick, 0);
      endcase
      model.beat(beat, tick);
      tick += 1000;
    end
    while (model.events.size() > 0) events.push_back(model.events.pop_front());
  endfunction

  function automatic string values(event_t events[$]);
    string text = "";
    foreach (events[i]) text = {text, $sformatf(" %0d:%08x", events[i].kind, events[i].value)};
    return text;
  endfunction

  function automatic bit same(event_t events[$], int unsigned kinds[$], bit [31:0] expected[$]);
    if (events.size() != expected.size()) return 0;
    foreach (events[i]) if (events[i].kind != kinds[i] || events[i].value != expected[i]) return 0;
    return 1;
  endfunction

  // Heart rate from the average RR, worked by hand
  task automatic test_rate();
    int unsigned a[$] = '{1000, 250, 0, 2000, 333, 198, 15, 14, 1, 65535};
    int unsigned h[$] = '{960, 3840, 0, 480, 2883, 4848, 64000, 65535, 65535, 15};
    foreach (a[i])
      check(rbl_rhythm_model::rate_of(a[i]) == h[i], $sformatf(
            "rate of A = %0d: %0d, expected %0d", a[i], rbl_rhythm_model::rate_of(a[i]), h[i]));

    // Every third record gives a heart-rate event with H and A
    begin
      rbl_rhythm_model model = new();
      event_t events[$];
      model.set_heart_rate_interval(3);
      feed(model, "NNNNNNN", events);
      check(same(events, '{1, 1}, '{32'h03E8_03C0, 32'h03E8_03C0}), $sformatf(
            "interval 3 over 7 beats:%s", values(events)));
    end

    // Interval 0 clamps to 1
    begin
      rbl_rhythm_model model = new();
      event_t events[$];
      model.set_heart_rate_interval(0);
      feed(model, "NN", events);
      check(events.size() == 2, $sformatf("interval 0 gave %0d events", events.size()));
    end
    $display("rate: heart rate and interval checked");
  endtask

  // Runs, bigeminy and the beat types, worked by hand with the reset lengths 3 and 6
  task automatic test_patterns();
    rbl_rhythm_model model;
    event_t events[$];

    // Runs of 2, 3 and 4
    model = new();
    model.set_heart_rate_interval(255);
    feed(model, "NVVNVVVNVVVVN", events);
    check(same(events, '{3, 3, 3, 3}, '{32'h3, 32'h8000_0003, 32'h3, 32'h8000_0004}), $sformatf(
          "runs of 2, 3 and 4:%s", values(events)));

    // A run cut by an unclassifiable, a paced, a poor-quality and a no-model beat, each ending it
    for (int k = 0; k < 4; k++) begin
      string cut = "QPLM";
      model = new();
      model.set_heart_rate_interval(255);
      events.delete();
      feed(model, {"VVV", cut.substr(k, k), "VVV"}, events);
      check(same(events, '{3, 3, 3}, '{32'h3, 32'h8000_0003, 32'h3}), $sformatf(
            "run cut by %s:%s", cut.substr(k, k), values(events)));
    end

    // Flat line and noise flags keep a beat qualifying
    model = new();
    model.set_heart_rate_interval(255);
    events.delete();
    feed(model, "VWVN", events);
    check(same(events, '{3, 3}, '{32'h3, 32'h8000_0003}), $sformatf(
          "run through a flat, noisy V:%s", values(events)));

    // Bigeminy from N, reported at the sixth beat and ended by two N
    model = new();
    model.set_heart_rate_interval(255);
    model.set_run_length(200);
    events.delete();
    feed(model, "NVNVNVNN", events);
    check(same(events, '{4, 4}, '{32'h6, 32'h8000_0007}), $sformatf(
          "bigeminy from N:%s", values(events)));

    // Bigeminy from V, ended by a supraventricular beat, then a pattern that is too short
    model = new();
    model.set_heart_rate_interval(255);
    model.set_run_length(200);
    events.delete();
    feed(model, "VNVNVNVSNVNVN", events);
    check(same(events, '{4, 4}, '{32'h6, 32'h8000_0007}), $sformatf(
          "bigeminy from V:%s", values(events)));

    // A couplet ends the pattern and starts a run, both events on one beat, run first
    model = new();
    model.set_heart_rate_interval(255);
    model.set_run_length(2);
    events.delete();
    feed(model, "NVNVNVV", events);
    check(same(events, '{4, 3, 4}, '{32'h6, 32'h2, 32'h8000_0006}), $sformatf(
          "couplet after bigeminy:%s", values(events)));

    // Clamps: run length 1 acts as 2, bigeminy length 2 acts as 4
    model = new();
    model.set_heart_rate_interval(255);
    model.set_run_length(1);
    model.set_bigeminy_length(2);
    events.delete();
    feed(model, "VNVN", events);
    check(same(events, '{4}, '{32'h4}), $sformatf("clamped lengths:%s", values(events)));

    // Disabled kinds are not offered but the state moves on
    model = new();
    model.set_heart_rate_interval(255);
    model.set_event_enable(5'b11011);
    events.delete();
    feed(model, "VVV", events);
    model.set_event_enable(5'b11111);
    feed(model, "N", events);
    check(same(events, '{3}, '{32'h8000_0003}), $sformatf(
          "run reached while disabled:%s", values(events)));
    $display("patterns: runs, bigeminy, beat types, clamps and enables checked");
  endtask

  // Pause, event order and cycle timing
  task automatic test_timing();
    rbl_rhythm_model model;
    beat_t beat;
    event_t events[$];

    // One beat with all four events, offered in order one cycle apart after the division
    model = new();
    model.set_heart_rate_interval(1);
    model.set_run_length(2);
    events.delete();
    feed(model, "NVNVNV", events);
    events.delete();
    model.arrivals.delete();
    beat = make_beat(500000, 2, 500);
    beat.pause = 1;
    beat.post_rr = 1000;
    model.beat(beat, 1000000);
    check(model.events.size() == 4, $sformatf(
          "%0d events from the four-event beat", model.events.size()));
    if (model.events.size() == 4) begin
      check(model.events[0].kind == EventHeartRate && model.events[0].value == {16'd500, 16'd1920},
            "heart-rate event");
      check(
          model.events[1].kind == EventPause && model.events[1].value == 1000 && model.events[1].tick == 500000,
          "pause event");
      check(model.events[2].kind == EventVentricularRun && model.events[2].value == 2, "run event");
      check(model.events[3].kind == EventBigeminy && model.events[3].value == 32'h8000_0006,
            "bigeminy event");
      check(
          model.arrivals[0] == 1000024 && model.arrivals[1] == 1000032 && model.arrivals[2] == 1000040 &&
            model.arrivals[3] == 1000048,
          $sformatf(
          "arrivals %0d %0d %0d %0d",
          model.arrivals[0],
          model.arrivals[1],
          model.arrivals[2],
          model.arrivals[3]
          ));
    end

    // Without a heart-rate event the first event arrives four cycles after the strobe
    model = new();
    model.set_heart_rate_interval(100);
    beat = make_beat(500000, 0);
    beat.pause = 1;
    model.beat(beat, 2000);
    check(model.arrivals.size() == 1 && model.arrivals[0] == 2004,
          "pause event four cycles after the strobe");
    check(model.sequencer_free == 2003, $sformatf("sequencer free at %0d", model.sequencer_free));

    // A record with no event frees the sequencer in the next cycle, or after the division
    model = new();
    model.set_heart_rate_interval(2);
    model.set_event_enable(5'b11110);
    model.beat(make_beat(1, 0), 100);
    check(model.sequencer_free == 102, $sformatf("no event: free at %0d", model.sequencer_free));
    model.beat(make_beat(2, 0), 200);
    check(model.sequencer_free == 222 && model.heart_rate == 960, $sformatf(
          "disabled heart rate: free at %0d, H %0d", model.sequencer_free, model.heart_rate));

    // Marks two cycles apart fill the FIFO, the seventh to ninth are dropped
    model = new();
    for (int m = 0; m <= 18; m += 2) model.mark('{tick: 48'(m), phase: 4'(m), leads: 3'b101}, m);
    check(model.drops == 3 && model.events.size() == 7, $sformatf(
          "marks: %0d kept, %0d dropped", model.events.size(), model.drops));
    check(model.events[0].value == 32'h50 && model.events[0].kind == EventPacer, $sformatf(
          "pacer value %08x", model.events[0].value));
    check(model.arrivals[0] == 3 && model.arrivals[1] == 11 && model.arrivals[6] == 51, $sformatf(
          "mark arrivals %0d %0d %0d", model.arrivals[0], model.arrivals[1], model.arrivals[6]));

    // Three records in consecutive cycles with four events each overflow on the last event
    model = new();
    model.set_heart_rate_interval(1);
    model.set_run_length(2);
    model.set_bigeminy_length(4);
    for (int k = 0; k < 3; k++) begin
      beat = make_beat(k, 2);
      beat.pause = 1;
      model.beat(beat, 0);
    end
    check(model.drops == 0, "queued records");
    model = new();
    model.set_heart_rate_interval(1);
    for (int k = 0; k < 6; k++) begin
      beat = make_beat(k, 0);
      beat.pause = 1;
      model.beat(beat, k);
    end
    check(model.events.size() == 12 && model.drops == 0, $sformatf(
          "six two-event records: %0d kept, %0d dropped", model.events.size(), model.drops));
    $display("timing: event order, arrival cycles and FIFO drops checked");
  endtask

  // Snippet words, worked by hand from a ramp history
  task automatic test_snippet();
    rbl_lifting_model lifting = new();
    rbl_snippet_model model = new(lifting);
    rbl_ring_model ring = new("snippets", rbl_snippet_model::Words);
    beat_t beat;
    bit [31:0] result[$];
    beat_sample_t samples[NumLeads];
    quality_t flags[NumLeads];
    flags = '{default: '0};
    for (longint t = 0; t < 2000; t++) begin
      foreach (samples[lead]) samples[lead] = 16'(1000 * lead + t - 700);
      lifting.push(t, samples, flags);
    end
    beat = make_beat(48'h0001_0000_0600, 2);
    beat.tick = 1500;
    beat.quality[2].noise = 1;
    model.set_policy(32'h0000_0004);
    model.beat(beat, 100, 16'h1234);
    check(model.snippets.size() == 1, "class 2 beat taken");
    if (model.snippets.size() == 1) begin
      bit [31:0] w[$] = model.snippets[0].words;
      check(w.size() == 389, $sformatf("%0d words", w.size()));
      check(w[0] == 32'h6403_0000 && w[1] == 1500 && w[2] == 32'h1234_0000 && w[3] == 32'h0002_0800,
            $sformatf("header %08x %08x %08x %08x", w[0], w[1], w[2], w[3]));

      // Sample j of lead l is 1000 l + S + j - 700 with S = 1400
      check(w[4] == {16'd701, 16'd700} && w[131] == {16'd955, 16'd954}, $sformatf(
            "lead 0 words %08x %08x", w[4], w[131]));
      check(w[132] == {16'd1701, 16'd1700} && w[387] == {16'd2955, 16'd2954}, $sformatf(
            "lead 1, 2 words %08x %08x", w[132], w[387]));
      check(w[388] == 32'h0180_0000, $sformatf("status %08x", w[388]));
      rbl_snippet_model::finish(w, 16'h0042, 130, 1, result);
      check(
          result[0] == 32'h6403_0042 && result[133] == w[133] && result[134] == 0 && result[387] == 0 &&
            result[388] == 32'h8082_0042,
          $sformatf("truncated words %08x %08x %08x", result[0], result[134], result[388]));
    end

    // Every third beat, a class, and a request that the next record clears
    begin
      string picked = "";
      model.reset();
      model.snippets.delete();
      model.set_policy(32'h0000_0302);
      for (int i = 0; i < 9; i++) begin
        if (i == 7) model.set_request();
        beat   = make_beat(2000 + i, i == 4 ? 1 : 0);
        picked = {picked, model.wanted(beat) ? "1" : "0"};
      end
      check(picked == "001011011", $sformatf(
            "every 3 with class 1 at beat 4 and a request at beat 7: %s", picked));
      model.set_policy(0);
      model.set_request();
      picked = "";
      for (int i = 0; i < 3; i++) picked = {picked, model.wanted(make_beat(i, 2)) ? "1" : "0"};
      check(picked == "100", $sformatf("one-shot request: %s", picked));
    end

    // Ring slots of 1,556 bytes
    ring.enable(32'h0002_0000, 8);
    check(ring.address_of(2, 388) == 32'h0002_0000 + 2 * 1556 + 1552, "snippet slot address");
    check(ring.slot_of(32'h0002_0000 + 3 * 1556 + 40) == 3 && ring.slot_of(32'h0002_0000 + 8 * 1556
          ) == -1, "slot of address");
    $display("snippet: record words and ring slots checked");
  endtask

  // Event record packing
  task automatic test_event_words();
    event_t item;
    bit [31:0] words[$];
    item.kind  = EventBigeminy;
    item.tick  = 48'hABCD_1234_5678;
    item.value = 32'h8000_0007;
    rbl_ring_model::event_words(item, words);
    check(
        words.size() == 4 && words[0] == 32'h0402_0000 && words[1] == 32'h1234_5678 && words[2] == 32'h0000_ABCD &&
          words[3] == 32'h8000_0007,
        $sformatf("event words %08x %08x %08x %08x", words[0], words[1], words[2], words[3]));
    $display("events: record packing checked");
  endtask

  function automatic real distance(real a, real b);
    return a > b ? a - b : b - a;
  endfunction

  // The QRS-width image against the tree model, on scripted normal and wide ventricular beats
  task automatic test_classifier(int unsigned records, real seconds, bit verbose = 0);
    int unsigned counted[3][5];
    int unsigned width_low[3];
    int unsigned width_high[3];
    int unsigned misplaced = 0;
    for (int k = 0; k < 3; k++) begin
      width_low[k]  = 1000;
      width_high[k] = 0;
    end
    for (int unsigned record = 0; record < records; record++) begin
      rbl_ecg_source source = new();
      rbl_signal_model signal = new();
      rbl_lifting_model lifting = new();
      rbl_feature_model features = new(lifting);
      rbl_tree_model tree = new();
      rbl_modulator modulators[NumLeads];
      rbl_image_builder builder;
      bit [31:0] image[$];
      real apexes[$];
      rbl_ecg_source::beat_class_e kinds[$];
      real value[NumLeads];
      logic [NumLeads-1:0] bits;
      int unsigned next_fiducial = 0;
      string pattern = "NNVNVVNVVVNNVNV";
      real rr = 0.3 + 0.1 * (record % 3);
      load_reason_e reason;

      // Scripted beats after the learning ticks
      void'(source.randomize() with {
        clean_pick == 0;
        r_amplitude_uv inside {[1400 : 2000]};
        fixed_bpm == 0;
      });

      // The last record has the morphology of the top-level rhythm tests at their RR
      if (record == records - 1) begin
        rbl_rhythm_images::fixed_morphology(source);
        rr = 0.24;
      end
      for (int i = 0; 2.2 + i * rr < seconds - 0.5; i++) begin
        apexes.push_back(2.2 + i * rr);
        kinds.push_back(
            pattern[i % pattern.len()] == "V" ? rbl_ecg_source::BeatVentricular : rbl_ecg_source::BeatNormal);
      end
      source.beats.delete();
      foreach (apexes[i]) source.add_beat(apexes[i], rr, kinds[i]);
      source.add_beat(apexes[$] + 1000.0, 1000.0, rbl_ecg_source::BeatNormal);
      foreach (modulators[lead]) modulators[lead] = new();

      builder = rbl_rhythm_images::ventricular(16'h0100, record % 2);
      builder.build(image);
      reason = tree.load(image, '{0, 0});
      check(reason == LoadOk, $sformatf("ventricular image: %s %s", reason.name(), tree.detail));

      // Signal path model from the modulators
      for (int n = 0; n < 64; n++) signal.push_bits(3'b010, '0);
      signal.set_run(1'b1);
      signal.tick_zero_s = 0.0;
      for (longint n = 0; n < longint'(seconds * 512000.0); n++) begin
        source.sample(n / 512000.0, value);
        foreach (value[lead]) bits[lead] = modulators[lead].step(value[lead]);
        signal.push_bits(bits, '0);
      end

      // Replay the tick bus and classify every fiducial once its QRS span is stored
      foreach (signal.tick_queue[i]) begin
        beat_sample_t samples[NumLeads];
        quality_t flags[NumLeads];
        tick_bus_t bus = signal.tick_queue[i];
        foreach (samples[lead]) begin
          samples[lead] = bus.beat_sample[lead];
          flags[lead]   = bus.quality[lead];
        end
        lifting.push(bus.index, samples, flags);
        while (next_fiducial < signal.fiducial_queue.size() && signal.fiducial_queue[next_fiducial].tick + 40 <= bus.index) begin
          longint fiducial = signal.fiducial_queue[next_fiducial].tick;
          real at = (real'(fiducial) - signal.path_delay_ticks) / 1000.0;
          feature_t values[64];
          rbl_tree_model::result_t result;
          int nearest = -1;
          foreach (values[f]) values[f] = 0;
          values[0] = features.history_value(tree.descriptors[0], fiducial, fiducial - 96);
          values[1] = 500;
          result = tree.evaluate(values);
          foreach (apexes[k])
          if (nearest < 0 || distance(apexes[k], at) < distance(apexes[nearest], at)) nearest = k;
          if (verbose) begin
            string energies = "";
            for (int level = 2; level <= 5; level++)
            for (int lead = 0; lead < NumLeads; lead++) begin
              longint sum = 0;
              for (
                  longint q = rbl_feature_model::snap(fiducial - 96 + 255, level, 0);
                  q >= fiducial - 96;
                  q -= longint'(1) << level
              )
              sum += longint'(lifting.read_coef(lead, q)) * longint'(lifting.read_coef(lead, q));
              energies = {energies, $sformatf(" E%0d.%0d=%0d", level, lead, sum)};
            end
            $display(
                "classifier: record %0d fiducial %0d at %.3f s, nearest %s beat at %.3f s, QRS width %0d, class %0d,%s",
                record, fiducial, at, kinds[nearest] == rbl_ecg_source::BeatVentricular ? "V" : "N",
                apexes[nearest], values[0], result.class_id, energies);
          end
          // A fiducial away from the R apex measures the width of something else, so it is only listed
          if (nearest >= 0 && distance(
                  apexes[nearest], at
              ) >= 0.015 && distance(
                  apexes[nearest], at
              ) < 0.15) begin
            misplaced++;
            $display("classifier: record %0d fiducial %0d is %.0f ms from the %s beat at %.3f s",
                     record, fiducial, 1000.0 * (at - apexes[nearest]),
                     kinds[nearest] == rbl_ecg_source::BeatVentricular ? "V" : "N",
                     apexes[nearest]);
          end else if (nearest >= 0 && distance(apexes[nearest], at) < 0.015) begin
            int kind = kinds[nearest];
            counted[kind][result.class_id]++;
            if (values[0] < width_low[kind]) width_low[kind] = values[0];
            if (values[0] > width_high[kind]) width_high[kind] = values[0];
            if (result.class_id != (kind == rbl_ecg_source::BeatVentricular ? 2 : 0))
              $display(
                  "classifier: record %0d beat at %.3f s (%s): QRS width %0d gave class %0d",
                  record,
                  apexes[nearest],
                  kind == rbl_ecg_source::BeatVentricular ? "V" : "N",
                  values[0],
                  result.class_id
              );
          end else begin
            $display("classifier: record %0d fiducial %0d matches no scripted beat", record,
                     fiducial);
          end
          next_fiducial++;
        end
      end
      $display("classifier: record %0d, RR %.1f s, %0d fiducials, %s", record, rr,
               signal.fiducial_queue.size(), source.describe());
    end
    $display("classifier: normal beats %0d as class 0, %0d as class 2, QRS width %0d to %0d",
             counted[0][0], counted[0][2], width_low[0], width_high[0]);
    $display("classifier: %0d fiducials 15 to 150 ms from their R apex left out", misplaced);
    $display("classifier: ventricular beats %0d as class 2, %0d as class 0, QRS width %0d to %0d",
             counted[2][2], counted[2][0], width_low[2], width_high[2]);
    check(
        counted[0][0] + counted[0][2] >= 2 * records && counted[2][2] + counted[2][0] >= 4 * records,
        "too few beats classified");

    // The width feature saturates at the edge of its span, so a few borderline beats are allowed
    check(counted[0][2] * 10 <= counted[0][0] && counted[2][0] * 10 <= counted[2][2],
          "more than 10% of a class misclassified");
  endtask

  // Random beat records, some in consecutive cycles, against the model event by event and cycle by cycle
  task automatic test_rhythm_rtl(int unsigned count);
    rbl_rhythm_model model = new();
    event_t expected[$];
    longint arrival[$];
    int unsigned seen = 0;
    int unsigned late = 0;
    int unsigned kinds_seen[NumEventKinds+1];
    bit done = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fork
      // Stimulus, driven at the falling edge so the strobe belongs to that cycle
      begin
        for (int unsigned i = 0; i < count; i++) begin
          beat_t beat = make_beat(
              1000 * i + $urandom_range(
                  999
              ),
              $urandom_range(
                  99
              ) < 45 ? 2 : $urandom_range(
                  99
              ) < 85 ? 0 : $urandom_range(
                  4
              ),
              $urandom_range(
                  2500, 200)
          );
          beat.pause = $urandom_range(99) < 15;
          beat.post_rr = $urandom();
          beat.pacer = $urandom_range(99) < 4;
          beat.no_model = $urandom_range(99) < 3;
          beat.quality[$urandom_range(2)] = $urandom_range(99) < 5 ? 4'($urandom) : 4'h0;
          // Change the fields only while the unit is idle, since it samples them when it takes a record
          if (i % 50 == 0) begin
            repeat (120) @(negedge clk);
            heart_rate_interval = $urandom_range(4);
            run_length = $urandom_range(5);
            bigeminy_length = $urandom_range(8);
            event_enable = $urandom_range(99) < 80 ? 5'h1F : 5'($urandom);
            model.set_heart_rate_interval(heart_rate_interval);
            model.set_run_length(run_length);
            model.set_bigeminy_length(bigeminy_length);
            model.set_event_enable(event_enable);
            repeat (80) @(negedge clk);
          end
          beat_in = beat;
          beat_valid = 1'b1;
          model.beat(beat, cycle);
          while (model.events.size() > 0) begin
            expected.push_back(model.events.pop_front());
            arrival.push_back(model.arrivals.pop_front());
          end
          @(negedge clk);
          beat_valid = 1'b0;

          // Groups of up to three records close together, as between two tick works, then a gap
          if (i % 3 == 2 || $urandom_range(99) < 40) begin
            repeat ($urandom_range(400, 150)) @(negedge clk);

            // Marks two or three cycles apart fill the FIFO, kept clear of beat offers because the
            // model does not apply the rule that a mark offer delays a beat offer in the same cycle
            if ($urandom_range(99) < 30) begin
              repeat ($urandom_range(
                  12, 1
              )) begin
                mark_in = '{tick: 48'($urandom()), phase: 4'($urandom()), leads: 3'($urandom())};
                mark_valid = 1'b1;
                model.mark(mark_in, cycle);
                while (model.events.size() > 0) begin
                  expected.push_back(model.events.pop_front());
                  arrival.push_back(model.arrivals.pop_front());
                end
                @(negedge clk);
                mark_valid = 1'b0;
                repeat ($urandom_range(2, 1)) @(negedge clk);
              end
              repeat (2) @(negedge clk);
            end
          end else repeat ($urandom_range(4)) @(negedge clk);
        end
        repeat (200) @(negedge clk);
        done = 1;
      end

      // Outputs, sampled at the falling edge
      while (!done) begin
        @(negedge clk);
        if (event_valid) begin
          if (expected.size() == 0) begin
            check(0, $sformatf(
                  "cycle %0d: unexpected event %s", cycle, rbl_rhythm_model::format(event_out)));
          end else begin
            event_t want = expected.pop_front();
            longint when = arrival.pop_front();
            seen++;
            kinds_seen[event_out.kind<=NumEventKinds?event_out.kind : 0]++;
            check(event_out == want, $sformatf(
                  "cycle %0d: expected %s, got %s",
                  cycle,
                  rbl_rhythm_model::format(
                      want
                  ),
                  rbl_rhythm_model::format(
                      event_out
                  )
                  ));
            if (when != cycle) begin
              late++;
              if (late <= 10)
                check(0, $sformatf(
                      "event %s in cycle %0d, expected in cycle %0d",
                      rbl_rhythm_model::format(
                          event_out
                      ),
                      cycle,
                      when
                      ));
            end
          end
        end
      end
    join
    check(expected.size() == 0, $sformatf("%0d expected events never appeared", expected.size()));
    check(heart_rate == model.heart_rate, $sformatf(
          "heart_rate_o %0d, model %0d", heart_rate, model.heart_rate));
    check(drop_count == model.drops, $sformatf(
          "drop_count_o %0d, model %0d", drop_count, model.drops));
    $display(
        "rhythm_rtl: %0d records, %0d events (heart rate %0d, pause %0d, run %0d, bigeminy %0d, pacer %0d), %0d dropped, %0d off time",
        count, seen, kinds_seen[1], kinds_seen[2], kinds_seen[3], kinds_seen[4], kinds_seen[5],
        model.drops, late);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    $display("record model self-test %s", test);
    if (test == "rate" || test == "all") test_rate();
    if (test == "patterns" || test == "all") test_patterns();
    if (test == "timing" || test == "all") test_timing();
    if (test == "rhythm_rtl") test_rhythm_rtl(3000);
    if (test == "classifier") test_classifier(7, 7.0, $test$plusargs("verbose"));
    if (test == "snippet" || test == "all") begin
      test_snippet();
      test_event_words();
    end
    $display("%0d checks, %0d errors", checks, errors);
    if (checks == 0) $display("TEST FAILED: nothing checked");
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
