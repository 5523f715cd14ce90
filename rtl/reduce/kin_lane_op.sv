// =============================================================================
// kin_lane_op.sv : one reduction lane, binary32 and INT32 operator
// =============================================================================

module kin_lane_op (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  kin_pkg::kin_op_e        i_opcode,
    input  logic                    i_int,
    input  logic                    i_a_present,
    input  logic                    i_b_present,
    input  logic             [31:0] i_a,
    input  logic             [31:0] i_b,
    output logic                    o_valid,
    output logic                    o_present,
    output logic             [31:0] o_y
);

  // One compiled model serves every instance when simulated with --hierarchical
  /* verilator hier_block */

  import kin_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 4;
  localparam int EXP_W = 8;
  localparam int SIG_W = 24;
  localparam int EXT_W = SIG_W + 3;
  localparam int SHIFT_W = 5;

  localparam logic [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam logic [EXP_W-1:0] EXP_MAX = 8'hFF;

  // Leading zeros of a 32-bit word, as a log-depth tree of merged halves
  function automatic logic [5:0] lzc32(input logic [31:0] value);
    logic [31:0]      zero;
    logic [31:0][4:0] count;
    zero  = ~value;
    count = '0;
    for (int level = 1; level <= 5; level++) begin
      for (int group = 0; group < (32 >> level); group++) begin
        logic       zero_hi;
        logic       zero_lo;
        logic [4:0] count_hi;
        logic [4:0] count_lo;
        zero_hi      = zero[2*group+1];
        zero_lo      = zero[2*group];
        count_hi     = count[2*group+1];
        count_lo     = count[2*group];
        zero[group]  = zero_hi & zero_lo;
        count[group] = zero_hi ? (count_lo | 5'(1 << (level - 1))) : count_hi;
      end
    end
    return zero[0] ? 6'd32 : {1'b0, count[0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: classify, compare, swap
  // ---------------------------------------------------------------------------
  logic             a_sign;
  logic             b_sign;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [EXP_W-1:0] a_eff;
  logic [EXP_W-1:0] b_eff;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic             a_nan;
  logic             b_nan;
  logic             a_inf;
  logic             b_inf;
  logic [     31:0] a_key;
  logic [     31:0] b_key;
  logic             key_less;
  logic             key_equal;
  logic             a_less;
  logic [     31:0] min_max;
  logic [EXP_W-1:0] diff_ab;
  logic [EXP_W-1:0] diff_ba;
  logic [EXP_W-1:0] diff;

  assign a_sign    = i_a[31];
  assign b_sign    = i_b[31];
  assign a_exp     = i_a[30:23];
  assign b_exp     = i_b[30:23];
  assign a_eff     = (a_exp == '0) ? EXP_W'(1) : a_exp;
  assign b_eff     = (b_exp == '0) ? EXP_W'(1) : b_exp;
  assign a_sig     = {a_exp != '0, i_a[22:0]};
  assign b_sig     = {b_exp != '0, i_b[22:0]};
  assign a_nan     = (a_exp == EXP_MAX) && (i_a[22:0] != '0);
  assign b_nan     = (b_exp == EXP_MAX) && (i_b[22:0] != '0);
  assign a_inf     = (a_exp == EXP_MAX) && (i_a[22:0] == '0);
  assign b_inf     = (b_exp == EXP_MAX) && (i_b[22:0] == '0);

  // One comparator serves the signed INT32 order and the binary32 magnitude order
  assign a_key     = {i_int ? ~a_sign : 1'b0, i_a[30:0]};
  assign b_key     = {i_int ? ~b_sign : 1'b0, i_b[30:0]};
  assign key_less  = a_key < b_key;
  assign key_equal = a_key == b_key;

  always_comb begin
    if (i_int) begin
      a_less = key_less;
    end else if (a_sign != b_sign) begin
      a_less = a_sign;
    end else if (a_sign) begin
      a_less = !key_less && !key_equal;
    end else begin
      a_less = key_less;
    end
  end

  assign min_max = ((i_opcode == OP_MIN) == a_less) ? i_a : i_b;

  assign diff_ab = a_eff - b_eff;
  assign diff_ba = b_eff - a_eff;
  assign diff    = key_less ? diff_ba : diff_ab;

  // Results that bypass the binary32 adder travel through the integer adder
  logic               s1_raw_nxt;
  logic               s1_sign_nxt;
  logic               s1_sub_nxt;
  logic [  EXP_W-1:0] s1_exp_nxt;
  logic [SHIFT_W-1:0] s1_shift_nxt;
  logic [       31:0] s1_big_nxt;
  logic [       31:0] s1_small_nxt;

  always_comb begin
    s1_raw_nxt   = 1'b1;
    s1_sign_nxt  = 1'b0;
    s1_sub_nxt   = 1'b0;
    s1_exp_nxt   = EXP_W'(1);
    s1_shift_nxt = '0;
    s1_big_nxt   = '0;
    s1_small_nxt = '0;

    if (!i_a_present && !i_b_present) begin
      s1_big_nxt = '0;
    end else if (!i_b_present) begin
      s1_big_nxt = i_a;
    end else if (!i_a_present) begin
      s1_big_nxt = i_b;
    end else if (i_int) begin
      if (i_opcode == OP_SUM) begin
        s1_big_nxt   = i_a;
        s1_small_nxt = i_b;
      end else begin
        s1_big_nxt = min_max;
      end
    end else if (a_nan || b_nan) begin
      s1_big_nxt = CANON_NAN;
    end else if (i_opcode != OP_SUM) begin
      s1_big_nxt = min_max;
    end else if (a_inf && b_inf && (a_sign != b_sign)) begin
      s1_big_nxt = CANON_NAN;
    end else if (a_inf) begin
      s1_big_nxt = i_a;
    end else if (b_inf) begin
      s1_big_nxt = i_b;
    end else begin
      s1_raw_nxt   = 1'b0;
      s1_sub_nxt   = a_sign ^ b_sign;
      s1_sign_nxt  = key_less ? b_sign : a_sign;
      s1_exp_nxt   = key_less ? b_eff : a_eff;
      s1_shift_nxt = (diff > EXP_W'(31)) ? SHIFT_W'(31) : diff[SHIFT_W-1:0];
      s1_big_nxt   = {8'b0, key_less ? b_sig : a_sig};
      s1_small_nxt = {8'b0, key_less ? a_sig : b_sig};
    end
  end

  logic               s1_raw_r;
  logic               s1_sign_r;
  logic               s1_sub_r;
  logic [  EXP_W-1:0] s1_exp_r;
  logic [SHIFT_W-1:0] s1_shift_r;
  logic [       31:0] s1_big_r;
  logic [       31:0] s1_small_r;

  always_ff @(posedge i_clk) begin
    s1_raw_r   <= s1_raw_nxt;
    s1_sign_r  <= s1_sign_nxt;
    s1_sub_r   <= s1_sub_nxt;
    s1_exp_r   <= s1_exp_nxt;
    s1_shift_r <= s1_shift_nxt;
    s1_big_r   <= s1_big_nxt;
    s1_small_r <= s1_small_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: align the smaller significand
  // ---------------------------------------------------------------------------
  logic [EXT_W-2:0] align_in;
  logic [EXT_W-2:0] align_keep;
  logic             align_sticky;

  // Sticky comes from a mask of the shifted-out bits, which keeps the shifter 26 bits wide
  assign align_in     = {s1_small_r[SIG_W-1:0], 2'b00};
  assign align_keep   = align_in >> s1_shift_r;
  assign align_sticky = |(align_in & ~({(EXT_W - 1) {1'b1}} << s1_shift_r));

  logic [31:0] s2_big_nxt;
  logic [31:0] s2_small_nxt;

  assign s2_big_nxt   = s1_raw_r ? s1_big_r : {5'b0, s1_big_r[SIG_W-1:0], 3'b000};
  assign s2_small_nxt = s1_raw_r ? s1_small_r : {5'b0, align_keep, align_sticky};

  logic             s2_raw_r;
  logic             s2_sign_r;
  logic             s2_sub_r;
  logic [EXP_W-1:0] s2_exp_r;
  logic [     31:0] s2_big_r;
  logic [     31:0] s2_small_r;

  always_ff @(posedge i_clk) begin
    s2_raw_r   <= s1_raw_r;
    s2_sign_r  <= s1_sign_r;
    s2_sub_r   <= s1_sub_r;
    s2_exp_r   <= s1_exp_r;
    s2_big_r   <= s2_big_nxt;
    s2_small_r <= s2_small_nxt;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: add or subtract, count leading zeros
  // ---------------------------------------------------------------------------
  logic [     31:0] sum;
  logic [      5:0] lead_zeros;
  logic [EXP_W-1:0] shift_limit;

  assign sum = s2_big_r + (s2_sub_r ? ~s2_small_r : s2_small_r) + 32'(s2_sub_r);

  // A one below the sum caps the count at EXT_W
  assign lead_zeros = lzc32({sum[EXT_W-1:0], 1'b1, 4'b0});
  assign shift_limit = s2_exp_r - EXP_W'(1);

  logic [SHIFT_W-1:0] s3_shift_nxt;
  logic               s3_zero_nxt;

  assign s3_shift_nxt = (EXP_W'(lead_zeros) > shift_limit) ? shift_limit[SHIFT_W-1:0] :
                                                              lead_zeros[SHIFT_W-1:0];
  assign s3_zero_nxt = sum[EXT_W:0] == '0;

  logic               s3_raw_r;
  logic               s3_sign_r;
  logic               s3_sub_r;
  logic               s3_zero_r;
  logic [  EXP_W-1:0] s3_exp_r;
  logic [SHIFT_W-1:0] s3_shift_r;
  logic [       31:0] s3_sum_r;

  always_ff @(posedge i_clk) begin
    s3_raw_r   <= s2_raw_r;
    s3_sign_r  <= s2_sign_r;
    s3_sub_r   <= s2_sub_r;
    s3_zero_r  <= s3_zero_nxt;
    s3_exp_r   <= s2_exp_r;
    s3_shift_r <= s3_shift_nxt;
    s3_sum_r   <= sum;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: normalise and round to nearest even
  // ---------------------------------------------------------------------------
  logic             carry;
  logic [EXT_W-1:0] norm;
  logic [  EXP_W:0] norm_exp;
  logic [EXP_W-1:0] field;
  logic             round_up;
  logic [     30:0] magnitude;
  logic             result_sign;
  logic [     31:0] y_nxt;

  assign carry = s3_sum_r[EXT_W];

  always_comb begin
    if (carry) begin
      norm     = {s3_sum_r[EXT_W:2], s3_sum_r[1] | s3_sum_r[0]};
      norm_exp = {1'b0, s3_exp_r} + (EXP_W + 1)'(1);
    end else begin
      norm     = s3_sum_r[EXT_W-1:0] << s3_shift_r;
      norm_exp = {1'b0, s3_exp_r} - (EXP_W + 1)'(s3_shift_r);
    end
  end

  assign field       = norm[EXT_W-1] ? norm_exp[EXP_W-1:0] : '0;
  assign round_up    = norm[2] & (norm[3] | norm[1] | norm[0]);
  assign magnitude   = {field, norm[EXT_W-2:3]} + 31'(round_up);
  assign result_sign = (s3_zero_r && s3_sub_r) ? 1'b0 : s3_sign_r;

  always_comb begin
    if (s3_raw_r) begin
      y_nxt = s3_sum_r;
    end else if (norm_exp >= (EXP_W + 1)'(EXP_MAX)) begin
      y_nxt = {result_sign, EXP_MAX, 23'b0};
    end else begin
      y_nxt = {result_sign, magnitude};
    end
  end

  logic [31:0] y_r;

  always_ff @(posedge i_clk) begin
    y_r <= y_nxt;
  end

  assign o_y = y_r;

  // ---------------------------------------------------------------------------
  // Valid and presence
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      present_r <= '0;
    end else begin
      valid_r   <= {valid_r[LATENCY-2:0], i_valid};
      present_r <= {present_r[LATENCY-2:0], i_a_present | i_b_present};
    end
  end

  assign o_valid   = valid_r[LATENCY-1];
  assign o_present = present_r[LATENCY-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  typedef struct packed {
    logic        a_present;
    logic        b_present;
    logic        is_int;
    kin_op_e     opcode;
    logic [31:0] a;
    logic [31:0] b;
  } check_t;

  check_t [LATENCY-1:0] check_r;
  check_t               entered;
  logic                 both;
  logic                 y_nan;

  // Operands as they entered, for the checks below
  always_ff @(posedge i_clk) begin
    check_r <= {check_r[LATENCY-2:0], {i_a_present, i_b_present, i_int, i_opcode, i_a, i_b}};
  end

  assign entered = check_r[LATENCY-1];
  assign both    = entered.a_present && entered.b_present;
  assign y_nan   = (o_y[30:23] == EXP_MAX) && (o_y[22:0] != '0);

  a_valid_latency :
  assert property (o_valid |-> $past(i_valid, LATENCY));

  a_absent_zero :
  assert property (o_valid && !o_present |-> o_y == '0);

  a_pass_a :
  assert property (o_valid && entered.a_present && !entered.b_present |-> o_y == entered.a);

  a_pass_b :
  assert property (o_valid && !entered.a_present && entered.b_present |-> o_y == entered.b);

  a_nan_canonical :
  assert property (o_valid && both && !entered.is_int && y_nan |-> o_y == CANON_NAN);

  a_int_sum :
  assert property (o_valid && both && entered.is_int && (entered.opcode == OP_SUM)
    |-> o_y == entered.a + entered.b);

  a_min_max_operand :
  assert property (o_valid && both && (entered.opcode != OP_SUM) && (entered.is_int || !y_nan)
    |-> (o_y == entered.a) || (o_y == entered.b));
`endif

endmodule
