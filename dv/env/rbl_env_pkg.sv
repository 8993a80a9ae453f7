// Roblin-ECG verification package

`timescale 1ns / 1ps

package rbl_env_pkg;
  import rbl_pkg::*;

  // Stimulus and bus models
  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_apb_driver.svh"
  `include "rbl_axi_memory.svh"
  `include "rbl_image_builder.svh"

  // Signal path model
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_signal_model.svh"

  // Beat path model
  `include "rbl_lifting_model.svh"
  `include "rbl_feature_model.svh"
  `include "rbl_tree_model.svh"
  `include "rbl_ring_model.svh"
  `include "rbl_beat_model.svh"

  // Checking and tests
  `include "rbl_scoreboard.svh"
  `include "rbl_test_base.svh"
  `include "rbl_test_smoke.svh"
  `include "rbl_test_random_models.svh"
  `include "rbl_test_swap.svh"
  `include "rbl_test_rhythm.svh"
  `include "rbl_test_rsync.svh"
  `include "rbl_test_early_window.svh"
  `include "rbl_test_resets.svh"
endpackage
