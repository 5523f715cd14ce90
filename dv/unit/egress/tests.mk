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
# Result packets of 1, 2, 8 and 32 beats, idle and back to back
$(eval $(call kin_test,egress_round_length,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+round_length,45))
# A result beat held on the bus when reset falls
$(eval $(call kin_test,egress_reset_tvalid,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+reset_tvalid,46))
# Acknowledgements up kept under cancels of their entries
$(eval $(call kin_test,egress_ack_up_cancel,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+ack_up_cancel,47))
# Tracker jobs absorbed after their entry's cancel
$(eval $(call kin_test,egress_prepared_late,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+prepared_late,48))
# Served reports of one-beat send-ups against their last beat on the wire
$(eval $(call kin_test,egress_served_timing,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+served_timing,51))
# Tracker jobs that reach the lane one cycle after their group's cancel
$(eval $(call kin_test,egress_cancel_handover,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+cancel_handover,52))
# Spared tracker jobs, absorbed by their prepared job or dropped unread
$(eval $(call kin_test,egress_spared,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+spared,49))
# A multicast result against a send-up on one of its ports
$(eval $(call kin_test,egress_result_hold,tb_kin_egress,$(EGRESS_TB_F),$(EGRESS_TB)/tb_kin_egress.sv,+result_hold,53))
