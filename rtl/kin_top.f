rtl/kin_pkg.sv
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/track/track.f
-f rtl/store/store.f
-f rtl/reduce/datapath.f
-f rtl/reduce/reduce.f
-f rtl/egress/egress.f
-f rtl/csr/csr.f
rtl/kin_top.sv
