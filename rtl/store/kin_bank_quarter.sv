// =============================================================================
// kin_bank_quarter.sv : 256 slots of data and link macros
// =============================================================================

module kin_bank_quarter
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_data_en,
    input  logic               i_data_we,
    input  logic               i_link_en,
    input  logic               i_link_we,
    input  logic [INDEX_W-1:0] i_addr,
    input  logic [ BEAT_W-1:0] i_wdata,
    input  logic [ LINK_W-1:0] i_wlink,
    output logic [ BEAT_W-1:0] o_rdata,
    output logic [ LINK_W-1:0] o_rlink
);

  // Data macros
  kin_ram_1rw #(
      .DEPTH(QUARTER_SLOTS),
      .WIDTH(BEAT_W)
  ) u_data (
      .i_clk  (i_clk),
      .i_en   (i_data_en),
      .i_we   (i_data_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );

  // Link macro, enabled apart from the data so a result write leaves it alone
  kin_ram_1rw #(
      .DEPTH(QUARTER_SLOTS),
      .WIDTH(LINK_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_en   (i_link_en),
      .i_we   (i_link_we),
      .i_addr (i_addr),
      .i_wdata(i_wlink),
      .o_rdata(o_rlink)
  );

endmodule
