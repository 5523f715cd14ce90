// =============================================================================
// kin_tree.sv : eight-input reduction tree in fixed order
// =============================================================================

module kin_tree #(
    parameter int LANES = 128
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_valid,
    input  kin_pkg::kin_op_e                              i_opcode,
    input  logic                                          i_int,
    input  logic             [      7:0]                  i_present,
    input  logic             [      7:0][LANES-1:0][31:0] i_operand,
    output logic                                          o_valid,
    output logic                                          o_present,
    output logic             [LANES-1:0][     31:0]       o_lane
);

  import kin_pkg::*;
  import kin_reduce_pkg::*;

  localparam int OP_LATENCY = LANE_LATENCY;

  // ---------------------------------------------------------------------------
  // Level control
  // ---------------------------------------------------------------------------
  // Opcode and type follow each pass down the tree
  logic    [TREE_LATENCY-1:0] valid_r;
  kin_op_e [TREE_LATENCY-1:0] opcode_r;
  logic    [TREE_LATENCY-1:0] int_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[TREE_LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    opcode_r <= {opcode_r[TREE_LATENCY-2:0], i_opcode};
    int_r    <= {int_r[TREE_LATENCY-2:0], i_int};
  end

  // ---------------------------------------------------------------------------
  // Nodes
  // ---------------------------------------------------------------------------
  logic [      3:0][LANES-1:0][31:0] level1;
  logic [      1:0][LANES-1:0][31:0] level2;
  logic [      3:0][LANES-1:0]       level1_valid;
  logic [      3:0][LANES-1:0]       level1_present;
  logic [      1:0][LANES-1:0]       level2_valid;
  logic [      1:0][LANES-1:0]       level2_present;
  logic [LANES-1:0]                  level3_valid;
  logic [LANES-1:0]                  level3_present;

  // Level 1: (c0+c1) (c2+c3) (c4+c5) (c6+c7)
  for (genvar node = 0; node < 4; node++) begin : g_level1
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      kin_lane_op #(
          .FORMATS(lane_formats(lane, LANES)),
          .WIDENED(1'b1)
      ) u_op (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_valid    (i_valid),
          .i_opcode   (i_opcode),
          .i_int      (i_int),
          .i_a_present(i_present[2*node]),
          .i_b_present(i_present[2*node+1]),
          .i_a        (i_operand[2*node][lane]),
          .i_b        (i_operand[2*node+1][lane]),
          .o_valid    (level1_valid[node][lane]),
          .o_present  (level1_present[node][lane]),
          .o_y        (level1[node][lane])
      );
    end
  end

  // Level 2: left and right halves
  for (genvar node = 0; node < 2; node++) begin : g_level2
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      kin_lane_op #(
          .FORMATS(lane_formats(lane, LANES)),
          .WIDENED(1'b0)
      ) u_op (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_valid    (valid_r[OP_LATENCY-1]),
          .i_opcode   (opcode_r[OP_LATENCY-1]),
          .i_int      (int_r[OP_LATENCY-1]),
          .i_a_present(level1_present[2*node][0]),
          .i_b_present(level1_present[2*node+1][0]),
          .i_a        (level1[2*node][lane]),
          .i_b        (level1[2*node+1][lane]),
          .o_valid    (level2_valid[node][lane]),
          .o_present  (level2_present[node][lane]),
          .o_y        (level2[node][lane])
      );
    end
  end

  // Level 3: root
  for (genvar lane = 0; lane < LANES; lane++) begin : g_level3
    kin_lane_op #(
        .FORMATS(lane_formats(lane, LANES)),
        .WIDENED(1'b0)
    ) u_op (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (valid_r[2*OP_LATENCY-1]),
        .i_opcode   (opcode_r[2*OP_LATENCY-1]),
        .i_int      (int_r[2*OP_LATENCY-1]),
        .i_a_present(level2_present[0][0]),
        .i_b_present(level2_present[1][0]),
        .i_a        (level2[0][lane]),
        .i_b        (level2[1][lane]),
        .o_valid    (level3_valid[lane]),
        .o_present  (level3_present[lane]),
        .o_y        (o_lane[lane])
    );
  end

  assign o_valid   = valid_r[TREE_LATENCY-1];
  assign o_present = level3_present[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic level1_agree;
  logic level2_agree;
  logic level3_agree;

  always_comb begin
    level1_agree = 1'b1;
    level2_agree = 1'b1;
    for (int node = 0; node < 4; node++) begin
      level1_agree &= level1_valid[node] == {LANES{valid_r[OP_LATENCY-1]}};
      level1_agree &= level1_present[node] == {LANES{level1_present[node][0]}};
    end
    for (int node = 0; node < 2; node++) begin
      level2_agree &= level2_valid[node] == {LANES{valid_r[2*OP_LATENCY-1]}};
      level2_agree &= level2_present[node] == {LANES{level2_present[node][0]}};
    end
    level3_agree = (level3_valid == {LANES{o_valid}}) && (level3_present == {LANES{o_present}});
  end

  a_lanes_agree :
  assert property (level1_agree && level2_agree && level3_agree);

  logic [TREE_LATENCY-1:0] check_present_r;

  always_ff @(posedge i_clk) begin
    check_present_r <= {check_present_r[TREE_LATENCY-2:0], |i_present};
  end

  a_root_present :
  assert property (o_valid |-> o_present == check_present_r[TREE_LATENCY-1]);

  // Operator checks, one level at a time
  kin_lane_check #(
      .NODES  (4),
      .LANES  (LANES),
      .WIDENED(1'b1)
  ) u_check1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_opcode     (i_opcode),
      .i_int        (i_int),
      .i_present    (i_present),
      .i_operand    (i_operand),
      .i_out_valid  (level1_valid),
      .i_out_present(level1_present),
      .i_y          (level1)
  );

  kin_lane_check #(
      .NODES(2),
      .LANES(LANES)
  ) u_check2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[OP_LATENCY-1]),
      .i_opcode(opcode_r[OP_LATENCY-1]),
      .i_int(int_r[OP_LATENCY-1]),
      .i_present({
        level1_present[3][0], level1_present[2][0], level1_present[1][0], level1_present[0][0]
      }),
      .i_operand(level1),
      .i_out_valid(level2_valid),
      .i_out_present(level2_present),
      .i_y(level2)
  );

  kin_lane_check #(
      .NODES(1),
      .LANES(LANES)
  ) u_check3 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r[2*OP_LATENCY-1]),
      .i_opcode     (opcode_r[2*OP_LATENCY-1]),
      .i_int        (int_r[2*OP_LATENCY-1]),
      .i_present    ({level2_present[1][0], level2_present[0][0]}),
      .i_operand    (level2),
      .i_out_valid  (level3_valid),
      .i_out_present(level3_present),
      .i_y          (o_lane)
  );
`endif

endmodule
