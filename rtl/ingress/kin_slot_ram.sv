// =============================================================================
// kin_slot_ram.sv : account counter RAMs with write history
// =============================================================================

module kin_slot_ram #(
    parameter int COUNTERS = 3,
    parameter int BANKS    = 8,
    parameter int COPIES   = 3,
    parameter int ROWS     = 256,
    parameter int WIDTH    = 44,
    parameter int ADDR_W   = $clog2(ROWS)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    // one read port per copy, one write port shared by the copies
    input  logic [COUNTERS-1:0][BANKS-1:0][COPIES-1:0]             i_re,
    input  logic [COUNTERS-1:0][BANKS-1:0][COPIES-1:0][ADDR_W-1:0] i_raddr,
    output logic [COUNTERS-1:0][BANKS-1:0][COPIES-1:0][ WIDTH-1:0] o_rdata,
    input  logic [COUNTERS-1:0][BANKS-1:0]                         i_we,
    input  logic [COUNTERS-1:0][BANKS-1:0][ADDR_W-1:0]             i_waddr,
    input  logic [COUNTERS-1:0][BANKS-1:0][ WIDTH-1:0]             i_wdata,
    // write of the previous cycle
    output logic [COUNTERS-1:0][BANKS-1:0]                         o_last_we,
    output logic [COUNTERS-1:0][BANKS-1:0][ADDR_W-1:0]             o_last_addr,
    output logic [COUNTERS-1:0][BANKS-1:0][ WIDTH-1:0]             o_last_data
);

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
        kin_ram_1r1w #(
            .DEPTH(ROWS),
            .WIDTH(WIDTH)
        ) u_ram (
            .i_clk  (i_clk),
            .i_re   (i_re[counter][bank][copy]),
            .i_raddr(i_raddr[counter][bank][copy]),
            .o_rdata(o_rdata[counter][bank][copy]),
            .i_we   (i_we[counter][bank]),
            .i_waddr(i_waddr[counter][bank]),
            .i_wdata(i_wdata[counter][bank]),
            .i_wmask('1)
        );
      end
    end
  end

  // Readers in the write cycle and the cycle after take the data from here,
  // because a read beside a write of the same row returns undefined data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_last_we <= '0;
    end else begin
      o_last_we <= i_we;
    end
  end

  always_ff @(posedge i_clk) begin
    o_last_addr <= i_waddr;
    o_last_data <= i_wdata;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_we));
`endif

endmodule
