# =============================================================================
# tests.mk : top-level tests of the engine
# =============================================================================

TOP_TB  := dv/top
TOP_SRC := dv/model/kin_model_arith.c dv/model/kin_model_pkg.sv dv/common/kin_bfm_pkg.sv \
           dv/common/kin_port_driver.sv dv/common/kin_port_monitor.sv dv/common/kin_axil_host.sv \
           $(TOP_TB)/tb_kin_top.sv formal/coverage/kin_top_cover.sv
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

# Protocol, recovery and concurrency cases
$(eval $(call kin_test,top_install_first,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=install_first,131,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_same_entry,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=same_entry,132,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_next_chunk,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=next_chunk,133,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_ack_release,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=ack_release,134,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_ack_replay,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=ack_replay,135,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_replay_flood,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=replay_flood,136,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_resend_parent,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=resend_parent,137,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_count_timeout,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=count_timeout,138,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_discard_seen,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=discard_seen,139,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_abort_half,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=abort_half,140,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_abort_multicast,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=abort_multicast,141,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_duplicate_done,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=duplicate_done,142,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_discard_landing,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=discard_landing,143,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_replay_four,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=replay_four,144,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_late_errors,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=late_errors,145,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_retire,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=retire,146,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_errlog_overflow,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=errlog_overflow,147,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_nonroot_sizes,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=nonroot_sizes,148,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_permutations,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=permutations,149,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_port_mix,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=port_mix,150,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_concurrent,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=concurrent,151,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_reset_busy,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=reset_busy,152,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_pool_share,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=pool_share,153,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_replay_half,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=replay_half,154,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_release_order,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=release_order,155,$(TOP_VFLAGS)))

# Single features and rules of the specification
$(eval $(call kin_test,top_fair_share,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=fair_share,156,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_drop_log,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=drop_log,157,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_irq,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=irq,158,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_commands,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=commands,159,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_egress_stall,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=egress_stall,160,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_credit_same_cycle,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=credit_same_cycle,161,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_passthrough_nonroot,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=passthrough_nonroot,162,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_wide_all,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=wide_all,163,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_release_replay,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=release_replay,164,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_ops_flood,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=ops_flood,165,$(TOP_VFLAGS)))

# Chunk charges, claims, retry notices and the hosts that answer them
$(eval $(call kin_test,top_charge_exhaust,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_exhaust,166,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_notice,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_notice,167,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_notice_lost,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_notice_lost,168,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_notice_half,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_notice_half,169,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_follow,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_follow,170,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_pair,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_pair,171,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_count,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_count,172,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_claim,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_claim,173,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_claim_off,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_claim_off,174,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_resend,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_resend,175,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_return,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_return,176,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_charge_registers,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=charge_registers,177,$(TOP_VFLAGS)))

# Results under transmit backpressure, acknowledgements up, resends across an
# abort and under retransmissions, and the child index of the parent's packets
$(eval $(call kin_test,top_result_backpressure,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_backpressure,180,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_result_backpressure_long,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_backpressure_long,181,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_result_copy_once,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_copy_once,182,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_ack_up_cancel,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=ack_up_cancel,183,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_abort_resend,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=abort_resend,184,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_resend_storm,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=resend_storm,185,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_parent_child_index,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=parent_child_index,186,$(TOP_VFLAGS)))

# The parent's result a few cycles after the partial's last beat with
# children that never retransmit, a retire while the partial waits for it,
# and the port of the acknowledgement up
$(eval $(call kin_test,top_result_after_partial,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_after_partial,187,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_retire_partial,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=retire_partial,188,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_ack_up_port,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=ack_up_port,189,$(TOP_VFLAGS)))

# The parent's result 0 to 8 cycles after each of three partials sent up
# back to back, with children that never retransmit
$(eval $(call kin_test,top_result_prompt,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_prompt,198,$(TOP_VFLAGS)))

# Measurements, each printing its figure and its loss account. The
# throughput, 32-child and skew targets are measured with hosts that
# acknowledge every result on receipt.
TOP_ACK := +ack

$(eval $(call kin_test,top_latency,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=latency,121,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_latency_phases,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=latency_phases,128,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_throughput,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput $(TOP_ACK),122,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_one_beat_rate,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=one_beat_rate,123,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew $(TOP_ACK),124,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_lag,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew_lag $(TOP_ACK),125,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_throughput32,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput32 $(TOP_ACK),126,$(TOP_VFLAGS)))

# The throughput workload over a shorter window, which once stopped on the
# release queue of the chunk control block near cycle 13,100
$(eval $(call kin_test,top_throughput_release,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput +cycles=20000,122,$(TOP_VFLAGS)))

# Random traffic with faults on 48 groups, on fixed seeds, 40 chunks a group
$(eval $(call kin_test,top_stress_1,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress,131,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_stress_2,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress,132,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_stress_3,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress,133,$(TOP_VFLAGS)))

