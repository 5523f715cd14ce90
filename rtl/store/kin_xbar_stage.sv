// =============================================================================
// kin_xbar_stage.sv : payload staging, RAM body and flop head
// =============================================================================

module kin_xbar_stage #(
    parameter int WIDTH     = 8,
    parameter int PUSHES    = 3,
    parameter int COLUMNS   = 4,
    parameter int COL_DEPTH = 32,
    parameter int HEAD      = 8,
    parameter int CAPACITY  = COLUMNS * COL_DEPTH,
    parameter int COUNT_W   = $clog2(CAPACITY + 1),
    parameter int COLUMN_W  = $clog2(COLUMNS),
    parameter int PUSH_W    = $clog2(PUSHES + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // pushes, already placed in their columns
    output logic [COLUMN_W-1:0]            o_base,
    output logic [ COUNT_W-1:0]            o_room,
    input  logic [  PUSH_W-1:0]            i_count,
    input  logic [ COLUMNS-1:0][WIDTH-1:0] i_data,
    // two oldest beats
    output logic [         1:0]            o_valid,
    output logic [         1:0][WIDTH-1:0] o_data,
    input  logic [         1:0]            i_pop,
    output logic [ COUNT_W-1:0]            o_count
);

  localparam int POS_W = $clog2(CAPACITY) + 1;
  localparam int ROW_W = $clog2(COL_DEPTH);
  localparam int HEAD_W = $clog2(HEAD);
  localparam int SETS = HEAD / COLUMNS;
  localparam int SET_W = (SETS > 1) ? $clog2(SETS) : 1;

  if ((1 << COLUMN_W) != COLUMNS || (1 << ROW_W) != COL_DEPTH || (1 << HEAD_W) != HEAD ||
      HEAD < 2 * COLUMNS || PUSHES > COLUMNS || COLUMNS < 2 || HEAD < PUSHES + 2) begin : g_shape_check
    $error("kin_xbar_stage needs power-of-two columns, rows and head, with the head two sets deep");
  end

  // ---------------------------------------------------------------------------
  // Positions
  // ---------------------------------------------------------------------------
  // Beats are numbered in push order. The head holds [rd, held), reads are in
  // flight for [held, fetch), and the body holds [fetch, wr).
  logic [POS_W-1:0] wr_pos_r;
  logic [POS_W-1:0] wr_pos_nxt;
  logic [POS_W-1:0] rd_pos_r;
  logic [POS_W-1:0] rd_pos_nxt;
  logic [POS_W-1:0] held_pos_r;
  logic [POS_W-1:0] held_pos_nxt;
  logic [POS_W-1:0] fetch_pos_r;
  logic [POS_W-1:0] fetch_pos_nxt;
  logic [POS_W-1:0] occupancy;
  logic [POS_W-1:0] held;
  logic [POS_W-1:0] ahead;
  logic [POS_W-1:0] body;
  logic [POS_W-1:0] returning;

  assign occupancy = wr_pos_r - rd_pos_r;
  assign held      = held_pos_r - rd_pos_r;
  assign ahead     = fetch_pos_r - rd_pos_r;
  assign body      = wr_pos_r - fetch_pos_r;
  assign returning = fetch_pos_r - held_pos_r;

  assign o_base    = wr_pos_r[COLUMN_W-1:0];
  assign o_room    = COUNT_W'(CAPACITY) - occupancy;
  assign o_count   = occupancy;

  // ---------------------------------------------------------------------------
  // Bypass, body writes and body reads
  // ---------------------------------------------------------------------------
  // The bypass test leaves room for a full set of pushes, so it does not wait
  // for the crossbar's grant count.
  logic                          bypass;
  logic [ PUSH_W-1:0]            fetches;
  logic [COLUMNS-1:0]            column_push;
  logic [COLUMNS-1:0][POS_W-1:0] column_push_pos;
  logic [COLUMNS-1:0]            column_fetch;
  logic [COLUMNS-1:0][POS_W-1:0] column_fetch_pos;
  logic [COLUMNS-1:0]            return_r;
  logic [COLUMNS-1:0][SET_W-1:0] return_set_r;
  logic [COLUMNS-1:0][WIDTH-1:0] column_rdata;

  assign bypass = (body == '0) && (returning == '0) && (held <= POS_W'(HEAD - PUSHES));

  always_comb begin
    if (body >= POS_W'(2) && ahead <= POS_W'(HEAD - 2)) begin
      fetches = PUSH_W'(2);
    end else if (body != '0 && ahead < POS_W'(HEAD)) begin
      fetches = PUSH_W'(1);
    end else begin
      fetches = '0;
    end
  end

  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      logic [COLUMN_W-1:0] push_offset;
      logic [COLUMN_W-1:0] fetch_offset;
      push_offset              = COLUMN_W'(column) - wr_pos_r[COLUMN_W-1:0];
      fetch_offset             = COLUMN_W'(column) - fetch_pos_r[COLUMN_W-1:0];
      column_push[column]      = int'(push_offset) < int'(i_count);
      column_push_pos[column]  = wr_pos_r + POS_W'(push_offset);
      column_fetch[column]     = int'(fetch_offset) < int'(fetches);
      column_fetch_pos[column] = fetch_pos_r + POS_W'(fetch_offset);
    end
  end

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    kin_ram_1r1w #(
        .DEPTH(COL_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (column_fetch[column]),
        .i_raddr(column_fetch_pos[column][COLUMN_W+:ROW_W]),
        .o_rdata(column_rdata[column]),
        .i_we   (column_push[column] && !bypass),
        .i_waddr(column_push_pos[column][COLUMN_W+:ROW_W]),
        .i_wdata(i_data[column]),
        .i_wmask('1)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_r <= '0;
    end else begin
      return_r <= column_fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int column = 0; column < COLUMNS; column++) begin
      return_set_r[column] <= SET_W'(column_fetch_pos[column][POS_W-1:COLUMN_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  // Entry e holds a beat of column e mod COLUMNS, so it is fed by that column's
  // push or that column's RAM only.
  logic [HEAD-1:0][WIDTH-1:0] head_r;

  always_ff @(posedge i_clk) begin
    for (int column = 0; column < COLUMNS; column++) begin
      for (int set = 0; set < SETS; set++) begin
        if (bypass && column_push[column] &&
            SET_W'(column_push_pos[column][POS_W-1:COLUMN_W]) == SET_W'(set)) begin
          head_r[set*COLUMNS+column] <= i_data[column];
        end else if (return_r[column] && return_set_r[column] == SET_W'(set)) begin
          head_r[set*COLUMNS+column] <= column_rdata[column];
        end
      end
    end
  end

  assign o_valid   = {held >= POS_W'(2), held != '0};
  assign o_data[0] = head_r[rd_pos_r[HEAD_W-1:0]];
  assign o_data[1] = head_r[rd_pos_r[HEAD_W-1:0]+HEAD_W'(1)];

  // ---------------------------------------------------------------------------
  // Position update
  // ---------------------------------------------------------------------------
  always_comb begin
    wr_pos_nxt    = wr_pos_r + POS_W'(i_count);
    rd_pos_nxt    = rd_pos_r + POS_W'(i_pop[0]) + POS_W'(i_pop[1]);
    held_pos_nxt  = held_pos_r + returning + (bypass ? POS_W'(i_count) : '0);
    fetch_pos_nxt = fetch_pos_r + POS_W'(fetches) + (bypass ? POS_W'(i_count) : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pos_r    <= '0;
      rd_pos_r    <= '0;
      held_pos_r  <= '0;
      fetch_pos_r <= '0;
    end else begin
      wr_pos_r    <= wr_pos_nxt;
      rd_pos_r    <= rd_pos_nxt;
      held_pos_r  <= held_pos_nxt;
      fetch_pos_r <= fetch_pos_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_count) <= int'(o_room));

  a_push_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(i_count) <= PUSHES);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop & ~o_valid) == '0);

  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[1] |-> i_pop[0]);

  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(occupancy) <= CAPACITY);

  a_head_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ahead) <= HEAD);

  a_positions_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(held) <= int'(ahead) && int'(ahead) <= int'(occupancy));

  a_returns_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(returning) == $countones(return_r));

  a_bypass_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass |-> wr_pos_r == fetch_pos_r && fetch_pos_r == held_pos_r);
`endif

endmodule
