-f rtl/rbl_common.f
rtl/rbl_cond_pkg.sv
rtl/rbl_regs.sv
rtl/rbl_ring_state.sv
rtl/rbl_record_writer.sv
rtl/rbl_fir_table.sv
rtl/rbl_cic.sv
rtl/rbl_fir_engine.sv
rtl/rbl_decimator.sv
rtl/rbl_cond_table.sv
rtl/rbl_cond_sequencer.sv
rtl/rbl_cond_datapath.sv
rtl/rbl_cond_engine.sv
rtl/rbl_signal_quality.sv
rtl/rbl_qrs_front.sv
rtl/rbl_qrs_detector.sv
rtl/rbl_lifting_engine.sv
rtl/rbl_feature_accumulator.sv
rtl/rbl_feature_select.sv
rtl/rbl_beat_rr.sv
rtl/rbl_beat_stream.sv
rtl/rbl_beat_tracker.sv
rtl/rbl_crc32.sv
rtl/rbl_model_check.sv
rtl/rbl_loader.sv
rtl/rbl_model_store.sv
rtl/rbl_tree_verdict.sv
rtl/rbl_tree_engine.sv
rtl/rbl_top.sv
