`verilator_config
// Assertions sample rst_ni in disable iff, while the logic uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
// Package constants serve many units, so any one unit leaves most unused
lint_off -rule UNUSEDPARAM -file "*rbl_pkg.sv"
// The reset synchronizer's output is the asynchronous reset of the block, and assertions sample it
lint_off -rule SYNCASYNCNET -file "*rbl_reset_sync.sv"
// The 16 kHz CIC output feeds the pacer detector, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rbl_top.sv" -match "*cic_*"
// Snippet reads of the history have no producer until snippet records are built
lint_off -rule UNUSEDSIGNAL -file "*rbl_top.sv" -match "*snippet_read_*"
// The loader drives only the read channels of its request struct
lint_off -rule UNUSEDSIGNAL -file "*rbl_top.sv" -match "*read_req*"
// An array narrower than the 128 x 64 macro leaves the upper read bits of the macro unused
lint_off -rule UNUSEDSIGNAL -file "*rbl_ram_sp.sv" -match "*small_rdata*"
