// =============================================================================
// kin_reduce_pkg.sv : reduction types, latencies and lane formats
// =============================================================================

package kin_reduce_pkg;

  import kin_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_LANDING = NUM_PORTS * NUM_VCS * LAND_SLOTS;
  localparam int ROW_W = 2;
  localparam int ROWS_W = 3;

  // ---------------------------------------------------------------------------
  // Datapath stages
  // ---------------------------------------------------------------------------
  // Pipeline cuts of the lane operator, after classify (bit 0), align (bit 1)
  // and add (bit 2). The operator always ends in its result register. Align
  // and add share a stage, which leaves the most slack of the three-stage cuts.
  localparam logic [2:0] LANE_CUTS = 3'b101;
  localparam int LANE_LATENCY = 1 + $countones(LANE_CUTS);

  localparam int UNPACK_LATENCY = 1;
  localparam int TREE_LATENCY = 3 * LANE_LATENCY;
  localparam int PACK_LATENCY = 2;

  // Fixed latencies of kin_datapath and kin_combiner, checked by assertions
  localparam int DP_LATENCY = UNPACK_LATENCY + TREE_LATENCY + PACK_LATENCY;
  localparam int COMB_LATENCY = 2 * LANE_LATENCY + 1 + PACK_LATENCY;

  // ---------------------------------------------------------------------------
  // Lane formats
  // ---------------------------------------------------------------------------
  // One bit per kin_dtype_e value, set for each type a lane can carry
  localparam int NUM_DTYPES = 6;

  typedef logic [NUM_DTYPES-1:0] kin_formats_t;

  localparam kin_formats_t FORMATS_ALL = '1;
  localparam kin_formats_t FORMATS_FP8 = kin_formats_t'((1 << DT_E4M3) | (1 << DT_E5M2));
  localparam kin_formats_t FORMATS_NARROW =
      kin_formats_t'((1 << DT_BF16) | (1 << DT_FP16)) | FORMATS_FP8;

  // Formats of one lane out of a beat of the given lanes: the first quarter
  // takes 32-bit elements, the first half 16-bit ones and every lane FP8
  function automatic kin_formats_t lane_formats(input int lane, input int lanes);
    if (lane < lanes / 4) return FORMATS_ALL;
    if (lane < lanes / 2) return FORMATS_NARROW;
    return FORMATS_FP8;
  endfunction

  // Stored fraction bits of the widest format carried
  function automatic int widened_man_w(input kin_formats_t formats);
    if (formats[DT_FP32] || formats[DT_INT32]) return 23;
    if (formats[DT_FP16]) return 10;
    if (formats[DT_BF16]) return 7;
    if (formats[DT_E4M3]) return 3;
    if (formats[DT_E5M2]) return 2;
    return 23;
  endfunction

  // FP16 and FP8 values, and sums of up to 32 of them, are multiples of 2^-24
  // below 2^21, so a lane without FP32, BF16 or INT32 never sees a subnormal,
  // an overflow or an exponent outside LANE_EXP_LOW to LANE_EXP_HIGH.
  localparam logic [7:0] LANE_EXP_LOW = 8'd103;
  localparam logic [7:0] LANE_EXP_HIGH = 8'd148;

  localparam kin_formats_t FORMATS_FULL_RANGE =
      kin_formats_t'((1 << DT_FP32) | (1 << DT_BF16) | (1 << DT_INT32));

  function automatic logic lane_full_range(input kin_formats_t formats);
    return (formats & FORMATS_FULL_RANGE) != '0;
  endfunction

  // A binary32 value or result that a lane of these formats can carry
  function automatic logic lane_in_range(input kin_formats_t formats, input logic [30:0] value);
    logic [7:0] exp;
    exp = value[30:23];
    if (lane_full_range(formats) || (exp == 8'hFF)) return 1'b1;
    if (exp == '0) return value[22:0] == '0;
    return (exp >= LANE_EXP_LOW) && (exp <= LANE_EXP_HIGH);
  endfunction

  // An operand as it enters; widened elements leave the low fraction bits clear
  function automatic logic lane_in_formats(input kin_formats_t formats, input logic widened,
                                           input logic [31:0] value);
    int man_w;
    man_w = widened ? widened_man_w(formats) : 23;
    return lane_in_range(
        formats, value[30:0]
    ) && ((value & ((32'd1 << (23 - man_w)) - 32'd1)) == '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Chunk descriptor, one RAM word per entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COUNT_W-1:0]  count;
    logic [BEATS_W-1:0]  beats;
    logic [NCHILD_W-1:0] children;
    kin_op_e             opcode;
    kin_dtype_e          dtype;
    logic [BANK_W-1:0]   result_bank;
  } kin_desc_t;

  localparam int DESC_W = $bits(kin_desc_t);

  // Issued chunk, scheduler to sequencer
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    kin_desc_t          desc;
  } kin_issue_t;

  // ---------------------------------------------------------------------------
  // Chunk as seen by the pass engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ENTRY_W-1:0]   entry;
    logic [BEATS_W-1:0]   beats;
    logic [ROWS_W-1:0]    rows;
    logic [NUM_BANKS-1:0] last_present;
    logic [BYTES_W-1:0]   last_bytes;
    kin_op_e              opcode;
    kin_dtype_e           dtype;
    logic [BANK_W-1:0]    result_bank;
  } kin_pass_chunk_t;

  // Tag carried through the datapath and the combiner
  typedef struct packed {
    logic [ENTRY_W-1:0]    entry;
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic [BYTES_W-1:0]    bytes;
    kin_op_e               opcode;
    kin_dtype_e            dtype;
    logic [BANK_W-1:0]     bank;
    logic [ROW_W-1:0]      row;
    logic                  closing;  // last row of the beat
    logic                  multi;    // beat takes several rows
  } kin_pass_tag_t;

  localparam int TAG_W = $bits(kin_pass_tag_t);

  // Result beat waiting for its bank
  typedef struct packed {
    logic [BANK_W-1:0]     bank;
    logic [ENTRY_W-1:0]    entry;
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } kin_wb_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Rows per beat, ceil(children / 8)
  function automatic logic [ROWS_W-1:0] rows_of(input logic [NCHILD_W-1:0] children);
    logic [NCHILD_W:0] padded;
    padded = {1'b0, children} + (NCHILD_W + 1)'(NUM_BANKS - 1);
    return ROWS_W'(padded >> BANK_W);
  endfunction

  // Banks holding a child of the last row, from children mod 8
  function automatic logic [NUM_BANKS-1:0] last_row_banks(input logic [BANK_W-1:0] tail);
    return (tail == '0) ? '1 : ~({NUM_BANKS{1'b1}} << tail);
  endfunction

  // Valid bytes of the last beat, 1 to 128, from count mod 128
  function automatic logic [BYTES_W-1:0] last_beat_bytes(input logic [BYTES_W-2:0] count_low,
                                                         input kin_dtype_e dtype);
    logic [BYTES_W-2:0] tail;
    tail = count_low << elem_size_log2(dtype);
    return (tail == '0) ? BYTES_W'(KEEP_W) : {1'b0, tail};
  endfunction

endpackage
