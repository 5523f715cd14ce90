# =============================================================================
# kin_rr_arb.sby : round-robin arbiter with 4 and 5 requesters
# =============================================================================

[tasks]
prove_n4 n4 prove
prove_n5 n5 prove
cover_n5 n5 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
n4: read_slang -D SYNTHESIS -D FORMAL --top kin_rr_arb -G N=4 kin_ffs.sv kin_ffs_from.sv kin_rr_arb.sv kin_rr_arb_props.sv
n5: read_slang -D SYNTHESIS -D FORMAL --top kin_rr_arb -G N=5 kin_ffs.sv kin_ffs_from.sv kin_rr_arb.sv kin_rr_arb_props.sv
prep -top kin_rr_arb

[files]
../rtl/common/kin_ffs.sv
../rtl/common/kin_ffs_from.sv
../rtl/common/kin_rr_arb.sv
bind/kin_rr_arb_props.sv
