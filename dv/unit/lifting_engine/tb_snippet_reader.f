rtl/rbl_lifting_engine.sv
dv/unit/lifting_engine/tb_snippet_reader.sv
