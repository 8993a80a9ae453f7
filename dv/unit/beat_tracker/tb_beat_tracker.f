rtl/rbl_lifting_engine.sv
rtl/rbl_feature_accumulator.sv
rtl/rbl_feature_select.sv
rtl/rbl_beat_rr.sv
rtl/rbl_beat_stream.sv
rtl/rbl_beat_tracker.sv
dv/unit/lifting_engine/lifting_model_pkg.sv
dv/unit/beat_tracker/beat_model_pkg.sv
dv/unit/beat_tracker/tb_beat_tracker.sv
