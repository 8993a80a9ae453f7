[tasks]
order
issue
verdict_bound

[options]
mode prove

[engines]
abc pdr

[script]
order: read_slang -D SYNTHESIS rbl_pkg.sv rbl_formal_pkg.sv rbl_tree_verdict.sv rbl_tree_engine.sv rbl_tree_engine_formal.sv --top rbl_tree_engine_formal
issue: read_slang -D SYNTHESIS -D CHECK_ISSUE rbl_pkg.sv rbl_formal_pkg.sv rbl_tree_verdict.sv rbl_tree_engine.sv rbl_tree_engine_formal.sv --top rbl_tree_engine_formal
verdict_bound: read_slang -D SYNTHESIS -D CHECK_VERDICT_BOUND rbl_pkg.sv rbl_formal_pkg.sv rbl_tree_verdict.sv rbl_tree_engine.sv rbl_tree_engine_formal.sv --top rbl_tree_engine_formal -G Slots=1
prep -top rbl_tree_engine_formal

[files]
../rtl/rbl_pkg.sv
rbl_formal_pkg.sv
../rtl/rbl_tree_verdict.sv
../rtl/rbl_tree_engine.sv
rbl_tree_engine_formal.sv
