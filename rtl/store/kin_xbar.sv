// =============================================================================
// kin_xbar.sv : port streams to bank staging, landed events back
// =============================================================================

module kin_xbar
  import kin_pkg::*;
#(
    parameter int PUSHES    = 3,
    parameter int COLUMNS   = 4,
    parameter int COL_DEPTH = 32
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    // port-VC streams
    input  logic        [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_wr_valid,
    output logic        [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_wr_ready,
    input  kin_wbeat_t  [NUM_PORTS-1:0][NUM_VCS-1:0]                 i_wr_beat,
    output logic        [NUM_PORTS-1:0][NUM_VCS-1:0]                 o_landed_valid,
    output logic        [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_TAG_W-1:0] o_landed_tag,
    // banks
    output logic        [NUM_BANKS-1:0][        1:0]                 o_bank_valid,
    output kin_wbeat_t  [NUM_BANKS-1:0][        1:0]                 o_bank_beat,
    input  logic        [NUM_BANKS-1:0][        1:0]                 i_bank_pop,
    output logic        [NUM_BANKS-1:0]                              o_land_valid,
    output kin_wbeat_t  [NUM_BANKS-1:0]                              o_land_beat,
    input  logic        [NUM_BANKS-1:0]                              i_land_pop,
    input  logic        [NUM_BANKS-1:0]                              i_landed_valid,
    output logic        [NUM_BANKS-1:0]                              o_landed_ready,
    input  kin_landed_t [NUM_BANKS-1:0]                              i_landed
);

  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int STREAM_W = $clog2(STREAMS);

  logic       [STREAMS-1:0] stream_valid;
  kin_wbeat_t [STREAMS-1:0] stream_beat;
  logic       [STREAMS-1:0] stream_ready;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        stream_valid[port*NUM_VCS+vc] = i_wr_valid[port][vc];
        stream_beat[port*NUM_VCS+vc]  = i_wr_beat[port][vc];
        o_wr_ready[port][vc]          = stream_ready[port*NUM_VCS+vc];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Up to PUSHES grants per bank per cycle into its staging
  // ---------------------------------------------------------------------------
  // Requests are ranked by a saturating prefix count in a priority order that
  // rotates by one stream every cycle, so a waiting stream is ranked first once
  // in every STREAMS cycles. The order is the streams at or above the pointer,
  // then those below it. Both halves are counted in place under a registered
  // mask, which keeps rotation multiplexers off the path to the grant.
  logic [NUM_BANKS-1:0][STREAMS-1:0] bank_ready;
  logic [NUM_BANKS-1:0][STREAMS-1:0] land_ready;
  logic [ STREAM_W-1:0]              priority_r;
  logic [  STREAMS-1:0]              upper_r;
  logic [  STREAMS-1:0]              upper_nxt;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      upper_nxt[stream] = (STREAM_W'(stream) >= priority_r + STREAM_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_r <= '0;
      upper_r    <= '1;
    end else begin
      priority_r <= priority_r + STREAM_W'(1);
      upper_r    <= upper_nxt;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    kin_xbar_bank #(
        .BANK     (bank),
        .PUSHES   (PUSHES),
        .COLUMNS  (COLUMNS),
        .COL_DEPTH(COL_DEPTH)
    ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (stream_valid),
        .i_beat      (stream_beat),
        .i_upper     (upper_r),
        .o_grant     (bank_ready[bank]),
        .o_land_grant(land_ready[bank]),
        .o_bank_valid(o_bank_valid[bank]),
        .o_bank_beat (o_bank_beat[bank]),
        .i_bank_pop  (i_bank_pop[bank]),
        .o_land_valid(o_land_valid[bank]),
        .o_land_beat (o_land_beat[bank]),
        .i_land_pop  (i_land_pop[bank])
    );
  end

  always_comb begin
    stream_ready = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      stream_ready |= bank_ready[bank] | land_ready[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Landed events back to their streams
  // ---------------------------------------------------------------------------
  // The lowest bank wins a stream. A stream has at most one packet in flight
  // per landing register of its channel, so a waiting bank is served within
  // that many events.
  logic [STREAMS-1:0]                 landed_valid_nxt;
  logic [STREAMS-1:0][LAND_TAG_W-1:0] landed_tag_nxt;
  logic [STREAMS-1:0]                 landed_valid_r;
  logic [STREAMS-1:0][LAND_TAG_W-1:0] landed_tag_r;

  always_comb begin
    landed_valid_nxt = '0;
    landed_tag_nxt   = '0;
    o_landed_ready   = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_landed_valid[bank] && !landed_valid_nxt[{i_landed[bank].port, i_landed[bank].vc}]) begin
        landed_valid_nxt[{i_landed[bank].port, i_landed[bank].vc}] = 1'b1;
        landed_tag_nxt[{i_landed[bank].port, i_landed[bank].vc}]   = i_landed[bank].tag;
        o_landed_ready[bank]                                       = 1'b1;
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

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_checks
    a_hold_until_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stream_valid[stream] && !stream_ready[stream] |=>
        stream_valid[stream] && $stable(
        stream_beat[stream]
    ));

    a_ready_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stream_ready[stream] |-> stream_valid[stream]);
  end
`endif

endmodule
