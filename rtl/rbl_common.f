rtl/rbl_pkg.sv
rtl/rbl_qrs_pkg.sv
rtl/rbl_regs_pkg.sv
rtl/rbl_regs_access.sv
rtl/rbl_regs_irq.sv
rtl/rbl_regs_config.sv
rtl/rbl_regs_ring.sv
rtl/rbl_beat_slots.sv
rtl/rbl_beat_post_rr.sv
rtl/rbl_beat_walk.sv
rtl/rbl_beat_record.sv
rtl/rbl_sync.sv
rtl/rbl_reset_sync.sv
rtl/rbl_ram_sp.sv
rtl/rbl_fifo.sv
rtl/rbl_record_stage.sv
rtl/rbl_record_issue.sv
rtl/rbl_record_response.sv
rtl/rbl_snippet_reader.sv
rtl/rbl_rhythm.sv
rtl/rbl_pacer_detector.sv
rtl/rbl_qrs_timing.sv
rtl/rbl_qrs_fit.sv
rtl/rbl_qrs_span.sv
rtl/rbl_qrs_search.sv
rtl/rbl_qrs_decision.sv
rtl/rbl_qrs_rsync.sv
rtl/rbl_qrs_join.sv
rtl/rbl_qrs_output.sv
rtl/rbl_excision_table.sv
rtl/rbl_excision_phase.sv
rtl/rbl_excision_tails.sv
rtl/rbl_excision_tracker.sv
rtl/rbl_excision_divider.sv
rtl/rbl_excision_decay.sv
rtl/rbl_excision_fill.sv
rtl/rbl_excision_line.sv
rtl/rbl_excision_mains.sv
rtl/rbl_excision.sv
