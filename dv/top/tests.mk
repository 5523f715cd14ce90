# =============================================================================
# tests.mk : top-level tests of the engine
# =============================================================================

TOP_TB  := dv/top
TOP_SRC := dv/model/kin_model_arith.c dv/model/kin_model_pkg.sv dv/common/kin_bfm_pkg.sv \
           dv/common/kin_port_driver.sv dv/common/kin_port_monitor.sv dv/common/kin_axil_host.sv \
           $(TOP_TB)/tb_kin_top.sv
TOP_VFLAGS := +incdir+dv/model +incdir+$(TOP_TB) -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-WIDTHCONCAT

# Directed tests
$(eval $(call kin_test,top_basic,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=basic,101,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_types,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=types,102,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_wide,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=wide,103,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_passthrough,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=passthrough,104,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_specials,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=specials,105,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_one_beat,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=one_beat,106,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_drops,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=drops,107,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_no_credit,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=no_credit,108,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_retransmit,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=retransmit,109,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_acks,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=acks,110,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_nonroot,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=nonroot,111,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_abort,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=abort,112,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_pool,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=pool,113,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_install_space,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=install_space,114,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_backpressure,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=backpressure,115,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_reset,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=reset,116,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_registers,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=registers,117,$(TOP_VFLAGS)))

# Measurements, each printing its figure
$(eval $(call kin_test,top_latency,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=latency,121,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_throughput,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput,122,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_one_beat_rate,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=one_beat_rate,123,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew,124,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_lag,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew_lag,125,$(TOP_VFLAGS)))

# Special-value chunks with results from numpy and ml-dtypes, generated once
# into the build folder. A generator failure leaves no file, so the test fails
# on the missing vectors.
TOP_GEN     := dv/scripts/gen_top_specials.py
TOP_VECTORS := $(BUILD)/vectors/top

$(eval $(call kin_test,top_vectors,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=vectors +vectors=$(TOP_VECTORS),118,$(TOP_VFLAGS)))

$(TOP_VECTORS)/specials.hex: $(TOP_GEN)
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) $(TOP_GEN) $(@D) --seed 1 > $(@D)/generate.log 2>&1; then \
	   echo "top vectors: $$(tail -n 1 $(@D)/generate.log)"; \
	 else \
	   cat $(@D)/generate.log; rm -f $@; echo "top vectors: generator failed"; \
	 fi

$(BUILD)/test/top_vectors/status: $(TOP_VECTORS)/specials.hex

# Driver looped into the monitor, without the engine
$(eval $(call kin_test,top_bfm_loopback,tb_kin_bfm_loop,,rtl/kin_pkg.sv dv/model/kin_model_arith.c dv/model/kin_model_pkg.sv dv/common/kin_bfm_pkg.sv dv/common/kin_port_driver.sv dv/common/kin_port_monitor.sv $(TOP_TB)/tb_kin_bfm_loop.sv,,119,$(TOP_VFLAGS)))
