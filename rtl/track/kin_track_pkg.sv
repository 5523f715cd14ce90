// =============================================================================
// kin_track_pkg.sv : chunk control types and sizes
// =============================================================================

package kin_track_pkg;

  import kin_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int HALF_ENTRIES = NUM_ENTRIES / 2;
  localparam int HALF_W = ENTRY_W - 1;
  localparam int TIME_W = 13;
  localparam int TICK_W = 10;
  localparam int SWEEP_INTERVAL = 8;
  localparam int JOB_QUEUE_DEPTH = 16;
  localparam int JOB_SENT_DEPTH = 16;
  localparam int JOB_PLACES_W = $clog2(JOB_QUEUE_DEPTH + JOB_SENT_DEPTH + 1);
  localparam int ISSUE_LEAD = 4;
  localparam int ISSUE_FREE = ISSUE_LEAD + 2;
  localparam int FREE_DEPTH = 8;
  localparam int DISCARD_DEPTH = 4;
  localparam int EXPIRE_DEPTH = 16;
  localparam int RELEASE_DEPTH = 16;
  localparam int RES_START_DEPTH = 64;
  localparam int RES_START_HOLD = 16;
  localparam int EVENT_FIFO_DEPTH = 16;
  localparam int EVENT_HOLD = 2;
  // A stop can free the landing register of a late packet whose event is
  // still in its port's event path (one register per VC and the port's own)
  localparam int LATE_PATH = NUM_VCS + 1;
  localparam int LATE_BOUND = EVENT_HOLD + NUM_VCS * LAND_SLOTS + LATE_PATH;
  localparam int FINAL_BOUND = EVENT_HOLD + LAND_SLOTS;
  localparam int RES_START_AFTER_HOLD = RES_START_DEPTH - RES_START_HOLD;
  localparam int DRAIN_CYCLES = 12;
  localparam int MARK_DEPTH = 16;
  localparam int MARK_W = $clog2(MARK_DEPTH + 1);
  localparam int STAMP_W = RESEND_DELAY_W + 5;

  // Resources reserved at selection, one bit each
  localparam int RES_JOB0 = 0;
  localparam int RES_JOB1 = 1;
  localparam int RES_FREE = 2;
  localparam int RES_DISC = 3;
  localparam int NUM_RES = 4;

  // ---------------------------------------------------------------------------
  // Tracker entry
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ES_COLLECT   = 3'd0,
    ES_DISCARD   = 3'd1,
    ES_ISSUED    = 3'd2,
    ES_PARTIAL   = 3'd3,
    ES_OVERWRITE = 3'd4,
    ES_FINAL     = 3'd5,
    ES_DONE      = 3'd6,
    ES_TIMED_OUT = 3'd7
  } kin_entry_state_e;

  // stored doubles as the ack bitmap once the entry is final, and marked
  // holds a partial for a delayed resend
  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    kin_entry_state_e        state;
    logic                    marked;
    logic [MAX_CHILDREN-1:0] seen;
    logic [MAX_CHILDREN-1:0] stored;
    logic                    count_valid;
    logic [COUNT_W-1:0]      count;
    logic [EPOCH_W-1:0]      epoch;
    logic [TIME_W-1:0]       start;
  } kin_entry_t;

  localparam int ENTRY_WORD_W = $bits(kin_entry_t);

  // ---------------------------------------------------------------------------
  // Lane operations
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    LOP_PORT        = 4'd0,
    LOP_RES_START   = 4'd1,
    LOP_FINAL       = 4'd2,
    LOP_RELEASE     = 4'd3,
    LOP_LATE        = 4'd4,
    LOP_SWEEP       = 4'd5,
    LOP_DISCARD_END = 4'd6,
    LOP_INIT        = 4'd7,
    LOP_PROBE       = 4'd8,
    LOP_RESEND      = 4'd9,
    LOP_EXPIRE      = 4'd10
  } kin_lane_op_e;

  typedef struct packed {
    kin_lane_op_e       op;
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [EPOCH_W-1:0] epoch;
    logic [NUM_RES-1:0] resv;
    logic               due;
    kin_adm_req_t       req;
  } kin_lane_op_t;

  // Internal operation as queued by its source
  typedef struct packed {
    kin_lane_op_e       op;
    logic [ENTRY_W-1:0] entry;
    logic [SEQ_W-1:0]   seq;
    logic [EPOCH_W-1:0] epoch;
  } kin_int_op_t;

  // ---------------------------------------------------------------------------
  // Recovery requests from the lanes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic [BANK_W-1:0]  bank;
  } kin_free_pend_t;

  // A discard of a charged chunk carries its never-written slots
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic               stop_only;
    logic               charged;
    kin_return_t        item;
  } kin_discard_req_t;

  // Operations that may leave a recovery request or jobs behind. A result
  // start brings the job room that its chunk took at issue.
  function automatic logic [NUM_RES-1:0] int_op_needs(input kin_lane_op_e op);
    case (op)
      LOP_RES_START, LOP_FINAL: return NUM_RES'((1 << RES_JOB0) | (1 << RES_JOB1));
      LOP_RELEASE:              return NUM_RES'(1 << RES_FREE);
      LOP_LATE:                 return NUM_RES'(1 << RES_DISC);
      default:                  return '0;
    endcase
  endfunction

endpackage
