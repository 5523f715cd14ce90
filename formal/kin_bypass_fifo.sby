# =============================================================================
# kin_bypass_fifo.sby : pass-through FIFO at depths 2 and 3
# =============================================================================

[tasks]
prove_depth2 depth2 prove
prove_depth3 depth3 prove
cover_depth3 depth3 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
depth2: read_slang -D SYNTHESIS -D FORMAL --top kin_bypass_fifo -G WIDTH=4 -G DEPTH=2 kin_fifo.sv kin_bypass_fifo.sv kin_fifo_props.sv kin_bypass_fifo_props.sv
depth3: read_slang -D SYNTHESIS -D FORMAL --top kin_bypass_fifo -G WIDTH=4 -G DEPTH=3 kin_fifo.sv kin_bypass_fifo.sv kin_fifo_props.sv kin_bypass_fifo_props.sv
prep -top kin_bypass_fifo

[files]
../rtl/common/kin_fifo.sv
../rtl/reduce/kin_bypass_fifo.sv
bind/kin_fifo_props.sv
bind/kin_bypass_fifo_props.sv
