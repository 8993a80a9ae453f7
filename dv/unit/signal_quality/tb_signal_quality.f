rtl/rbl_signal_quality.sv
dv/unit/signal_quality/tb_signal_quality.sv
