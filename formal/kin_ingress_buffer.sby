# =============================================================================
# kin_ingress_buffer.sby : credit FIFO with 4 and 3 credits in a 4-entry RAM
# =============================================================================

[tasks]
prove_depth4 depth4 prove
prove_depth3 depth3 prove
cover_depth4 depth4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL --top kin_ingress_buffer -G WIDTH=4 -G DEPTH=4 -G RAM_DEPTH=4 kin_ram_1r1w.sv kin_ingress_buffer.sv kin_ingress_buffer_props.sv
depth3: read_slang -D SYNTHESIS -D FORMAL --top kin_ingress_buffer -G WIDTH=4 -G DEPTH=3 -G RAM_DEPTH=4 kin_ram_1r1w.sv kin_ingress_buffer.sv kin_ingress_buffer_props.sv
prep -top kin_ingress_buffer

[files]
model/kin_ram_1r1w.sv
../rtl/ingress/kin_ingress_buffer.sv
bind/kin_ingress_buffer_props.sv
