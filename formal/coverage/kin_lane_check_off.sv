// =============================================================================
// kin_lane_check_off.sv : empty operator checker for the control coverage build
// =============================================================================

// The RTL checker holds assertions only, which coverage builds leave out, and
// it would check the real operator, which the control build replaces
module kin_lane_check #(
    parameter int NODES        = 4,
    parameter int LANES        = 128,
    parameter int FORMAT_LANES = LANES,
    parameter bit WIDENED      = 1'b0
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_valid,
    input kin_pkg::kin_op_e                                i_opcode,
    input logic                                            i_int,
    input logic             [2*NODES-1:0]                  i_present,
    input logic             [2*NODES-1:0][LANES-1:0][31:0] i_operand,
    input logic             [  NODES-1:0][LANES-1:0]       i_out_valid,
    input logic             [  NODES-1:0][LANES-1:0]       i_out_present,
    input logic             [  NODES-1:0][LANES-1:0][31:0] i_y
);
endmodule
