// =============================================================================
// kin_ingress_vc.sv : formal stand-in for one ingress virtual channel
// =============================================================================

// The port's credit proof reads this file in place of the virtual channel. It
// keeps only what the credit FIFO proof establishes: the occupancy follows the
// beats in and the pops, a pop needs an entry, and an idle channel is empty
// with no beat arriving. Every other output is free.
module kin_ingress_vc
  import kin_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int VC    = 0,
    parameter int DEPTH = CONTRIB_FIFO_DEPTH,
    parameter int SLOTS = CONTRIB_LAND_SLOTS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_beat_valid,
    input  logic                          i_beat_header,
    input  logic         [    BEAT_W-1:0] i_beat_data,
    input  logic         [    KEEP_W-1:0] i_beat_keep,
    input  logic                          i_beat_last,
    input  logic                          i_beat_poison,
    input  logic                          i_wire_header,
    input  logic         [     HDR_W-1:0] i_wire_data,
    input  logic         [          15:0] i_wire_keep,
    input  logic                          i_wire_last,
    input  logic         [EXT_PORT_W-1:0] i_wire_ext_port,
    input  logic                          i_cut,
    output logic                          o_pop,
    output logic                          o_idle,
    output logic                          o_adm_valid,
    input  logic                          i_adm_ready,
    output kin_adm_req_t                  o_adm_req,
    input  logic                          i_rsp_valid,
    input  kin_adm_rsp_t                  i_rsp,
    output logic                          o_wr_valid,
    input  logic                          i_wr_ready,
    output kin_wbeat_t                    o_wr_beat,
    input  logic                          i_landed_valid,
    input  logic         [LAND_TAG_W-1:0] i_landed_tag,
    output kin_landing_t [     SLOTS-1:0] o_landing,
    input  logic                          i_stop_valid,
    input  logic                          i_stop_group,
    input  logic         [   ENTRY_W-1:0] i_stop_entry,
    output logic                          o_event_valid,
    input  logic                          i_event_ready,
    output kin_drop_e                     o_event_reason,
    output logic                          o_event_late,
    output logic         [   ENTRY_W-1:0] o_event_entry,
    output logic                          o_final_valid,
    output logic         [   ENTRY_W-1:0] o_final_entry
);

  localparam int FILL_W = $clog2(DEPTH + 1);

  (* anyseq *)logic                       pop_choice;
  (* anyseq *)logic                       idle_choice;
  (* anyseq *)logic                       adm_valid_free;
  (* anyseq *)kin_adm_req_t               adm_req_free;
  (* anyseq *)logic                       wr_valid_free;
  (* anyseq *)kin_wbeat_t                 wr_beat_free;
  (* anyseq *)kin_landing_t [  SLOTS-1:0] landing_free;
  (* anyseq *)logic                       event_valid_free;
  (* anyseq *)kin_drop_e                  event_reason_free;
  (* anyseq *)logic                       event_late_free;
  (* anyseq *)logic         [ENTRY_W-1:0] event_entry_free;
  (* anyseq *)logic                       final_valid_free;
  (* anyseq *)logic         [ENTRY_W-1:0] final_entry_free;

  logic         [ FILL_W-1:0] buffer_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_count <= '0;
    end else begin
      buffer_count <= buffer_count + FILL_W'(i_beat_valid) - FILL_W'(o_pop);
    end
  end

  assign o_pop          = pop_choice && buffer_count != '0;
  assign o_idle         = idle_choice && buffer_count == '0 && !i_beat_valid;
  assign o_adm_valid    = adm_valid_free;
  assign o_adm_req      = adm_req_free;
  assign o_wr_valid     = wr_valid_free;
  assign o_wr_beat      = wr_beat_free;
  assign o_landing      = landing_free;
  assign o_event_valid  = event_valid_free;
  assign o_event_reason = event_reason_free;
  assign o_event_late   = event_late_free;
  assign o_event_entry  = event_entry_free;
  assign o_final_valid  = final_valid_free;
  assign o_final_entry  = final_entry_free;

endmodule
