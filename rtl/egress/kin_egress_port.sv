// =============================================================================
// kin_egress_port.sv : VC FIFOs, credits and transmit of one port
// =============================================================================

module kin_egress_port
  import kin_pkg::*;
  import kin_egress_pkg::*;
#(
    parameter int PORT       = 0,
    parameter int FIFO_DEPTH = PORT_FIFO_DEPTH
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic                         i_link_ready,
    // lane beats, one lane per VC
    input  logic           [NUM_VCS-1:0] i_push,
    output logic           [NUM_VCS-1:0] o_ready,
    input  kin_lane_beat_t [NUM_VCS-1:0] i_beat,
    // AXI4-Stream transmit
    output logic                         o_tx_tvalid,
    input  logic                         i_tx_tready,
    output logic           [ BEAT_W-1:0] o_tx_tdata,
    output logic           [ KEEP_W-1:0] o_tx_tkeep,
    output logic                         o_tx_tlast,
    output kin_tuser_t                   o_tx_tuser,
    input  logic           [NUM_VCS-1:0] i_tx_credit,
    output logic           [NUM_VCS-1:0] o_tx_packet
);

  localparam int PORT_IDX_W = $clog2(NUM_PORTS);

  // ---------------------------------------------------------------------------
  // VC FIFOs
  // ---------------------------------------------------------------------------
  kin_tx_beat_t [NUM_VCS-1:0] fifo_in;
  kin_tx_beat_t [NUM_VCS-1:0] fifo_head;
  logic         [NUM_VCS-1:0] fifo_ready;
  logic         [NUM_VCS-1:0] fifo_valid;
  logic         [NUM_VCS-1:0] fifo_pop;
  logic         [NUM_VCS-1:0] head_valid;
  kin_tx_beat_t [NUM_VCS-1:0] head_beat;
  logic         [NUM_VCS-1:0] consumed;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    always_comb begin
      fifo_in[vc].tuser.poison   = 1'b0;
      fifo_in[vc].tuser.ext_port = i_beat[vc].ext_port[PORT];
      fifo_in[vc].tuser.vc       = 1'(vc);
      fifo_in[vc].last           = i_beat[vc].last;
      fifo_in[vc].keep           = i_beat[vc].keep;
      fifo_in[vc].data           = i_beat[vc].data;
      if (i_beat[vc].header) begin
        fifo_in[vc].data[HDR_CHILD_LSB+:CHILD_W] = i_beat[vc].child[PORT];
      end
    end

    // Push room comes from the ready output, so the count is left open
    /* verilator lint_off PINCONNECTEMPTY */
    kin_fifo #(
        .WIDTH($bits(kin_tx_beat_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_push[vc] && !(consumed[vc] && !fifo_valid[vc])),
        .o_ready(fifo_ready[vc]),
        .i_data (fifo_in[vc]),
        .o_valid(fifo_valid[vc]),
        .i_ready(fifo_pop[vc]),
        .o_data (fifo_head[vc]),
        .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // A beat pushed into an empty FIFO can leave in the same cycle
    assign head_valid[vc] = fifo_valid[vc] || i_push[vc];
    assign head_beat[vc]  = fifo_valid[vc] ? fifo_head[vc] : fifo_in[vc];
  end

  // A result header with payload is taken only into an empty FIFO, so that a
  // port that gave a beat to a contribution drains before its next round
  // starts. A FIFO that fills inside a packet would stall the round on every
  // port.
  logic payload_header;

  assign payload_header = i_beat[VC_RESULT].header && !i_beat[VC_RESULT].last;

  always_comb begin
    o_ready = fifo_ready;
    if (payload_header && fifo_valid[VC_RESULT]) begin
      o_ready[VC_RESULT] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_r;
  logic [NUM_VCS-1:0]               spend;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (!i_link_ready) begin
          credit_r[vc] <= '0;
        end else begin
          credit_r[vc] <= credit_r[vc] + CREDIT_W'(i_tx_credit[vc]) - CREDIT_W'(spend[vc]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discard while the link is down
  // ---------------------------------------------------------------------------
  // While link-ready is low the switch core abandons unfinished packets, so
  // beats are popped and dropped, and after it rises the rest of a cut packet
  // is dropped too. Jobs then run to the end and the lanes never stall.
  logic [NUM_VCS-1:0] open_r;
  logic [NUM_VCS-1:0] open_nxt;
  logic [NUM_VCS-1:0] cut_r;
  logic [NUM_VCS-1:0] discard;

  assign discard = {NUM_VCS{!i_link_ready}} | cut_r;

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      open_nxt[vc] = consumed[vc] ? !head_beat[vc].last : open_r[vc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      cut_r  <= '0;
    end else begin
      open_r <= open_nxt;
      cut_r  <= discard & open_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat choice
  // ---------------------------------------------------------------------------
  // An open result packet keeps the port whenever it has a beat and a credit,
  // because a multicast round moves on all of its ports together and a
  // contribution beat inside it would stall every one of them. Otherwise the
  // VCs take turns, so a contribution goes between two result packets.
  logic                       tvalid_r;
  kin_tx_beat_t               out_r;
  logic                       last_vc_r;
  logic         [NUM_VCS-1:0] eligible;
  logic                       out_free;
  logic                       load;
  logic                       load_vc;
  logic                       result_open;
  logic                       tx_valid;
  logic                       sent;

  // tvalid is masked while the link is down or the engine is disabled. A held
  // beat is cleared when the link drops and comes back if only enable dropped.
  assign tx_valid = tvalid_r && i_link_ready && i_enable;
  assign sent = tx_valid && i_tx_tready;

  // The engine's link-ready output falls with the reset input, so tvalid does
  // too. The gate is kept at the output, because the port's registers are reset
  // at the same edge.
  assign o_tx_tvalid = tx_valid && i_rst_n;
  assign out_free = !tvalid_r || sent;

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      eligible[vc] = head_valid[vc] && !discard[vc] && (credit_r[vc] != '0) && i_enable;
    end
  end

  assign result_open = open_r[VC_RESULT];
  assign load = out_free && (eligible != '0);
  assign load_vc = (eligible == '1) ? (result_open || !last_vc_r) : eligible[VC_RESULT];

  always_comb begin
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      spend[vc]    = load && (load_vc == 1'(vc));
      consumed[vc] = spend[vc] || (discard[vc] && head_valid[vc]);
      fifo_pop[vc] = consumed[vc] && fifo_valid[vc];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r  <= 1'b0;
      last_vc_r <= 1'b0;
    end else begin
      if (!i_link_ready) begin
        tvalid_r <= 1'b0;
      end else if (load) begin
        tvalid_r <= 1'b1;
      end else if (sent) begin
        tvalid_r <= 1'b0;
      end
      if (load) begin
        last_vc_r <= load_vc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_r <= head_beat[load_vc];
    end
  end

  assign o_tx_tdata = out_r.data;
  assign o_tx_tkeep = out_r.keep;
  assign o_tx_tlast = out_r.last;
  assign o_tx_tuser = out_r.tuser;

  // ---------------------------------------------------------------------------
  // Packet count
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tx_packet <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        o_tx_packet[vc] <= sent && out_r.last && (out_r.tuser.vc == 1'(vc));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_port_index :
  assert property (@(posedge i_clk) PORT >= 0 && PORT < NUM_PORTS && PORT_IDX_W > 0);

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_check
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[vc] |-> o_ready[vc]);

    a_spend_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spend[vc] |-> credit_r[vc] != '0);

    a_credit_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_link_ready && i_tx_credit[vc] && !spend[vc] |-> credit_r[vc] != '1);

    a_no_credit_link_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_ready |=> credit_r[vc] == '0);
  end

  a_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_tvalid && !i_tx_tready |=> !i_link_ready || !i_enable || o_tx_tvalid && $stable(
      out_r
  ));

  a_silent_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_ready |=> !tvalid_r);

  a_silent_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_link_ready && i_enable) |-> !o_tx_tvalid);

  a_load_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> i_enable && i_link_ready);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(spend));

  a_header_behind_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push[VC_RESULT] && i_beat[VC_RESULT].header && !i_beat[VC_RESULT].last |->
      !fifo_valid[VC_RESULT]);

  // Result packet on the bus, from its header sent to its last beat sent
  logic bus_result_open_r;
  logic bus_result_open_nxt;
  logic result_offered;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_ready) begin
      bus_result_open_r <= 1'b0;
    end else begin
      bus_result_open_r <= bus_result_open_nxt;
    end
  end

  always_comb begin
    bus_result_open_nxt = bus_result_open_r;
    if (o_tx_tvalid && i_tx_tready && o_tx_tuser.vc == 1'(VC_RESULT)) begin
      bus_result_open_nxt = !o_tx_tlast;
    end
  end

  assign result_offered = (fifo_valid[VC_RESULT] || i_push[VC_RESULT]) &&
      (credit_r[VC_RESULT] != '0) && i_link_ready && i_enable;

  // Inside the packet the next beat loaded is a result beat whenever the
  // result channel has one and a credit
  a_result_keeps_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bus_result_open_nxt && result_offered && (!tvalid_r || o_tx_tvalid && i_tx_tready) |=>
      tvalid_r && out_r.tuser.vc == 1'(VC_RESULT));
`endif

endmodule
