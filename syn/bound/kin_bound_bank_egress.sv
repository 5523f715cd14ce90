// =============================================================================
// kin_bound_bank_egress.sv : bank, replicator and chunk control timed together
// =============================================================================

module kin_bound_bank_egress
  import kin_pkg::*;
  import kin_egress_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    // chunk control
    input logic [NUM_PORTS-1:0][NUM_VCS-1:0] i_adm_valid,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] o_adm_ready,
    input kin_adm_req_t [NUM_PORTS-1:0][NUM_VCS-1:0] i_adm_req,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] o_rsp_valid,
    output kin_adm_rsp_t [NUM_PORTS-1:0][NUM_VCS-1:0] o_rsp,
    output logic [1:0] o_lookup_valid,
    output logic [1:0][GROUP_W-1:0] o_lookup_group,
    input kin_ctx_t [1:0] i_lookup_ctx,
    output logic [1:0] o_charge_valid,
    output kin_charge_t [1:0] o_charge,
    input logic [1:0] i_charge_ok,
    output logic o_return_valid,
    input logic i_return_ready,
    output kin_return_t o_return_item,
    input logic [RESEND_DELAY_W-1:0] i_resend_delay,
    output logic o_acct_valid,
    output logic [GROUP_W-1:0] o_acct_group,
    input logic i_acct_done,
    input logic i_acct_zero,
    input logic i_grp_valid,
    output logic o_grp_ready,
    input kin_grp_op_t i_grp_op,
    output logic o_grp_done,
    output kin_cmd_status_e o_grp_status,
    output logic o_grp_refused,
    input kin_landing_t [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_SLOTS-1:0] i_landing,
    output logic o_stop_valid,
    output logic o_stop_group,
    output logic [ENTRY_W-1:0] o_stop_entry,
    input logic [NUM_PORTS-1:0] i_late_valid,
    input logic [NUM_PORTS-1:0][ENTRY_W-1:0] i_late_entry,
    input logic [NUM_PORTS-1:0] i_final_valid,
    input logic [NUM_PORTS-1:0][ENTRY_W-1:0] i_final_entry,
    output logic [1:0] o_cand_valid,
    output kin_chunk_t [1:0] o_cand,
    output logic o_withdraw_valid,
    output logic [ENTRY_W-1:0] o_withdraw_entry,
    input logic i_res_done_valid,
    input logic [ENTRY_W-1:0] i_res_done_entry,
    output logic o_reduce_hold,
    input logic i_reduce_idle,
    output kin_drop_event_t [1:0] o_adm_event,
    output kin_error_t [1:0] o_error,
    output logic o_result_final,
    output logic o_timeout,
    // scheduler and sequencer, to chunk control and the replicator
    input logic i_prep_valid,
    input kin_prep_t i_prep,
    input logic i_res_start_valid,
    input logic [ENTRY_W-1:0] i_res_start_entry,
    // free walkers of banks 1 to 7
    output logic [NUM_BANKS-1:1] o_other_free_valid,
    input logic [NUM_BANKS-1:1] i_other_free_ready,
    output kin_free_req_t [NUM_BANKS-1:1] o_other_free_req,
    input logic [NUM_BANKS-1:1] i_other_free_done_valid,
    input logic [NUM_BANKS-1:1][ENTRY_W-1:0] i_other_free_done_entry,
    // bank 0
    input logic [1:0] i_wr_valid,
    input kin_wbeat_t [1:0] i_wr_beat,
    output logic [1:0] o_wr_pop,
    input logic i_land_valid,
    input kin_wbeat_t i_land_beat,
    output logic o_land_pop,
    input logic i_row_req_valid,
    output logic o_row_req_ready,
    input kin_row_req_t i_row_req,
    output logic o_row_valid,
    input logic i_row_ready,
    output kin_row_beat_t o_row_beat,
    input logic i_rwrite_valid,
    output logic o_rwrite_ready,
    input kin_rwrite_t i_rwrite,
    output kin_credit_t o_credit,
    output logic [ACCOUNT_W-1:0] o_free_count,
    // landed events of banks 1 to 7 and the crossbar's landed registers
    input logic [NUM_BANKS-1:1] i_other_landed_valid,
    output logic [NUM_BANKS-1:1] o_other_landed_ready,
    input kin_landed_t [NUM_BANKS-1:1] i_other_landed,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0] o_landed_valid,
    output logic [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_TAG_W-1:0] o_landed_tag,
    // replicator: context lookup and the result reads of banks 1 to 7
    output logic o_ctx_valid,
    output logic [GROUP_W-1:0] o_ctx_group,
    input kin_ctx_t i_ctx,
    output logic [NUM_BANKS-1:1][1:0] o_other_rread_valid,
    input logic [NUM_BANKS-1:1][1:0] i_other_rread_ready,
    output kin_rread_req_t [NUM_BANKS-1:1][1:0] o_other_rread_req,
    input logic [NUM_BANKS-1:1][1:0] i_other_rbeat_valid,
    output logic [NUM_BANKS-1:1][1:0] o_other_rbeat_ready,
    input kin_rread_beat_t [NUM_BANKS-1:1][1:0] i_other_rbeat,
    input logic [NUM_BANKS-1:1][1:0] i_other_rbeat_soon,
    // replicator lanes to ports 1 to 7
    output logic [NUM_VCS-1:0][NUM_PORTS-1:1] o_other_push,
    input logic [NUM_VCS-1:0][NUM_PORTS-1:1] i_other_port_ready,
    output kin_lane_beat_t [NUM_VCS-1:0] o_beat,
    // egress port 0
    input logic i_link_ready,
    output logic o_tx_tvalid,
    input logic i_tx_tready,
    output logic [BEAT_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic o_tx_tlast,
    output kin_tuser_t o_tx_tuser,
    input logic [NUM_VCS-1:0] i_tx_credit,
    output logic [NUM_VCS-1:0] o_tx_packet
);

  localparam int STREAMS = NUM_PORTS * NUM_VCS;

  // ===========================================================================
  // Boundary nets
  // ===========================================================================
  logic            [          1:0]                job_valid;
  logic            [          1:0]                job_ready;
  kin_job_t        [          1:0]                job;
  logic            [          1:0]                job_spared;
  logic            [          1:0]                job_done_valid;
  logic            [          1:0][  ENTRY_W-1:0] job_done_entry;
  kin_served_t                                    served;
  logic                                           cancel_valid;
  logic                                           cancel_group;
  logic            [  ENTRY_W-1:0]                cancel_entry;
  logic                                           busy_query_valid;
  logic            [  GROUP_W-1:0]                busy_query_group;
  logic                                           busy;

  logic            [NUM_BANKS-1:0]                free_valid;
  logic            [NUM_BANKS-1:0]                free_ready;
  kin_free_req_t   [NUM_BANKS-1:0]                free_req;
  logic            [NUM_BANKS-1:0]                free_done_valid;
  logic            [NUM_BANKS-1:0][  ENTRY_W-1:0] free_done_entry;

  logic            [NUM_BANKS-1:0][          1:0] rread_valid;
  logic            [NUM_BANKS-1:0][          1:0] rread_ready;
  kin_rread_req_t  [NUM_BANKS-1:0][          1:0] rread_req;
  logic            [NUM_BANKS-1:0][          1:0] rbeat_valid;
  logic            [NUM_BANKS-1:0][          1:0] rbeat_ready;
  kin_rread_beat_t [NUM_BANKS-1:0][          1:0] rbeat;
  logic            [NUM_BANKS-1:0][          1:0] rbeat_soon;

  logic            [NUM_BANKS-1:0]                bank_landed_valid;
  logic            [NUM_BANKS-1:0]                bank_landed_ready;
  kin_landed_t     [NUM_BANKS-1:0]                bank_landed;

  logic            [  NUM_VCS-1:0][NUM_PORTS-1:0] lane_push;
  logic            [  NUM_VCS-1:0][NUM_PORTS-1:0] lane_ready;
  logic            [  NUM_VCS-1:0]                port_push;
  logic            [  NUM_VCS-1:0]                port_ready;

  // Banks 1 to 7 are wrapper ports
  assign o_other_free_valid = free_valid[NUM_BANKS-1:1];
  assign o_other_free_req = free_req[NUM_BANKS-1:1];
  assign free_ready[NUM_BANKS-1:1] = i_other_free_ready;
  assign free_done_valid[NUM_BANKS-1:1] = i_other_free_done_valid;
  assign free_done_entry[NUM_BANKS-1:1] = i_other_free_done_entry;

  assign o_other_rread_valid = rread_valid[NUM_BANKS-1:1];
  assign o_other_rread_req = rread_req[NUM_BANKS-1:1];
  assign o_other_rbeat_ready = rbeat_ready[NUM_BANKS-1:1];
  assign rread_ready[NUM_BANKS-1:1] = i_other_rread_ready;
  assign rbeat_valid[NUM_BANKS-1:1] = i_other_rbeat_valid;
  assign rbeat[NUM_BANKS-1:1] = i_other_rbeat;
  assign rbeat_soon[NUM_BANKS-1:1] = i_other_rbeat_soon;

  assign bank_landed_valid[NUM_BANKS-1:1] = i_other_landed_valid;
  assign bank_landed[NUM_BANKS-1:1] = i_other_landed;
  assign o_other_landed_ready = bank_landed_ready[NUM_BANKS-1:1];

  // Ports 1 to 7 are wrapper ports
  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      port_push[vc]                 = lane_push[vc][0];
      lane_ready[vc][0]             = port_ready[vc];
      o_other_push[vc]              = lane_push[vc][NUM_PORTS-1:1];
      lane_ready[vc][NUM_PORTS-1:1] = i_other_port_ready[vc];
    end
  end

  // ===========================================================================
  // Chunk control
  // ===========================================================================
  kin_chunk_control u_chunk_control (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_adm_valid       (i_adm_valid),
      .o_adm_ready       (o_adm_ready),
      .i_adm_req         (i_adm_req),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp),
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
      .i_landing         (i_landing),
      .o_stop_valid      (o_stop_valid),
      .o_stop_group      (o_stop_group),
      .o_stop_entry      (o_stop_entry),
      .i_late_valid      (i_late_valid),
      .i_late_entry      (i_late_entry),
      .i_final_valid     (i_final_valid),
      .i_final_entry     (i_final_entry),
      .o_cand_valid      (o_cand_valid),
      .o_cand            (o_cand),
      .o_withdraw_valid  (o_withdraw_valid),
      .o_withdraw_entry  (o_withdraw_entry),
      .i_issue_valid     (i_prep_valid),
      .i_res_start_valid (i_res_start_valid),
      .i_res_start_entry (i_res_start_entry),
      .i_res_done_valid  (i_res_done_valid),
      .i_res_done_entry  (i_res_done_entry),
      .o_reduce_hold     (o_reduce_hold),
      .i_reduce_idle     (i_reduce_idle),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_job_spared      (job_spared),
      .i_job_done_valid  (job_done_valid),
      .i_job_done_entry  (job_done_entry),
      .i_served          (served),
      .o_cancel_valid    (cancel_valid),
      .o_cancel_group    (cancel_group),
      .o_cancel_entry    (cancel_entry),
      .o_busy_query_valid(busy_query_valid),
      .o_busy_query_group(busy_query_group),
      .i_busy            (busy),
      .o_free_valid      (free_valid),
      .i_free_ready      (free_ready),
      .o_free_req        (free_req),
      .i_free_done_valid (free_done_valid),
      .i_free_done_entry (free_done_entry),
      .o_adm_event       (o_adm_event),
      .o_error           (o_error),
      .o_result_final    (o_result_final),
      .o_timeout         (o_timeout)
  );

  // ===========================================================================
  // Bank 0
  // ===========================================================================
  kin_bank u_bank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (i_wr_valid),
      .i_wr_beat        (i_wr_beat),
      .o_wr_pop         (o_wr_pop),
      .i_land_valid     (i_land_valid),
      .i_land_beat      (i_land_beat),
      .o_land_pop       (o_land_pop),
      .o_landed_valid   (bank_landed_valid[0]),
      .i_landed_ready   (bank_landed_ready[0]),
      .o_landed         (bank_landed[0]),
      .i_row_req_valid  (i_row_req_valid),
      .o_row_req_ready  (o_row_req_ready),
      .i_row_req        (i_row_req),
      .o_row_valid      (o_row_valid),
      .i_row_ready      (i_row_ready),
      .o_row_beat       (o_row_beat),
      .i_rwrite_valid   (i_rwrite_valid),
      .o_rwrite_ready   (o_rwrite_ready),
      .i_rwrite         (i_rwrite),
      .i_rread_valid    (rread_valid[0]),
      .o_rread_ready    (rread_ready[0]),
      .i_rread_req      (rread_req[0]),
      .o_rbeat_valid    (rbeat_valid[0]),
      .i_rbeat_ready    (rbeat_ready[0]),
      .o_rbeat          (rbeat[0]),
      .o_rbeat_soon     (rbeat_soon[0]),
      .i_free_valid     (free_valid[0]),
      .o_free_ready     (free_ready[0]),
      .i_free_req       (free_req[0]),
      .o_free_done_valid(free_done_valid[0]),
      .o_free_done_entry(free_done_entry[0]),
      .o_credit         (o_credit),
      .o_free_count     (o_free_count)
  );

  // ===========================================================================
  // Landed events, as in kin_xbar
  // ===========================================================================
  // Copied from kin_xbar, which has no module of its own for the merge, and
  // kept in step with it by hand. Bank 0 is first in the merge, so its event
  // runs through every later bank's check to that bank's ready.
  logic [STREAMS-1:0]                 landed_valid_nxt;
  logic [STREAMS-1:0][LAND_TAG_W-1:0] landed_tag_nxt;
  logic [STREAMS-1:0]                 landed_valid_r;
  logic [STREAMS-1:0][LAND_TAG_W-1:0] landed_tag_r;

  always_comb begin
    landed_valid_nxt  = '0;
    landed_tag_nxt    = '0;
    bank_landed_ready = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_landed_valid[bank] &&
          !landed_valid_nxt[{bank_landed[bank].port, bank_landed[bank].vc}]) begin
        landed_valid_nxt[{bank_landed[bank].port, bank_landed[bank].vc}] = 1'b1;
        landed_tag_nxt[{bank_landed[bank].port, bank_landed[bank].vc}]   = bank_landed[bank].tag;
        bank_landed_ready[bank]                                          = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landed_valid_r <= '0;
    end else begin
      landed_valid_r <= landed_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    landed_tag_r <= landed_tag_nxt;
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        o_landed_valid[port][vc] = landed_valid_r[port*NUM_VCS+vc];
        o_landed_tag[port][vc]   = landed_tag_r[port*NUM_VCS+vc];
      end
    end
  end

  // ===========================================================================
  // Replicator and egress port 0
  // ===========================================================================
  kin_replicator u_replicator (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_job_spared      (job_spared),
      .o_job_done_valid  (job_done_valid),
      .o_job_done_entry  (job_done_entry),
      .o_served          (served),
      .i_prep_valid      (i_prep_valid),
      .i_prep            (i_prep),
      .i_arm_valid       (i_res_start_valid),
      .i_arm_entry       (i_res_start_entry),
      .i_cancel_valid    (cancel_valid),
      .i_cancel_group    (cancel_group),
      .i_cancel_entry    (cancel_entry),
      .i_busy_query_valid(busy_query_valid),
      .i_busy_query_group(busy_query_group),
      .o_busy            (busy),
      .o_ctx_valid       (o_ctx_valid),
      .o_ctx_group       (o_ctx_group),
      .i_ctx             (i_ctx),
      .o_rread_valid     (rread_valid),
      .i_rread_ready     (rread_ready),
      .o_rread_req       (rread_req),
      .i_rbeat_valid     (rbeat_valid),
      .o_rbeat_ready     (rbeat_ready),
      .i_rbeat           (rbeat),
      .i_rbeat_soon      (rbeat_soon),
      .o_push            (lane_push),
      .i_port_ready      (lane_ready),
      .o_beat            (o_beat)
  );

  kin_egress_port #(
      .PORT(0)
  ) u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_link_ready(i_link_ready),
      .i_push      (port_push),
      .o_ready     (port_ready),
      .i_beat      (o_beat),
      .o_tx_tvalid (o_tx_tvalid),
      .i_tx_tready (i_tx_tready),
      .o_tx_tdata  (o_tx_tdata),
      .o_tx_tkeep  (o_tx_tkeep),
      .o_tx_tlast  (o_tx_tlast),
      .o_tx_tuser  (o_tx_tuser),
      .i_tx_credit (i_tx_credit),
      .o_tx_packet (o_tx_packet)
  );

endmodule
