// =============================================================================
// kin_lane_check.sv : checks of one level of lane operators
// =============================================================================

module kin_lane_check #(
    parameter int NODES        = 4,
    parameter int LANES        = 128,
    parameter int FORMAT_LANES = LANES,
    parameter bit WIDENED      = 1'b0
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    // operator inputs, operands 2n and 2n+1 go to node n
    input logic                                            i_valid,
    input kin_pkg::kin_op_e                                i_opcode,
    input logic                                            i_int,
    input logic             [2*NODES-1:0]                  i_present,
    input logic             [2*NODES-1:0][LANES-1:0][31:0] i_operand,
    // operator outputs
    input logic             [  NODES-1:0][LANES-1:0]       i_out_valid,
    input logic             [  NODES-1:0][LANES-1:0]       i_out_present,
    input logic             [  NODES-1:0][LANES-1:0][31:0] i_y
);

`ifndef SYNTHESIS
  import kin_pkg::*;
  import kin_reduce_pkg::*;

  localparam int LATENCY = LANE_LATENCY;
  localparam logic [31:0] CANON_NAN = 32'h7FC0_0000;

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // ---------------------------------------------------------------------------
  // Operator inputs as they entered
  // ---------------------------------------------------------------------------
  logic    [LATENCY-1:0]                               valid_r;
  logic    [LATENCY-1:0][2*NODES-1:0]                  present_r;
  logic    [LATENCY-1:0]                               int_r;
  kin_op_e [LATENCY-1:0]                               opcode_r;
  logic    [LATENCY-1:0][2*NODES-1:0][LANES-1:0][31:0] operand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    present_r <= {present_r[LATENCY-2:0], i_present};
    int_r     <= {int_r[LATENCY-2:0], i_int};
    opcode_r  <= {opcode_r[LATENCY-2:0], i_opcode};
    operand_r <= {operand_r[LATENCY-2:0], i_operand};
  end

  // ---------------------------------------------------------------------------
  // Every operator of the level
  // ---------------------------------------------------------------------------
  // At full size the lane loop runs past the simulator's unroll limit and stays
  // a loop, so one copy of the checks serves every lane of a node.
  logic bad_valid_latency;
  logic bad_a_in_formats;
  logic bad_b_in_formats;
  logic bad_absent_zero;
  logic bad_pass_a;
  logic bad_pass_b;
  logic bad_nan_canonical;
  logic bad_int_sum;
  logic bad_min_max_operand;
  logic bad_result_in_range;

  always_comb begin
    bad_valid_latency   = 1'b0;
    bad_a_in_formats    = 1'b0;
    bad_b_in_formats    = 1'b0;
    bad_absent_zero     = 1'b0;
    bad_pass_a          = 1'b0;
    bad_pass_b          = 1'b0;
    bad_nan_canonical   = 1'b0;
    bad_int_sum         = 1'b0;
    bad_min_max_operand = 1'b0;
    bad_result_in_range = 1'b0;
    for (int node = 0; node < NODES; node++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        kin_reduce_pkg::kin_formats_t        formats;
        logic                                a_present;
        logic                                b_present;
        logic                                both;
        logic                                is_int;
        logic                                valid;
        logic                         [31:0] a;
        logic                         [31:0] b;
        logic                         [31:0] y;
        logic                                y_nan;

        formats = lane_formats(lane, FORMAT_LANES);

        // Operands as they enter
        if (i_valid && i_present[2*node] && !lane_in_formats(
                formats, WIDENED, i_operand[2*node][lane]
            )) begin
          bad_a_in_formats = 1'b1;
        end
        if (i_valid && i_present[2*node+1] && !lane_in_formats(
                formats, WIDENED, i_operand[2*node+1][lane]
            )) begin
          bad_b_in_formats = 1'b1;
        end

        // Result against the operands it came from
        valid     = i_out_valid[node][lane];
        a_present = present_r[LATENCY-1][2*node];
        b_present = present_r[LATENCY-1][2*node+1];
        both      = a_present && b_present;
        is_int    = formats[DT_INT32] && int_r[LATENCY-1];
        a         = operand_r[LATENCY-1][2*node][lane];
        b         = operand_r[LATENCY-1][2*node+1][lane];
        y         = i_y[node][lane];
        y_nan     = (y[30:23] == 8'hFF) && (y[22:0] != '0);

        if (valid && !valid_r[LATENCY-1]) bad_valid_latency = 1'b1;
        if (valid && !i_out_present[node][lane] && y != '0) bad_absent_zero = 1'b1;
        if (valid && a_present && !b_present && y != a) bad_pass_a = 1'b1;
        if (valid && !a_present && b_present && y != b) bad_pass_b = 1'b1;
        if (valid && both && !is_int && y_nan && y != CANON_NAN) bad_nan_canonical = 1'b1;
        if (valid && both && is_int && opcode_r[LATENCY-1] == OP_SUM && y != a + b) begin
          bad_int_sum = 1'b1;
        end
        if (valid && both && opcode_r[LATENCY-1] != OP_SUM && (is_int || !y_nan) &&
            y != a && y != b) begin
          bad_min_max_operand = 1'b1;
        end
        if (valid && !lane_in_range(formats, y[30:0])) bad_result_in_range = 1'b1;
      end
    end
  end

  a_valid_latency :
  assert property (!bad_valid_latency);

  a_a_in_formats :
  assert property (!bad_a_in_formats);

  a_b_in_formats :
  assert property (!bad_b_in_formats);

  a_absent_zero :
  assert property (!bad_absent_zero);

  a_pass_a :
  assert property (!bad_pass_a);

  a_pass_b :
  assert property (!bad_pass_b);

  a_nan_canonical :
  assert property (!bad_nan_canonical);

  a_int_sum :
  assert property (!bad_int_sum);

  a_min_max_operand :
  assert property (!bad_min_max_operand);

  a_result_in_range :
  assert property (!bad_result_in_range);
`endif

endmodule
