+incdir+dv/env
dv/env/rbl_axi_if.sv
dv/unit/beat_model/tb_axi_memory.sv
