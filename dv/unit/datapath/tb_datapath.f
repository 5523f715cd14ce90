rtl/kin_pkg.sv
rtl/reduce/kin_reduce_pkg.sv
-f rtl/reduce/datapath.f
+incdir+dv/unit/datapath
