+incdir+dv/env
+incdir+dv/model
dv/unit/beat_model/tb_beat_model.sv
