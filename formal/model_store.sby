[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS rbl_pkg.sv rbl_formal_pkg.sv rbl_ram_sp_stub.sv rbl_crc32.sv rbl_fifo.sv rbl_model_check.sv rbl_loader.sv rbl_model_store.sv rbl_beat_slots.sv rbl_model_store_formal.sv --top rbl_model_store_formal
prep -top rbl_model_store_formal

[files]
../rtl/rbl_pkg.sv
rbl_formal_pkg.sv
rbl_ram_sp_stub.sv
../rtl/rbl_crc32.sv
../rtl/rbl_fifo.sv
../rtl/rbl_model_check.sv
../rtl/rbl_loader.sv
../rtl/rbl_model_store.sv
../rtl/rbl_beat_slots.sv
rbl_model_store_formal.sv
