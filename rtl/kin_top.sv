// =============================================================================
// kin_top.sv : in-network all-reduce engine top level
// =============================================================================

module kin_top
  import kin_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Switch ports, receive
    input  logic       [NUM_PORTS-1:0]              i_rx_tvalid,
    output logic       [NUM_PORTS-1:0]              o_rx_tready,
    input  logic       [NUM_PORTS-1:0][ BEAT_W-1:0] i_rx_tdata,
    input  logic       [NUM_PORTS-1:0][ KEEP_W-1:0] i_rx_tkeep,
    input  logic       [NUM_PORTS-1:0]              i_rx_tlast,
    input  kin_tuser_t [NUM_PORTS-1:0]              i_rx_tuser,
    output logic       [NUM_PORTS-1:0][NUM_VCS-1:0] o_rx_credit,
    output logic       [NUM_PORTS-1:0]              o_link_ready,

    // Switch ports, transmit
    output logic       [NUM_PORTS-1:0]              o_tx_tvalid,
    input  logic       [NUM_PORTS-1:0]              i_tx_tready,
    output logic       [NUM_PORTS-1:0][ BEAT_W-1:0] o_tx_tdata,
    output logic       [NUM_PORTS-1:0][ KEEP_W-1:0] o_tx_tkeep,
    output logic       [NUM_PORTS-1:0]              o_tx_tlast,
    output kin_tuser_t [NUM_PORTS-1:0]              o_tx_tuser,
    input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] i_tx_credit,

    // AXI4-Lite
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    output logic o_irq
);

  localparam int P = NUM_PORTS;
  localparam int V = NUM_VCS;
  localparam int K = NUM_BANKS;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // link-ready of each port ahead of its reset gate
  logic            [             P-1:0]                                link_up;

  // control
  logic                                                                enable;
  logic            [        FAIR_W-1:0]                                fair_num;
  logic            [  CLAIM_TIME_W-1:0]                                claim_time;
  logic            [RESEND_DELAY_W-1:0]                                resend_delay;

  // admission requests and decisions
  logic            [             P-1:0][        V-1:0]                 adm_valid;
  logic            [             P-1:0][        V-1:0]                 adm_ready;
  kin_adm_req_t    [             P-1:0][        V-1:0]                 adm_req;
  logic            [             P-1:0][        V-1:0]                 rsp_valid;
  kin_adm_rsp_t    [             P-1:0][        V-1:0]                 rsp;

  // payload into the store
  logic            [             P-1:0][        V-1:0]                 wr_valid;
  logic            [             P-1:0][        V-1:0]                 wr_ready;
  kin_wbeat_t      [             P-1:0][        V-1:0]                 wr_beat;
  logic            [             P-1:0][        V-1:0]                 landed_valid;
  logic            [             P-1:0][        V-1:0][LAND_TAG_W-1:0] landed_tag;

  // landing, stop and late errors
  kin_landing_t    [             P-1:0][        V-1:0][LAND_SLOTS-1:0] landing;
  logic                                                                stop_valid;
  logic                                                                stop_group;
  logic            [       ENTRY_W-1:0]                                stop_entry;
  logic            [             P-1:0]                                late_valid;
  logic            [             P-1:0][  ENTRY_W-1:0]                 late_entry;
  logic            [             P-1:0]                                final_valid;
  logic            [             P-1:0][  ENTRY_W-1:0]                 final_entry;
  kin_drop_event_t [             P-1:0][          1:0]                 port_drop;

  // context lookups
  logic            [               1:0]                                lookup_valid;
  logic            [               1:0][  GROUP_W-1:0]                 lookup_group;
  kin_ctx_t        [               1:0]                                lookup_ctx;
  logic                                                                rep_ctx_valid;
  logic            [       GROUP_W-1:0]                                rep_ctx_group;
  kin_ctx_t                                                            rep_ctx;

  // commands and group operations
  logic                                                                cmd_valid;
  logic                                                                cmd_ready;
  kin_cmd_t                                                            cmd;
  logic                                                                cmd_done;
  kin_cmd_status_e                                                     cmd_status;
  kin_ctx_t                                                            cmd_ctx;
  logic                                                                grp_valid;
  logic                                                                grp_ready;
  kin_grp_op_t                                                         grp_op;
  logic                                                                grp_done;
  kin_cmd_status_e                                                     grp_status;
  logic                                                                grp_refused;

  // slot accounts
  logic                                                                resv_valid;
  logic                                                                resv_ready;
  kin_resv_t                                                           resv;
  logic                                                                resv_done;
  logic                                                                resv_ok;
  logic            [               1:0]                                charge_valid;
  kin_charge_t     [               1:0]                                charge;
  logic            [               1:0]                                charge_ok;
  logic                                                                return_valid;
  logic                                                                return_ready;
  kin_return_t                                                         return_item;
  logic                                                                acct_valid;
  logic            [       GROUP_W-1:0]                                acct_group;
  logic                                                                acct_done;
  logic                                                                acct_zero;
  kin_credit_t     [             K-1:0]                                credit;
  logic            [             K-1:0][ACCOUNT_W-1:0]                 avail;
  logic            [             K-1:0][ACCOUNT_W-1:0]                 unfilled;
  logic            [             K-1:0][ACCOUNT_W-1:0]                 free_count;

  // scheduling and reduction
  logic            [               1:0]                                cand_valid;
  kin_chunk_t      [               1:0]                                cand;
  logic                                                                withdraw_valid;
  logic            [       ENTRY_W-1:0]                                withdraw_entry;
  logic                                                                reduce_hold;
  logic                                                                reduce_idle;
  logic                                                                res_start_valid;
  logic            [       ENTRY_W-1:0]                                res_start_entry;
  logic                                                                res_done_valid;
  logic            [       ENTRY_W-1:0]                                res_done_entry;
  logic            [             K-1:0]                                row_req_valid;
  logic            [             K-1:0]                                row_req_ready;
  kin_row_req_t    [             K-1:0]                                row_req;
  logic            [             K-1:0]                                row_valid;
  logic            [             K-1:0]                                row_ready;
  kin_row_beat_t   [             K-1:0]                                row_beat;
  logic            [             K-1:0]                                rwrite_valid;
  logic            [             K-1:0]                                rwrite_ready;
  kin_rwrite_t     [             K-1:0]                                rwrite;

  // replication
  logic            [               1:0]                                job_valid;
  logic            [               1:0]                                job_ready;
  kin_job_t        [               1:0]                                job;
  logic            [               1:0]                                job_spared;
  logic                                                                prep_valid;
  kin_prep_t                                                           prep;
  logic            [               1:0]                                job_done_valid;
  logic            [               1:0][  ENTRY_W-1:0]                 job_done_entry;
  kin_served_t                                                         served;
  logic                                                                cancel_valid;
  logic                                                                cancel_group;
  logic            [       ENTRY_W-1:0]                                cancel_entry;
  logic                                                                busy_query_valid;
  logic            [       GROUP_W-1:0]                                busy_query_group;
  logic                                                                busy;
  logic            [             K-1:0][          1:0]                 rread_valid;
  logic            [             K-1:0][          1:0]                 rread_ready;
  kin_rread_req_t  [             K-1:0][          1:0]                 rread_req;
  logic            [             K-1:0][          1:0]                 rbeat_valid;
  logic            [             K-1:0][          1:0]                 rbeat_ready;
  kin_rread_beat_t [             K-1:0][          1:0]                 rbeat;
  logic            [             K-1:0][          1:0]                 rbeat_soon;

  // free walker
  logic            [             K-1:0]                                free_valid;
  logic            [             K-1:0]                                free_ready;
  kin_free_req_t   [             K-1:0]                                free_req;
  logic            [             K-1:0]                                free_done_valid;
  logic            [             K-1:0][  ENTRY_W-1:0]                 free_done_entry;

  // counters
  kin_drop_event_t [               1:0]                                adm_event;
  kin_error_t      [               1:0]                                error;
  logic                                                                result_final;
  logic                                                                timeout;
  logic            [             P-1:0][        V-1:0]                 tx_packet;

  // ===========================================================================
  // Ingress ports
  // ===========================================================================
  kin_ingress u_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (enable),
      .i_rx_tvalid   (i_rx_tvalid),
      .o_rx_tready   (o_rx_tready),
      .i_rx_tdata    (i_rx_tdata),
      .i_rx_tkeep    (i_rx_tkeep),
      .i_rx_tlast    (i_rx_tlast),
      .i_rx_tuser    (i_rx_tuser),
      .o_rx_credit   (o_rx_credit),
      .o_link_ready  (o_link_ready),
      .o_link_up     (link_up),
      .o_adm_valid   (adm_valid),
      .i_adm_ready   (adm_ready),
      .o_adm_req     (adm_req),
      .i_rsp_valid   (rsp_valid),
      .i_rsp         (rsp),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_beat     (wr_beat),
      .i_landed_valid(landed_valid),
      .i_landed_tag  (landed_tag),
      .o_landing     (landing),
      .i_stop_valid  (stop_valid),
      .i_stop_group  (stop_group),
      .i_stop_entry  (stop_entry),
      .o_late_valid  (late_valid),
      .o_late_entry  (late_entry),
      .o_final_valid (final_valid),
      .o_final_entry (final_entry),
      .o_drop        (port_drop)
  );

  // ===========================================================================
  // Group context table
  // ===========================================================================
  kin_gct u_gct (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lookup_valid(lookup_valid),
      .i_lookup_group(lookup_group),
      .o_lookup_ctx  (lookup_ctx),
      .i_rep_valid   (rep_ctx_valid),
      .i_rep_group   (rep_ctx_group),
      .o_rep_ctx     (rep_ctx),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .o_cmd_done    (cmd_done),
      .o_cmd_status  (cmd_status),
      .o_cmd_ctx     (cmd_ctx),
      .o_grp_valid   (grp_valid),
      .i_grp_ready   (grp_ready),
      .o_grp_op      (grp_op),
      .i_grp_done    (grp_done),
      .i_grp_status  (grp_status),
      .i_grp_refused (grp_refused),
      .o_resv_valid  (resv_valid),
      .i_resv_ready  (resv_ready),
      .o_resv        (resv),
      .i_resv_done   (resv_done),
      .i_resv_ok     (resv_ok)
  );

  // ===========================================================================
  // Slot allocator
  // ===========================================================================
  kin_slot_alloc u_slot_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_charge_valid(charge_valid),
      .i_charge      (charge),
      .o_charge_ok   (charge_ok),
      .i_return_valid(return_valid),
      .o_return_ready(return_ready),
      .i_return      (return_item),
      .i_claim_time  (claim_time),
      .i_credit      (credit),
      .i_resv_valid  (resv_valid),
      .o_resv_ready  (resv_ready),
      .i_resv        (resv),
      .o_resv_done   (resv_done),
      .o_resv_ok     (resv_ok),
      .i_acct_valid  (acct_valid),
      .i_acct_group  (acct_group),
      .o_acct_done   (acct_done),
      .o_acct_zero   (acct_zero),
      .i_fair_num    (fair_num),
      .o_avail       (avail),
      .o_unfilled    (unfilled)
  );

  // ===========================================================================
  // Admission, chunk tracker and recovery
  // ===========================================================================
  kin_chunk_control u_chunk_control (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_adm_valid       (adm_valid),
      .o_adm_ready       (adm_ready),
      .i_adm_req         (adm_req),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .o_lookup_valid    (lookup_valid),
      .o_lookup_group    (lookup_group),
      .i_lookup_ctx      (lookup_ctx),
      .o_charge_valid    (charge_valid),
      .o_charge          (charge),
      .i_charge_ok       (charge_ok),
      .o_return_valid    (return_valid),
      .i_return_ready    (return_ready),
      .o_return_item     (return_item),
      .i_resend_delay    (resend_delay),
      .o_acct_valid      (acct_valid),
      .o_acct_group      (acct_group),
      .i_acct_done       (acct_done),
      .i_acct_zero       (acct_zero),
      .i_grp_valid       (grp_valid),
      .o_grp_ready       (grp_ready),
      .i_grp_op          (grp_op),
      .o_grp_done        (grp_done),
      .o_grp_status      (grp_status),
      .o_grp_refused     (grp_refused),
      .i_landing         (landing),
      .o_stop_valid      (stop_valid),
      .o_stop_group      (stop_group),
      .o_stop_entry      (stop_entry),
      .i_late_valid      (late_valid),
      .i_late_entry      (late_entry),
      .i_final_valid     (final_valid),
      .i_final_entry     (final_entry),
      .o_cand_valid      (cand_valid),
      .o_cand            (cand),
      .o_withdraw_valid  (withdraw_valid),
      .o_withdraw_entry  (withdraw_entry),
      .i_issue_valid     (prep_valid),
      .i_res_start_valid (res_start_valid),
      .i_res_start_entry (res_start_entry),
      .i_res_done_valid  (res_done_valid),
      .i_res_done_entry  (res_done_entry),
      .o_reduce_hold     (reduce_hold),
      .i_reduce_idle     (reduce_idle),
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
      .o_adm_event       (adm_event),
      .o_error           (error),
      .o_result_final    (result_final),
      .o_timeout         (timeout)
  );

  // ===========================================================================
  // Operand store
  // ===========================================================================
  kin_store u_store (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (wr_valid),
      .o_wr_ready       (wr_ready),
      .i_wr_beat        (wr_beat),
      .o_landed_valid   (landed_valid),
      .o_landed_tag     (landed_tag),
      .i_row_req_valid  (row_req_valid),
      .o_row_req_ready  (row_req_ready),
      .i_row_req        (row_req),
      .o_row_valid      (row_valid),
      .i_row_ready      (row_ready),
      .o_row_beat       (row_beat),
      .i_rwrite_valid   (rwrite_valid),
      .o_rwrite_ready   (rwrite_ready),
      .i_rwrite         (rwrite),
      .i_rread_valid    (rread_valid),
      .o_rread_ready    (rread_ready),
      .i_rread_req      (rread_req),
      .o_rbeat_valid    (rbeat_valid),
      .i_rbeat_ready    (rbeat_ready),
      .o_rbeat          (rbeat),
      .o_rbeat_soon     (rbeat_soon),
      .i_free_valid     (free_valid),
      .o_free_ready     (free_ready),
      .i_free_req       (free_req),
      .o_free_done_valid(free_done_valid),
      .o_free_done_entry(free_done_entry),
      .o_credit         (credit),
      .o_free_count     (free_count)
  );

  // ===========================================================================
  // Scheduler, sequencer and reduction datapath
  // ===========================================================================
  kin_reduce u_reduce (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cand_valid     (cand_valid),
      .i_cand           (cand),
      .i_withdraw_valid (withdraw_valid),
      .i_withdraw_entry (withdraw_entry),
      .i_landing        (landing),
      .i_hold           (reduce_hold),
      .o_idle           (reduce_idle),
      .o_row_req_valid  (row_req_valid),
      .i_row_req_ready  (row_req_ready),
      .o_row_req        (row_req),
      .i_row_valid      (row_valid),
      .o_row_ready      (row_ready),
      .i_row_beat       (row_beat),
      .o_rwrite_valid   (rwrite_valid),
      .i_rwrite_ready   (rwrite_ready),
      .o_rwrite         (rwrite),
      .o_res_start_valid(res_start_valid),
      .o_res_start_entry(res_start_entry),
      .o_res_done_valid (res_done_valid),
      .o_res_done_entry (res_done_entry),
      .o_prep_valid     (prep_valid),
      .o_prep           (prep)
  );

  // ===========================================================================
  // Replicator and egress ports
  // ===========================================================================
  kin_egress u_egress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (enable),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_job_spared      (job_spared),
      .o_job_done_valid  (job_done_valid),
      .o_job_done_entry  (job_done_entry),
      .o_served          (served),
      .i_prep_valid      (prep_valid),
      .i_prep            (prep),
      .i_arm_valid       (res_start_valid),
      .i_arm_entry       (res_start_entry),
      .i_cancel_valid    (cancel_valid),
      .i_cancel_group    (cancel_group),
      .i_cancel_entry    (cancel_entry),
      .i_busy_query_valid(busy_query_valid),
      .i_busy_query_group(busy_query_group),
      .o_busy            (busy),
      .o_ctx_valid       (rep_ctx_valid),
      .o_ctx_group       (rep_ctx_group),
      .i_ctx             (rep_ctx),
      .o_rread_valid     (rread_valid),
      .i_rread_ready     (rread_ready),
      .o_rread_req       (rread_req),
      .i_rbeat_valid     (rbeat_valid),
      .o_rbeat_ready     (rbeat_ready),
      .i_rbeat           (rbeat),
      .i_rbeat_soon      (rbeat_soon),
      .o_tx_tvalid       (o_tx_tvalid),
      .i_tx_tready       (i_tx_tready),
      .o_tx_tdata        (o_tx_tdata),
      .o_tx_tkeep        (o_tx_tkeep),
      .o_tx_tlast        (o_tx_tlast),
      .o_tx_tuser        (o_tx_tuser),
      .i_tx_credit       (i_tx_credit),
      .i_link_ready      (link_up),
      .o_tx_packet       (tx_packet)
  );

  // ===========================================================================
  // Control and status
  // ===========================================================================
  kin_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awprot (i_axil_awprot),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arprot (i_axil_arprot),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_irq         (o_irq),
      .o_enable      (enable),
      .o_fair_num    (fair_num),
      .o_claim_time  (claim_time),
      .o_resend_delay(resend_delay),
      .i_link_ready  (link_up),
      .o_cmd_valid   (cmd_valid),
      .i_cmd_ready   (cmd_ready),
      .o_cmd         (cmd),
      .i_cmd_done    (cmd_done),
      .i_cmd_status  (cmd_status),
      .i_cmd_ctx     (cmd_ctx),
      .i_avail       (avail),
      .i_unfilled    (unfilled),
      .i_free_count  (free_count),
      .i_port_drop   (port_drop),
      .i_adm_event   (adm_event),
      .i_error       (error),
      .i_result_final(result_final),
      .i_timeout     (timeout),
      .i_tx_packet   (tx_packet)
  );

endmodule
