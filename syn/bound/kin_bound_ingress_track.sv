// =============================================================================
// kin_bound_ingress_track.sv : two ingress ports, chunk control and scheduler
// =============================================================================

module kin_bound_ingress_track
  import kin_pkg::*;
  import kin_reduce_pkg::*;
(
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    input  logic                                                              i_enable,
    // ingress ports 0 and 1
    input  logic            [               1:0]                              i_rx_tvalid,
    output logic            [               1:0]                              o_rx_tready,
    input  logic            [               1:0][ BEAT_W-1:0]                 i_rx_tdata,
    input  logic            [               1:0][ KEEP_W-1:0]                 i_rx_tkeep,
    input  logic            [               1:0]                              i_rx_tlast,
    input  kin_tuser_t      [               1:0]                              i_rx_tuser,
    output logic            [               1:0][NUM_VCS-1:0]                 o_rx_credit,
    output logic            [               1:0]                              o_link_ready,
    output logic            [               1:0]                              o_link_up,
    output logic            [               1:0][NUM_VCS-1:0]                 o_wr_valid,
    input  logic            [               1:0][NUM_VCS-1:0]                 i_wr_ready,
    output kin_wbeat_t      [               1:0][NUM_VCS-1:0]                 o_wr_beat,
    input  logic            [               1:0][NUM_VCS-1:0]                 i_landed_valid,
    input  logic            [               1:0][NUM_VCS-1:0][LAND_TAG_W-1:0] i_landed_tag,
    output kin_drop_event_t [               1:0][        1:0]                 o_drop,
    // ports 2 to 7
    input  logic            [     NUM_PORTS-1:2][NUM_VCS-1:0]                 i_other_adm_valid,
    output logic            [     NUM_PORTS-1:2][NUM_VCS-1:0]                 o_other_adm_ready,
    input  kin_adm_req_t    [     NUM_PORTS-1:2][NUM_VCS-1:0]                 i_other_adm_req,
    output logic            [     NUM_PORTS-1:2][NUM_VCS-1:0]                 o_other_rsp_valid,
    output kin_adm_rsp_t    [     NUM_PORTS-1:2][NUM_VCS-1:0]                 o_other_rsp,
    input  kin_landing_t    [     NUM_PORTS-1:2][NUM_VCS-1:0][LAND_SLOTS-1:0] i_other_landing,
    input  logic            [     NUM_PORTS-1:2]                              i_other_late_valid,
    input  logic            [     NUM_PORTS-1:2][ENTRY_W-1:0]                 i_other_late_entry,
    input  logic            [     NUM_PORTS-1:2]                              i_other_final_valid,
    input  logic            [     NUM_PORTS-1:2][ENTRY_W-1:0]                 i_other_final_entry,
    output logic                                                              o_stop_valid,
    output logic                                                              o_stop_group,
    output logic            [       ENTRY_W-1:0]                              o_stop_entry,
    // chunk control
    output logic            [               1:0]                              o_lookup_valid,
    output logic            [               1:0][GROUP_W-1:0]                 o_lookup_group,
    input  kin_ctx_t        [               1:0]                              i_lookup_ctx,
    output logic            [               1:0]                              o_charge_valid,
    output kin_charge_t     [               1:0]                              o_charge,
    input  logic            [               1:0]                              i_charge_ok,
    output logic                                                              o_return_valid,
    input  logic                                                              i_return_ready,
    output kin_return_t                                                       o_return_item,
    input  logic            [RESEND_DELAY_W-1:0]                              i_resend_delay,
    output logic                                                              o_acct_valid,
    output logic            [       GROUP_W-1:0]                              o_acct_group,
    input  logic                                                              i_acct_done,
    input  logic                                                              i_acct_zero,
    input  logic                                                              i_grp_valid,
    output logic                                                              o_grp_ready,
    input  kin_grp_op_t                                                       i_grp_op,
    output logic                                                              o_grp_done,
    output kin_cmd_status_e                                                   o_grp_status,
    output logic                                                              o_grp_refused,
    input  logic                                                              i_res_start_valid,
    input  logic            [       ENTRY_W-1:0]                              i_res_start_entry,
    input  logic                                                              i_res_done_valid,
    input  logic            [       ENTRY_W-1:0]                              i_res_done_entry,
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
    output logic            [     NUM_BANKS-1:0]                              o_free_valid,
    input  logic            [     NUM_BANKS-1:0]                              i_free_ready,
    output kin_free_req_t   [     NUM_BANKS-1:0]                              o_free_req,
    input  logic            [     NUM_BANKS-1:0]                              i_free_done_valid,
    input  logic            [     NUM_BANKS-1:0][ENTRY_W-1:0]                 i_free_done_entry,
    output kin_drop_event_t [               1:0]                              o_adm_event,
    output kin_error_t      [               1:0]                              o_error,
    output logic                                                              o_result_final,
    output logic                                                              o_timeout,
    // scheduler, and the sequencer's idle flag
    output logic                                                              o_issue_valid,
    input  logic                                                              i_issue_ready,
    output kin_issue_t                                                        o_issue,
    output logic                                                              o_prep_valid,
    output kin_prep_t                                                         o_prep,
    input  logic                                                              i_seq_idle
);

  // ===========================================================================
  // Boundary nets
  // ===========================================================================
  logic         [  NUM_PORTS-1:0][NUM_VCS-1:0]                 adm_valid;
  logic         [  NUM_PORTS-1:0][NUM_VCS-1:0]                 adm_ready;
  kin_adm_req_t [  NUM_PORTS-1:0][NUM_VCS-1:0]                 adm_req;
  logic         [  NUM_PORTS-1:0][NUM_VCS-1:0]                 rsp_valid;
  kin_adm_rsp_t [  NUM_PORTS-1:0][NUM_VCS-1:0]                 rsp;
  kin_landing_t [  NUM_PORTS-1:0][NUM_VCS-1:0][LAND_SLOTS-1:0] landing;
  kin_landing_t [NUM_LANDING-1:0]                              sched_landing;
  logic         [  NUM_PORTS-1:0]                              late_valid;
  logic         [  NUM_PORTS-1:0][ENTRY_W-1:0]                 late_entry;
  logic         [  NUM_PORTS-1:0]                              final_valid;
  logic         [  NUM_PORTS-1:0][ENTRY_W-1:0]                 final_entry;

  logic         [            1:0]                              cand_valid;
  kin_chunk_t   [            1:0]                              cand;
  logic                                                        withdraw_valid;
  logic         [    ENTRY_W-1:0]                              withdraw_entry;
  logic                                                        reduce_hold;
  logic                                                        reduce_idle;
  logic                                                        sched_idle;

  // Ports 2 to 7 are wrapper ports
  assign adm_valid[NUM_PORTS-1:2] = i_other_adm_valid;
  assign adm_req[NUM_PORTS-1:2] = i_other_adm_req;
  assign o_other_adm_ready = adm_ready[NUM_PORTS-1:2];
  assign o_other_rsp_valid = rsp_valid[NUM_PORTS-1:2];
  assign o_other_rsp = rsp[NUM_PORTS-1:2];
  assign landing[NUM_PORTS-1:2] = i_other_landing;
  assign late_valid[NUM_PORTS-1:2] = i_other_late_valid;
  assign late_entry[NUM_PORTS-1:2] = i_other_late_entry;
  assign final_valid[NUM_PORTS-1:2] = i_other_final_valid;
  assign final_entry[NUM_PORTS-1:2] = i_other_final_entry;

  // ===========================================================================
  // Ingress ports 0 and 1
  // ===========================================================================
  for (genvar port = 0; port < 2; port++) begin : g_port
    kin_ingress_port #(
        .PORT(port)
    ) u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_enable),
        .i_rx_tvalid   (i_rx_tvalid[port]),
        .o_rx_tready   (o_rx_tready[port]),
        .i_rx_tdata    (i_rx_tdata[port]),
        .i_rx_tkeep    (i_rx_tkeep[port]),
        .i_rx_tlast    (i_rx_tlast[port]),
        .i_rx_tuser    (i_rx_tuser[port]),
        .o_rx_credit   (o_rx_credit[port]),
        .o_link_ready  (o_link_ready[port]),
        .o_link_up     (o_link_up[port]),
        .o_adm_valid   (adm_valid[port]),
        .i_adm_ready   (adm_ready[port]),
        .o_adm_req     (adm_req[port]),
        .i_rsp_valid   (rsp_valid[port]),
        .i_rsp         (rsp[port]),
        .o_wr_valid    (o_wr_valid[port]),
        .i_wr_ready    (i_wr_ready[port]),
        .o_wr_beat     (o_wr_beat[port]),
        .i_landed_valid(i_landed_valid[port]),
        .i_landed_tag  (i_landed_tag[port]),
        .o_landing     (landing[port]),
        .i_stop_valid  (o_stop_valid),
        .i_stop_group  (o_stop_group),
        .i_stop_entry  (o_stop_entry),
        .o_late_valid  (late_valid[port]),
        .o_late_entry  (late_entry[port]),
        .o_final_valid (final_valid[port]),
        .o_final_entry (final_entry[port]),
        .o_drop        (o_drop[port])
    );
  end

  // ===========================================================================
  // Chunk control
  // ===========================================================================
  kin_chunk_control u_chunk_control (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_adm_valid       (adm_valid),
      .o_adm_ready       (adm_ready),
      .i_adm_req         (adm_req),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .o_lookup_valid    (o_lookup_valid),
      .o_lookup_group    (o_lookup_group),
      .i_lookup_ctx      (i_lookup_ctx),
      .o_charge_valid    (o_charge_valid),
      .o_charge          (o_charge),
      .i_charge_ok       (i_charge_ok),
      .o_return_valid    (o_return_valid),
      .i_return_ready    (i_return_ready),
      .o_return_item     (o_return_item),
      .i_resend_delay    (i_resend_delay),
      .o_acct_valid      (o_acct_valid),
      .o_acct_group      (o_acct_group),
      .i_acct_done       (i_acct_done),
      .i_acct_zero       (i_acct_zero),
      .i_grp_valid       (i_grp_valid),
      .o_grp_ready       (o_grp_ready),
      .i_grp_op          (i_grp_op),
      .o_grp_done        (o_grp_done),
      .o_grp_status      (o_grp_status),
      .o_grp_refused     (o_grp_refused),
      .i_landing         (landing),
      .o_stop_valid      (o_stop_valid),
      .o_stop_group      (o_stop_group),
      .o_stop_entry      (o_stop_entry),
      .i_late_valid      (late_valid),
      .i_late_entry      (late_entry),
      .i_final_valid     (final_valid),
      .i_final_entry     (final_entry),
      .o_cand_valid      (cand_valid),
      .o_cand            (cand),
      .o_withdraw_valid  (withdraw_valid),
      .o_withdraw_entry  (withdraw_entry),
      .i_issue_valid     (o_prep_valid),
      .i_res_start_valid (i_res_start_valid),
      .i_res_start_entry (i_res_start_entry),
      .i_res_done_valid  (i_res_done_valid),
      .i_res_done_entry  (i_res_done_entry),
      .o_reduce_hold     (reduce_hold),
      .i_reduce_idle     (reduce_idle),
      .o_job_valid       (o_job_valid),
      .i_job_ready       (i_job_ready),
      .o_job             (o_job),
      .o_job_spared      (o_job_spared),
      .i_job_done_valid  (i_job_done_valid),
      .i_job_done_entry  (i_job_done_entry),
      .i_served          (i_served),
      .o_cancel_valid    (o_cancel_valid),
      .o_cancel_group    (o_cancel_group),
      .o_cancel_entry    (o_cancel_entry),
      .o_busy_query_valid(o_busy_query_valid),
      .o_busy_query_group(o_busy_query_group),
      .i_busy            (i_busy),
      .o_free_valid      (o_free_valid),
      .i_free_ready      (i_free_ready),
      .o_free_req        (o_free_req),
      .i_free_done_valid (i_free_done_valid),
      .i_free_done_entry (i_free_done_entry),
      .o_adm_event       (o_adm_event),
      .o_error           (o_error),
      .o_result_final    (o_result_final),
      .o_timeout         (o_timeout)
  );

  // ===========================================================================
  // Scheduler, as in kin_reduce
  // ===========================================================================
  assign sched_landing = landing;

  kin_scheduler u_scheduler (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cand_valid    (cand_valid),
      .i_cand          (cand),
      .i_withdraw_valid(withdraw_valid),
      .i_withdraw_entry(withdraw_entry),
      .i_landing       (sched_landing),
      .i_hold          (reduce_hold),
      .o_issue_valid   (o_issue_valid),
      .i_issue_ready   (i_issue_ready),
      .o_issue         (o_issue),
      .o_prep_valid    (o_prep_valid),
      .o_prep          (o_prep),
      .o_idle          (sched_idle)
  );

  assign reduce_idle = sched_idle && i_seq_idle;

endmodule
