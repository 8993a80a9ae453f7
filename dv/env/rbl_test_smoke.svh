// Smoke test with a small model

class rbl_test_smoke extends rbl_test_base;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "smoke";
    seconds = 5.8;
    minimum_verdicts = 3;
  endfunction

  virtual function void configure();
    real apexes[$];
    if (short_form)
      void'(ecg.randomize() with {
        clean == 1;
        fixed_bpm == 0;
        mean_rr_ms inside {[500:600]};
        variability_permille <= 30;
        premature_permille == 0;
        wide_permille == 0;
        r_amplitude_uv inside {[1200:2000]};
      });
    else
      void'(ecg.randomize() with {
        clean == 1;
        fixed_bpm == 0;
        mean_rr_ms inside {[700:900]};
        variability_permille <= 30;
        premature_permille == 0;
        wide_permille == 0;
        r_amplitude_uv inside {[1200:2000]};
      });

    // Learn over the first beat and keep the ECG after learning
    ecg.r_peaks(apexes, 3.0);
    learn_over_first_beat(apexes);
    check_learning(apexes);
    seconds -= learn_shift();

    // End the short record after the third beat found, whose fiducial gives the second verdict its post-RR
    if (short_form) begin
      ecg.r_peaks(apexes, 6.0);
      minimum_verdicts = 2;
      seconds = apex_after_learning(apexes, 2) + 0.25;
      $display("test %s: short record of %.2f s", name, seconds);
    end
  endfunction

  // A small model of every feature kind
  function rbl_image_builder small_model();
    rbl_image_builder builder = new(16'h0101);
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

  virtual task scenario();
    load_reason_e expected;

    // Run every loader reject ahead of the small model in the short record
    if (short_form) load_each_reject();
    load_model(small_model(), 1, 0, expected);
    set_run(1);
    run_for(seconds);
  endtask

  virtual function bit extra_checks();
    return !short_form || rejects_passed();
  endfunction

endclass
