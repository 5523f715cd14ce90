// =============================================================================
// kin_store_pkg.sv : operand store internal types
// =============================================================================

package kin_store_pkg;

  import kin_pkg::*;

  // ---------------------------------------------------------------------------
  // Quarter geometry
  // ---------------------------------------------------------------------------
  localparam int QUARTER_SLOTS = BANK_SLOTS / QUARTERS;
  localparam int INDEX_W = $clog2(QUARTER_SLOTS);
  localparam int LINK_W = 32;
  localparam int POOL_DEPTH = 2;

  // ---------------------------------------------------------------------------
  // Chain structures
  // ---------------------------------------------------------------------------
  localparam int CHAINS_MAX = ROWS;
  localparam int CHAINS_W = 3;
  localparam int HEAD_PACK = 4;

  // Link word beside each slot; entry and beat are kept for checking only
  typedef struct packed {
    logic [3:0]            spare;
    logic [BEAT_IDX_W-1:0] beat;
    logic [ENTRY_W-1:0]    entry;
    logic [SLOT_W-1:0]     next;
  } kin_link_t;

  // Head table word, one per tracker entry
  typedef struct packed {
    logic                kept_valid;
    logic [SLOT_W-1:0]   kept;
    logic [CHAINS_W-1:0] count;
    logic [SLOT_W-1:0]   head;
  } kin_head_t;

  localparam int HEAD_W = $bits(kin_head_t);

  // Descriptor, indexed by the head slot of a chain
  typedef struct packed {
    logic [SLOT_W-1:0]  prev;
    logic [CHILD_W-1:0] child;
    logic [BEATS_W-1:0] slots;
  } kin_desc_t;

  localparam int DESC_W = $bits(kin_desc_t);

  // ---------------------------------------------------------------------------
  // Head table operations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    HOP_READ        = 3'd0,
    HOP_COMMIT      = 3'd1,
    HOP_TAKE        = 3'd2,
    HOP_KEEP        = 3'd3,
    HOP_FREE_ENTRY  = 3'd4,
    HOP_FREE_RESULT = 3'd5,
    HOP_CLEAR       = 3'd6
  } kin_head_op_e;

  typedef struct packed {
    kin_head_op_e       op;
    logic [ENTRY_W-1:0] entry;
    logic [SLOT_W-1:0]  slot;
  } kin_head_req_t;

  // Requesters of the head table, in grant priority order
  localparam int HREQ_ROW = 0;
  localparam int HREQ_RLANE0 = 1;
  localparam int HREQ_RLANE1 = 2;
  localparam int HREQ_COMMIT = 3;
  localparam int HREQ_OWOPEN = 4;
  localparam int HREQ_WALKER = 5;
  localparam int HREQS = 6;

  // Requesters of the descriptor read port
  localparam int DREQ_ROW = 0;
  localparam int DREQ_WALKER = 1;
  localparam int DREQS = 2;

  // Readers and the result landing reserve a quarter one cycle ahead
  localparam int READERS = 4;
  localparam int READER_ROW = 0;
  localparam int READER_RES0 = 1;
  localparam int READER_RES1 = 2;
  localparam int READER_LAND = 3;

  // Slot returns to the free map
  localparam int FREES = 3;
  localparam int FREE_ROW = 0;
  localparam int FREE_WALKER = 1;
  localparam int FREE_STOP = 2;

  // Results open for writing in one bank. Direct and combined results each
  // reach the write-back queue in chunk order, so at most one of each is
  // taken and unfinished, and the write buffer can hold the last beat of one
  // more. Beat 0 waits for a free record.
  localparam int OPEN_RESULTS = 3;

  // A result being written is read once this many of its beats are written,
  // each in the cycle after the one before. A read that starts closer to the
  // write, or behind a write that has fallen behind one beat per cycle since,
  // would catch up with it inside the packet. A result that never shows such
  // a run is read whole.
  localparam int RESULT_START = 4;
  localparam int RUN_W = $clog2(RESULT_START + 1);

  // Slot takes of the two write lanes, before the quarter grants. The bank
  // forms the takes from these and the grants, outside the write lanes, so
  // that the grants reach the allocator without the lanes' decisions.
  typedef struct packed {
    logic lane0;   // lane 0 takes a slot when granted
    logic open1;   // an opening beat takes its second slot when lane 0 is granted
    logic lane1;   // lane 1 takes a slot when granted and lane 0 goes
    logic stop0;   // lane 0 goes without a grant
    logic write0;  // lane 0 goes when granted
  } kin_take_t;

  // Credit sources
  localparam int CREDITS = 3;
  localparam int CREDIT_COMMIT = 0;
  localparam int CREDIT_ROW = 1;
  localparam int CREDIT_WALKER = 2;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [BEATS_W-1:0] count;
  } kin_credit_item_t;

  // Record of a closed packet on its way to the head table
  typedef struct packed {
    logic                  chain;
    logic [ENTRY_W-1:0]    entry;
    logic [CHILD_W-1:0]    child;
    logic [SLOT_W-1:0]     head;
    logic [BEATS_W-1:0]    slots;
    logic [BEATS_W-1:0]    credit;
    logic [PORT_W-1:0]     port;
    logic                  vc;
    logic [LAND_TAG_W-1:0] tag;
  } kin_commit_t;

  function automatic logic [QUARTER_W-1:0] quarter_of(input logic [SLOT_W-1:0] slot);
    return slot[SLOT_W-1-:QUARTER_W];
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(input logic [SLOT_W-1:0] slot);
    return slot[INDEX_W-1:0];
  endfunction

endpackage
