dv/unit/qrs_detector/tb_qrs_detector.sv
