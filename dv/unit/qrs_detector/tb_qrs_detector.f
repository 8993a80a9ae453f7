rtl/rbl_qrs_front.sv
rtl/rbl_qrs_detector.sv
dv/unit/qrs_detector/tb_qrs_detector.sv
