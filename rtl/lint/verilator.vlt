// =============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers for shipped RTL
// =============================================================================

`verilator_config

// Every waiver names its rule and file and carries its reason above it.

// The package helpers take whole header fields and use only their low bits,
// and some package constants are used only by tests and reduced builds.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kin_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kin_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/store/kin_store_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/store/kin_store_pkg.sv"

// Bank words (head, descriptor and link words, staged beats) are passed
// whole between sub-blocks, and each reader uses its own fields. The link
// word's entry and beat fields are read only by assertions.
lint_off -rule UNUSEDSIGNAL -file "*rtl/store/kin_bank*.sv"

// FIFO counts and idle outputs of shared sub-blocks that a bank does not need
// are left open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*rtl/store/*.sv"
