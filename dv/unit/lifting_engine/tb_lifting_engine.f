rtl/rbl_lifting_engine.sv
dv/unit/lifting_engine/lifting_model_pkg.sv
dv/unit/lifting_engine/tb_lifting_engine.sv
