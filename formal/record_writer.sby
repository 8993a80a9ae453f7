[tasks]
records
writes

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
records: read_slang -D SYNTHESIS -D CHECK_WRITES -D CHECK_RECORD_ORDER -D CHECK_RECORDS rbl_pkg.sv rbl_formal_pkg.sv rbl_fifo.sv rbl_ring_state.sv rbl_record_stage.sv rbl_record_issue.sv rbl_record_response.sv rbl_record_writer.sv rbl_record_writer_formal.sv --top rbl_record_writer_formal
writes: read_slang -D SYNTHESIS -D CHECK_WRITES -D CHECK_DRAIN -D CHECK_SNIPPETS rbl_pkg.sv rbl_formal_pkg.sv rbl_fifo.sv rbl_ring_state.sv rbl_record_stage.sv rbl_record_issue.sv rbl_record_response.sv rbl_record_writer.sv rbl_record_writer_formal.sv --top rbl_record_writer_formal
prep -top rbl_record_writer_formal

[files]
../rtl/rbl_pkg.sv
rbl_formal_pkg.sv
../rtl/rbl_fifo.sv
../rtl/rbl_ring_state.sv
../rtl/rbl_record_stage.sv
../rtl/rbl_record_issue.sv
../rtl/rbl_record_response.sv
../rtl/rbl_record_writer.sv
rbl_record_writer_formal.sv
