// Roblin-ECG verification package

`timescale 1ns / 1ps

package rbl_env_pkg;
  import rbl_pkg::*;

  // Wall clock, for the simulation speed report
  import "DPI-C" function real rbl_wall_seconds();

  // Stimulus and bus models
  `include "rbl_modulator.svh"
  `include "rbl_ecg_source.svh"
  `include "rbl_ecg_mixed.svh"
  `include "rbl_apb_driver.svh"
  `include "rbl_axi_memory.svh"
  `include "rbl_image_builder.svh"
  `include "rbl_rhythm_images.svh"

  // Signal path model
  `include "rbl_decimator_model.svh"
  `include "rbl_cond_model.svh"
  `include "rbl_quality_model.svh"
  `include "rbl_qrs_model.svh"
  `include "rbl_pacer_model.svh"
  `include "rbl_excision_model.svh"
  `include "rbl_signal_model.svh"

  // Beat path model
  `include "rbl_lifting_model.svh"
  `include "rbl_feature_model.svh"
  `include "rbl_tree_model.svh"
  `include "rbl_ring_model.svh"
  `include "rbl_access_model.svh"
  `include "rbl_beat_model.svh"
  `include "rbl_rhythm_model.svh"
  `include "rbl_snippet_model.svh"

  // Checking and tests
  `include "rbl_record_checker.svh"
  `include "rbl_pacer_checker.svh"
  `include "rbl_scoreboard.svh"
  `include "rbl_coverage.svh"
  `include "rbl_test_base.svh"
  `include "rbl_test_smoke.svh"
  `include "rbl_test_random_models.svh"
  `include "rbl_test_swap.svh"
  `include "rbl_test_rhythm.svh"
  `include "rbl_test_rsync.svh"
  `include "rbl_test_pacer.svh"
  `include "rbl_test_early_window.svh"
  `include "rbl_test_resets.svh"
  `include "rbl_test_budget.svh"
  `include "rbl_test_records.svh"
  `include "rbl_test_inflight.svh"
  `include "rbl_test_closure.svh"
  `include "rbl_test_learn.svh"
  `include "rbl_test_learn_restart.svh"
  `include "rbl_test_ring_enable.svh"
  `include "rbl_test_stop.svh"
  `include "rbl_test_learn_attach.svh"
endpackage
