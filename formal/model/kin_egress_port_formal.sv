// =============================================================================
// kin_egress_port_formal.sv : egress port with its data outputs left open
// =============================================================================

// The credit proof needs no beat data, so the port's data and keep outputs are
// left open here and Yosys removes the data path before the proof.
module kin_egress_port_formal
  import kin_pkg::*;
  import kin_egress_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic                         i_link_ready,
    input  logic           [NUM_VCS-1:0] i_push,
    output logic           [NUM_VCS-1:0] o_ready,
    input  kin_lane_beat_t [NUM_VCS-1:0] i_beat,
    output logic                         o_tx_tvalid,
    input  logic                         i_tx_tready,
    output logic                         o_tx_tlast,
    output kin_tuser_t                   o_tx_tuser,
    input  logic           [NUM_VCS-1:0] i_tx_credit,
    output logic           [NUM_VCS-1:0] o_tx_packet
);

  /* verilator lint_off PINCONNECTEMPTY */
  kin_egress_port u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_link_ready(i_link_ready),
      .i_push      (i_push),
      .o_ready     (o_ready),
      .i_beat      (i_beat),
      .o_tx_tvalid (o_tx_tvalid),
      .i_tx_tready (i_tx_tready),
      .o_tx_tdata  (),
      .o_tx_tkeep  (),
      .o_tx_tlast  (o_tx_tlast),
      .o_tx_tuser  (o_tx_tuser),
      .i_tx_credit (i_tx_credit),
      .o_tx_packet (o_tx_packet)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
