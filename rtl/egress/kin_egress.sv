// =============================================================================
// kin_egress.sv : replicator and the eight egress ports
// =============================================================================

module kin_egress
  import kin_pkg::*;
  import kin_egress_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_enable,
    // jobs
    input  logic            [          1:0]              i_job_valid,
    output logic            [          1:0]              o_job_ready,
    input  kin_job_t        [          1:0]              i_job,
    input  logic            [          1:0]              i_job_spared,
    output logic            [          1:0]              o_job_done_valid,
    output logic            [          1:0][ENTRY_W-1:0] o_job_done_entry,
    output kin_served_t                                  o_served,
    input  logic                                         i_prep_valid,
    input  kin_prep_t                                    i_prep,
    input  logic                                         i_arm_valid,
    input  logic            [  ENTRY_W-1:0]              i_arm_entry,
    input  logic                                         i_cancel_valid,
    input  logic                                         i_cancel_group,
    input  logic            [  ENTRY_W-1:0]              i_cancel_entry,
    input  logic                                         i_busy_query_valid,
    input  logic            [  GROUP_W-1:0]              i_busy_query_group,
    output logic                                         o_busy,
    // context lookup
    output logic                                         o_ctx_valid,
    output logic            [  GROUP_W-1:0]              o_ctx_group,
    input  kin_ctx_t                                     i_ctx,
    // result reads
    output logic            [NUM_BANKS-1:0][        1:0] o_rread_valid,
    input  logic            [NUM_BANKS-1:0][        1:0] i_rread_ready,
    output kin_rread_req_t  [NUM_BANKS-1:0][        1:0] o_rread_req,
    input  logic            [NUM_BANKS-1:0][        1:0] i_rbeat_valid,
    output logic            [NUM_BANKS-1:0][        1:0] o_rbeat_ready,
    input  kin_rread_beat_t [NUM_BANKS-1:0][        1:0] i_rbeat,
    input  logic            [NUM_BANKS-1:0][        1:0] i_rbeat_soon,
    // AXI4-Stream transmit and credits
    output logic            [NUM_PORTS-1:0]              o_tx_tvalid,
    input  logic            [NUM_PORTS-1:0]              i_tx_tready,
    output logic            [NUM_PORTS-1:0][ BEAT_W-1:0] o_tx_tdata,
    output logic            [NUM_PORTS-1:0][ KEEP_W-1:0] o_tx_tkeep,
    output logic            [NUM_PORTS-1:0]              o_tx_tlast,
    output kin_tuser_t      [NUM_PORTS-1:0]              o_tx_tuser,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0] i_tx_credit,
    input  logic            [NUM_PORTS-1:0]              i_link_ready,
    // counters
    output logic            [NUM_PORTS-1:0][NUM_VCS-1:0] o_tx_packet
);

  logic           [NUM_VCS-1:0][NUM_PORTS-1:0] lane_push;
  logic           [NUM_VCS-1:0][NUM_PORTS-1:0] lane_ready;
  kin_lane_beat_t [NUM_VCS-1:0]                lane_beat;

  // ---------------------------------------------------------------------------
  // Replicator
  // ---------------------------------------------------------------------------
  kin_replicator u_replicator (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (i_job_valid),
      .o_job_ready       (o_job_ready),
      .i_job             (i_job),
      .i_job_spared      (i_job_spared),
      .o_job_done_valid  (o_job_done_valid),
      .o_job_done_entry  (o_job_done_entry),
      .o_served          (o_served),
      .i_prep_valid      (i_prep_valid),
      .i_prep            (i_prep),
      .i_arm_valid       (i_arm_valid),
      .i_arm_entry       (i_arm_entry),
      .i_cancel_valid    (i_cancel_valid),
      .i_cancel_group    (i_cancel_group),
      .i_cancel_entry    (i_cancel_entry),
      .i_busy_query_valid(i_busy_query_valid),
      .i_busy_query_group(i_busy_query_group),
      .o_busy            (o_busy),
      .o_ctx_valid       (o_ctx_valid),
      .o_ctx_group       (o_ctx_group),
      .i_ctx             (i_ctx),
      .o_rread_valid     (o_rread_valid),
      .i_rread_ready     (i_rread_ready),
      .o_rread_req       (o_rread_req),
      .i_rbeat_valid     (i_rbeat_valid),
      .o_rbeat_ready     (o_rbeat_ready),
      .i_rbeat           (i_rbeat),
      .i_rbeat_soon      (i_rbeat_soon),
      .o_push            (lane_push),
      .i_port_ready      (lane_ready),
      .o_beat            (lane_beat)
  );

  // ---------------------------------------------------------------------------
  // Egress ports
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [NUM_VCS-1:0] port_push;
    logic [NUM_VCS-1:0] port_ready;

    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      assign port_push[vc]        = lane_push[vc][port];
      assign lane_ready[vc][port] = port_ready[vc];
    end

    kin_egress_port #(
        .PORT(port)
    ) u_port (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (i_enable),
        .i_link_ready(i_link_ready[port]),
        .i_push      (port_push),
        .o_ready     (port_ready),
        .i_beat      (lane_beat),
        .o_tx_tvalid (o_tx_tvalid[port]),
        .i_tx_tready (i_tx_tready[port]),
        .o_tx_tdata  (o_tx_tdata[port]),
        .o_tx_tkeep  (o_tx_tkeep[port]),
        .o_tx_tlast  (o_tx_tlast[port]),
        .o_tx_tuser  (o_tx_tuser[port]),
        .i_tx_credit (i_tx_credit[port]),
        .o_tx_packet (o_tx_packet[port])
    );
  end

endmodule
