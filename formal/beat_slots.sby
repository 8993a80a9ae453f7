[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS rbl_pkg.sv rbl_beat_slots.sv rbl_beat_slots_formal.sv --top rbl_beat_slots_formal
prep -top rbl_beat_slots_formal

[files]
../rtl/rbl_pkg.sv
../rtl/rbl_beat_slots.sv
rbl_beat_slots_formal.sv
