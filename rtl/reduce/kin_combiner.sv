// =============================================================================
// kin_combiner.sv : partial combiner over four binary32 partials
// =============================================================================

module kin_combiner #(
    parameter int BEAT_W = 1024,
    parameter int TAG_W  = 32
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_valid,
    output logic                                                 o_ready,
    input  kin_pkg::kin_dtype_e                                  i_dtype,
    input  kin_pkg::kin_op_e                                     i_opcode,
    input  logic                [       3:0]                     i_present,
    input  logic                [       3:0][BEAT_W/8-1:0][31:0] i_partial,
    input  logic                [       7:0]                     i_bytes,
    input  logic                [ TAG_W-1:0]                     i_tag,
    output logic                                                 o_valid,
    output logic                [BEAT_W-1:0]                     o_result,
    output logic                [ TAG_W-1:0]                     o_tag
);

  import kin_pkg::*;
  import kin_reduce_pkg::*;

  localparam int LANES = BEAT_W / 8;
  localparam int COLUMNS = LANES / 2;
  localparam int OP_LATENCY = LANE_LATENCY;
  localparam int NODE_STAGES = 2 * OP_LATENCY;

  typedef struct packed {
    logic             upper;
    logic             present;
    kin_op_e          opcode;
    kin_dtype_e       dtype;
    logic [7:0]       bytes;
    logic [TAG_W-1:0] tag;
  } ctrl_t;

  // ---------------------------------------------------------------------------
  // Intake, lower half at once and upper half one cycle later
  // ---------------------------------------------------------------------------
  logic accept;
  logic ready_r;
  logic upper_turn_r;

  assign accept  = i_valid && ready_r;
  assign o_ready = ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      upper_turn_r <= 1'b0;
    end else begin
      ready_r      <= !accept;
      upper_turn_r <= accept;
    end
  end

  logic       [      3:0][COLUMNS-1:0][31:0] upper_r;
  logic       [      3:0]                    present_r;
  kin_op_e                                   opcode_r;
  kin_dtype_e                                dtype_r;
  logic       [      7:0]                    bytes_r;
  logic       [TAG_W-1:0]                    tag_r;

  // Loaded every cycle, because the upper turn always follows the accepting cycle
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 4; p++) begin
      upper_r[p] <= i_partial[p][LANES-1:COLUMNS];
    end
    present_r <= i_present;
    opcode_r  <= i_opcode;
    dtype_r   <= i_dtype;
    bytes_r   <= i_bytes;
    tag_r     <= i_tag;
  end

  logic  [3:0][COLUMNS-1:0][31:0] column_in;
  logic                           valid_in;
  ctrl_t                          ctrl_in;

  assign valid_in = accept || upper_turn_r;

  always_comb begin
    if (upper_turn_r) begin
      column_in = upper_r;
      ctrl_in = '{
          upper: 1'b1,
          present: |present_r,
          opcode: opcode_r,
          dtype: dtype_r,
          bytes: bytes_r,
          tag: tag_r
      };
    end else begin
      for (int p = 0; p < 4; p++) begin
        column_in[p] = i_partial[p][COLUMNS-1:0];
      end
      ctrl_in = '{
          upper: 1'b0,
          present: |i_present,
          opcode: i_opcode,
          dtype: i_dtype,
          bytes: i_bytes,
          tag: i_tag
      };
    end
  end

  logic [3:0] column_present;
  assign column_present = upper_turn_r ? present_r : i_present;

  logic  [NODE_STAGES-1:0] valid_r;
  ctrl_t [NODE_STAGES-1:0] ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[NODE_STAGES-2:0], valid_in};
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r <= {ctrl_r[NODE_STAGES-2:0], ctrl_in};
  end

  // ---------------------------------------------------------------------------
  // Nodes: (P0+P1) (P2+P3), then their sum
  // ---------------------------------------------------------------------------
  logic [        1:0][COLUMNS-1:0][31:0] level1;
  logic [        1:0][COLUMNS-1:0]       level1_valid;
  logic [        1:0][COLUMNS-1:0]       level1_present;
  logic [COLUMNS-1:0][       31:0]       level2;
  logic [COLUMNS-1:0]                    level2_valid;
  logic [COLUMNS-1:0]                    level2_present;

  for (genvar node = 0; node < 2; node++) begin : g_level1
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      kin_lane_op #(
          .FORMATS(lane_formats(column, LANES)),
          .WIDENED(1'b0)
      ) u_op (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_valid    (valid_in),
          .i_opcode   (ctrl_in.opcode),
          .i_int      (ctrl_in.dtype == DT_INT32),
          .i_a_present(column_present[2*node]),
          .i_b_present(column_present[2*node+1]),
          .i_a        (column_in[2*node][column]),
          .i_b        (column_in[2*node+1][column]),
          .o_valid    (level1_valid[node][column]),
          .o_present  (level1_present[node][column]),
          .o_y        (level1[node][column])
      );
    end
  end

  for (genvar column = 0; column < COLUMNS; column++) begin : g_level2
    kin_lane_op #(
        .FORMATS(lane_formats(column, LANES)),
        .WIDENED(1'b0)
    ) u_op (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (valid_r[OP_LATENCY-1]),
        .i_opcode   (ctrl_r[OP_LATENCY-1].opcode),
        .i_int      (ctrl_r[OP_LATENCY-1].dtype == DT_INT32),
        .i_a_present(level1_present[0][0]),
        .i_b_present(level1_present[1][0]),
        .i_a        (level1[0][column]),
        .i_b        (level1[1][column]),
        .o_valid    (level2_valid[column]),
        .o_present  (level2_present[column]),
        .o_y        (level2[column])
    );
  end

  // ---------------------------------------------------------------------------
  // Rejoin halves and pack
  // ---------------------------------------------------------------------------
  // The upper half always leaves the root one cycle after its lower half
  logic [COLUMNS-1:0][31:0] lower_r;

  always_ff @(posedge i_clk) begin
    lower_r <= level2;
  end

  kin_pack #(
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_pack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r[NODE_STAGES-1] && ctrl_r[NODE_STAGES-1].upper),
      .i_dtype  (ctrl_r[NODE_STAGES-1].dtype),
      .i_present(ctrl_r[NODE_STAGES-1].present),
      .i_bytes  (ctrl_r[NODE_STAGES-1].bytes),
      .i_tag    (ctrl_r[NODE_STAGES-1].tag),
      .i_lane   ({level2, lower_r}),
      .o_valid  (o_valid),
      .o_tag    (o_tag),
      .o_beat   (o_result)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic mid_valid;
  logic out_valid;
  logic out_upper;
  logic out_present;
  logic columns_agree;

  assign mid_valid   = valid_r[OP_LATENCY-1];
  assign out_valid   = valid_r[NODE_STAGES-1];
  assign out_upper   = ctrl_r[NODE_STAGES-1].upper;
  assign out_present = ctrl_r[NODE_STAGES-1].present;

  always_comb begin
    columns_agree = (level2_valid == {COLUMNS{out_valid}}) &&
                    (level2_present == {COLUMNS{level2_present[0]}});
    for (int node = 0; node < 2; node++) begin
      columns_agree &= level1_valid[node] == {COLUMNS{mid_valid}};
      columns_agree &= level1_present[node] == {COLUMNS{level1_present[node][0]}};
    end
  end

  // Reference pipeline for the end-to-end checks
  logic [COMB_LATENCY-1:0]            check_valid_r;
  logic [COMB_LATENCY-1:0][TAG_W-1:0] check_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[COMB_LATENCY-2:0], accept};
    end
    check_tag_r <= {check_tag_r[COMB_LATENCY-2:0], i_tag};
  end

  a_columns_agree :
  assert property (columns_agree);

  a_present_agree :
  assert property (out_valid |-> level2_present[0] == out_present);

  a_ready_after_set :
  assert property (accept |=> !o_ready);

  a_halves_paired :
  assert property (out_valid && !out_upper |=> out_valid && out_upper);

  a_valid_latency :
  assert property (o_valid == check_valid_r[COMB_LATENCY-1]);

  a_tag_aligned :
  assert property (o_valid |-> o_tag == check_tag_r[COMB_LATENCY-1]);

  // Operator checks, one level at a time
  kin_lane_check #(
      .NODES       (2),
      .LANES       (COLUMNS),
      .FORMAT_LANES(LANES)
  ) u_check1 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_in),
      .i_opcode     (ctrl_in.opcode),
      .i_int        (ctrl_in.dtype == DT_INT32),
      .i_present    (column_present),
      .i_operand    (column_in),
      .i_out_valid  (level1_valid),
      .i_out_present(level1_present),
      .i_y          (level1)
  );

  kin_lane_check #(
      .NODES       (1),
      .LANES       (COLUMNS),
      .FORMAT_LANES(LANES)
  ) u_check2 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r[OP_LATENCY-1]),
      .i_opcode     (ctrl_r[OP_LATENCY-1].opcode),
      .i_int        (ctrl_r[OP_LATENCY-1].dtype == DT_INT32),
      .i_present    ({level1_present[1][0], level1_present[0][0]}),
      .i_operand    (level1),
      .i_out_valid  (level2_valid),
      .i_out_present(level2_present),
      .i_y          (level2)
  );
`endif

endmodule
