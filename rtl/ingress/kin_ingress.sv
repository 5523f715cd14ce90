// =============================================================================
// kin_ingress.sv : the eight ingress ports
// =============================================================================

module kin_ingress
  import kin_pkg::*;
(
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic                                                         i_enable,
    // AXI4-Stream receive, per port
    input  logic            [NUM_PORTS-1:0]                              i_rx_tvalid,
    output logic            [NUM_PORTS-1:0]                              o_rx_tready,
    input  logic            [NUM_PORTS-1:0][ BEAT_W-1:0]                 i_rx_tdata,
    input  logic            [NUM_PORTS-1:0][ KEEP_W-1:0]                 i_rx_tkeep,
    input  logic            [NUM_PORTS-1:0]                              i_rx_tlast,
    input  kin_tuser_t      [NUM_PORTS-1:0]                              i_rx_tuser,
    output logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_rx_credit,
    output logic            [NUM_PORTS-1:0]                              o_link_ready,
    output logic            [NUM_PORTS-1:0]                              o_link_up,
    // header requests to admission
    output logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_adm_valid,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_adm_ready,
    output kin_adm_req_t    [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_adm_req,
    // decisions
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_rsp_valid,
    input  kin_adm_rsp_t    [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_rsp,
    // payload beats to the store
    output logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_wr_valid,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_wr_ready,
    output kin_wbeat_t      [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_wr_beat,
    // packet written
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_landed_valid,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_TAG_W-1:0] i_landed_tag,
    // landing registers
    output kin_landing_t    [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_SLOTS-1:0] o_landing,
    // stop broadcast
    input  logic                                                         i_stop_valid,
    input  logic                                                         i_stop_group,
    input  logic            [  ENTRY_W-1:0]                              i_stop_entry,
    // late errors
    output logic            [NUM_PORTS-1:0]                              o_late_valid,
    output logic            [NUM_PORTS-1:0][ENTRY_W-1:0]                 o_late_entry,
    // parent's results written clean
    output logic            [NUM_PORTS-1:0]                              o_final_valid,
    output logic            [NUM_PORTS-1:0][ENTRY_W-1:0]                 o_final_entry,
    // drop counting
    output kin_drop_event_t [NUM_PORTS-1:0][        1:0]                 o_drop
);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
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
        .o_adm_valid   (o_adm_valid[port]),
        .i_adm_ready   (i_adm_ready[port]),
        .o_adm_req     (o_adm_req[port]),
        .i_rsp_valid   (i_rsp_valid[port]),
        .i_rsp         (i_rsp[port]),
        .o_wr_valid    (o_wr_valid[port]),
        .i_wr_ready    (i_wr_ready[port]),
        .o_wr_beat     (o_wr_beat[port]),
        .i_landed_valid(i_landed_valid[port]),
        .i_landed_tag  (i_landed_tag[port]),
        .o_landing     (o_landing[port]),
        .i_stop_valid  (i_stop_valid),
        .i_stop_group  (i_stop_group),
        .i_stop_entry  (i_stop_entry),
        .o_late_valid  (o_late_valid[port]),
        .o_late_entry  (o_late_entry[port]),
        .o_final_valid (o_final_valid[port]),
        .o_final_entry (o_final_entry[port]),
        .o_drop        (o_drop[port])
    );
  end

endmodule
