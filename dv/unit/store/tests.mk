# =============================================================================
# tests.mk : operand store tests
# =============================================================================

STORE_TB_F := dv/unit/store/tb_store.f
STORE_TB   := dv/unit/store

$(eval $(call kin_test,store_bank,tb_kin_bank,$(STORE_TB_F),$(STORE_TB)/tb_kin_bank.sv,+seed=61,61))
$(eval $(call kin_test,store_bank_long,tb_kin_bank,$(STORE_TB_F),$(STORE_TB)/tb_kin_bank.sv,+seed=62 +rounds=24,62))
# Result write-back and walker rates with both payload lanes busy
$(eval $(call kin_test,store_rwrite_rate,tb_kin_bank,$(STORE_TB_F),$(STORE_TB)/tb_kin_bank.sv,+seed=66 +rate=rwrite,66))
$(eval $(call kin_test,store_walker_rate,tb_kin_bank,$(STORE_TB_F),$(STORE_TB)/tb_kin_bank.sv,+seed=67 +rate=walker,67))
# Staging and quarter figures: every packet to a random bank, and one child link per port
$(eval $(call kin_test,store_traffic,tb_kin_store,$(STORE_TB_F),$(STORE_TB)/tb_kin_store.sv,+seed=63 +accept_floor=0.95,63))
$(eval $(call kin_test,store_traffic_port_banks,tb_kin_store,$(STORE_TB_F),$(STORE_TB)/tb_kin_store.sv,+seed=64 +port_banks +accept_floor=0.95,64))
# Every packet to one of two banks, so staging runs full and grants hit the room limit
$(eval $(call kin_test,store_traffic_hot_banks,tb_kin_store,$(STORE_TB_F),$(STORE_TB)/tb_kin_store.sv,+seed=65 +hot_banks=2 +window=8000,65))
# Staging of two columns of 64 beats with two grants per bank, for the macro count
$(eval $(call kin_test,store_traffic_two_columns,tb_kin_store,$(STORE_TB_F),$(STORE_TB)/tb_kin_store.sv,+seed=63,63,-GSTAGE_PUSHES=2 -GSTAGE_COLUMNS=2 -GSTAGE_DEPTH=64))
# Every slot held and the last free slots in one quarter, filled by charged chains
$(eval $(call kin_test,store_last_slots,tb_kin_bank,$(STORE_TB_F),$(STORE_TB)/tb_kin_bank.sv,+seed=68 +last_slots,68))
# Crossbar reset in mid-traffic, with a beat offered in the first cycle after each reset
$(eval $(call kin_test,store_xbar_reset,tb_kin_xbar,$(STORE_TB_F),$(STORE_TB)/tb_kin_xbar.sv,+seed=69,69))
# The same resets, with the ranks checked to run apart from the reset input
$(eval $(call kin_test,store_xbar_reset_cone,tb_kin_xbar,$(STORE_TB_F),$(STORE_TB)/tb_kin_xbar.sv,+seed=70 +reset_cone,70))
