rtl/common/kin_ffs.sv
rtl/common/kin_ffs_from.sv
rtl/common/kin_fifo.sv
rtl/common/kin_rr_arb.sv
rtl/common/kin_rr_arb2.sv
rtl/common/kin_ram_tile_1rw.sv
rtl/common/kin_ram_tile_1r1w.sv
rtl/common/kin_ram_1rw.sv
rtl/common/kin_ram_1r1w.sv
