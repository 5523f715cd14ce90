# =============================================================================
# kin_fifo.sby : flop FIFO at depths 1, 3 and 4
# =============================================================================

[tasks]
prove_depth4 depth4 prove
prove_depth3 depth3 prove
prove_depth1 depth1 prove
cover_depth4 depth4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
depth4: read_slang -D SYNTHESIS -D FORMAL --top kin_fifo -G WIDTH=4 -G DEPTH=4 kin_fifo.sv kin_fifo_props.sv
depth3: read_slang -D SYNTHESIS -D FORMAL --top kin_fifo -G WIDTH=4 -G DEPTH=3 kin_fifo.sv kin_fifo_props.sv
depth1: read_slang -D SYNTHESIS -D FORMAL --top kin_fifo -G WIDTH=4 -G DEPTH=1 kin_fifo.sv kin_fifo_props.sv
prep -top kin_fifo

[files]
../rtl/common/kin_fifo.sv
bind/kin_fifo_props.sv
