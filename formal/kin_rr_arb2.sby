# =============================================================================
# kin_rr_arb2.sby : two-level arbiter as 2 x 2 and 4 x 2 requesters
# =============================================================================

[tasks]
prove_2x2 b2x2 prove
prove_4x2 b4x2 prove
cover_4x2 b4x2 cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
b2x2: read_slang -D SYNTHESIS -D FORMAL --top kin_rr_arb2 -G BLOCKS=2 -G PER_BLOCK=2 kin_ffs.sv kin_ffs_from.sv kin_rr_arb2.sv kin_rr_arb2_props.sv
b4x2: read_slang -D SYNTHESIS -D FORMAL --top kin_rr_arb2 -G BLOCKS=4 -G PER_BLOCK=2 kin_ffs.sv kin_ffs_from.sv kin_rr_arb2.sv kin_rr_arb2_props.sv
prep -top kin_rr_arb2

[files]
../rtl/common/kin_ffs.sv
../rtl/common/kin_ffs_from.sv
../rtl/common/kin_rr_arb2.sv
bind/kin_rr_arb2_props.sv
