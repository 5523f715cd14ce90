-f rtl/kin_top.f
syn/bound/kin_bound_ingress_xbar.sv
syn/bound/kin_bound_alloc_track.sv
syn/bound/kin_bound_bank.sv
syn/bound/kin_bound_bank_egress.sv
syn/bound/kin_bound_ingress_track.sv
syn/bound/kin_bound_sched_seq.sv
syn/bound/kin_bound_seq_bank.sv
