// Coefficient features early in the window, at every level

class rbl_test_early_window extends rbl_test_base;

  function new(virtual rbl_tb_if tb, rbl_apb_driver apb, rbl_axi_memory memory, rbl_scoreboard scoreboard);
    super.new(tb, apb, memory, scoreboard);
    name = "early_window";
    seconds = 5.0;
    minimum_verdicts = 3;
  endfunction

  virtual function void configure();
    real apexes[$];
    void'(ecg.randomize() with {
      fixed_bpm == 0;
      mean_rr_ms inside {[600:800]};
      premature_permille <= 100;
      noise_uv <= 10;
    });
    ecg.r_peaks(apexes, 3.0);
    learn_over_first_beat(apexes);
    check_learning(apexes);
    seconds -= learn_shift();
  endfunction

  // Details of every level and the approximation placed well before the fiducial
  function rbl_image_builder early_model();
    rbl_image_builder builder = new(16'h0601);
    for (int level = 1; level <= 5; level++)
      for (int lead = 0; lead < NumLeads; lead++) begin
        void'(builder.add_feature(rbl_image_builder::descriptor(FeatureDetail, lead, level, $urandom_range(31))));
        void'(builder.add_feature(rbl_image_builder::descriptor(FeatureDetail, lead, level, $urandom_range(95, 32))));
      end
    for (int lead = 0; lead < NumLeads; lead++)
      void'(builder.add_feature(rbl_image_builder::descriptor(FeatureApprox, lead, 5, $urandom_range(40))));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureEnergy, 2, 1, 0, 8)));
    void'(builder.add_feature(rbl_image_builder::descriptor(FeatureEnergy, 1, 5, 0, 2)));
    for (int t = 0; t < 48; t++) builder.random_tree(t % 5, $urandom_range(6, 3));
    return builder;
  endfunction

  virtual task scenario();
    load_reason_e expected;
    rbl_image_builder builder = early_model();
    while (!builder.within_budget('{0, 0})) begin
      void'(builder.tree_first.pop_back());
      void'(builder.tree_size.pop_back());
      void'(builder.tree_class.pop_back());
      void'(builder.tree_lane_request.pop_back());
      builder.place();
    end
    load_model(builder, 1, 0, expected);
    set_run(1);
    run_for(seconds);
  endtask

  // Most of the model is final before its beat is allocated
  virtual function bit extra_checks();
    $display("test %s: %0d posts checked over %0d verdicts", name, scoreboard.posts, scoreboard.verdicts);
    return scoreboard.posts >= 30 * scoreboard.verdicts;
  endfunction

endclass
