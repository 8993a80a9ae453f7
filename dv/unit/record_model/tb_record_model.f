+incdir+dv/env
+incdir+dv/model
dv/unit/record_model/tb_record_model.sv
