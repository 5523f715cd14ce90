// =============================================================================
// kin_xbar_bank.sv : grants and staging of one bank
// =============================================================================

module kin_xbar_bank
  import kin_pkg::*;
#(
    parameter int BANK      = 0,
    parameter int PUSHES    = 3,
    parameter int COLUMNS   = 4,
    parameter int COL_DEPTH = 32
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // port-VC streams and the rotating priority
    input  logic       [NUM_PORTS*NUM_VCS-1:0] i_valid,
    input  kin_wbeat_t [NUM_PORTS*NUM_VCS-1:0] i_beat,
    input  logic       [NUM_PORTS*NUM_VCS-1:0] i_upper,
    output logic       [NUM_PORTS*NUM_VCS-1:0] o_grant,
    output logic       [NUM_PORTS*NUM_VCS-1:0] o_land_grant,
    // payload staging to the bank
    output logic       [                  1:0] o_bank_valid,
    output kin_wbeat_t [                  1:0] o_bank_beat,
    input  logic       [                  1:0] i_bank_pop,
    // result staging to the bank
    output logic                               o_land_valid,
    output kin_wbeat_t                         o_land_beat,
    input  logic                               i_land_pop
);

  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int STREAM_W = $clog2(STREAMS);
  localparam int CAPACITY = COLUMNS * COL_DEPTH;
  localparam int ROOM_W = $clog2(CAPACITY + 1);
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int PUSH_COUNT_W = $clog2(PUSHES + 1);
  localparam int SPANS = $clog2(STREAMS);
  localparam int LAND_DEPTH = 3;

  // Counts saturate at PUSHES and are thermometer codes, with bit k set once
  // the count reaches k + 1. A sum is then one AND-OR level and a compare is
  // a mask, which keeps the ranks short on the path to o_grant.
  function automatic logic [PUSHES-1:0] add_saturated(input logic [PUSHES-1:0] left,
                                                      input logic [PUSHES-1:0] right);
    logic [PUSHES-1:0] sum;
    for (int level = 0; level < PUSHES; level++) begin
      sum[level] = left[level] || right[level];
      for (int part = 1; part <= level; part++) begin
        sum[level] = sum[level] || (left[part-1] && right[level-part]);
      end
    end
    return sum;
  endfunction

  function automatic logic [STREAMS-1:0][PUSHES-1:0] prefix_count(input logic [STREAMS-1:0] bits);
    logic [STREAMS-1:0][PUSHES-1:0] level;
    for (int position = 0; position < STREAMS; position++) begin
      level[position] = PUSHES'(bits[position]);
    end
    for (int span = 0; span < SPANS; span++) begin
      for (int position = STREAMS - 1; position >= (1 << span); position--) begin
        level[position] = add_saturated(level[position], level[position-(1<<span)]);
      end
    end
    return level;
  endfunction

  function automatic logic [PUSH_COUNT_W-1:0] count_of(input logic [PUSHES-1:0] code);
    logic [PUSH_COUNT_W-1:0] value;
    value = '0;
    for (int level = 0; level < PUSHES; level++) begin
      if (code[level]) begin
        value = PUSH_COUNT_W'(level + 1);
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Payload grants
  // ---------------------------------------------------------------------------
  logic       [     STREAMS-1:0]              request;
  logic       [     STREAMS-1:0][ PUSHES-1:0] upper_prefix;
  logic       [     STREAMS-1:0][ PUSHES-1:0] lower_prefix;
  logic       [      PUSHES-1:0]              total;
  logic       [     STREAMS-1:0][ PUSHES-1:0] rank;
  logic       [     STREAMS-1:0]              grant;
  logic       [      PUSHES-1:0]              limit;
  logic       [PUSH_COUNT_W-1:0]              count;
  logic       [      ROOM_W-1:0]              room;
  logic       [    COLUMN_W-1:0]              base;
  logic       [     COLUMNS-1:0][STREAMS-1:0] select;
  kin_wbeat_t [     COLUMNS-1:0]              column_beat;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      request[stream] = i_valid[stream] && (i_beat[stream].bank == BANK_W'(BANK)) &&
          !i_beat[stream].overwrite;
    end
  end

  // Ranks: the upper half first, then the lower half behind its total
  assign upper_prefix = prefix_count(request & i_upper);
  assign lower_prefix = prefix_count(request & ~i_upper);
  assign total = add_saturated(upper_prefix[STREAMS-1], lower_prefix[STREAMS-1]);

  always_comb begin
    rank[0] = i_upper[0] ? '0 : upper_prefix[STREAMS-1];
    for (int stream = 1; stream < STREAMS; stream++) begin
      rank[stream] = i_upper[stream] ? upper_prefix[stream-1] :
          add_saturated(upper_prefix[STREAMS-1], lower_prefix[stream-1]);
    end
  end

  // The room comes from the staging's registers, so the limit is settled
  // before the ranks
  always_comb begin
    for (int level = 0; level < PUSHES; level++) begin
      limit[level] = (room >= ROOM_W'(level + 1));
    end
  end

  assign count = count_of(total & limit);

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      grant[stream] = request[stream] && ((limit & ~rank[stream]) != '0);
    end
  end

  // The grants leave through one gate of the reset input, so that no stream is
  // taken in any cycle of a reset and one is taken in the first cycle after
  // it. The staging may push in the first cycle of a reset, and its reset at
  // the same edge drops the push.
  assign o_grant = grant & {STREAMS{i_rst_n}};

  // ---------------------------------------------------------------------------
  // Columns
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        select[column][stream] = grant[stream] &&
            ((int'(base) + int'(count_of(rank[stream]))) % COLUMNS == column);
      end
    end
  end

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    kin_xbar_select u_select (
        .i_select(select[column]),
        .i_beat  (i_beat),
        .o_beat  (column_beat[column])
    );
  end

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
      .o_valid(o_bank_valid),
      .o_data (o_bank_beat),
      .i_pop  (i_bank_pop),
      .o_count()
  );

  // ---------------------------------------------------------------------------
  // Parent's results, one stream per cycle into their own staging
  // ---------------------------------------------------------------------------
  logic       [ STREAMS-1:0] land_request;
  logic                      land_any;
  logic       [ STREAMS-1:0] land_grant;
  logic       [STREAM_W-1:0] land_index;
  logic                      land_room;
  logic                      land_take;
  kin_wbeat_t                land_beat;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      land_request[stream] = i_valid[stream] && (i_beat[stream].bank == BANK_W'(BANK)) &&
          i_beat[stream].overwrite;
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

  assign land_take    = land_any && land_room;
  assign o_land_grant = (land_take && i_rst_n) ? land_grant : '0;

  kin_xbar_select u_land_select (
      .i_select(land_grant),
      .i_beat  (i_beat),
      .o_beat  (land_beat)
  );

  kin_fifo #(
      .WIDTH($bits(kin_wbeat_t)),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(land_take),
      .o_ready(land_room),
      .i_data (land_beat),
      .o_valid(o_land_valid),
      .i_ready(i_land_pop),
      .o_data (o_land_beat),
      .o_count()
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grants_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(grant) == int'(count));

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column_checks
    a_one_beat_per_column :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(select[column]) <= 1);
  end

  a_no_grant_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_grant == '0 && o_land_grant == '0);

  a_total_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (total & (total + PUSHES'(1))) == '0);

  a_land_one_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_any |-> $onehot(
      land_grant
  ) && land_grant[land_index]);
`endif

endmodule
