rtl/kin_pkg.sv
-f rtl/common/common.f
-f rtl/ingress/ingress.f
