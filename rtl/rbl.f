rtl/rbl_pkg.sv
rtl/rbl_sync.sv
rtl/rbl_reset_sync.sv
rtl/rbl_ram_sp.sv
rtl/rbl_fifo.sv
rtl/rbl_regs.sv
rtl/rbl_ring_state.sv
rtl/rbl_record_writer.sv
rtl/rbl_fir_table.sv
rtl/rbl_cic.sv
rtl/rbl_fir_engine.sv
rtl/rbl_decimator.sv
rtl/rbl_signal_quality.sv
rtl/rbl_qrs_front.sv
rtl/rbl_qrs_detector.sv
rtl/rbl_top.sv
