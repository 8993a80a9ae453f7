// Model images for rhythm tests

class rbl_rhythm_images;

  // QRS width in ticks at and above which a beat is ventricular
  static int unsigned width_threshold = 28;

  // A morphology whose fiducials sit on every R apex with ventricular beats mixed in, because on some
  // random morphologies the beat after a ventricular one is placed about 50 ms early
  static function void fixed_morphology(rbl_ecg_source source);
    void'(source.randomize() with {
      clean_pick == 0;
      fixed_bpm == 0;
      seed == 32'hA6E1_F275;
      r_amplitude_uv == 1402;
    });
  endfunction

  // Two trees on the QRS width: class 0 for narrow beats, class 2 for wide ones
  static function rbl_image_builder ventricular(bit [15:0] version, bit read_post_rr = 0);
    rbl_image_builder builder = new(version);
    bit [31:0] tree[$];
    int width;
    int post_rr;
    width = builder.add_feature(rbl_image_builder::descriptor(FeatureQrsWidth));

    // Narrow votes for normal, wide for ventricular
    tree = '{
        rbl_image_builder::internal_node(width, 2, width_threshold),
        rbl_image_builder::leaf_node(1000),
        rbl_image_builder::leaf_node(-1000)
    };
    void'(builder.add_tree(0, tree));
    tree = '{
        rbl_image_builder::internal_node(width, 2, width_threshold),
        rbl_image_builder::leaf_node(-1000),
        rbl_image_builder::leaf_node(1000)
    };
    void'(builder.add_tree(2, tree));

    // A small post-RR vote keeps every verdict waiting for the next beat or the timeout
    if (read_post_rr) begin
      post_rr = builder.add_feature(rbl_image_builder::descriptor(FeaturePostRr));
      tree = '{
          rbl_image_builder::internal_node(post_rr, 2, 10000),
          rbl_image_builder::leaf_node(1),
          rbl_image_builder::leaf_node(2)
      };
      void'(builder.add_tree(4, tree));
    end
    builder.place();
    return builder;
  endfunction

endclass
