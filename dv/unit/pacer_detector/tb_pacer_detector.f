dv/unit/pacer_detector/tb_pacer_detector.sv
