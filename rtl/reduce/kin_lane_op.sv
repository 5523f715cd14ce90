// =============================================================================
// kin_lane_op.sv : one reduction lane, binary32 and INT32 operator
// =============================================================================

module kin_lane_op #(
    parameter kin_reduce_pkg::kin_formats_t       FORMATS = kin_reduce_pkg::FORMATS_ALL,
    parameter bit                                 WIDENED = 1'b0,
    parameter logic                         [2:0] CUTS    = kin_reduce_pkg::LANE_CUTS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  kin_pkg::kin_op_e        i_opcode,
    // Only read where the lane carries INT32
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    i_int,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_a_present,
    input  logic                    i_b_present,
    // Low fraction bits are not read where the lane carries widened elements
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [31:0] i_a,
    input  logic             [31:0] i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_valid,
    output logic                    o_present,
    output logic             [31:0] o_y
);

  // One compiled model serves every instance of a kind when simulated with --hierarchical.
  // The checks of every operator are made per level by kin_lane_check.
  /* verilator hier_block */

  import kin_pkg::*;
  import kin_reduce_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 1 + $countones(CUTS);
  localparam int EXP_W = 8;
  localparam int SIG_W = 24;
  localparam int EXT_W = SIG_W + 3;
  localparam int SHIFT_W = 5;

  localparam bit CARRY_INT = FORMATS[DT_INT32];

  // A lane of FP16 and FP8 alone has no clamp and no overflow logic
  localparam bit FULL_RANGE = lane_full_range(FORMATS);

  // Widened elements leave the low fraction bits clear
  localparam int MAN_W = WIDENED ? widened_man_w(FORMATS) : 23;
  localparam int DROP_W = 23 - MAN_W;

  // Without INT32 the upper bits only carry results that bypass the adder
  localparam int ADD_W = CARRY_INT ? 32 : EXT_W + 1;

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
  // Step types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               raw;
    logic               sign;
    logic               sub;
    logic               swap;
    logic [EXP_W-1:0]   exp;
    logic [SHIFT_W-1:0] shift;
    logic [31:0]        high;
    logic [31:0]        low;
  } classified_t;

  typedef struct packed {
    logic             raw;
    logic             sign;
    logic             sub;
    logic [EXP_W-1:0] exp;
    logic [31:0]      high;
    logic [31:0]      low;
  } aligned_t;

  typedef struct packed {
    logic               raw;
    logic               sign;
    logic               sub;
    logic               zero;
    logic [EXP_W-1:0]   exp;
    logic [SHIFT_W-1:0] shift;
    logic [31:0]        word;
  } summed_t;

  // ---------------------------------------------------------------------------
  // Classify, compare, order by exponent
  // ---------------------------------------------------------------------------
  logic [31:0] a;
  logic [31:0] b;
  logic        is_int;

  if (DROP_W > 0) begin : g_narrow
    assign a = {i_a[31:DROP_W], DROP_W'(0)};
    assign b = {i_b[31:DROP_W], DROP_W'(0)};
  end else begin : g_full
    assign a = i_a;
    assign b = i_b;
  end

  assign is_int = CARRY_INT && i_int;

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
  logic [  EXP_W:0] diff_ab;
  logic [EXP_W-1:0] diff_ba;
  logic             exp_less;
  logic             exp_equal;
  logic [EXP_W-1:0] diff;

  assign a_sign    = a[31];
  assign b_sign    = b[31];
  assign a_exp     = a[30:23];
  assign b_exp     = b[30:23];
  assign a_eff     = (a_exp == '0) ? EXP_W'(1) : a_exp;
  assign b_eff     = (b_exp == '0) ? EXP_W'(1) : b_exp;
  assign a_sig     = {a_exp != '0, a[22:0]};
  assign b_sig     = {b_exp != '0, b[22:0]};
  assign a_nan     = (a_exp == EXP_MAX) && (a[22:0] != '0);
  assign b_nan     = (b_exp == EXP_MAX) && (b[22:0] != '0);
  assign a_inf     = (a_exp == EXP_MAX) && (a[22:0] == '0);
  assign b_inf     = (b_exp == EXP_MAX) && (b[22:0] == '0);

  // One comparator serves the signed INT32 order and the binary32 magnitude order
  assign a_key     = {is_int ? ~a_sign : 1'b0, a[30:0]};
  assign b_key     = {is_int ? ~b_sign : 1'b0, b[30:0]};
  assign key_less  = a_key < b_key;
  assign key_equal = a_key == b_key;

  always_comb begin
    if (is_int) begin
      a_less = key_less;
    end else if (a_sign != b_sign) begin
      a_less = a_sign;
    end else if (a_sign) begin
      a_less = !key_less && !key_equal;
    end else begin
      a_less = key_less;
    end
  end

  assign min_max   = ((i_opcode == OP_MIN) == a_less) ? a : b;

  // The exponents alone choose the operand to align, so the shifter does not
  // wait for the full magnitude compare. Equal exponents need no shift, and
  // the significands are put in order after the shifter.
  assign diff_ab   = {1'b0, a_eff} - {1'b0, b_eff};
  assign diff_ba   = b_eff - a_eff;
  assign exp_less  = diff_ab[EXP_W];
  assign exp_equal = a_eff == b_eff;
  assign diff      = exp_less ? diff_ba : diff_ab[EXP_W-1:0];

  // Results that bypass the binary32 adder travel through the integer adder
  classified_t classified;

  always_comb begin
    classified.raw   = 1'b1;
    classified.sign  = 1'b0;
    classified.sub   = 1'b0;
    classified.swap  = 1'b0;
    classified.exp   = EXP_W'(1);
    classified.shift = '0;
    classified.high  = '0;
    classified.low   = '0;

    if (!i_a_present && !i_b_present) begin
      classified.high = '0;
    end else if (!i_b_present) begin
      classified.high = a;
    end else if (!i_a_present) begin
      classified.high = b;
    end else if (is_int) begin
      if (i_opcode == OP_SUM) begin
        classified.high = a;
        classified.low  = b;
      end else begin
        classified.high = min_max;
      end
    end else if (a_nan || b_nan) begin
      classified.high = CANON_NAN;
    end else if (i_opcode != OP_SUM) begin
      classified.high = min_max;
    end else if (a_inf && b_inf && (a_sign != b_sign)) begin
      classified.high = CANON_NAN;
    end else if (a_inf) begin
      classified.high = a;
    end else if (b_inf) begin
      classified.high = b;
    end else begin
      classified.raw   = 1'b0;
      classified.sub   = a_sign ^ b_sign;
      classified.sign  = key_less ? b_sign : a_sign;
      classified.swap  = exp_equal && (a_sig < b_sig);
      classified.exp   = exp_less ? b_eff : a_eff;
      classified.shift = (diff > EXP_W'(31)) ? SHIFT_W'(31) : diff[SHIFT_W-1:0];
      classified.high  = {8'b0, exp_less ? b_sig : a_sig};
      classified.low   = {8'b0, exp_less ? a_sig : b_sig};
    end
  end

  classified_t align_in;

  if (CUTS[0]) begin : g_cut_classify
    classified_t classified_r;
    always_ff @(posedge i_clk) begin
      classified_r <= classified;
    end
    assign align_in = classified_r;
  end else begin : g_join_classify
    assign align_in = classified;
  end

  // ---------------------------------------------------------------------------
  // Align the smaller significand
  // ---------------------------------------------------------------------------
  logic     [EXT_W-2:0] align_src;
  logic     [EXT_W-2:0] align_keep;
  logic                 align_sticky;
  logic     [     31:0] far;
  logic     [     31:0] near;
  aligned_t             aligned;

  // Sticky comes from a mask of the shifted-out bits, which keeps the shifter 26 bits wide
  assign align_src    = {align_in.low[SIG_W-1:0], 2'b00};
  assign align_keep   = align_src >> align_in.shift;
  assign align_sticky = |(align_src & ~({(EXT_W - 1) {1'b1}} << align_in.shift));

  assign far          = {5'b0, align_in.high[SIG_W-1:0], 3'b000};
  assign near         = {5'b0, align_keep, align_sticky};

  always_comb begin
    aligned.raw  = align_in.raw;
    aligned.sign = align_in.sign;
    aligned.sub  = align_in.sub;
    aligned.exp  = align_in.exp;
    if (align_in.raw) begin
      aligned.high = align_in.high;
      aligned.low  = align_in.low;
    end else if (align_in.swap) begin
      aligned.high = near;
      aligned.low  = far;
    end else begin
      aligned.high = far;
      aligned.low  = near;
    end
  end

  aligned_t add_in;

  if (CUTS[1]) begin : g_cut_align
    aligned_t aligned_r;
    always_ff @(posedge i_clk) begin
      aligned_r <= aligned;
    end
    assign add_in = aligned_r;
  end else begin : g_join_align
    assign add_in = aligned;
  end

  // ---------------------------------------------------------------------------
  // Add or subtract, count leading zeros
  // ---------------------------------------------------------------------------
  logic    [ADD_W-1:0] addend;
  logic    [ADD_W-1:0] total;
  logic    [     31:0] sum;
  // Top bit unused where the range is bounded
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [      5:0] lead_zeros;
  /* verilator lint_on UNUSEDSIGNAL */
  summed_t             summed;

  assign addend = add_in.sub ? ~add_in.low[ADD_W-1:0] : add_in.low[ADD_W-1:0];
  assign total  = add_in.high[ADD_W-1:0] + addend + ADD_W'(add_in.sub);

  if (ADD_W < 32) begin : g_short_add
    assign sum = {add_in.high[31:ADD_W], total};
  end else begin : g_full_add
    assign sum = total;
  end

  // A one below the sum caps the count at EXT_W
  assign lead_zeros = lzc32({sum[EXT_W-1:0], 1'b1, 4'b0});

  if (FULL_RANGE) begin : g_clamp
    logic [EXP_W-1:0] shift_limit;
    assign shift_limit = add_in.exp - EXP_W'(1);
    assign summed.shift = (EXP_W'(lead_zeros) > shift_limit) ? shift_limit[SHIFT_W-1:0] :
                                                                lead_zeros[SHIFT_W-1:0];
  end else begin : g_no_clamp
    assign summed.shift = lead_zeros[SHIFT_W-1:0];
  end

  assign summed.raw  = add_in.raw;
  assign summed.sign = add_in.sign;
  assign summed.sub  = add_in.sub;
  assign summed.zero = sum[EXT_W:0] == '0;
  assign summed.exp  = add_in.exp;
  assign summed.word = sum;

  summed_t round_in;

  if (CUTS[2]) begin : g_cut_add
    summed_t summed_r;
    always_ff @(posedge i_clk) begin
      summed_r <= summed;
    end
    assign round_in = summed_r;
  end else begin : g_join_add
    assign round_in = summed;
  end

  // ---------------------------------------------------------------------------
  // Normalise and round to nearest even
  // ---------------------------------------------------------------------------
  logic             carry;
  logic [EXT_W-1:0] norm;
  // Top bit unused where the range is bounded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  EXP_W:0] norm_exp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W-1:0] field;
  logic             round_up;
  logic [     30:0] magnitude;
  logic             result_sign;
  logic             overflow;
  logic [     31:0] y_nxt;

  assign carry = round_in.word[EXT_W];

  always_comb begin
    if (carry) begin
      norm     = {round_in.word[EXT_W:2], round_in.word[1] | round_in.word[0]};
      norm_exp = {1'b0, round_in.exp} + (EXP_W + 1)'(1);
    end else begin
      norm     = round_in.word[EXT_W-1:0] << round_in.shift;
      norm_exp = {1'b0, round_in.exp} - (EXP_W + 1)'(round_in.shift);
    end
  end

  assign field       = norm[EXT_W-1] ? norm_exp[EXP_W-1:0] : '0;
  assign round_up    = norm[2] & (norm[3] | norm[1] | norm[0]);
  assign magnitude   = {field, norm[EXT_W-2:3]} + 31'(round_up);
  assign result_sign = (round_in.zero && round_in.sub) ? 1'b0 : round_in.sign;

  if (FULL_RANGE) begin : g_overflow
    assign overflow = norm_exp >= (EXP_W + 1)'(EXP_MAX);
  end else begin : g_no_overflow
    assign overflow = 1'b0;
  end

  always_comb begin
    if (round_in.raw) begin
      y_nxt = round_in.word;
    end else if (overflow) begin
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
      valid_r[0]   <= i_valid;
      present_r[0] <= i_a_present | i_b_present;
      for (int stage = 1; stage < LATENCY; stage++) begin
        valid_r[stage]   <= valid_r[stage-1];
        present_r[stage] <= present_r[stage-1];
      end
    end
  end

  assign o_valid   = valid_r[LATENCY-1];
  assign o_present = present_r[LATENCY-1];

endmodule
