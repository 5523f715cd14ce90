// =============================================================================
// kin_pkg.sv : shared parameters, header format and unit interfaces
// =============================================================================

package kin_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_PORTS = 8;
  localparam int NUM_VCS = 2;
  localparam int BEAT_W = 1024;
  localparam int KEEP_W = BEAT_W / 8;
  localparam int HDR_W = 128;
  localparam int NUM_BANKS = 8;
  localparam int BANK_SLOTS = 1024;
  localparam int QUARTERS = 4;
  localparam int NUM_GROUPS = 1024;
  localparam int ENTRIES_PER_GROUP = 8;
  localparam int NUM_ENTRIES = NUM_GROUPS * ENTRIES_PER_GROUP;
  localparam int CHUNK_WINDOW = 4;
  localparam int MAX_CHILDREN = 32;
  localparam int MAX_BEATS = 32;
  localparam int CONTRIB_FIFO_DEPTH = 32;
  localparam int RESULT_FIFO_DEPTH = 16;
  // Landing registers of a port, exported as LAND_SLOTS per VC
  localparam int LAND_SLOTS = 5;
  localparam int CONTRIB_LAND_SLOTS = 8;
  localparam int RESULT_LAND_SLOTS = NUM_VCS * LAND_SLOTS - CONTRIB_LAND_SLOTS;
  // Jobs prepared at issue in each replicator lane
  localparam int PREP_DEPTH = 4;
  localparam int ROWS = MAX_CHILDREN / NUM_BANKS;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int SLOT_W = $clog2(BANK_SLOTS);
  localparam int QUARTER_W = $clog2(QUARTERS);
  localparam int GROUP_W = 10;
  localparam int ENTRY_W = GROUP_W + 3;
  localparam int CHILD_W = 5;
  localparam int NCHILD_W = 6;
  localparam int SEQ_W = 16;
  localparam int EPOCH_W = 8;
  localparam int BEAT_IDX_W = 5;
  localparam int BEATS_W = 6;
  localparam int COUNT_W = 13;
  localparam int BYTES_W = 8;
  localparam int EXT_PORT_W = 6;
  localparam int LAND_TAG_W = $clog2(
      (CONTRIB_LAND_SLOTS > RESULT_LAND_SLOTS) ? CONTRIB_LAND_SLOTS : RESULT_LAND_SLOTS
  );
  localparam int ACCOUNT_W = SLOT_W + 1;
  localparam int TIMEOUT_W = 12;
  localparam int FAIR_W = 4;
  localparam int CLAIM_TIME_W = 12;
  localparam int RESEND_DELAY_W = 12;
  localparam int BANK_CHILDREN_W = 3;
  localparam int BANK_CHARGE_W = BANK_CHILDREN_W + BEATS_W;

  localparam logic [7:0] HDR_MAGIC = 8'hA1;

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KIND_CONTRIB = 2'd0,
    KIND_RESULT  = 2'd1,
    KIND_ACK     = 2'd2,
    KIND_RETRY   = 2'd3
  } kin_kind_e;

  typedef enum logic [1:0] {
    OP_SUM = 2'd0,
    OP_MIN = 2'd1,
    OP_MAX = 2'd2
  } kin_op_e;

  typedef enum logic [2:0] {
    DT_FP32  = 3'd0,
    DT_BF16  = 3'd1,
    DT_FP16  = 3'd2,
    DT_E4M3  = 3'd3,
    DT_E5M2  = 3'd4,
    DT_INT32 = 3'd5
  } kin_dtype_e;

  typedef enum logic [0:0] {
    VC_CONTRIB = 1'b0,
    VC_RESULT  = 1'b1
  } kin_vc_e;

  // Drop reasons index the per-port drop counters
  typedef enum logic [3:0] {
    DROP_NONE          = 4'd0,
    DROP_NO_CREDIT     = 4'd1,
    DROP_MALFORMED     = 4'd2,
    DROP_LENGTH        = 4'd3,
    DROP_POISON        = 4'd4,
    DROP_UNKNOWN_GROUP = 4'd5,
    DROP_EPOCH         = 4'd6,
    DROP_BAD_FIELD     = 4'd7,
    DROP_DUPLICATE     = 4'd8,
    DROP_STALE         = 4'd9,
    DROP_OVERRUN       = 4'd10,
    DROP_NO_SPACE      = 4'd11,
    DROP_DISCARD       = 4'd12,
    DROP_COUNT         = 4'd13,
    DROP_UNEXPECTED    = 4'd14,
    DROP_REPLAY        = 4'd15
  } kin_drop_e;

  localparam int NUM_DROP_REASONS = 16;

  // ---------------------------------------------------------------------------
  // Reduction header, low 128 bits of the header beat
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [50:0] reserved_hi;  // [127:77]
    logic [12:0] count;        // [76:64]  elements, 1 to MAX_BEATS * 128 / size
    logic [2:0]  reserved_c;   // [63:61]
    logic [4:0]  child;        // [60:56]
    logic [15:0] seq;          // [55:40]
    logic [7:0]  epoch;        // [39:32]
    logic [5:0]  reserved_g;   // [31:26]
    logic [9:0]  group;        // [25:16]
    logic        reserved_t;   // [15]
    logic [2:0]  dtype;        // [14:12]
    logic [1:0]  opcode;       // [11:10]
    logic [1:0]  kind;         // [9:8]
    logic [7:0]  magic;        // [7:0]
  } kin_hdr_t;

  // tuser on every beat, both directions
  typedef struct packed {
    logic                  poison;    // [7] meaningful on tlast
    logic [EXT_PORT_W-1:0] ext_port;  // [6:1] source on input, destination on output
    logic                  vc;        // [0]
  } kin_tuser_t;

  localparam int TUSER_W = $bits(kin_tuser_t);

  // ---------------------------------------------------------------------------
  // Group context
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    GS_INVALID = 2'd0,
    GS_ACTIVE  = 2'd1,
    GS_CLOSING = 2'd2
  } kin_group_state_e;

  typedef struct packed {
    logic [MAX_CHILDREN-1:0][EXT_PORT_W-1:0] child_port;
    logic [TIMEOUT_W-1:0]                    timeout;
    logic [ACCOUNT_W-1:0]                    reserve;
    logic [CHILD_W-1:0]                      parent_child;
    logic [EXT_PORT_W-1:0]                   parent_port;
    logic                                    root;
    kin_dtype_e                              dtype;
    kin_op_e                                 opcode;
    logic [NCHILD_W-1:0]                     children;
    logic [SEQ_W-1:0]                        start_seq;
    logic [EPOCH_W-1:0]                      epoch;
    kin_group_state_e                        state;
  } kin_ctx_t;

  // ---------------------------------------------------------------------------
  // Group commands from the register block
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CMD_INSTALL = 2'd0,
    CMD_READ    = 2'd1,
    CMD_RETIRE  = 2'd2,
    CMD_ABORT   = 2'd3
  } kin_cmd_e;

  typedef enum logic [2:0] {
    CST_OK       = 3'd0,
    CST_BUSY     = 3'd1,
    CST_NO_SPACE = 3'd2,
    CST_EPOCH    = 3'd3,
    CST_INVALID  = 3'd4,
    CST_BAD_ARG  = 3'd5
  } kin_cmd_status_e;

  typedef struct packed {
    kin_cmd_e           op;
    logic [GROUP_W-1:0] group;
    kin_ctx_t           ctx;
  } kin_cmd_t;

  // Group operations from the context table to the chunk control block
  typedef enum logic [1:0] {
    GOP_INSTALL = 2'd0,
    GOP_ABORT   = 2'd1,
    GOP_RETIRE  = 2'd2
  } kin_grp_op_e;

  typedef struct packed {
    kin_grp_op_e         op;
    logic [GROUP_W-1:0]  group;
    logic [SEQ_W-1:0]    start_seq;
    logic [NCHILD_W-1:0] children;
    logic [EPOCH_W-1:0]  epoch;
  } kin_grp_op_t;

  // Slot reservation claim or release from the context table
  typedef struct packed {
    logic                 claim;
    logic [GROUP_W-1:0]   group;
    logic [ACCOUNT_W-1:0] amount;
    logic [NUM_BANKS-1:0] banks;
  } kin_resv_t;

  // ---------------------------------------------------------------------------
  // Ingress port to admission
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic                  vc;
    logic [LAND_TAG_W-1:0] tag;
    logic [EXT_PORT_W-1:0] ext_port;
    logic [1:0]            kind;
    logic [1:0]            opcode;
    logic [2:0]            dtype;
    logic [GROUP_W-1:0]    group;
    logic [EPOCH_W-1:0]    epoch;
    logic [SEQ_W-1:0]      seq;
    logic [CHILD_W-1:0]    child;
    logic [COUNT_W-1:0]    count;
    logic [BEATS_W-1:0]    beats;
  } kin_adm_req_t;

  // Decision back to the port, in request order per port and VC
  typedef struct packed {
    kin_drop_e          reason;     // DROP_NONE: admitted
    logic               write;      // payload goes to the store
    logic               overwrite;  // result from the parent over the retained partial
    logic [ENTRY_W-1:0] entry;
    logic [BANK_W-1:0]  bank;
  } kin_adm_rsp_t;

  // ---------------------------------------------------------------------------
  // Landing registers, one per admitted packet not yet written
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
  } kin_landing_t;

  // ---------------------------------------------------------------------------
  // Payload beat from a port through the crossbar to a bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic                  vc;
    logic [LAND_TAG_W-1:0] tag;
    logic [BANK_W-1:0]     bank;
    logic                  overwrite;
    logic                  stop;       // closes a stopped packet, carries no data
    logic [ENTRY_W-1:0]    entry;
    logic [CHILD_W-1:0]    child;
    logic [BEATS_W-1:0]    beats;      // packet length charged at admission
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } kin_wbeat_t;

  // Packet written, back to its port
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic                  vc;
    logic [LAND_TAG_W-1:0] tag;
  } kin_landed_t;

  // ---------------------------------------------------------------------------
  // Chunk descriptor from the tracker to the scheduler and sequencer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ENTRY_W-1:0]  entry;
    logic [SEQ_W-1:0]    seq;
    logic [COUNT_W-1:0]  count;
    logic [BEATS_W-1:0]  beats;
    logic [NCHILD_W-1:0] children;
    kin_op_e             opcode;
    kin_dtype_e          dtype;
    logic                root;
    logic [BANK_W-1:0]   result_bank;
  } kin_chunk_t;

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  // Reduction row read: one child's chain, beat by beat
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [CHILD_W-1:0] child;
    logic [BEATS_W-1:0] beats;
    logic               keep;   // result child: chain is kept for the in-place write
    logic [1:0]         row;
  } kin_row_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_IDX_W-1:0] beat;
    logic [1:0]            row;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } kin_row_beat_t;

  // In-place result beat
  typedef struct packed {
    logic [ENTRY_W-1:0]    entry;
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } kin_rwrite_t;

  // Result read for the replicator. A whole read starts only once every beat
  // of the result is written.
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [BEATS_W-1:0] beats;
    logic               lane;
    logic               whole;
  } kin_rread_req_t;

  typedef struct packed {
    logic                  lane;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  last;
    logic [BEAT_W-1:0]     data;
  } kin_rread_beat_t;

  // Free walker
  typedef enum logic [1:0] {
    FREE_ENTRY  = 2'd0,
    FREE_RESULT = 2'd1,
    FREE_CLEAR  = 2'd2
  } kin_free_e;

  typedef struct packed {
    kin_free_e          mode;
    logic [ENTRY_W-1:0] entry;
  } kin_free_req_t;

  // Slots returned to a group's account
  typedef struct packed {
    logic               valid;
    logic [GROUP_W-1:0] group;
    logic [BEATS_W-1:0] count;
  } kin_credit_t;

  // Chunk charge of an admission lane: children_in_bank(children, b) * beats
  // slots in every bank b, answered three cycles after it is presented
  typedef struct packed {
    logic [GROUP_W-1:0]   group;
    logic [NCHILD_W-1:0]  children;
    logic [BEATS_W-1:0]   beats;
    logic [ACCOUNT_W-1:0] reserve;
  } kin_charge_t;

  // Charged slots never written, returned when a chunk is discarded or aborted
  typedef struct packed {
    logic [GROUP_W-1:0]      group;
    logic [MAX_CHILDREN-1:0] missing;  // children charged and not stored
    logic [BEATS_W-1:0]      beats;
  } kin_return_t;

  // Children of a group of n held in bank b: ceil((n - b) / 8) for b < n
  function automatic logic [BANK_CHILDREN_W-1:0] children_in_bank(
      input logic [NCHILD_W-1:0] children, input logic [BANK_W-1:0] bank);
    logic [NCHILD_W-1:0] above;
    if (children <= NCHILD_W'(bank)) return '0;
    above = children - NCHILD_W'(bank) - NCHILD_W'(1);
    return BANK_CHILDREN_W'(above >> BANK_W) + BANK_CHILDREN_W'(1);
  endfunction

  // Slots of a chunk charge in one bank
  function automatic logic [BANK_CHARGE_W-1:0] bank_charge(input logic [NCHILD_W-1:0] children,
                                                           input logic [BANK_W-1:0] bank,
                                                           input logic [BEATS_W-1:0] beats);
    return BANK_CHARGE_W'(children_in_bank(children, bank)) * BANK_CHARGE_W'(beats);
  endfunction

  // Signed change of a slot account or pool total
  typedef logic signed [ACCOUNT_W+1:0] kin_slot_delta_t;

  function automatic kin_slot_delta_t slot_delta(input logic [ACCOUNT_W-1:0] value);
    return kin_slot_delta_t'({2'b00, value});
  endfunction

  function automatic kin_slot_delta_t slot_delta_beats(input logic [BEATS_W-1:0] beats);
    return kin_slot_delta_t'({{($bits(kin_slot_delta_t) - BEATS_W) {1'b0}}, beats});
  endfunction

  // ---------------------------------------------------------------------------
  // Replicator jobs
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    JOB_MULTICAST = 3'd0,
    JOB_UP        = 3'd1,
    JOB_REPLAY    = 3'd2,
    JOB_RESEND    = 3'd3,
    JOB_ACK_UP    = 3'd4,
    JOB_RETRY     = 3'd5
  } kin_job_e;

  typedef struct packed {
    kin_job_e           kind;
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [EPOCH_W-1:0] epoch;
    logic [COUNT_W-1:0] count;
    logic [BEATS_W-1:0] beats;
    kin_op_e            opcode;
    kin_dtype_e         dtype;
    logic [CHILD_W-1:0] child;
    logic [BANK_W-1:0]  bank;
  } kin_job_t;

  // Replicator job prepared when its chunk issues, from the scheduler
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [COUNT_W-1:0] count;
    logic [BEATS_W-1:0] beats;
    kin_op_e            opcode;
    kin_dtype_e         dtype;
    logic               root;
    logic [BANK_W-1:0]  bank;
  } kin_prep_t;

  // Send-ups of the prepared slots whose emission has ended
  typedef struct packed {
    logic [PREP_DEPTH-1:0]              valid;
    logic [PREP_DEPTH-1:0][ENTRY_W-1:0] entry;
    logic [PREP_DEPTH-1:0][SEQ_W-1:0]   seq;
  } kin_served_t;

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    kin_drop_e         reason;
  } kin_drop_event_t;

  typedef struct packed {
    logic               valid;
    kin_drop_e          reason;
    logic [PORT_W-1:0]  port;
    logic [GROUP_W-1:0] group;
    logic [SEQ_W-1:0]   seq;
    logic [CHILD_W-1:0] child;
  } kin_error_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] elem_size_log2(input logic [2:0] dtype);
    case (dtype)
      DT_FP32, DT_INT32: return 3'd2;
      DT_BF16, DT_FP16:  return 3'd1;
      default:           return 3'd0;
    endcase
  endfunction

  // Payload beats of a packet: ceil(count * size / 128), as shifts
  function automatic logic [BEATS_W-1:0] count_to_beats(input logic [COUNT_W-1:0] count,
                                                        input logic [2:0] dtype);
    logic [COUNT_W+1:0] bytes;
    bytes = {2'b00, count} << elem_size_log2(dtype);
    return BEATS_W'((bytes + (COUNT_W + 2)'(KEEP_W - 1)) >> $clog2(KEEP_W));
  endfunction

  // Largest legal element count per type
  function automatic logic [COUNT_W-1:0] max_count(input logic [2:0] dtype);
    return COUNT_W'((MAX_BEATS * KEEP_W) >> elem_size_log2(dtype));
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_of(input logic [GROUP_W-1:0] group,
                                                  input logic [SEQ_W-1:0] seq);
    return {group, seq[2:0]};
  endfunction

  // Result child ((seq + group) mod 8) mod min(n, 8), from a constant table
  function automatic logic [BANK_W-1:0] result_child(input logic [SEQ_W-1:0] seq,
                                                     input logic [GROUP_W-1:0] group,
                                                     input logic [NCHILD_W-1:0] children);
    logic [2:0] spread;
    logic [3:0] width;
    spread = seq[2:0] + group[2:0];
    width  = (children >= NCHILD_W'(8)) ? 4'd8 : children[3:0];
    case (width)
      4'd1:    return 3'd0;
      4'd2:    return {2'b00, spread[0]};
      4'd3:    return (spread >= 3'd6) ? spread - 3'd6 : (spread >= 3'd3) ? spread - 3'd3 : spread;
      4'd4:    return {1'b0, spread[1:0]};
      4'd5:    return (spread >= 3'd5) ? spread - 3'd5 : spread;
      4'd6:    return (spread >= 3'd6) ? spread - 3'd6 : spread;
      4'd7:    return (spread == 3'd7) ? 3'd0 : spread;
      default: return spread;
    endcase
  endfunction

endpackage
