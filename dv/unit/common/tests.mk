# =============================================================================
# tests.mk : tests of the common cells
# =============================================================================

COMMON_F   := rtl/common/common.f
COMMON_TB  := dv/unit/common

$(eval $(call kin_test,common_fifo,tb_kin_fifo,$(COMMON_F),$(COMMON_TB)/tb_kin_fifo.sv,,1))
$(eval $(call kin_test,common_fifo_depth1,tb_kin_fifo,$(COMMON_F),$(COMMON_TB)/tb_kin_fifo.sv,,2,-GDEPTH=1))
$(eval $(call kin_test,common_fifo_depth32,tb_kin_fifo,$(COMMON_F),$(COMMON_TB)/tb_kin_fifo.sv,,3,-GDEPTH=32 -GWIDTH=70))
$(eval $(call kin_test,common_ffs,tb_kin_ffs,$(COMMON_F),$(COMMON_TB)/tb_kin_ffs.sv,,4))
$(eval $(call kin_test,common_ffs_exhaustive,tb_kin_ffs,$(COMMON_F),$(COMMON_TB)/tb_kin_ffs.sv,,5,-GN=8))
$(eval $(call kin_test,common_ffs_wide,tb_kin_ffs,$(COMMON_F),$(COMMON_TB)/tb_kin_ffs.sv,,6,-GN=1024))
$(eval $(call kin_test,common_rr_arb,tb_kin_rr_arb,$(COMMON_F),$(COMMON_TB)/tb_kin_rr_arb.sv,,7))
$(eval $(call kin_test,common_rr_arb_16,tb_kin_rr_arb,$(COMMON_F),$(COMMON_TB)/tb_kin_rr_arb.sv,,8,-GN=16))
$(eval $(call kin_test,common_rr_arb2,tb_kin_rr_arb2,$(COMMON_F),$(COMMON_TB)/tb_kin_rr_arb2.sv,,9))
$(eval $(call kin_test,common_rr_arb2_full,tb_kin_rr_arb2,$(COMMON_F),$(COMMON_TB)/tb_kin_rr_arb2.sv,,10,-GBLOCKS=32 -GPER_BLOCK=32))
$(eval $(call kin_test,common_ram_1rw,tb_kin_ram_1rw,$(COMMON_F),$(COMMON_TB)/tb_kin_ram_1rw.sv,,11))
$(eval $(call kin_test,common_ram_1r1w,tb_kin_ram_1r1w,$(COMMON_F),$(COMMON_TB)/tb_kin_ram_1r1w.sv,,12))

# Macro tiling, with the wrappers read as for synthesis and project-written
# models of the macros
$(eval $(call kin_test,common_ram_1rw_macros,tb_kin_ram_1rw,$(COMMON_F),$(COMMON_TB)/tb_kin_ram_1rw.sv $(COMMON_TB)/fakeram7_64x21.sv,,13,-GDEPTH=1024 -GWIDTH=40 +define+SYNTHESIS))
$(eval $(call kin_test,common_ram_1r1w_macros,tb_kin_ram_1r1w,$(COMMON_F),$(COMMON_TB)/tb_kin_ram_1r1w.sv $(COMMON_TB)/fakeregfile_128x64.sv,,14,-GDEPTH=256 -GWIDTH=100 +define+SYNTHESIS))
