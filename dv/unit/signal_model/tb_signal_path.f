+incdir+dv/env
+incdir+dv/model
+incdir+dv/unit/signal_model
rtl/rbl_fir_table.sv
rtl/rbl_cic.sv
rtl/rbl_fir_engine.sv
rtl/rbl_decimator.sv
rtl/rbl_cond_pkg.sv
rtl/rbl_cond_table.sv
rtl/rbl_cond_sequencer.sv
rtl/rbl_cond_datapath.sv
rtl/rbl_cond_engine.sv
rtl/rbl_signal_quality.sv
rtl/rbl_qrs_front.sv
rtl/rbl_qrs_timing.sv
rtl/rbl_qrs_fit.sv
rtl/rbl_qrs_span.sv
rtl/rbl_qrs_search.sv
rtl/rbl_qrs_rsync.sv
rtl/rbl_qrs_detector.sv
dv/unit/signal_model/tb_signal_path.sv
