// =============================================================================
// kin_datapath.sv : unpack, eight-input tree and pack
// =============================================================================

module kin_datapath #(
    parameter int BEAT_W = 1024,
    parameter int TAG_W  = 32
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_valid,
    input  kin_pkg::kin_dtype_e                            i_dtype,
    input  kin_pkg::kin_op_e                               i_opcode,
    input  logic                [         7:0]             i_present,
    input  logic                [         7:0][BEAT_W-1:0] i_operand,
    input  logic                [         7:0]             i_bytes,
    input  logic                [   TAG_W-1:0]             i_tag,
    output logic                                           o_valid,
    output logic                [  BEAT_W-1:0]             o_result,
    output logic                [   TAG_W-1:0]             o_tag,
    output logic                [BEAT_W/8-1:0][      31:0] o_wide,
    output logic                [BEAT_W/8-1:0]             o_wide_present
);

  import kin_pkg::*;
  import kin_reduce_pkg::*;

  localparam int LANES = BEAT_W / 8;

  typedef struct packed {
    kin_dtype_e       dtype;
    logic [7:0]       bytes;
    logic [TAG_W-1:0] tag;
  } side_t;

  // ---------------------------------------------------------------------------
  // Unpack
  // ---------------------------------------------------------------------------
  logic [7:0]                  unpack_valid;
  logic [7:0][LANES-1:0][31:0] unpacked;

  for (genvar n = 0; n < 8; n++) begin : g_unpack
    kin_unpack #(
        .BEAT_W(BEAT_W)
    ) u_unpack (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid),
        .i_dtype(i_dtype),
        .i_beat (i_operand[n]),
        .o_valid(unpack_valid[n]),
        .o_lane (unpacked[n])
    );
  end

  logic          valid_r;
  logic    [7:0] present_r;
  kin_op_e       opcode_r;
  side_t         side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    present_r <= i_present;
    opcode_r  <= i_opcode;
    side_r    <= '{dtype: i_dtype, bytes: i_bytes, tag: i_tag};
  end

  // ---------------------------------------------------------------------------
  // Tree
  // ---------------------------------------------------------------------------
  logic                   tree_valid;
  logic                   tree_present;
  logic [LANES-1:0][31:0] tree_lane;

  kin_tree #(
      .LANES(LANES)
  ) u_tree (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r),
      .i_opcode (opcode_r),
      .i_int    (side_r.dtype == DT_INT32),
      .i_present(present_r),
      .i_operand(unpacked),
      .o_valid  (tree_valid),
      .o_present(tree_present),
      .o_lane   (tree_lane)
  );

  side_t [TREE_LATENCY-1:0] side_pipe_r;

  always_ff @(posedge i_clk) begin
    side_pipe_r <= {side_pipe_r[TREE_LATENCY-2:0], side_r};
  end

  // ---------------------------------------------------------------------------
  // Pack
  // ---------------------------------------------------------------------------
  side_t tree_side;
  assign tree_side = side_pipe_r[TREE_LATENCY-1];

  kin_pack #(
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_pack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (tree_valid),
      .i_dtype  (tree_side.dtype),
      .i_present(tree_present),
      .i_bytes  (tree_side.bytes),
      .i_tag    (tree_side.tag),
      .i_lane   (tree_lane),
      .o_valid  (o_valid),
      .o_tag    (o_tag),
      .o_beat   (o_result)
  );

  // ---------------------------------------------------------------------------
  // Wide lanes for the partial combiner
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] lane_used;

  for (genvar k = 0; k < LANES; k++) begin : g_used
    always_comb begin
      case (tree_side.dtype)
        DT_FP32, DT_INT32: lane_used[k] = k < LANES / 4;
        DT_BF16, DT_FP16:  lane_used[k] = k < LANES / 2;
        DT_E4M3, DT_E5M2:  lane_used[k] = 1'b1;
        default:           lane_used[k] = 1'b0;
      endcase
    end
  end

  logic [PACK_LATENCY-1:0][LANES-1:0][31:0] wide_r;
  logic [PACK_LATENCY-1:0][LANES-1:0]       wide_present_r;

  always_ff @(posedge i_clk) begin
    wide_r         <= {wide_r[PACK_LATENCY-2:0], tree_lane};
    wide_present_r <= {wide_present_r[PACK_LATENCY-2:0], lane_used & {LANES{tree_present}}};
  end

  assign o_wide         = wide_r[PACK_LATENCY-1];
  assign o_wide_present = wide_present_r[PACK_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Reference pipeline for the end-to-end checks
  logic [DP_LATENCY-1:0]            check_valid_r;
  logic [DP_LATENCY-1:0]            check_present_r;
  logic [DP_LATENCY-1:0][TAG_W-1:0] check_tag_r;
  logic                             absent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[DP_LATENCY-2:0], i_valid};
    end
    check_present_r <= {check_present_r[DP_LATENCY-2:0], |i_present};
    check_tag_r     <= {check_tag_r[DP_LATENCY-2:0], i_tag};
  end

  assign absent = !check_present_r[DP_LATENCY-1];

  a_unpack_valid :
  assert property (unpack_valid == {8{valid_r}});

  a_valid_latency :
  assert property (o_valid == check_valid_r[DP_LATENCY-1]);

  a_tag_aligned :
  assert property (o_valid |-> o_tag == check_tag_r[DP_LATENCY-1]);

  a_absent_zero :
  assert property (o_valid && absent |-> (o_result == '0) && (o_wide_present == '0));
`endif

endmodule
