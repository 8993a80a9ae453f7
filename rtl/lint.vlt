`verilator_config
// Assertions sample rst_ni in disable iff, while the logic uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
// Package constants serve many units, so any one unit leaves most unused
lint_off -rule UNUSEDPARAM -file "*rbl_pkg.sv"
