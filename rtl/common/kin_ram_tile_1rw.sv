// =============================================================================
// kin_ram_tile_1rw.sv : one fakeram7 macro of a single-port RAM
// =============================================================================

module kin_ram_tile_1rw #(
    parameter int MACRO  = 0,
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 256,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Index order matches the macro table in kin_ram_1rw
  case (MACRO)
    0: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    1: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    2: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    3: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    4: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    5: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    6: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    7: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    8: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_none
      $error("kin_ram_tile_1rw: unknown macro index %0d", MACRO);
    end
  endcase

endmodule
