dv/unit/rhythm/tb_rhythm.sv
