rtl/reduce/kin_lane_op.sv
rtl/reduce/kin_lane_check.sv
rtl/reduce/kin_unpack.sv
rtl/reduce/kin_tree.sv
rtl/reduce/kin_pack.sv
rtl/reduce/kin_datapath.sv
rtl/reduce/kin_combiner.sv
