+incdir+dv/env
+incdir+dv/model
+incdir+dv/unit/signal_model
dv/env/rbl_apb_if.sv
dv/unit/signal_model/tb_signal_model.sv
