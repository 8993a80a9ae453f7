rtl/rbl_crc32.sv
rtl/rbl_model_check.sv
rtl/rbl_loader.sv
rtl/rbl_model_store.sv
rtl/rbl_tree_verdict.sv
rtl/rbl_tree_engine.sv
dv/unit/tree_engine/tb_tree_pkg.sv
dv/unit/tree_engine/tb_axi_memory.sv
+incdir+dv/unit/tree_engine
dv/unit/tree_engine/tb_tree_engine.sv
