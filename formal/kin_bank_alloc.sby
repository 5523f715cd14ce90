# =============================================================================
# kin_bank_alloc.sby : free map and slot pools of one bank
# =============================================================================

# The allocator takes its sizes from the package, so it is proven at full
# size (1,024 slots in four quarters). The counts need the popcount of the
# 1,024-bit map, which makes their induction slow, so both groups are also
# run bounded.

[tasks]
prove_slots slots prove
prove_counts counts prove
bmc_slots slots bmc_deep bmc
bmc_counts counts bmc_short bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc_deep: depth 12
bmc_short: depth 5
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
slots: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_SLOTS --top kin_bank_alloc kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
counts: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_COUNTS --top kin_bank_alloc kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top kin_bank_alloc kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
prep -top kin_bank_alloc

[files]
../rtl/kin_pkg.sv
../rtl/store/kin_store_pkg.sv
../rtl/common/kin_ffs.sv
../rtl/common/kin_ffs_from.sv
../rtl/store/kin_bank_alloc.sv
bind/kin_bank_alloc_props.sv
