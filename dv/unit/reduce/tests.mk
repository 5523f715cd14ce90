# =============================================================================
# tests.mk : tests of the ready scheduler and sequencer
# =============================================================================

REDUCE_TB_F := dv/unit/reduce/tb_kin_reduce.f

# One build runs every phase, because a full-size build takes several minutes
$(eval $(call kin_test,reduce_control,tb_kin_reduce,$(REDUCE_TB_F),,+chunks=300 +max_beats=8,21))

# Write-back queue against the flop FIFO it replaced, on the RAM model and on
# the macro tiles with a model of the 32 x 46 register file
REDUCE_QUEUE_SRC := rtl/reduce/kin_bypass_fifo.sv rtl/reduce/kin_seq_queue.sv dv/unit/reduce/tb_kin_seq_queue.sv
$(eval $(call kin_test,reduce_queue,tb_kin_seq_queue,rtl/common/common.f,$(REDUCE_QUEUE_SRC),,22))
$(eval $(call kin_test,reduce_queue_macros,tb_kin_seq_queue,rtl/common/common.f,$(REDUCE_QUEUE_SRC) dv/unit/reduce/fakeregfile_32x46.sv,,23,-GWIDTH=230 +define+SYNTHESIS))
