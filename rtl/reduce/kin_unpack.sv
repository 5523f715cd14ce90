// =============================================================================
// kin_unpack.sv : widens one operand beat to binary32 lanes
// =============================================================================

module kin_unpack #(
    parameter int BEAT_W = 1024
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  kin_pkg::kin_dtype_e                      i_dtype,
    input  logic                [  BEAT_W-1:0]       i_beat,
    output logic                                     o_valid,
    output logic                [BEAT_W/8-1:0][31:0] o_lane
);

  /* verilator hier_block */

  import kin_pkg::*;

  localparam int LANES = BEAT_W / 8;
  localparam int LANES_16 = BEAT_W / 16;
  localparam int LANES_32 = BEAT_W / 32;

  // ---------------------------------------------------------------------------
  // Widening functions
  // ---------------------------------------------------------------------------
  // Leading zeros of a 16-bit word, as a log-depth tree of merged halves
  function automatic logic [4:0] lzc16(input logic [15:0] value);
    logic [15:0]      zero;
    logic [15:0][3:0] count;
    zero  = ~value;
    count = '0;
    for (int level = 1; level <= 4; level++) begin
      for (int group = 0; group < (16 >> level); group++) begin
        logic       zero_hi;
        logic       zero_lo;
        logic [3:0] count_hi;
        logic [3:0] count_lo;
        zero_hi      = zero[2*group+1];
        zero_lo      = zero[2*group];
        count_hi     = count[2*group+1];
        count_lo     = count[2*group];
        zero[group]  = zero_hi & zero_lo;
        count[group] = zero_hi ? (count_lo | 4'(1 << (level - 1))) : count_hi;
      end
    end
    return zero[0] ? 5'd16 : {1'b0, count[0]};
  endfunction

  function automatic logic [31:0] widen_fp16(input logic [15:0] value);
    logic       sign;
    logic [4:0] exp;
    logic [9:0] man;
    logic [4:0] lead;
    logic [9:0] man_norm;
    sign = value[15];
    exp = value[14:10];
    man = value[9:0];
    lead = lzc16({man, 6'b100000});

    // A subnormal's leading one becomes the hidden bit
    man_norm = 10'({man, 1'b0} << lead);
    if (exp == 5'h1F) begin
      return {sign, 8'hFF, man, 13'b0};
    end else if (exp != '0) begin
      return {sign, 8'(exp) + 8'd112, man, 13'b0};
    end else if (man == '0) begin
      return {sign, 31'b0};
    end else begin
      return {sign, 8'd112 - 8'(lead), man_norm, 13'b0};
    end
  endfunction

  function automatic logic [31:0] widen_e4m3(input logic [7:0] value);
    logic       sign;
    logic [3:0] exp;
    logic [2:0] man;
    logic [1:0] lead;
    logic [2:0] man_norm;
    sign = value[7];
    exp  = value[6:3];
    man  = value[2:0];
    casez (man)
      3'b1??:  lead = 2'd0;
      3'b01?:  lead = 2'd1;
      default: lead = 2'd2;
    endcase
    man_norm = 3'({man, 1'b0} << lead);

    // E4M3FN has no infinity, only S.1111.111 is NaN
    if ((exp == 4'hF) && (man == 3'h7)) begin
      return {sign, 8'hFF, man, 20'b0};
    end else if (exp != '0) begin
      return {sign, 8'(exp) + 8'd120, man, 20'b0};
    end else if (man == '0) begin
      return {sign, 31'b0};
    end else begin
      return {sign, 8'd120 - 8'(lead), man_norm, 20'b0};
    end
  endfunction

  function automatic logic [31:0] widen_e5m2(input logic [7:0] value);
    logic       sign;
    logic [4:0] exp;
    logic [1:0] man;
    logic       lead;
    logic [1:0] man_norm;
    sign     = value[7];
    exp      = value[6:2];
    man      = value[1:0];
    lead     = !man[1];
    man_norm = 2'({man, 1'b0} << lead);
    if (exp == 5'h1F) begin
      return {sign, 8'hFF, man, 21'b0};
    end else if (exp != '0) begin
      return {sign, 8'(exp) + 8'd112, man, 21'b0};
    end else if (man == '0) begin
      return {sign, 31'b0};
    end else begin
      return {sign, 8'd112 - 8'(lead), man_norm, 21'b0};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lane select
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][31:0] lane_nxt;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    logic [31:0] word;
    logic [15:0] half;
    logic [ 7:0] byte_value;
    logic [31:0] widened;

    if (k < LANES_32) begin : g_word
      assign word = i_beat[32*k+:32];
    end else begin : g_no_word
      assign word = '0;
    end

    if (k < LANES_16) begin : g_half
      assign half = i_beat[16*k+:16];
    end else begin : g_no_half
      assign half = '0;
    end

    assign byte_value = i_beat[8*k+:8];

    always_comb begin
      case (i_dtype)
        DT_FP32, DT_INT32: widened = word;
        DT_BF16:           widened = {half, 16'b0};
        DT_FP16:           widened = widen_fp16(half);
        DT_E4M3:           widened = widen_e4m3(byte_value);
        DT_E5M2:           widened = widen_e5m2(byte_value);
        default:           widened = '0;
      endcase
    end

    assign lane_nxt[k] = widened;
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][31:0] lane_r;
  logic                   valid_r;

  always_ff @(posedge i_clk) begin
    lane_r <= lane_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  assign o_valid = valid_r;
  assign o_lane  = lane_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  kin_dtype_e dtype_r;
  logic       unused_lane_set;
  logic       narrow_tail_set;

  always_ff @(posedge i_clk) begin
    dtype_r <= i_dtype;
  end

  always_comb begin
    unused_lane_set = 1'b0;
    narrow_tail_set = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      case (dtype_r)
        DT_FP32, DT_INT32: unused_lane_set |= (k >= LANES_32) && (lane_r[k] != '0);
        DT_BF16: begin
          unused_lane_set |= (k >= LANES_16) && (lane_r[k] != '0);
          narrow_tail_set |= lane_r[k][15:0] != '0;
        end
        DT_FP16: begin
          unused_lane_set |= (k >= LANES_16) && (lane_r[k] != '0);
          narrow_tail_set |= lane_r[k][12:0] != '0;
        end
        DT_E4M3: narrow_tail_set |= lane_r[k][19:0] != '0;
        DT_E5M2: narrow_tail_set |= lane_r[k][20:0] != '0;
        default: unused_lane_set |= lane_r[k] != '0;
      endcase
    end
  end

  a_unused_lanes_zero :
  assert property (o_valid |-> !unused_lane_set);

  a_narrow_exact :
  assert property (o_valid |-> !narrow_tail_set);
`endif

endmodule
