rtl/rbl_ring_state.sv
rtl/rbl_record_writer.sv
dv/unit/record_writer/tb_record_writer.sv
