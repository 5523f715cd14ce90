# =============================================================================
# kin_bank_alloc.sby : free map and slot pools of one bank
# =============================================================================

# The induction over the 1,024-slot map does not finish, so the allocator is
# proven unbounded at 16 and 32 slots (SLOTS) and run bounded at full size.
# Bitwuzla decides the count proof. Yices spent over 200 s on the step that
# adds the quarter counts to the bank's count, because it reasons on bits.

[tasks]
prove_slots_16 prove
prove_slots_32 prove
prove_counts_16 prove
bmc_slots bmc_deep bmc
bmc_counts bmc_short bmc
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
~prove_counts_16: smtbmc yices
prove_counts_16: smtbmc bitwuzla

[script]
prove_slots_16: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_SLOTS --top kin_bank_alloc -G SLOTS=16 kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
prove_slots_32: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_SLOTS --top kin_bank_alloc -G SLOTS=32 kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
prove_counts_16: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_COUNTS --top kin_bank_alloc -G SLOTS=16 kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
bmc_slots: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_SLOTS --top kin_bank_alloc kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
bmc_counts: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_COUNTS --top kin_bank_alloc kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top kin_bank_alloc kin_pkg.sv kin_store_pkg.sv kin_ffs.sv kin_ffs_from.sv kin_bank_alloc.sv kin_bank_alloc_props.sv
prep -top kin_bank_alloc

[files]
../rtl/kin_pkg.sv
../rtl/store/kin_store_pkg.sv
../rtl/common/kin_ffs.sv
../rtl/common/kin_ffs_from.sv
../rtl/store/kin_bank_alloc.sv
bind/kin_bank_alloc_props.sv
