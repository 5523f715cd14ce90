# =============================================================================
# kin_ingress_port.sby : credits and credit return of one ingress port
# =============================================================================

# The port takes its sizes from the package, so it is proven at full size.
# Each virtual channel is the stand-in of formal/model, which keeps what the
# credit FIFO proof shows, because the whole channel left the induction step
# undecided after 15 minutes.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top kin_ingress_port kin_pkg.sv kin_ingress_vc.sv kin_ingress_port.sv kin_ingress_port_props.sv
prep -top kin_ingress_port

[files]
../rtl/kin_pkg.sv
model/kin_ingress_vc.sv
../rtl/ingress/kin_ingress_port.sv
bind/kin_ingress_port_props.sv
