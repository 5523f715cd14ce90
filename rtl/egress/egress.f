rtl/egress/kin_egress_pkg.sv
rtl/egress/kin_rep_queue.sv
rtl/egress/kin_rep_emit.sv
rtl/egress/kin_rep_prep.sv
rtl/egress/kin_rep_lane.sv
rtl/egress/kin_replicator.sv
rtl/egress/kin_egress_port.sv
rtl/egress/kin_egress.sv
