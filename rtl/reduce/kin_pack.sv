// =============================================================================
// kin_pack.sv : rounds binary32 lanes once into the output beat
// =============================================================================

module kin_pack #(
    parameter int BEAT_W = 1024,
    parameter int TAG_W  = 32
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  kin_pkg::kin_dtype_e                      i_dtype,
    input  logic                                     i_present,
    input  logic                [         7:0]       i_bytes,
    input  logic                [   TAG_W-1:0]       i_tag,
    input  logic                [BEAT_W/8-1:0][31:0] i_lane,
    output logic                                     o_valid,
    output logic                [   TAG_W-1:0]       o_tag,
    output logic                [  BEAT_W-1:0]       o_beat
);

  /* verilator hier_block */

  import kin_pkg::*;

  localparam int LATENCY = 2;
  localparam int LANES = BEAT_W / 8;
  localparam int LANES_16 = BEAT_W / 16;
  localparam int LANES_32 = BEAT_W / 32;
  localparam int QUOT_W = 11;
  localparam int SHIFT_MAX = 26;
  localparam int BODY_W = 15;

  localparam logic [31:0] CANON_NAN_FP32 = 32'h7FC0_0000;
  localparam logic [15:0] CANON_NAN_BF16 = 16'h7FC0;
  localparam logic [15:0] CANON_NAN_FP16 = 16'h7E00;
  localparam logic [7:0] CANON_NAN_E4M3 = 8'h7F;
  localparam logic [7:0] CANON_NAN_E5M2 = 8'h7E;
  localparam logic [14:0] INF_BF16 = 15'h7F80;
  localparam logic [14:0] INF_FP16 = 15'h7C00;
  localparam logic [6:0] INF_E5M2 = 7'h7C;
  localparam logic [6:0] MAX_E4M3 = 7'h7E;

  // Rounding state of one lane between the two stages
  typedef struct packed {
    logic              sign;
    logic              nan;
    logic              over;
    logic [BODY_W-1:0] body;
    logic              guard;
    logic              sticky;
  } narrow_t;

  // ---------------------------------------------------------------------------
  // Stage 1: exponent range and significand shift
  // ---------------------------------------------------------------------------
  function automatic narrow_t narrow_start(input logic [31:0] value, input kin_dtype_e dtype);
    narrow_t                  state;
    logic        [       7:0] exp;
    logic        [      23:0] sig;
    logic signed [       9:0] target;
    logic        [       9:0] shift_full;
    logic        [       4:0] shift;
    logic        [       3:0] man_w;
    logic        [       7:0] bias;
    logic        [       7:0] field_max;
    logic        [      36:0] wide;
    logic        [       7:0] base;
    logic        [QUOT_W-1:0] quot;
    logic        [       7:0] base_hidden;

    case (dtype)
      DT_BF16: begin
        man_w     = 4'd7;
        bias      = 8'd127;
        field_max = 8'd254;
      end
      DT_FP16: begin
        man_w     = 4'd10;
        bias      = 8'd15;
        field_max = 8'd30;
      end
      DT_E5M2: begin
        man_w     = 4'd2;
        bias      = 8'd15;
        field_max = 8'd30;
      end
      default: begin
        man_w     = 4'd3;
        bias      = 8'd7;
        field_max = 8'd15;
      end
    endcase

    exp    = value[30:23];
    sig    = {exp != '0, value[22:0]};
    target = $signed({2'b00, (exp == '0) ? 8'd1 : exp}) - 10'sd127 + $signed({2'b00, bias});

    // Below the normal range the shift grows by the exponent deficit
    if (target >= 10'sd1) begin
      shift_full = 10'd23 - 10'(man_w);
      base       = target[7:0] - 8'd1;
    end else begin
      shift_full = 10'd24 - 10'(man_w) - $unsigned(target);
      base       = '0;
    end
    shift        = (shift_full > 10'(SHIFT_MAX)) ? 5'(SHIFT_MAX) : shift_full[4:0];
    wide         = 37'({sig, 26'b0} >> shift);

    quot         = wide[26+:QUOT_W];
    base_hidden  = base + 8'(quot[man_w]);

    // Exponent and fraction are joined here, which leaves stage 2 a plain increment
    state.sign   = value[31];
    state.nan    = (exp == 8'hFF) && (value[22:0] != '0);
    state.over   = (exp == 8'hFF) || (target > $signed({2'b00, field_max}));
    state.body   = BODY_W'(({8'b0, base_hidden} << man_w) | (16'(quot) & ~(16'hFFFF << man_w)));
    state.guard  = wide[25];
    state.sticky = |wide[24:0];
    return state;
  endfunction

  narrow_t    [   LANES-1:0]       narrow_nxt;
  narrow_t    [   LANES-1:0]       narrow_r;
  logic       [LANES_32-1:0][31:0] word_r;
  logic                            valid1_r;
  kin_dtype_e                      dtype1_r;
  logic                            present1_r;
  logic       [         7:0]       bytes1_r;
  logic       [   TAG_W-1:0]       tag1_r;

  // Upper lanes carry FP8 elements only, and a fixed FP8 format trims their logic
  for (genvar k = 0; k < LANES; k++) begin : g_start
    kin_dtype_e lane_dtype;
    if (k < LANES_16) begin : g_any
      assign lane_dtype = i_dtype;
    end else begin : g_fp8
      assign lane_dtype = (i_dtype == DT_E5M2) ? DT_E5M2 : DT_E4M3;
    end
    assign narrow_nxt[k] = narrow_start(i_lane[k], lane_dtype);
  end

  always_ff @(posedge i_clk) begin
    narrow_r   <= narrow_nxt;
    word_r     <= i_lane[LANES_32-1:0];
    dtype1_r   <= i_dtype;
    present1_r <= i_present;
    bytes1_r   <= i_bytes;
    tag1_r     <= i_tag;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: round, saturate, place elements
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] narrow_finish(input narrow_t state, input kin_dtype_e dtype);
    logic        round_up;
    logic [15:0] magnitude;
    round_up  = state.guard & (state.sticky | state.body[0]);
    magnitude = {1'b0, state.body} + 16'(round_up);

    case (dtype)
      DT_BF16: begin
        if (state.nan) return CANON_NAN_BF16;
        if (state.over || (magnitude >= 16'(INF_BF16))) return {state.sign, INF_BF16};
        return {state.sign, magnitude[14:0]};
      end
      DT_FP16: begin
        if (state.nan) return CANON_NAN_FP16;
        if (state.over || (magnitude >= 16'(INF_FP16))) return {state.sign, INF_FP16};
        return {state.sign, magnitude[14:0]};
      end
      DT_E5M2: begin
        if (state.nan) return {8'b0, CANON_NAN_E5M2};
        if (state.over || (magnitude >= 16'(INF_E5M2))) return {8'b0, state.sign, INF_E5M2};
        return {8'b0, state.sign, magnitude[6:0]};
      end
      default: begin
        // E4M3 has no infinity and saturates at 448
        if (state.nan) return {8'b0, CANON_NAN_E4M3};
        if (state.over || (magnitude > 16'(MAX_E4M3))) return {8'b0, state.sign, MAX_E4M3};
        return {8'b0, state.sign, magnitude[6:0]};
      end
    endcase
  endfunction

  logic [   LANES-1:0][15:0] element;
  logic [LANES_32-1:0][31:0] word;
  logic [  BEAT_W-1:0]       beat_nxt;

  for (genvar k = 0; k < LANES; k++) begin : g_finish
    kin_dtype_e lane_dtype;
    if (k < LANES_16) begin : g_any
      assign lane_dtype = dtype1_r;
    end else begin : g_fp8
      assign lane_dtype = (dtype1_r == DT_E5M2) ? DT_E5M2 : DT_E4M3;
    end
    assign element[k] = narrow_finish(narrow_r[k], lane_dtype);
  end

  for (genvar k = 0; k < LANES_32; k++) begin : g_word
    logic word_nan;
    assign word_nan = (word_r[k][30:23] == 8'hFF) && (word_r[k][22:0] != '0);
    assign word[k]  = ((dtype1_r == DT_FP32) && word_nan) ? CANON_NAN_FP32 : word_r[k];
  end

  for (genvar j = 0; j < BEAT_W / 8; j++) begin : g_byte
    logic [7:0] byte_value;
    always_comb begin
      case (dtype1_r)
        DT_FP32, DT_INT32: byte_value = word[j/4][8*(j%4)+:8];
        DT_BF16, DT_FP16:  byte_value = element[j/2][8*(j%2)+:8];
        DT_E4M3, DT_E5M2:  byte_value = element[j][7:0];
        default:           byte_value = '0;
      endcase
    end
    assign beat_nxt[8*j+:8] = (present1_r && (8'(j) < bytes1_r)) ? byte_value : '0;
  end

  logic [BEAT_W-1:0] beat_r;
  logic              valid2_r;
  logic [ TAG_W-1:0] tag2_r;

  always_ff @(posedge i_clk) begin
    beat_r <= beat_nxt;
    tag2_r <= tag1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
    end
  end

  assign o_valid = valid2_r;
  assign o_tag   = tag2_r;
  assign o_beat  = beat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  kin_dtype_e       dtype2_r;
  logic             present2_r;
  logic       [7:0] bytes2_r;

  always_ff @(posedge i_clk) begin
    dtype2_r   <= dtype1_r;
    present2_r <= present1_r;
    bytes2_r   <= bytes1_r;
  end

  logic nan_not_canonical;
  logic tail_set;

  always_comb begin
    nan_not_canonical = 1'b0;
    tail_set          = 1'b0;
    for (int j = 0; j < BEAT_W / 8; j++) begin
      tail_set |= ((8'(j) >= bytes2_r) || !present2_r) && (beat_r[8*j+:8] != '0);
    end
    for (int k = 0; k < LANES_32; k++) begin
      if (dtype2_r == DT_FP32) begin
        nan_not_canonical |= (beat_r[32*k+23+:8] == 8'hFF) && (beat_r[32*k+:23] != '0) &&
                             (beat_r[32*k+:32] != CANON_NAN_FP32);
      end
    end
    for (int k = 0; k < LANES_16; k++) begin
      case (dtype2_r)
        DT_BF16:
        nan_not_canonical |= (beat_r[16*k+7+:8] == 8'hFF) && (beat_r[16*k+:7] != '0) &&
                             (beat_r[16*k+:16] != CANON_NAN_BF16);
        DT_FP16:
        nan_not_canonical |= (beat_r[16*k+10+:5] == 5'h1F) && (beat_r[16*k+:10] != '0) &&
                             (beat_r[16*k+:16] != CANON_NAN_FP16);
        default: ;
      endcase
    end
    for (int k = 0; k < LANES; k++) begin
      case (dtype2_r)
        DT_E4M3:
        nan_not_canonical |= (beat_r[8*k+:7] == 7'h7F) && (beat_r[8*k+:8] != CANON_NAN_E4M3);
        DT_E5M2:
        nan_not_canonical |= (beat_r[8*k+2+:5] == 5'h1F) && (beat_r[8*k+:2] != '0) &&
                             (beat_r[8*k+:8] != CANON_NAN_E5M2);
        default: ;
      endcase
    end
  end

  a_valid_latency :
  assert property (o_valid |-> $past(i_valid, LATENCY));

  a_tag_aligned :
  assert property (o_valid |-> o_tag == $past(i_tag, LATENCY));

  a_nan_canonical :
  assert property (o_valid |-> !nan_not_canonical);

  a_tail_zero :
  assert property (o_valid |-> !tail_set);
`endif

endmodule
