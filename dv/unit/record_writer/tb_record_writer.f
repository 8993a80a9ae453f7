dv/unit/record_writer/tb_record_writer.sv
