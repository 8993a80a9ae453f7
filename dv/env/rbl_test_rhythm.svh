// Scripted rhythm tests

class rbl_test_rhythm extends rbl_test_base;

  typedef enum int {
    RhythmFast,
    RhythmPause,
    RhythmMissed,
    RhythmPvcPause
  } rhythm_e;

  rhythm_e rhythm;
  real apexes[$];
  rbl_ecg_source::beat_class_e kinds[$];
  int unsigned pvc_index;
  int unsigned weak_index;
  real shift;

  // Amplitude of the weak beat against the others
  real weak_scale = 0.4;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard,
               rhythm_e rhythm);
    super.new(tb, apb, memory, scoreboard);
    this.rhythm = rhythm;
    case (rhythm)
      RhythmFast: begin
        name = "rr240";
        seconds = 3.6;
        learn_ticks = 680;
      end
      RhythmPause: begin
        name = "pause";
        seconds = 5.2;
        pause_ticks = 1000;
        learn_ticks = 680;
      end
      RhythmMissed: begin
        name = "missed_beat";
        seconds = 4.6;
        pause_ticks = 1000;

        // Keep the full learning period, because the weak beat must meet levels adapted over
        // several real-time beats to be left to search-back. The short record learns over one beat
        // and makes the second real-time beat weaker, because levels learned from one beat leave a
        // beat of 0.4 above the threshold and one of 0.28 below half of it.
        if (short_form) begin
          learn_ticks = 680;
          weak_scale = 0.33;
        end
      end
      default: begin
        name = "pvc_pause_swap";
        seconds = 5.2;
        pause_ticks = 900;

        // Keep the full learning period, so the weak beat after the pause is left to search-back
      end
    endcase

    // Move the script forward by the learning time saved, so the same beats follow learning
    shift = learn_shift();
    seconds -= shift;
    if (short_form && rhythm == RhythmMissed) seconds += 0.2;
  endfunction

  // Add beats at a fixed RR from one time to another, leaving out those before the record starts
  function void add_run(real from_s, real to_s, real rr_s);
    for (real t = from_s; t < to_s; t += rr_s) begin
      if (t < 0.3) continue;
      apexes.push_back(t);
      kinds.push_back(rbl_ecg_source::BeatNormal);
    end
  endfunction

  virtual function void configure();
    void'(ecg.randomize() with {
      clean_pick == 0;
      r_amplitude_uv inside {[1400:2000]};
      fixed_bpm == 0;
    });
    case (rhythm)
      RhythmFast: add_run(0.25 - shift, seconds + 2.0, 0.240);

      // Normal beats, then a gap well past the pause length
      RhythmPause: begin
        add_run(0.3 - shift, 3.15 - shift, 0.700);
        add_run(4.4 - shift, seconds + 2.0, 0.700);
      end

      // One weak beat that only search-back can find
      RhythmMissed: begin
        add_run(0.3 - shift, seconds + 2.0, 0.700);
        foreach (apexes[i]) if (apexes[i] > 3.75 - shift && apexes[i] < 3.85 - shift) weak_index = i;
      end

      // Normal beats, a premature V beat, a pause that ends in a weak beat
      default: begin
        add_run(0.3 - shift, 2.9 - shift, 0.650);
        apexes.push_back(apexes[$] + 0.400);
        kinds.push_back(rbl_ecg_source::BeatVentricular);
        pvc_index = apexes.size() - 1;
        apexes.push_back(apexes[$] + 0.850);
        kinds.push_back(rbl_ecg_source::BeatNormal);
        weak_index = pvc_index + 1;
        add_run(apexes[$] + 0.650, seconds + 2.0, 0.650);
      end
    endcase
    check_learning(apexes);
    script_beats(apexes, kinds);
    if (rhythm == RhythmMissed || rhythm == RhythmPvcPause) scale_beat(weak_index, weak_scale);
    memory.set_stalls(25, 6);
  endfunction

  // A model that reads post-RR near its roots, so verdicts wait for the next beat
  function rbl_image_builder post_rr_model(bit [15:0] version, int unsigned trees);
    rbl_image_builder builder = new(version);
    int post_rr;
    builder.random_features(20, 8'b1111_1101);
    post_rr = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
    for (int t = 0; t < trees; t++) begin
      builder.random_tree(t % 5, 5);
      if (t % 3 == 0) builder.nodes[builder.tree_first[t]][30:25] = post_rr;
    end
    return builder;
  endfunction

  virtual task scenario();
    load_reason_e expected;
    load_model(post_rr_model(16'h0401, 24), 1, 0, expected);
    set_run(1);
    if (rhythm != RhythmPvcPause) begin
      run_for(seconds);
      return;
    end

    // Load a model without post-RR after the PVC, so it swaps in at the weak beat
    while (ecg_time() < apexes[pvc_index] + 0.2) #1ms;
    $display("test %s: PVC at %.3f s, loading a model without post-RR", name, apexes[pvc_index]);
    begin
      rbl_image_builder builder = random_model(16'h0402, 40, 60, 6, 8'b1111_1101);
      load_model(builder, 1, 0, expected);
    end
    run_for(seconds - ecg_time());
  endtask

  virtual function bit extra_checks();
    int unsigned search_back = scoreboard.search_back_beats;
    int unsigned pauses = scoreboard.pause_beats;
    $display("test %s: %0d search-back beats, %0d post-RR timeouts, slot overflows %0d", name, search_back, pauses,
             scoreboard.beat.slot_overflows);
    case (rhythm)
      RhythmPause: if (pauses == 0) begin
        $display("test %s: no post-RR timeout", name);
        return 0;
      end
      RhythmMissed: if (search_back == 0) begin
        $display("test %s: no search-back beat", name);
        return 0;
      end
      RhythmPvcPause: if (scoreboard.beat.swaps < 2 || search_back == 0) begin
        $display("test %s: %0d swaps and %0d search-back beats, 2 and 1 needed", name, scoreboard.beat.swaps, search_back);
        return 0;
      end
      default: ;
    endcase
    return scoreboard.beat.slot_overflows == 0;
  endfunction

endclass
