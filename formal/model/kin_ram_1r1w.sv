// =============================================================================
// kin_ram_1r1w.sv : formal model of the one-read one-write RAM wrapper
// =============================================================================

// Read data is free in every cycle that does not follow a clean read, as the
// simulation model's X, so a proof cannot rely on data the macros do not
// hold. The proofs read this file in place of the wrapper, whose arrays above
// 4,096 bits are macro tiles.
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

  (* anyseq *) logic [WIDTH-1:0] unknown;

  logic [WIDTH-1:0] mem_r  [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic             clean_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
    clean_r <= i_re && !(i_we && i_waddr == i_raddr);
    rdata_r <= mem_r[i_raddr];
  end

  assign o_rdata = clean_r ? rdata_r : unknown;

  a_raddr_range :
  assert property (@(posedge i_clk) !i_re || int'(i_raddr) < DEPTH);

  a_waddr_range :
  assert property (@(posedge i_clk) !i_we || int'(i_waddr) < DEPTH);

endmodule
