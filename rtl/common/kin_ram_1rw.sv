// =============================================================================
// kin_ram_1rw.sv : single-port RAM wrapper
// =============================================================================

module kin_ram_1rw #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Arrays above FLOP_BITS are tiled from one fakeram7 shape, the one with the
  // least total macro area. A shape is usable when at most MAX_ROWS macros are
  // stacked in depth and at least half of the macro bits are used.
  localparam int FLOP_BITS = 4096;
  localparam int MAX_ROWS = 64;
  localparam int MACROS = 9;

  function automatic int macro_depth(int index);
    case (index)
      0, 1, 2: return 256;
      4:       return 2048;
      5:       return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0, 3:    return 256;
      1:       return 32;
      2:       return 34;
      4:       return 39;
      5:       return 64;
      6:       return 21;
      7:       return 25;
      default: return 28;
    endcase
  endfunction

  // Footprint in units of 0.01 um2, from the macro LEF sizes
  function automatic int macro_area(int index);
    case (index)
      0:       return 279300;
      1:       return 35112;
      2:       return 37506;
      3:       return 155610;
      4:       return 338698;
      5:       return 36115;
      6:       return 6171;
      7:       return 7866;
      default: return 8778;
    endcase
  endfunction

  function automatic int pick_macro();
    int best_cost = 0;
    int best = -1;
    for (int index = 0; index < MACROS; index++) begin
      int rows = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
      int cols = (WIDTH + macro_width(index) - 1) / macro_width(index);
      int cost = rows * cols * macro_area(index);
      int bits = rows * cols * macro_depth(index) * macro_width(index);
      if (rows <= MAX_ROWS && 2 * DEPTH * WIDTH >= bits && (best < 0 || cost < best_cost)) begin
        best      = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int BITS = DEPTH * WIDTH;
  localparam int MACRO = (BITS > FLOP_BITS) ? pick_macro() : -1;

  if (BITS > FLOP_BITS && MACRO < 0) begin : g_no_fit
    $error("kin_ram_1rw: no fakeram7 tiling fits DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------
  // Read data is defined only in the cycle after a read, as at the macro pins,
  // so any other cycle returns X.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      o_rdata <= mem_r[i_addr];
    end else begin
      o_rdata <= 'x;
    end
  end

  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);

`else
  if (MACRO < 0) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        o_rdata <= mem_r[i_addr];
      end
    end

  end else begin : g_macros
    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    localparam int MACRO_DEPTH = macro_depth(MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_r;
    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] rdata_row  [ROWS];

    if (ROWS > 1) begin : g_row
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row        = ROW_W'(i_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row        = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_rows
      for (genvar col = 0; col < COLS; col++) begin : g_cols
        kin_ram_tile_1rw #(
            .MACRO (MACRO),
            .DEPTH (MACRO_DEPTH),
            .WIDTH (MACRO_WIDTH),
            .ADDR_W(MACRO_ADDR_W)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (i_en && (row == ROW_W'(row_index))),
            .i_we   (i_we),
            .i_addr (macro_addr),
            .i_wdata(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata_row[row_index][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row select is registered with the read, so the mux follows the macros
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = WIDTH'(rdata_row[read_row_r]);
  end
`endif

endmodule
