# =============================================================================
# tests.mk : tests of the chunk control block
# =============================================================================

TRACK_F   := dv/unit/track/tb_track.f
TRACK_SRC := dv/unit/track/tb_chunk_control.sv

$(eval $(call kin_test,track_classes,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=classes,21))
$(eval $(call kin_test,track_basic,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=basic,22))
$(eval $(call kin_test,track_nonroot,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=nonroot,23))
$(eval $(call kin_test,track_space,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=space,24))
$(eval $(call kin_test,track_timeout,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=timeout,25))
$(eval $(call kin_test,track_late,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=late,26))
$(eval $(call kin_test,track_abort,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=abort,27))
$(eval $(call kin_test,track_retire,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=retire,28))
$(eval $(call kin_test,track_random,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=random,29))
$(eval $(call kin_test,track_queues,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=queues,30))
$(eval $(call kin_test,track_timeout_full,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=timeout_full,31))
$(eval $(call kin_test,track_timeout_full_odd,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=timeout_full_odd,32))
$(eval $(call kin_test,track_event_bound,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=event_bound,33))
$(eval $(call kin_test,track_start_bound,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=start_bound,34))
$(eval $(call kin_test,track_replay_half,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=replay_half,35))
$(eval $(call kin_test,track_free_reuse,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=free_reuse,36))
$(eval $(call kin_test,track_release_order,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=release_order,37))
$(eval $(call kin_test,track_jobs_held,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=jobs_held,38))
$(eval $(call kin_test,track_sweep_complete,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=sweep_complete,39))
$(eval $(call kin_test,track_complete_chain,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=complete_chain,40))
$(eval $(call kin_test,track_charge,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=charge,41))
$(eval $(call kin_test,track_notice,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=notice,42))
$(eval $(call kin_test,track_parent_notice,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=parent_notice,43))
$(eval $(call kin_test,track_late_result,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=late_result,44))
$(eval $(call kin_test,track_reset,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=reset,45))
$(eval $(call kin_test,track_follow_refused,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=follow_refused,46))
$(eval $(call kin_test,track_retire_empty,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=retire_empty,47))
$(eval $(call kin_test,track_abort_stop,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=abort_stop,48))
$(eval $(call kin_test,track_timeout_wait,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=timeout_wait,49))
$(eval $(call kin_test,track_timeout_wait_late,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=timeout_wait_late,50))
$(eval $(call kin_test,track_charge_places,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=charge_places,51))
$(eval $(call kin_test,track_resend_abort,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=resend_abort,52))
$(eval $(call kin_test,track_resend_spacing,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=resend_spacing,53))
$(eval $(call kin_test,track_parent_child,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=parent_child,54))
# Result start under blocked job queues
$(eval $(call kin_test,track_start_blocked,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=start_blocked,55))
# Parent's result behind a send-up that its prepared job has served
$(eval $(call kin_test,track_served_result,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=served_result,56))
# Result free of a completed entry whose multicast waits in the job queue
$(eval $(call kin_test,track_free_spared,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=free_spared,57))
# Place of a send-up that its prepared job has served
$(eval $(call kin_test,track_served_place,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=served_place,58))
# Spared mark of a multicast handed over in the cycle of its entry's cancel
$(eval $(call kin_test,track_spare_handover,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=spare_handover,59))
# Eight headers of one chunk in every phase of the sweep interval
$(eval $(call kin_test,track_sweep_phase,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=sweep_phase,60))
# Forced sweeps while headers wait on a lane for hundreds of cycles
$(eval $(call kin_test,track_sweep_load,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=sweep_load,61))
# A timed-out chunk of lane 1 waiting for a slot while headers wait on both lanes
$(eval $(call kin_test,track_timeout_wait_load,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=timeout_wait_load,62))
# Parent's result after a served report in the push cycle or after the take
$(eval $(call kin_test,track_served_handover,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=served_handover,63))
# Parent's result while its send-up's result start is held in selection
$(eval $(call kin_test,track_served_start,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=served_start,64))
# Parent's result after a resend's done, beside a send-up whose done is held back
$(eval $(call kin_test,track_served_resend,tb_chunk_control,$(TRACK_F),$(TRACK_SRC),+test=served_resend,65))
