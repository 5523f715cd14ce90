rtl/kin_pkg.sv
-f rtl/common/common.f
-f rtl/reduce/reduce.f
rtl/reduce/kin_unpack.sv
rtl/reduce/kin_tree.sv
rtl/reduce/kin_pack.sv
rtl/reduce/kin_datapath.sv
rtl/reduce/kin_combiner.sv
formal/coverage/kin_lane_op_int.sv
formal/coverage/kin_lane_check_off.sv
