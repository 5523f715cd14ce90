# =============================================================================
# tests.mk : replicator and egress port tests
# =============================================================================

EGRESS_TB_F := dv/unit/egress/tb_egress.f
EGRESS_TB   := dv/unit/egress

$(eval $(call kin_test,egress_unit,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,,41))
$(eval $(call kin_test,egress_random,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+random_jobs=1500,42))
$(eval $(call kin_test,egress_back_to_back,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+back_to_back,43))
# Notices among back-to-back one-beat results at a read latency of 8 cycles
$(eval $(call kin_test,egress_notice_slow_read,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+back_to_back +notice_slow,44))
# Acknowledgements up kept under cancels of their entries
$(eval $(call kin_test,egress_ack_up_cancel,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+ack_up_cancel,45))
# Tracker jobs absorbed after their entry's cancel
$(eval $(call kin_test,egress_prepared_late,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+prepared_late,46))
