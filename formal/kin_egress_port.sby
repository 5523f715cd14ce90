# =============================================================================
# kin_egress_port.sby : per-VC credit counters of one egress port
# =============================================================================

# The port takes its sizes from the package, so it is proven at full size.
# It is read inside a wrapper that leaves the data outputs open, so that the
# 1,024-bit data path is removed before the proof.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top kin_egress_port_formal kin_pkg.sv kin_egress_pkg.sv kin_fifo.sv kin_egress_port.sv kin_egress_port_formal.sv kin_egress_port_props.sv
prep -flatten -top kin_egress_port_formal
opt_mem
opt_clean

[files]
../rtl/kin_pkg.sv
../rtl/egress/kin_egress_pkg.sv
../rtl/common/kin_fifo.sv
../rtl/egress/kin_egress_port.sv
model/kin_egress_port_formal.sv
bind/kin_egress_port_props.sv
