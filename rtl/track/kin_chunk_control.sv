// =============================================================================
// kin_chunk_control.sv : admission, chunk tracker and recovery
// =============================================================================

module kin_chunk_control
  import kin_pkg::*;
  import kin_track_pkg::*;
#(
    parameter int P = NUM_PORTS,
    parameter int V = NUM_VCS,
    parameter int K = NUM_BANKS
) (
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    // header requests and decisions
    input  logic            [             P-1:0][      V-1:0]                 i_adm_valid,
    output logic            [             P-1:0][      V-1:0]                 o_adm_ready,
    input  kin_adm_req_t    [             P-1:0][      V-1:0]                 i_adm_req,
    output logic            [             P-1:0][      V-1:0]                 o_rsp_valid,
    output kin_adm_rsp_t    [             P-1:0][      V-1:0]                 o_rsp,
    // context lookups
    output logic            [               1:0]                              o_lookup_valid,
    output logic            [               1:0][GROUP_W-1:0]                 o_lookup_group,
    input  kin_ctx_t        [               1:0]                              i_lookup_ctx,
    // chunk charges and never-written returns
    output logic            [               1:0]                              o_charge_valid,
    output kin_charge_t     [               1:0]                              o_charge,
    input  logic            [               1:0]                              i_charge_ok,
    output logic                                                              o_return_valid,
    input  logic                                                              i_return_ready,
    output kin_return_t                                                       o_return_item,
    input  logic            [RESEND_DELAY_W-1:0]                              i_resend_delay,
    // account check
    output logic                                                              o_acct_valid,
    output logic            [       GROUP_W-1:0]                              o_acct_group,
    input  logic                                                              i_acct_done,
    input  logic                                                              i_acct_zero,
    // group operations
    input  logic                                                              i_grp_valid,
    output logic                                                              o_grp_ready,
    input  kin_grp_op_t                                                       i_grp_op,
    output logic                                                              o_grp_done,
    output kin_cmd_status_e                                                   o_grp_status,
    output logic                                                              o_grp_refused,
    // ports: landing registers, stop broadcast, late errors, parent's results
    input  kin_landing_t    [             P-1:0][      V-1:0][LAND_SLOTS-1:0] i_landing,
    output logic                                                              o_stop_valid,
    output logic                                                              o_stop_group,
    output logic            [       ENTRY_W-1:0]                              o_stop_entry,
    input  logic            [             P-1:0]                              i_late_valid,
    input  logic            [             P-1:0][ENTRY_W-1:0]                 i_late_entry,
    input  logic            [             P-1:0]                              i_final_valid,
    input  logic            [             P-1:0][ENTRY_W-1:0]                 i_final_entry,
    // scheduler
    output logic            [               1:0]                              o_cand_valid,
    output kin_chunk_t      [               1:0]                              o_cand,
    output logic                                                              o_withdraw_valid,
    output logic            [       ENTRY_W-1:0]                              o_withdraw_entry,
    // scheduler and sequencer
    input  logic                                                              i_issue_valid,
    input  logic                                                              i_res_start_valid,
    input  logic            [       ENTRY_W-1:0]                              i_res_start_entry,
    // The tracker acts at result beat 0, so the completion is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                              i_res_done_valid,
    input  logic            [       ENTRY_W-1:0]                              i_res_done_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                              o_reduce_hold,
    input  logic                                                              i_reduce_idle,
    // replicator jobs
    output logic            [               1:0]                              o_job_valid,
    input  logic            [               1:0]                              i_job_ready,
    output kin_job_t        [               1:0]                              o_job,
    output logic            [               1:0]                              o_job_spared,
    input  logic            [               1:0]                              i_job_done_valid,
    input  logic            [               1:0][ENTRY_W-1:0]                 i_job_done_entry,
    input  kin_served_t                                                       i_served,
    output logic                                                              o_cancel_valid,
    output logic                                                              o_cancel_group,
    output logic            [       ENTRY_W-1:0]                              o_cancel_entry,
    output logic                                                              o_busy_query_valid,
    output logic            [       GROUP_W-1:0]                              o_busy_query_group,
    input  logic                                                              i_busy,
    // banks: free walker requests
    output logic            [             K-1:0]                              o_free_valid,
    input  logic            [             K-1:0]                              i_free_ready,
    output kin_free_req_t   [             K-1:0]                              o_free_req,
    input  logic            [             K-1:0]                              i_free_done_valid,
    input  logic            [             K-1:0][ENTRY_W-1:0]                 i_free_done_entry,
    // counters and error log
    output kin_drop_event_t [               1:0]                              o_adm_event,
    output kin_error_t      [               1:0]                              o_error,
    output logic                                                              o_result_final,
    output logic                                                              o_timeout
);

  // ---------------------------------------------------------------------------
  // Wiring
  // ---------------------------------------------------------------------------
  logic [TIME_W-1:0] now;
  logic [1:0] op_valid;
  kin_lane_op_t [1:0] op;
  logic [1:0][1:0] extra_ok;
  logic [1:0][1:0] extra_take;
  logic [1:0][NUM_RES-1:0] resv_return;
  logic [1:0] lane_rsp_valid;
  logic [1:0][PORT_W-1:0] lane_rsp_port;
  logic [1:0] lane_rsp_vc;
  kin_adm_rsp_t [1:0] lane_rsp;
  kin_drop_event_t [1:0] lane_event;
  logic [1:0] lane_final;
  logic [1:0] lane_timeout;
  logic [1:0] expire_valid;
  logic [1:0] discard_valid;
  kin_discard_req_t [1:0] discard;
  logic [1:0] release_valid;
  kin_int_op_t [1:0] release_op;
  logic [1:0][1:0][ENTRY_W-1:0] release_query_entry;
  logic [1:0][1:0] release_query_hit;
  logic [1:0] probe_valid;
  logic [1:0] probe_busy;
  logic [1:0] probe_give;
  kin_return_t [1:0] give_item;
  logic [1:0] mark_ok;
  logic [1:0] mark_take;
  logic [1:0] mark_valid;
  kin_int_op_t [1:0] mark;
  logic [1:0] resend_valid;
  kin_int_op_t [1:0] resend_op;
  logic [1:0] resend_take;
  logic [1:0] group_rec_valid;
  kin_int_op_t [1:0] group_rec_op;
  logic [1:0] group_rec_take;
  logic [1:0][$clog2(JOB_QUEUE_DEPTH+1)-1:0] job_count;
  logic [1:0][JOB_PLACES_W-1:0] job_places;
  logic [$clog2(FREE_DEPTH+1)-1:0] free_count;
  logic [DISCARD_DEPTH:0] discard_count;
  logic free_cancel_valid;
  logic [ENTRY_W-1:0] free_cancel_entry;
  logic free_cancel_grant;
  logic result_free_valid;
  kin_free_pend_t result_free;
  logic result_free_grant;
  logic [GROUP_W-1:0] query_group;
  logic jobs_group_busy;
  logic frees_group_busy;
  logic abort_active;
  logic [GROUP_W-1:0] abort_group;
  logic [1:0] sweep_valid;
  logic [1:0] sweep_due;
  logic [1:0] sweep_urgent;
  kin_int_op_t [1:0] sweep_op;
  logic [1:0] sweep_take;
  logic [1:0] rec_valid;
  kin_int_op_t [1:0] rec_op;
  logic [1:0] rec_take;
  logic recovery_hold;
  logic event_hold;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  kin_admission #(
      .P(P),
      .V(V)
  ) u_admission (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_adm_valid          (i_adm_valid),
      .o_adm_ready          (o_adm_ready),
      .i_adm_req            (i_adm_req),
      .o_rsp_valid          (o_rsp_valid),
      .o_rsp                (o_rsp),
      .o_adm_event          (o_adm_event),
      .i_issue_valid        (i_issue_valid),
      .i_res_start_valid    (i_res_start_valid),
      .i_res_start_entry    (i_res_start_entry),
      .i_late_valid         (i_late_valid),
      .i_late_entry         (i_late_entry),
      .i_final_valid        (i_final_valid),
      .i_final_entry        (i_final_entry),
      .i_release_valid      (release_valid),
      .i_release            (release_op),
      .i_release_query_entry(release_query_entry),
      .o_release_query_hit  (release_query_hit),
      .i_sweep_valid        (sweep_valid),
      .i_sweep_due          (sweep_due),
      .i_sweep_urgent       (sweep_urgent),
      .i_sweep_op           (sweep_op),
      .o_sweep_take         (sweep_take),
      .i_rec_valid          (rec_valid),
      .i_rec_op             (rec_op),
      .o_rec_take           (rec_take),
      .i_job_count          (job_count),
      .i_job_places         (job_places),
      .i_free_count         (free_count),
      .i_discard_count      (discard_count),
      .i_extra_take         (extra_take),
      .o_extra_ok           (extra_ok),
      .i_resv_return        (resv_return),
      .o_event_hold         (event_hold),
      .o_op_valid           (op_valid),
      .o_op                 (op),
      .i_lane_rsp_valid     (lane_rsp_valid),
      .i_lane_rsp_port      (lane_rsp_port),
      .i_lane_rsp_vc        (lane_rsp_vc),
      .i_lane_rsp           (lane_rsp),
      .i_lane_event         (lane_event)
  );

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------
  kin_tracker u_tracker (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_op_valid           (op_valid),
      .i_op                 (op),
      .i_now                (now),
      .i_abort_active       (abort_active),
      .i_abort_group        (abort_group),
      .i_extra_ok           (extra_ok),
      .o_extra_take         (extra_take),
      .o_resv_return        (resv_return),
      .o_lookup_valid       (o_lookup_valid),
      .o_lookup_group       (o_lookup_group),
      .i_lookup_ctx         (i_lookup_ctx),
      .o_charge_valid       (o_charge_valid),
      .o_charge             (o_charge),
      .i_charge_ok          (i_charge_ok),
      .i_mark_ok            (mark_ok),
      .o_mark_take          (mark_take),
      .o_mark_valid         (mark_valid),
      .o_mark               (mark),
      .o_rsp_valid          (lane_rsp_valid),
      .o_rsp_port           (lane_rsp_port),
      .o_rsp_vc             (lane_rsp_vc),
      .o_rsp                (lane_rsp),
      .o_event              (lane_event),
      .o_error              (o_error),
      .o_result_final       (lane_final),
      .o_timeout            (lane_timeout),
      .o_expire_valid       (expire_valid),
      .o_cand_valid         (o_cand_valid),
      .o_cand               (o_cand),
      .i_withdraw_valid     (o_withdraw_valid),
      .i_withdraw_group     (o_stop_group),
      .i_withdraw_entry     (o_withdraw_entry),
      .o_discard_valid      (discard_valid),
      .o_discard            (discard),
      .o_release_valid      (release_valid),
      .o_release            (release_op),
      .o_release_query_entry(release_query_entry),
      .i_release_query_hit  (release_query_hit),
      .o_probe_valid        (probe_valid),
      .o_probe_busy         (probe_busy),
      .o_probe_give         (probe_give),
      .o_give_item          (give_item),
      .o_job_valid          (o_job_valid),
      .i_job_ready          (i_job_ready),
      .o_job                (o_job),
      .o_job_spared         (o_job_spared),
      .i_job_done_valid     (i_job_done_valid),
      .i_job_done_entry     (i_job_done_entry),
      .i_served             (i_served),
      .i_cancel_valid       (o_cancel_valid),
      .i_cancel_group       (o_cancel_group),
      .i_cancel_entry       (o_cancel_entry),
      .o_job_count          (job_count),
      .o_job_places         (job_places),
      .o_free_count         (free_count),
      .o_free_cancel_valid  (free_cancel_valid),
      .o_free_cancel_entry  (free_cancel_entry),
      .i_free_cancel_grant  (free_cancel_grant),
      .o_result_free_valid  (result_free_valid),
      .o_result_free        (result_free),
      .i_result_free_grant  (result_free_grant),
      .i_free_done_valid    (i_free_done_valid),
      .i_free_done_entry    (i_free_done_entry),
      .i_query_group        (query_group),
      .o_jobs_group_busy    (jobs_group_busy),
      .o_frees_group_busy   (frees_group_busy)
  );

  // ---------------------------------------------------------------------------
  // Recovery
  // ---------------------------------------------------------------------------
  kin_recovery #(
      .P(P),
      .V(V),
      .K(K)
  ) u_recovery (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_now              (now),
      .o_sweep_valid      (sweep_valid),
      .o_sweep_due        (sweep_due),
      .o_sweep_urgent     (sweep_urgent),
      .o_sweep_op         (sweep_op),
      .i_sweep_take       (sweep_take),
      .o_rec_valid        (group_rec_valid),
      .o_rec_op           (group_rec_op),
      .i_rec_take         (group_rec_take),
      .o_discard_count    (discard_count),
      .i_discard_valid    (discard_valid),
      .i_discard          (discard),
      .i_expire_valid     (expire_valid),
      .i_probe_valid      (probe_valid),
      .i_probe_busy       (probe_busy),
      .i_probe_give       (probe_give),
      .i_give_item        (give_item),
      .o_return_valid     (o_return_valid),
      .i_return_ready     (i_return_ready),
      .o_return_item      (o_return_item),
      .o_abort_active     (abort_active),
      .o_abort_group      (abort_group),
      .i_grp_valid        (i_grp_valid),
      .o_grp_ready        (o_grp_ready),
      .i_grp_op           (i_grp_op),
      .o_grp_done         (o_grp_done),
      .o_grp_status       (o_grp_status),
      .o_grp_refused      (o_grp_refused),
      .i_landing          (i_landing),
      .o_stop_valid       (o_stop_valid),
      .o_stop_group       (o_stop_group),
      .o_stop_entry       (o_stop_entry),
      .o_withdraw_valid   (o_withdraw_valid),
      .o_withdraw_entry   (o_withdraw_entry),
      .i_free_cancel_valid(free_cancel_valid),
      .i_free_cancel_entry(free_cancel_entry),
      .o_free_cancel_grant(free_cancel_grant),
      .o_cancel_valid     (o_cancel_valid),
      .o_cancel_group     (o_cancel_group),
      .o_cancel_entry     (o_cancel_entry),
      .i_result_free_valid(result_free_valid),
      .i_result_free      (result_free),
      .o_result_free_grant(result_free_grant),
      .o_query_group      (query_group),
      .i_jobs_group_busy  (jobs_group_busy),
      .i_frees_group_busy (frees_group_busy),
      .o_reduce_hold      (recovery_hold),
      .i_reduce_idle      (i_reduce_idle),
      .o_busy_query_valid (o_busy_query_valid),
      .o_busy_query_group (o_busy_query_group),
      .i_busy             (i_busy),
      .o_acct_valid       (o_acct_valid),
      .o_acct_group       (o_acct_group),
      .i_acct_done        (i_acct_done),
      .i_acct_zero        (i_acct_zero),
      .o_free_valid       (o_free_valid),
      .i_free_ready       (i_free_ready),
      .o_free_req         (o_free_req),
      .i_free_done_valid  (i_free_done_valid),
      .i_free_done_entry  (i_free_done_entry)
  );

  assign o_reduce_hold = recovery_hold || event_hold;

  // ---------------------------------------------------------------------------
  // Resend delay
  // ---------------------------------------------------------------------------
  kin_resend_delay u_resend_delay (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_resend_delay(i_resend_delay),
      .i_abort_active(abort_active),
      .i_abort_group (abort_group),
      .i_mark_take   (mark_take),
      .o_mark_ok     (mark_ok),
      .i_mark_valid  (mark_valid),
      .i_mark        (mark),
      .o_op_valid    (resend_valid),
      .o_op          (resend_op),
      .i_op_take     (resend_take)
  );

  // Resends share the recovery operations' place in selection and come last
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      rec_valid[lane]      = group_rec_valid[lane] || resend_valid[lane];
      rec_op[lane]         = group_rec_valid[lane] ? group_rec_op[lane] : resend_op[lane];
      group_rec_take[lane] = rec_take[lane] && group_rec_valid[lane];
      resend_take[lane]    = rec_take[lane] && !group_rec_valid[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Counter pulses, one per cycle
  // ---------------------------------------------------------------------------
  logic [2:0] final_pending_r;
  logic [2:0] timeout_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_pending_r   <= '0;
      timeout_pending_r <= '0;
    end else begin
      final_pending_r <= final_pending_r + 3'(lane_final[0]) + 3'(lane_final[1]) -
          3'(final_pending_r != '0);
      timeout_pending_r <= timeout_pending_r + 3'(lane_timeout[0]) + 3'(lane_timeout[1]) -
          3'(timeout_pending_r != '0);
    end
  end

  assign o_result_final = (final_pending_r != '0);
  assign o_timeout      = (timeout_pending_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_pending_r < 3'd6 && timeout_pending_r < 3'd6);

  a_job_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid[0] && !i_job_ready[0] |=> o_job_valid[0]);

  // Jobs the replicator holds, from the handshakes and dones at this boundary
  logic [1:0][JOB_PLACES_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int job = 0; job < 2; job++) begin
        held_r[job] <= held_r[job] + JOB_PLACES_W'(o_job_valid[job] && i_job_ready[job]) -
            JOB_PLACES_W'(i_job_done_valid[job]);
      end
    end
  end

  for (genvar job = 0; job < 2; job++) begin : g_places
    a_done_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_done_valid[job] |-> held_r[job] != '0);

    // A served send-up gives its place back before it leaves the upward queue
    a_places_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job == 0 ?
        int'(job_places[job]) <= int'(job_count[job]) + int'(o_job_valid[job]) + int'(held_r[job]) :
        int'(job_places[job]) == int'(job_count[job]) + int'(o_job_valid[job]) + int'(held_r[job]));
  end
`endif

endmodule
