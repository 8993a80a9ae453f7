dv/tb/tb_top.vlt
+incdir+dv/env
+incdir+dv/model
dv/env/rbl_apb_if.sv
dv/env/rbl_axi_if.sv
dv/tb/rbl_tb_if.sv
dv/env/rbl_env_pkg.sv
dv/env/rbl_signal_probes.sv
dv/tb/tb_top.sv
dv/tb/rbl_wall_clock.cpp
