rtl/kin_pkg.sv
-f rtl/common/common.f
-f rtl/reduce/datapath.f
-f rtl/reduce/reduce.f
dv/unit/reduce/tb_kin_reduce.sv
