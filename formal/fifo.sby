[tasks]
depth2
depth3
depth4
depth5

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -D SYNTHESIS rbl_pkg.sv rbl_fifo.sv rbl_fifo_formal.sv --top rbl_fifo_formal -G Depth=2
depth3: read_slang -D SYNTHESIS rbl_pkg.sv rbl_fifo.sv rbl_fifo_formal.sv --top rbl_fifo_formal -G Depth=3
depth4: read_slang -D SYNTHESIS rbl_pkg.sv rbl_fifo.sv rbl_fifo_formal.sv --top rbl_fifo_formal -G Depth=4
depth5: read_slang -D SYNTHESIS rbl_pkg.sv rbl_fifo.sv rbl_fifo_formal.sv --top rbl_fifo_formal -G Depth=5
prep -top rbl_fifo_formal

[files]
../rtl/rbl_pkg.sv
../rtl/rbl_fifo.sv
rbl_fifo_formal.sv
