// =============================================================================
// kin_xbar.sv : port streams to bank staging, landed events back
// =============================================================================

module kin_xbar
  import kin_pkg::*;
#(
    parameter int STAGE_DEPTH = 8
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
    input  logic        [NUM_BANKS-1:0]                              i_landed_valid,
    output logic        [NUM_BANKS-1:0]                              o_landed_ready,
    input  kin_landed_t [NUM_BANKS-1:0]                              i_landed
);

  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int STREAM_W = $clog2(STREAMS);
  localparam int ROOM_W = $clog2(STAGE_DEPTH + 1);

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
  // Two grants per bank per cycle into its staging
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][STREAMS-1:0] bank_ready;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic       [ STREAMS-1:0] request;
    logic       [ STREAMS-1:0] request_second;
    logic                      first_valid;
    logic       [ STREAMS-1:0] first_grant;
    logic       [STREAM_W-1:0] first_index;
    logic                      second_valid;
    logic       [ STREAMS-1:0] second_grant;
    logic       [STREAM_W-1:0] second_index;
    logic                      first_take;
    logic                      second_take;
    logic       [  ROOM_W-1:0] room;
    logic       [         1:0] push;
    kin_wbeat_t [         1:0] push_beat;

    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        request[stream] = stream_valid[stream] && (stream_beat[stream].bank == BANK_W'(bank));
      end
    end

    kin_rr_arb #(
        .N(STREAMS)
    ) u_first (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (request),
        .i_take (first_take),
        .o_valid(first_valid),
        .o_grant(first_grant),
        .o_index(first_index)
    );

    assign request_second = request & ~first_grant;

    kin_rr_arb #(
        .N(STREAMS)
    ) u_second (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (request_second),
        .i_take (second_take),
        .o_valid(second_valid),
        .o_grant(second_grant),
        .o_index(second_index)
    );

    assign first_take       = first_valid && (room != '0);
    assign second_take      = second_valid && first_take && (room >= ROOM_W'(2));

    assign push             = {second_take, first_take};
    assign push_beat[0]     = stream_beat[first_index];
    assign push_beat[1]     = stream_beat[second_index];

    assign bank_ready[bank] = (first_take ? first_grant : '0) | (second_take ? second_grant : '0);

    kin_xbar_stage #(
        .WIDTH($bits(kin_wbeat_t)),
        .DEPTH(STAGE_DEPTH)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (push),
        .i_data (push_beat),
        .o_room (room),
        .o_valid(o_bank_valid[bank]),
        .o_data (o_bank_beat[bank]),
        .i_pop  (i_bank_pop[bank]),
        .o_count()
    );
  end

  always_comb begin
    stream_ready = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      stream_ready |= bank_ready[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Landed events back to their streams
  // ---------------------------------------------------------------------------
  // The lowest bank wins a stream. A stream has at most LAND_SLOTS packets in
  // flight, so a waiting bank is served within that many events.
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