# Half the groups not root and about a third with 32 children
$(eval $(call kin_test,top_stress_4,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress +nonroot_every=2 +wide=30,134,$(TOP_VFLAGS)))

# A bank 0 budget above the shared slots, so that chunk charges are refused
$(eval $(call kin_test,top_stress_refuse,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress +budget=1024 +min_refusals=1,137,$(TOP_VFLAGS)))

# The same traffic over 256 chunks a group, run by make measure outside CI
STRESS_LONG := +chunks=256 +watchdog=20000000

$(eval $(call kin_test,top_stress_long_1,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress $(STRESS_LONG),135,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_stress_long_2,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=stress +nonroot_every=2 +wide=30 $(STRESS_LONG),136,$(TOP_VFLAGS)))

# The measurements over a window that fits CI. Each fails below its target
# as the full window does, and make measure runs the 200,000-cycle figures.
TOP_CI_WINDOW := +cycles=20000

$(eval $(call kin_test,top_throughput_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput $(TOP_CI_WINDOW) $(TOP_ACK),122,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_one_beat_rate_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=one_beat_rate $(TOP_CI_WINDOW),123,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew $(TOP_CI_WINDOW) $(TOP_ACK),124,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_lag_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew_lag $(TOP_CI_WINDOW) $(TOP_ACK),125,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_throughput32_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput32 $(TOP_CI_WINDOW) $(TOP_ACK),126,$(TOP_VFLAGS)))

# The loss account over a short window, which fails when its classes do not
# add up to the window's beat slots or a decision matches no packet
$(eval $(call kin_test,top_loss_account_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput +cycles=4000 $(TOP_ACK) +drain_only,127,$(TOP_VFLAGS)))

# The same windows without acknowledgements, with the chunk timeout at 0,
# figures without a target, checked for their drain and the model's counters
$(eval $(call kin_test,top_throughput_drain_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput $(TOP_CI_WINDOW) +drain_only,122,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_drain_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew $(TOP_CI_WINDOW) +drain_only,124,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_lag_drain_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew_lag $(TOP_CI_WINDOW) +drain_only,125,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_throughput32_drain_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput32 $(TOP_CI_WINDOW) +drain_only,126,$(TOP_VFLAGS)))

# The same windows with groups installed with a chunk timeout of 8,192 cycles,
# so that discards can free the slots of partly collected chunks
TOP_CI_TIMEOUT := +chunk_timeout=8

$(eval $(call kin_test,top_throughput_timeout_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput $(TOP_CI_WINDOW) $(TOP_CI_TIMEOUT),122,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_timeout_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew $(TOP_CI_WINDOW) $(TOP_CI_TIMEOUT),124,$(TOP_VFLAGS)))

# Every child of a group on one port, a figure without a target
$(eval $(call kin_test,top_throughput_one_port_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput $(TOP_CI_WINDOW) +group_on_one_port,122,$(TOP_VFLAGS)))

# Children that acknowledge each result, the same runs as top_throughput_ci
# and top_skew_ci, checked for their drain only
$(eval $(call kin_test,top_throughput_ack_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=throughput $(TOP_CI_WINDOW) $(TOP_ACK) +drain_only,122,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_skew_ack_ci,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=skew $(TOP_CI_WINDOW) $(TOP_ACK) +drain_only,124,$(TOP_VFLAGS)))

# Result packet length, three-beat streaming, ready outputs in reset, a reset
# of one edge and installs under traffic
$(eval $(call kin_test,top_result_length,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_length,190,$(TOP_VFLAGS)))
# The same with its loaded part held to B + 1
$(eval $(call kin_test,top_result_length_checked,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_length +check_load,190,$(TOP_VFLAGS)))
# Result packet length among four groups of 8, 3, 16 and 32 children running
# six chunks each with acknowledging hosts
$(eval $(call kin_test,top_result_length_load,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_length_load,198,$(TOP_VFLAGS)))
# Result packet length among root and non-root groups of 1, 2, 9 and 32
# children, with the parent's answers and acknowledging hosts
$(eval $(call kin_test,top_result_length_mix,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_length_mix,199,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_result_length_mix_3,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=result_length_mix,3,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_three_beat,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=three_beat,191,$(TOP_VFLAGS)))
# The three-beat stream from 500 cycles of traffic, the children of the groups
# in a random order on the port
$(eval $(call kin_test,top_three_beat_stream,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=three_beat_stream +order=2,197,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_reset_readies,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=reset_readies,192,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_reset_one_cycle,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=reset_one_cycle,193,$(TOP_VFLAGS)))
$(eval $(call kin_test,top_install_traffic,tb_kin_top,rtl/kin_top.f,$(TOP_SRC),+test=install_traffic,194,$(TOP_VFLAGS)))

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
