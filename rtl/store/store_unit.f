-f rtl/common/common.f
rtl/kin_pkg.sv
-f rtl/store/store.f
