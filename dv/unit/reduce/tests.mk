# =============================================================================
# tests.mk : tests of the ready scheduler and sequencer
# =============================================================================

REDUCE_TB_F := dv/unit/reduce/tb_kin_reduce.f

# One build runs every phase, because a full-size build takes several minutes
$(eval $(call kin_test,reduce_control,tb_kin_reduce,$(REDUCE_TB_F),,+chunks=300 +max_beats=8,21))
