# Elaboration check of the whole design
read_verilog -lib syn/fakeram7_2048x39_bb.v
read_verilog -lib syn/fakeram7_128x64_bb.v
read_slang -D SYNTHESIS -f rtl/rbl.f --top rbl_top
hierarchy -check -top rbl_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
