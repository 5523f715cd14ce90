// =============================================================================
// kin_tracker.sv : tracker lanes, job queues and result frees
// =============================================================================

module kin_tracker
  import kin_pkg::*;
  import kin_track_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // operations from selection
    input logic [1:0] i_op_valid,
    input kin_lane_op_t [1:0] i_op,
    input logic [TIME_W-1:0] i_now,
    input logic i_abort_active,
    input logic [GROUP_W-1:0] i_abort_group,
    input logic [1:0][1:0] i_extra_ok,
    output logic [1:0][1:0] o_extra_take,
    output logic [1:0][NUM_RES-1:0] o_resv_return,
    // context lookups and slot charges
    output logic [1:0] o_lookup_valid,
    output logic [1:0][GROUP_W-1:0] o_lookup_group,
    input kin_ctx_t [1:0] i_lookup_ctx,
    output logic [1:0] o_charge_valid,
    output logic [1:0][BANK_W-1:0] o_charge_bank,
    output logic [1:0][GROUP_W-1:0] o_charge_group,
    output logic [1:0][BEATS_W-1:0] o_charge_beats,
    output logic [1:0][ACCOUNT_W-1:0] o_charge_reserve,
    input logic [1:0] i_charge_ok,
    // decisions and counters
    output logic [1:0] o_rsp_valid,
    output logic [1:0][PORT_W-1:0] o_rsp_port,
    output logic [1:0] o_rsp_vc,
    output kin_adm_rsp_t [1:0] o_rsp,
    output kin_drop_event_t [1:0] o_event,
    output kin_error_t [1:0] o_error,
    output logic [1:0] o_result_final,
    output logic [1:0] o_timeout,
    // scheduler
    output logic [1:0] o_cand_valid,
    output kin_chunk_t [1:0] o_cand,
    // recovery
    output logic [1:0] o_discard_valid,
    output kin_discard_req_t [1:0] o_discard,
    output logic [1:0] o_release_valid,
    output kin_int_op_t [1:0] o_release,
    output logic [1:0] o_probe_valid,
    output logic [1:0] o_probe_busy,
    // replicator
    output logic [1:0] o_job_valid,
    input logic [1:0] i_job_ready,
    output kin_job_t [1:0] o_job,
    input logic [1:0] i_job_done_valid,
    input logic [1:0][ENTRY_W-1:0] i_job_done_entry,
    input logic i_cancel_valid,
    input logic i_cancel_group,
    input logic [ENTRY_W-1:0] i_cancel_entry,
    output logic [1:0][$clog2(JOB_QUEUE_DEPTH+1)-1:0] o_job_count,
    // result frees
    output logic [$clog2(FREE_DEPTH+1)-1:0] o_free_count,
    output logic o_free_cancel_valid,
    output logic [ENTRY_W-1:0] o_free_cancel_entry,
    input logic i_free_cancel_grant,
    output logic o_result_free_valid,
    output kin_free_pend_t o_result_free,
    input logic i_result_free_grant,
    // quiesce checks
    input logic [GROUP_W-1:0] i_query_group,
    output logic o_jobs_group_busy,
    output logic o_frees_group_busy
);

  // ---------------------------------------------------------------------------
  // Lanes, split by entry parity
  // ---------------------------------------------------------------------------
  logic           [1:0][        1:0] lane_job_valid;
  kin_job_t       [1:0][        1:0] lane_job;
  logic           [1:0]              lane_free_valid;
  kin_free_pend_t [1:0]              lane_free;
  logic           [1:0][ENTRY_W-1:0] up_query_entry;
  // Only the upward queue is asked
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [1:0][        1:0] lane_query_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    kin_tracker_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_op_valid      (i_op_valid[lane]),
        .i_op            (i_op[lane]),
        .i_now           (i_now),
        .i_abort_active  (i_abort_active),
        .i_abort_group   (i_abort_group),
        .i_extra_ok      (i_extra_ok[lane]),
        .o_extra_take    (o_extra_take[lane]),
        .o_up_query_entry(up_query_entry[lane]),
        .i_up_query_busy (lane_query_busy[0][lane]),
        .o_lookup_valid  (o_lookup_valid[lane]),
        .o_lookup_group  (o_lookup_group[lane]),
        .i_lookup_ctx    (i_lookup_ctx[lane]),
        .o_charge_valid  (o_charge_valid[lane]),
        .o_charge_bank   (o_charge_bank[lane]),
        .o_charge_group  (o_charge_group[lane]),
        .o_charge_beats  (o_charge_beats[lane]),
        .o_charge_reserve(o_charge_reserve[lane]),
        .i_charge_ok     (i_charge_ok[lane]),
        .o_rsp_valid     (o_rsp_valid[lane]),
        .o_rsp_port      (o_rsp_port[lane]),
        .o_rsp_vc        (o_rsp_vc[lane]),
        .o_rsp           (o_rsp[lane]),
        .o_event         (o_event[lane]),
        .o_error         (o_error[lane]),
        .o_cand_valid    (o_cand_valid[lane]),
        .o_cand          (o_cand[lane]),
        .o_job_valid     (lane_job_valid[lane]),
        .o_job           (lane_job[lane]),
        .o_free_valid    (lane_free_valid[lane]),
        .o_free          (lane_free[lane]),
        .o_discard_valid (o_discard_valid[lane]),
        .o_discard       (o_discard[lane]),
        .o_release_valid (o_release_valid[lane]),
        .o_release       (o_release[lane]),
        .o_result_final  (o_result_final[lane]),
        .o_timeout       (o_timeout[lane]),
        .o_probe_valid   (o_probe_valid[lane]),
        .o_probe_busy    (o_probe_busy[lane]),
        .o_resv_return   (o_resv_return[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Job queues, one per replicator lane
  // ---------------------------------------------------------------------------
  logic [ENTRY_W-1:0] query_entry;
  logic [        1:0] entry_busy;
  logic [        1:0] group_busy;

  for (genvar job = 0; job < 2; job++) begin : g_jobs
    kin_tracker_jobs u_jobs (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_push_valid      ({lane_job_valid[1][job], lane_job_valid[0][job]}),
        .i_push_job        ({lane_job[1][job], lane_job[0][job]}),
        .o_count           (o_job_count[job]),
        .o_job_valid       (o_job_valid[job]),
        .i_job_ready       (i_job_ready[job]),
        .o_job             (o_job[job]),
        .i_done_valid      (i_job_done_valid[job]),
        .i_done_entry      (i_job_done_entry[job]),
        .i_cancel_valid    (i_cancel_valid),
        .i_cancel_group    (i_cancel_group),
        .i_cancel_entry    (i_cancel_entry),
        .i_query_entry     (query_entry),
        .o_entry_busy      (entry_busy[job]),
        .i_lane_query_entry(up_query_entry),
        .o_lane_query_busy (lane_query_busy[job]),
        .i_query_group     (i_query_group),
        .o_group_busy      (group_busy[job])
    );
  end

  assign o_jobs_group_busy = |group_busy;

  // ---------------------------------------------------------------------------
  // Result frees
  // ---------------------------------------------------------------------------
  kin_tracker_free u_free (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (lane_free_valid),
      .i_alloc       (lane_free),
      .o_count       (o_free_count),
      .o_cancel_valid(o_free_cancel_valid),
      .o_cancel_entry(o_free_cancel_entry),
      .i_cancel_grant(i_free_cancel_grant),
      .o_query_entry (query_entry),
      .i_entry_busy  (|entry_busy),
      .o_free_valid  (o_result_free_valid),
      .o_free        (o_result_free),
      .i_free_grant  (i_result_free_grant),
      .i_query_group (i_query_group),
      .o_group_busy  (o_frees_group_busy)
  );

endmodule
