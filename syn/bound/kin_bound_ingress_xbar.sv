// =============================================================================
// kin_bound_ingress_xbar.sv : ingress ports and one bank's crossbar block
// =============================================================================

module kin_bound_ingress_xbar
  import kin_pkg::*;
#(
    parameter int BANK = 0
) (
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic                                                         i_enable,
    // ingress ports
    input  logic            [NUM_PORTS-1:0]                              i_rx_tvalid,
    output logic            [NUM_PORTS-1:0]                              o_rx_tready,
    input  logic            [NUM_PORTS-1:0][ BEAT_W-1:0]                 i_rx_tdata,
    input  logic            [NUM_PORTS-1:0][ KEEP_W-1:0]                 i_rx_tkeep,
    input  logic            [NUM_PORTS-1:0]                              i_rx_tlast,
    input  kin_tuser_t      [NUM_PORTS-1:0]                              i_rx_tuser,
    output logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_rx_credit,
    output logic            [NUM_PORTS-1:0]                              o_link_ready,
    output logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_adm_valid,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_adm_ready,
    output kin_adm_req_t    [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_adm_req,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_rsp_valid,
    input  kin_adm_rsp_t    [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_rsp,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_landed_valid,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_TAG_W-1:0] i_landed_tag,
    output kin_landing_t    [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_SLOTS-1:0] o_landing,
    input  logic                                                         i_stop_valid,
    input  logic                                                         i_stop_group,
    input  logic            [  ENTRY_W-1:0]                              i_stop_entry,
    output logic            [NUM_PORTS-1:0]                              o_late_valid,
    output logic            [NUM_PORTS-1:0][ENTRY_W-1:0]                 o_late_entry,
    output logic            [NUM_PORTS-1:0]                              o_final_valid,
    output logic            [NUM_PORTS-1:0][ENTRY_W-1:0]                 o_final_entry,
    output kin_drop_event_t [NUM_PORTS-1:0][        1:0]                 o_drop,
    // crossbar priority and the grants of the other banks
    input  logic            [NUM_PORTS*NUM_VCS-1:0]                      i_upper,
    input  logic            [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_other_ready,
    // bank staging
    output logic            [          1:0]                              o_bank_valid,
    output kin_wbeat_t      [          1:0]                              o_bank_beat,
    input  logic            [          1:0]                              i_bank_pop,
    output logic                                                         o_land_valid,
    output kin_wbeat_t                                                   o_land_beat,
    input  logic                                                         i_land_pop
);

  localparam int STREAMS = NUM_PORTS * NUM_VCS;

  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] wr_valid;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] wr_ready;
  kin_wbeat_t [NUM_PORTS-1:0][NUM_VCS-1:0] wr_beat;
  logic       [  STREAMS-1:0]              upper_r;
  logic       [  STREAMS-1:0]              grant;
  logic       [  STREAMS-1:0]              land_grant;

  kin_ingress u_ingress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_rx_tvalid   (i_rx_tvalid),
      .o_rx_tready   (o_rx_tready),
      .i_rx_tdata    (i_rx_tdata),
      .i_rx_tkeep    (i_rx_tkeep),
      .i_rx_tlast    (i_rx_tlast),
      .i_rx_tuser    (i_rx_tuser),
      .o_rx_credit   (o_rx_credit),
      .o_link_ready  (o_link_ready),
      .o_link_up     (),
      .o_adm_valid   (o_adm_valid),
      .i_adm_ready   (i_adm_ready),
      .o_adm_req     (o_adm_req),
      .i_rsp_valid   (i_rsp_valid),
      .i_rsp         (i_rsp),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_beat     (wr_beat),
      .i_landed_valid(i_landed_valid),
      .i_landed_tag  (i_landed_tag),
      .o_landing     (o_landing),
      .i_stop_valid  (i_stop_valid),
      .i_stop_group  (i_stop_group),
      .i_stop_entry  (i_stop_entry),
      .o_late_valid  (o_late_valid),
      .o_late_entry  (o_late_entry),
      .o_final_valid (o_final_valid),
      .o_final_entry (o_final_entry),
      .o_drop        (o_drop)
  );

  // The priority mask leaves a register in the crossbar, so it does here
  always_ff @(posedge i_clk) begin
    upper_r <= i_upper;
  end

  kin_xbar_bank #(
      .BANK(BANK)
  ) u_bank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (wr_valid),
      .i_beat      (wr_beat),
      .i_upper     (upper_r),
      .o_grant     (grant),
      .o_land_grant(land_grant),
      .o_bank_valid(o_bank_valid),
      .o_bank_beat (o_bank_beat),
      .i_bank_pop  (i_bank_pop),
      .o_land_valid(o_land_valid),
      .o_land_beat (o_land_beat),
      .i_land_pop  (i_land_pop)
  );

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        wr_ready[port][vc] = grant[port*NUM_VCS+vc] | land_grant[port*NUM_VCS+vc] |
            i_other_ready[port][vc];
      end
    end
  end

endmodule
