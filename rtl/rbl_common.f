rtl/rbl_pkg.sv
rtl/rbl_sync.sv
rtl/rbl_reset_sync.sv
rtl/rbl_ram_sp.sv
rtl/rbl_fifo.sv
rtl/rbl_snippet_reader.sv
rtl/rbl_rhythm.sv
rtl/rbl_pacer_detector.sv
