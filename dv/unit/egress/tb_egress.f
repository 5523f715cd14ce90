rtl/kin_pkg.sv
-f rtl/common/common.f
-f rtl/egress/egress.f
