// =============================================================================
// kin_ram_tile_1r1w.sv : one fakeregfile macro of a two-port RAM
// =============================================================================

module kin_ram_tile_1r1w #(
    parameter int MACRO  = 0,
    parameter int DEPTH  = 128,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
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

  // Index order matches the macro table in kin_ram_1r1w
  case (MACRO)
    0: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (i_wmask)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (i_wmask)
      );
    end
    2: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .raddr_in (i_raddr),
          .rdata_out(o_rdata),
          .wen_in   (i_we),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (i_wmask)
      );
    end
    default:
    begin : g_none
      $error("kin_ram_tile_1r1w: unknown macro index %0d", MACRO);
    end
  endcase

endmodule
