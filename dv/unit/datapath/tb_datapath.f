rtl/kin_pkg.sv
-f rtl/reduce/datapath.f
+incdir+dv/unit/datapath
