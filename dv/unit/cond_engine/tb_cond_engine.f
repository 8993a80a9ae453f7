rtl/rbl_cond_pkg.sv
rtl/rbl_cond_table.sv
rtl/rbl_cond_sequencer.sv
rtl/rbl_cond_datapath.sv
rtl/rbl_cond_engine.sv
dv/unit/cond_engine/tb_cond_engine.sv
