+incdir+dv/env
+incdir+dv/model
+incdir+dv/gates
rtl/rbl_pkg.sv
dv/env/rbl_apb_if.sv
dv/env/rbl_axi_if.sv
dv/tb/rbl_tb_if.sv
dv/env/rbl_env_pkg.sv
dv/gates/rbl_gates_pkg.sv
dv/gates/tb_gates.sv
dv/tb/rbl_wall_clock.cpp
