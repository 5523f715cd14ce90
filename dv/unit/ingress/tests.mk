# =============================================================================
# tests.mk : ingress port, context table and slot allocator tests
# =============================================================================

INGRESS_TB_F := dv/unit/ingress/tb_ingress.f
INGRESS_TB   := dv/unit/ingress

$(eval $(call kin_test,ingress_port,tb_kin_ingress_port,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_port.sv,,31))
$(eval $(call kin_test,ingress_port_seed2,tb_kin_ingress_port,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_port.sv,,32))
$(eval $(call kin_test,ingress_port_seed3,tb_kin_ingress_port,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_port.sv,,2))

# Request and first-beat timing of lone packets, and back-to-back three-beat
# contributions at one beat per cycle, with fixed and with drawn decision delays
$(eval $(call kin_test,ingress_port_stream,tb_kin_ingress_port,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_port.sv,+stream,38))
$(eval $(call kin_test,ingress_gct,tb_kin_gct,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_gct.sv,,33))
$(eval $(call kin_test,ingress_slot_alloc,tb_kin_slot_alloc,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_slot_alloc.sv,,34))
$(eval $(call kin_test,ingress_slot_alloc_seed2,tb_kin_slot_alloc,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_slot_alloc.sv,,41))
# The eight-port build compiles the whole ingress at full width and is the
# slowest of these to build
$(eval $(call kin_test,ingress_eight_ports,tb_kin_ingress,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress.sv,,35))

# Credit FIFO alone, in the two shapes the ports use
$(eval $(call kin_test,ingress_buffer,tb_kin_ingress_buffer,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_buffer.sv,,36))
$(eval $(call kin_test,ingress_buffer_16,tb_kin_ingress_buffer,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_buffer.sv,,37,-GDEPTH=16))

# Reset falling with the link up and a beat offered
$(eval $(call kin_test,ingress_port_reset_ready,tb_kin_ingress_port,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_ingress_port.sv,+reset_first_cycle,38))
# Reset low at one rising edge, with a fair share other than 16/16
$(eval $(call kin_test,ingress_slot_alloc_short_reset,tb_kin_slot_alloc,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_slot_alloc.sv,+one_cycle_reset,39))
# Installs while both lanes charge and the pool is near full
$(eval $(call kin_test,ingress_slot_alloc_install_busy,tb_kin_slot_alloc,$(INGRESS_TB_F),$(INGRESS_TB)/tb_kin_slot_alloc.sv,+install_busy,40))
