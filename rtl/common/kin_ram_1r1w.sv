// =============================================================================
// kin_ram_1r1w.sv : one-read one-write RAM wrapper with bit mask
// =============================================================================

module kin_ram_1r1w #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  // A read and a write of one address in the same cycle return undefined read
  // data, so a caller that needs the new value forwards it itself. The model
  // returns X there, which Verilator randomises. No assertion flags it, because
  // callers are allowed to issue such a read and discard the result.

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Arrays above FLOP_BITS are tiled from one fakeregfile shape, the one with
  // the least total macro area. A shape is usable when at most MAX_ROWS macros
  // are stacked in depth and at least half of the macro bits are used.
  localparam int FLOP_BITS = 4096;
  localparam int MAX_ROWS = 64;
  localparam int MACROS = 3;

  function automatic int macro_depth(int index);
    case (index)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int macro_width(int index);
    case (index)
      0, 1:    return 64;
      default: return 46;
    endcase
  endfunction

  // Footprint in units of 0.01 um2, from the macro LEF sizes
  function automatic int macro_area(int index);
    case (index)
      0:       return 28090;
      1:       return 23408;
      default: return 10214;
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
    $error("kin_ram_1r1w: no fakeregfile tiling fits DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------
  // Read data is defined only in the cycle after a read, as at the macro pins,
  // so any other cycle returns X.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
    if (i_re && !(i_we && i_waddr == i_raddr)) begin
      o_rdata <= mem_r[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < DEPTH);

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < DEPTH);

`else
  if (MACRO < 0) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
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

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] read_row_r;
    logic [       PAD_W-1:0] wdata_pad;
    logic [       PAD_W-1:0] wmask_pad;
    logic [       PAD_W-1:0] rdata_row   [ROWS];

    if (ROWS > 1) begin : g_row
      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign read_row    = ROW_W'(i_raddr >> MACRO_ADDR_W);
      assign write_row   = ROW_W'(i_waddr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(i_raddr);
      assign macro_waddr = MACRO_ADDR_W'(i_waddr);
      assign read_row    = '0;
      assign write_row   = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata);
    assign wmask_pad = PAD_W'(i_wmask);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_rows
      for (genvar col = 0; col < COLS; col++) begin : g_cols
        kin_ram_tile_1r1w #(
            .MACRO (MACRO),
            .DEPTH (MACRO_DEPTH),
            .WIDTH (MACRO_WIDTH),
            .ADDR_W(MACRO_ADDR_W)
        ) u_tile (
            .i_clk  (i_clk),
            .i_re   (i_re && (read_row == ROW_W'(row_index))),
            .i_raddr(macro_raddr),
            .o_rdata(rdata_row[row_index][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_we   (i_we && (write_row == ROW_W'(row_index))),
            .i_waddr(macro_waddr),
            .i_wdata(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_wmask(wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Row select is registered with the read, so the mux follows the macros
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = WIDTH'(rdata_row[read_row_r]);
  end
`endif

endmodule
