rtl/rbl_fir_table.sv
rtl/rbl_cic.sv
rtl/rbl_fir_engine.sv
rtl/rbl_decimator.sv
dv/unit/decimator/tb_decimator.sv
