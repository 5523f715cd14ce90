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
  localparam int CAPACITY = COLUMNS * COL_DEPTH;
  localparam int ROOM_W = $clog2(CAPACITY + 1);
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int RANK_W = $clog2(PUSHES + 1);
  localparam int SPANS = $clog2(STREAMS);
  localparam int LAND_DEPTH = 3;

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

  function automatic logic [RANK_W-1:0] add_saturated(input logic [RANK_W-1:0] left,
                                                      input logic [RANK_W-1:0] right);
    logic [RANK_W:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    return (sum > (RANK_W + 1)'(PUSHES)) ? RANK_W'(PUSHES) : RANK_W'(sum);
  endfunction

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

  function automatic logic [STREAMS-1:0][RANK_W-1:0] prefix_count(input logic [STREAMS-1:0] bits);
    logic [STREAMS-1:0][RANK_W-1:0] level;
    for (int position = 0; position < STREAMS; position++) begin
      level[position] = RANK_W'(bits[position]);
    end
    for (int span = 0; span < SPANS; span++) begin
      for (int position = STREAMS - 1; position >= (1 << span); position--) begin
        level[position] = add_saturated(level[position], level[position-(1<<span)]);
      end
    end
    return level;
  endfunction

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic       [ STREAMS-1:0]              request;
    logic       [ STREAMS-1:0][ RANK_W-1:0] upper_prefix;
    logic       [ STREAMS-1:0][ RANK_W-1:0] lower_prefix;
    logic       [  RANK_W-1:0]              total;
    logic       [ STREAMS-1:0][ RANK_W-1:0] rank;
    logic       [ STREAMS-1:0]              grant;
    logic       [  RANK_W-1:0]              limit;
    logic       [  RANK_W-1:0]              count;
    logic       [  ROOM_W-1:0]              room;
    logic       [COLUMN_W-1:0]              base;
    logic       [ COLUMNS-1:0][STREAMS-1:0] select;
    kin_wbeat_t [ COLUMNS-1:0]              column_beat;

    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        request[stream] = stream_valid[stream] && (stream_beat[stream].bank == BANK_W'(bank)) &&
            !stream_beat[stream].overwrite;
      end
    end

    // Ranks: the upper half first, then the lower half behind its total
    assign upper_prefix = prefix_count(request & upper_r);
    assign lower_prefix = prefix_count(request & ~upper_r);
    assign total = add_saturated(upper_prefix[STREAMS-1], lower_prefix[STREAMS-1]);

    always_comb begin
      rank[0] = upper_r[0] ? '0 : upper_prefix[STREAMS-1];
      for (int stream = 1; stream < STREAMS; stream++) begin
        rank[stream] = upper_r[stream] ? upper_prefix[stream-1] :
            add_saturated(upper_prefix[STREAMS-1], lower_prefix[stream-1]);
      end
    end

    assign limit = (room >= ROOM_W'(PUSHES)) ? RANK_W'(PUSHES) : RANK_W'(room);
    assign count = (total < limit) ? total : limit;

    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        grant[stream] = request[stream] && (rank[stream] < limit);
      end
    end

    // Column of each granted beat, and the column multiplexers
    always_comb begin
      for (int column = 0; column < COLUMNS; column++) begin
        for (int stream = 0; stream < STREAMS; stream++) begin
          select[column][stream] = grant[stream] &&
              ((int'(base) + int'(rank[stream])) % COLUMNS == column);
        end
      end
    end

    always_comb begin
      for (int column = 0; column < COLUMNS; column++) begin
        column_beat[column] = '0;
        for (int stream = 0; stream < STREAMS; stream++) begin
          column_beat[column] |= select[column][stream] ? stream_beat[stream] : '0;
        end
      end
    end

    assign bank_ready[bank] = grant;

    kin_xbar_stage #(
        .WIDTH    ($bits(kin_wbeat_t)),
        .PUSHES   (PUSHES),
        .COLUMNS  (COLUMNS),
        .COL_DEPTH(COL_DEPTH)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .o_base (base),
        .o_room (room),
        .i_count(count),
        .i_data (column_beat),
        .o_valid(o_bank_valid[bank]),
        .o_data (o_bank_beat[bank]),
        .i_pop  (i_bank_pop[bank]),
        .o_count()
    );

    // -------------------------------------------------------------------------
    // Parent's results, one stream per cycle into their own staging
    // -------------------------------------------------------------------------
    logic [     STREAMS-1:0] land_request;
    logic                    land_any;
    logic [     STREAMS-1:0] land_grant;
    logic [    STREAM_W-1:0] land_index;
    logic                    land_room;
    logic                    land_take;

    always_comb begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        land_request[stream] = stream_valid[stream] &&
            (stream_beat[stream].bank == BANK_W'(bank)) && stream_beat[stream].overwrite;
      end
    end

    kin_rr_arb #(
        .N(STREAMS)
    ) u_land_arb (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (land_request),
        .i_take (land_take),
        .o_valid(land_any),
        .o_grant(land_grant),
        .o_index(land_index)
    );

    assign land_take        = land_any && land_room;
    assign land_ready[bank] = land_take ? land_grant : '0;

    kin_fifo #(
        .WIDTH($bits(kin_wbeat_t)),
        .DEPTH(LAND_DEPTH)
    ) u_land (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(land_take),
        .o_ready(land_room),
        .i_data (stream_beat[land_index]),
        .o_valid(o_land_valid[bank]),
        .i_ready(i_land_pop[bank]),
        .o_data (o_land_beat[bank]),
        .o_count()
    );


`ifndef SYNTHESIS
    a_grants_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(grant) == int'(count));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column_checks
      a_one_beat_per_column :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(select[column]) <= 1);
    end
`endif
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
