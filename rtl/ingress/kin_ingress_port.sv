// =============================================================================
// kin_ingress_port.sv : one ingress port, credits and link-ready
// =============================================================================

module kin_ingress_port
  import kin_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_enable,
    // AXI4-Stream receive
    input  logic                                          i_rx_tvalid,
    output logic                                          o_rx_tready,
    input  logic            [ BEAT_W-1:0]                 i_rx_tdata,
    input  logic            [ KEEP_W-1:0]                 i_rx_tkeep,
    input  logic                                          i_rx_tlast,
    input  kin_tuser_t                                    i_rx_tuser,
    output logic            [NUM_VCS-1:0]                 o_rx_credit,
    output logic                                          o_link_ready,
    output logic                                          o_link_up,
    // admission
    output logic            [NUM_VCS-1:0]                 o_adm_valid,
    input  logic            [NUM_VCS-1:0]                 i_adm_ready,
    output kin_adm_req_t    [NUM_VCS-1:0]                 o_adm_req,
    input  logic            [NUM_VCS-1:0]                 i_rsp_valid,
    input  kin_adm_rsp_t    [NUM_VCS-1:0]                 i_rsp,
    // store
    output logic            [NUM_VCS-1:0]                 o_wr_valid,
    input  logic            [NUM_VCS-1:0]                 i_wr_ready,
    output kin_wbeat_t      [NUM_VCS-1:0]                 o_wr_beat,
    input  logic            [NUM_VCS-1:0]                 i_landed_valid,
    input  logic            [NUM_VCS-1:0][LAND_TAG_W-1:0] i_landed_tag,
    output kin_landing_t    [NUM_VCS-1:0][LAND_SLOTS-1:0] o_landing,
    // stop broadcast
    input  logic                                          i_stop_valid,
    input  logic                                          i_stop_group,
    input  logic            [ENTRY_W-1:0]                 i_stop_entry,
    // late errors, parent's results, drops
    output logic                                          o_late_valid,
    output logic            [ENTRY_W-1:0]                 o_late_entry,
    output logic                                          o_final_valid,
    output logic            [ENTRY_W-1:0]                 o_final_entry,
    output kin_drop_event_t [        1:0]                 o_drop
);

  localparam int CREDIT_W = $clog2(CONTRIB_FIFO_DEPTH + 1);

  function automatic logic [CREDIT_W-1:0] allotment(input int vc);
    return (vc == int'(VC_CONTRIB)) ? CREDIT_W'(CONTRIB_FIFO_DEPTH) : CREDIT_W'(RESULT_FIFO_DEPTH);
  endfunction

  // ---------------------------------------------------------------------------
  // Link-ready
  // ---------------------------------------------------------------------------
  logic               link_ready_r;
  logic               link_ready_nxt;
  logic [NUM_VCS-1:0] vc_idle;
  logic [NUM_VCS-1:0] in_packet_r;
  logic [NUM_VCS-1:0] in_packet_nxt;
  logic [NUM_VCS-1:0] in_packet_wire;
  logic [NUM_VCS-1:0] cut_r;
  logic [NUM_VCS-1:0] cut_nxt;
  logic               link_rise;

  // Link-ready rises only with both FIFOs drained, so the full allotment held by
  // the switch core matches the free space without any credit pulse.
  assign link_rise = !link_ready_r && i_enable && (&vc_idle);

  always_comb begin
    link_ready_nxt = link_ready_r;
    cut_nxt        = cut_r;
    if (link_ready_r && !i_enable) begin
      link_ready_nxt = 1'b0;
      cut_nxt        = in_packet_wire;
    end else if (link_rise) begin
      link_ready_nxt = 1'b1;
      cut_nxt        = '0;
    end
  end

  // The port outputs are gated by the reset input, so that they are low from
  // the first cycle of a reset rather than from its first edge. The engine's
  // own logic takes the register through o_link_up and is reset with it.
  assign o_rx_tready  = link_ready_r && i_rst_n;
  assign o_link_ready = link_ready_r && i_rst_n;
  assign o_link_up    = link_ready_r;

  // ---------------------------------------------------------------------------
  // Receive and credit check
  // ---------------------------------------------------------------------------
  logic                transfer;
  logic                beat_vc;
  logic                beat_header;
  logic [CREDIT_W-1:0] credit_r     [NUM_VCS];
  logic [CREDIT_W-1:0] credit_nxt   [NUM_VCS];
  logic [ NUM_VCS-1:0] accept;
  logic [ NUM_VCS-1:0] pop;
  logic [ NUM_VCS-1:0] credit_out_r;
  logic                no_credit_r;

  logic                rx_valid_r;
  logic                rx_header_r;
  logic [  BEAT_W-1:0] rx_data_r;
  logic [  KEEP_W-1:0] rx_keep_r;
  logic                rx_last_r;
  logic                rx_vc_r;
  logic                rx_poison_r;

  assign transfer    = i_rx_tvalid && link_ready_r;
  assign beat_vc     = i_rx_tuser.vc;
  assign beat_header = !in_packet_r[beat_vc];

  // A packet still open when the link drops is cut, and its head closes it early
  always_comb begin
    in_packet_wire = in_packet_r;
    accept         = '0;
    if (transfer) begin
      in_packet_wire[beat_vc] = !i_rx_tlast;
      accept[beat_vc]         = (credit_r[beat_vc] != '0);
    end
    in_packet_nxt = (link_ready_r && !i_enable) ? '0 : in_packet_wire;
  end

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      credit_nxt[vc] = credit_r[vc] - CREDIT_W'(accept[vc]) + CREDIT_W'(credit_out_r[vc]);
      if (link_rise) begin
        credit_nxt[vc] = allotment(vc);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_ready_r <= 1'b0;
      in_packet_r  <= '0;
      cut_r        <= '0;
      credit_out_r <= '0;
      no_credit_r  <= 1'b0;
      rx_valid_r   <= 1'b0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credit_r[vc] <= '0;
      end
    end else begin
      link_ready_r <= link_ready_nxt;
      in_packet_r  <= in_packet_nxt;
      cut_r        <= cut_nxt;
      credit_out_r <= pop & {NUM_VCS{link_ready_nxt}};
      no_credit_r  <= transfer && !(|accept);
      rx_valid_r   <= |accept;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credit_r[vc] <= credit_nxt[vc];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rx_header_r <= beat_header;
    rx_data_r   <= i_rx_tdata;
    rx_keep_r   <= i_rx_tkeep;
    rx_last_r   <= i_rx_tlast;
    rx_vc_r     <= i_rx_tuser.vc;
    rx_poison_r <= i_rx_tuser.poison;
  end

  assign o_rx_credit = credit_out_r;

  // ---------------------------------------------------------------------------
  // Virtual channels
  // ---------------------------------------------------------------------------
  logic      [NUM_VCS-1:0]              event_valid;
  logic      [NUM_VCS-1:0]              event_ready;
  kin_drop_e                            event_reason[NUM_VCS];
  logic      [NUM_VCS-1:0]              event_late;
  logic      [NUM_VCS-1:0][ENTRY_W-1:0] event_entry;
  logic      [NUM_VCS-1:0]              final_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The contribution VC never carries a parent's result
  logic      [NUM_VCS-1:0][ENTRY_W-1:0] final_entry;
  // verilator lint_on UNUSEDSIGNAL

  // The contribution VC's landing registers fill the contribution half of the
  // exported array and the first places of the result half, and the result
  // VC's take the rest.
  localparam int EXPORTED = NUM_VCS * LAND_SLOTS;

  kin_landing_t [EXPORTED-1:0] landing_flat;
  kin_landing_t [CONTRIB_LAND_SLOTS-1:0] contrib_landing;
  kin_landing_t [RESULT_LAND_SLOTS-1:0] result_landing;

  assign landing_flat = {result_landing, contrib_landing};

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_export
    for (genvar slot = 0; slot < LAND_SLOTS; slot++) begin : g_slot
      assign o_landing[vc][slot] = landing_flat[vc*LAND_SLOTS+slot];
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    localparam int SLOTS = (vc == int'(VC_CONTRIB)) ? CONTRIB_LAND_SLOTS : RESULT_LAND_SLOTS;

    kin_landing_t [SLOTS-1:0] landing;

    if (vc == int'(VC_CONTRIB)) begin : g_contrib
      assign contrib_landing = landing;
    end else begin : g_result
      assign result_landing = landing;
    end

    kin_ingress_vc #(
        .PORT (PORT),
        .VC   (vc),
        .DEPTH((vc == int'(VC_CONTRIB)) ? CONTRIB_FIFO_DEPTH : RESULT_FIFO_DEPTH),
        .SLOTS(SLOTS)
    ) u_vc (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_beat_valid   (rx_valid_r && (rx_vc_r == 1'(vc))),
        .i_beat_header  (rx_header_r),
        .i_beat_data    (rx_data_r),
        .i_beat_keep    (rx_keep_r),
        .i_beat_last    (rx_last_r),
        .i_beat_poison  (rx_poison_r),
        .i_wire_header  (accept[vc] && beat_header),
        .i_wire_data    (i_rx_tdata[HDR_W-1:0]),
        .i_wire_keep    (i_rx_tkeep[15:0]),
        .i_wire_last    (i_rx_tlast),
        .i_wire_ext_port(i_rx_tuser.ext_port),
        .i_cut          (cut_r[vc]),
        .o_pop          (pop[vc]),
        .o_idle         (vc_idle[vc]),
        .o_adm_valid    (o_adm_valid[vc]),
        .i_adm_ready    (i_adm_ready[vc]),
        .o_adm_req      (o_adm_req[vc]),
        .i_rsp_valid    (i_rsp_valid[vc]),
        .i_rsp          (i_rsp[vc]),
        .o_wr_valid     (o_wr_valid[vc]),
        .i_wr_ready     (i_wr_ready[vc]),
        .o_wr_beat      (o_wr_beat[vc]),
        .i_landed_valid (i_landed_valid[vc]),
        .i_landed_tag   (i_landed_tag[vc]),
        .o_landing      (landing),
        .i_stop_valid   (i_stop_valid),
        .i_stop_group   (i_stop_group),
        .i_stop_entry   (i_stop_entry),
        .o_event_valid  (event_valid[vc]),
        .i_event_ready  (event_ready[vc]),
        .o_event_reason (event_reason[vc]),
        .o_event_late   (event_late[vc]),
        .o_event_entry  (event_entry[vc]),
        .o_final_valid  (final_valid[vc]),
        .o_final_entry  (final_entry[vc])
    );
  end

  // ---------------------------------------------------------------------------
  // Drop and late events, one per cycle, the two VCs in turn
  // ---------------------------------------------------------------------------
  logic                    turn_r;
  logic                    pick;
  logic                    pick_valid;
  logic                    drop_valid_r;
  kin_drop_e               drop_reason_r;
  logic                    late_valid_r;
  logic      [ENTRY_W-1:0] late_entry_r;

  always_comb begin
    pick = turn_r;
    if (!event_valid[turn_r]) begin
      pick = !turn_r;
    end
    pick_valid = event_valid[pick];
    event_ready = '0;
    event_ready[pick] = pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r       <= 1'b0;
      drop_valid_r <= 1'b0;
      late_valid_r <= 1'b0;
    end else begin
      turn_r       <= pick_valid ? !pick : turn_r;
      drop_valid_r <= pick_valid;
      late_valid_r <= pick_valid && event_late[pick];
    end
  end

  always_ff @(posedge i_clk) begin
    drop_reason_r <= event_reason[pick];
    late_entry_r  <= event_entry[pick];
  end

  always_comb begin
    o_drop[0].valid  = no_credit_r;
    o_drop[0].port   = PORT_W'(PORT);
    o_drop[0].reason = DROP_NO_CREDIT;
    o_drop[1].valid  = drop_valid_r;
    o_drop[1].port   = PORT_W'(PORT);
    o_drop[1].reason = drop_reason_r;
  end

  assign o_late_valid  = late_valid_r;
  assign o_late_entry  = late_entry_r;

  // Only the result VC carries a parent's result
  assign o_final_valid = final_valid[VC_RESULT];
  assign o_final_entry = final_entry[VC_RESULT];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_is_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_tready == o_link_ready);

  a_no_credit_pulse_while_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_link_ready |-> o_rx_credit == '0);

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_credit_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[vc] <= allotment(vc));
  end

  a_no_final_on_contrib :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !final_valid[VC_CONTRIB]);
`endif

  // The final event bound counts at most LAND_SLOTS result landing registers
  if (RESULT_LAND_SLOTS < 1 || RESULT_LAND_SLOTS > LAND_SLOTS) begin : g_split_check
    $error("kin_ingress_port: the result VC needs 1 to LAND_SLOTS landing registers");
  end

endmodule
