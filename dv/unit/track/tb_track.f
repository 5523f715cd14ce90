rtl/kin_pkg.sv
-f rtl/common/common.f
-f rtl/track/track.f
dv/unit/track/tb_track_model.sv
