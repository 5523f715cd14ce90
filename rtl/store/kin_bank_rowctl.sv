// =============================================================================
// kin_bank_rowctl.sv : row request setup and row credits
// =============================================================================

module kin_bank_rowctl
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // row requests
    input  logic                                          i_req_valid,
    output logic                                          o_req_ready,
    input  kin_row_req_t                                  i_req,
    // head table
    output logic                                          o_hreq_valid,
    output kin_head_req_t                                 o_hreq,
    input  logic                                          i_hreq_grant,
    input  logic                                          i_hrsp_valid,
    input  kin_head_t                                     i_hrsp_word,
    // descriptor walk
    output logic                                          o_dreq_valid,
    output logic             [    SLOT_W-1:0]             o_dreq_slot,
    input  logic                                          i_dreq_grant,
    input  logic                                          i_drsp_valid,
    input  kin_desc_t                                     i_drsp,
    // set for the read engine
    input  logic                                          i_can_load,
    output logic                                          o_load,
    output logic             [  CHAINS_W-1:0]             o_count,
    output logic             [   BEATS_W-1:0]             o_beats,
    output logic             [   ENTRY_W-1:0]             o_entry,
    output logic             [CHAINS_MAX-1:0][SLOT_W-1:0] o_head,
    output logic             [CHAINS_MAX-1:0]             o_free,
    output logic             [CHAINS_MAX-1:0][       1:0] o_row,
    // slots freed by the read engine
    input  logic                                          i_freed,
    input  logic                                          i_set_done,
    output logic                                          o_hold,
    output logic                                          o_credit_valid,
    input  logic                                          i_credit_ready,
    output kin_credit_item_t                              o_credit
);

  localparam int REQ_DEPTH = 8;
  localparam int CREDIT_DEPTH = 4;
  localparam int CHAIN_IDX_W = $clog2(CHAINS_MAX);

  typedef enum logic [2:0] {
    S_IDLE,
    S_TAKE_RSP,
    S_WALK,
    S_WALK_RSP,
    S_GATHER,
    S_FINISH
  } state_e;

  state_e                                      state_r;
  state_e                                      state_nxt;
  logic         [    ENTRY_W-1:0]              entry_r;
  logic         [    ENTRY_W-1:0]              entry_nxt;
  logic         [   CHAINS_W-1:0]              count_r;
  logic         [   CHAINS_W-1:0]              count_nxt;
  logic         [   CHAINS_W-1:0]              index_r;
  logic         [   CHAINS_W-1:0]              index_nxt;
  logic         [     SLOT_W-1:0]              walk_slot_r;
  logic         [     SLOT_W-1:0]              walk_slot_nxt;
  logic         [ CHAINS_MAX-1:0][ SLOT_W-1:0] chain_slot_r;
  logic         [ CHAINS_MAX-1:0][ SLOT_W-1:0] chain_slot_nxt;
  logic         [ CHAINS_MAX-1:0][CHILD_W-1:0] chain_child_r;
  logic         [ CHAINS_MAX-1:0][CHILD_W-1:0] chain_child_nxt;
  logic         [ CHAINS_MAX-1:0][ SLOT_W-1:0] head_r;
  logic         [ CHAINS_MAX-1:0][ SLOT_W-1:0] head_nxt;
  logic         [ CHAINS_MAX-1:0]              free_r;
  logic         [ CHAINS_MAX-1:0]              free_nxt;
  logic         [ CHAINS_MAX-1:0][        1:0] row_r;
  logic         [ CHAINS_MAX-1:0][        1:0] row_nxt;
  logic         [    BEATS_W-1:0]              beats_r;
  logic         [    BEATS_W-1:0]              beats_nxt;
  logic                                        keep_pending_r;
  logic                                        keep_pending_nxt;
  logic         [     SLOT_W-1:0]              keep_slot_r;
  logic         [     SLOT_W-1:0]              keep_slot_nxt;
  logic                                        load_pending_r;
  logic                                        load_pending_nxt;

  logic                                        req_valid;
  logic                                        req_pop;
  kin_row_req_t                                req_head;
  logic                                        match_found;
  logic         [CHAIN_IDX_W-1:0]              match_index;

  kin_fifo #(
      .WIDTH($bits(kin_row_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(o_req_ready),
      .i_data (i_req),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req_head),
      .o_count()
  );

  // ---------------------------------------------------------------------------
  // Chain of the requested child
  // ---------------------------------------------------------------------------
  always_comb begin
    match_found = 1'b0;
    match_index = '0;
    for (int chain = CHAINS_MAX - 1; chain >= 0; chain--) begin
      if (CHAINS_W'(chain) < count_r && chain_child_r[chain] == req_head.child) begin
        match_found = 1'b1;
        match_index = CHAIN_IDX_W'(chain);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Setup sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt        = state_r;
    entry_nxt        = entry_r;
    count_nxt        = count_r;
    index_nxt        = index_r;
    walk_slot_nxt    = walk_slot_r;
    chain_slot_nxt   = chain_slot_r;
    chain_child_nxt  = chain_child_r;
    head_nxt         = head_r;
    free_nxt         = free_r;
    row_nxt          = row_r;
    beats_nxt        = beats_r;
    keep_pending_nxt = keep_pending_r;
    keep_slot_nxt    = keep_slot_r;
    load_pending_nxt = load_pending_r;
    req_pop          = 1'b0;
    o_hreq_valid     = 1'b0;
    o_hreq.op        = HOP_TAKE;
    o_hreq.entry     = req_head.entry;
    o_hreq.slot      = '0;
    o_dreq_valid     = 1'b0;
    o_dreq_slot      = walk_slot_r;

    case (state_r)
      S_IDLE: begin
        o_hreq_valid = req_valid;
        if (req_valid && i_hreq_grant) begin
          entry_nxt = req_head.entry;
          state_nxt = S_TAKE_RSP;
        end
      end

      // One chain needs no walk, so the request is taken at once
      S_TAKE_RSP: begin
        count_nxt         = (i_hrsp_word.count == '0) ? CHAINS_W'(1) : i_hrsp_word.count;
        chain_slot_nxt[0] = i_hrsp_word.head;
        walk_slot_nxt     = i_hrsp_word.head;
        index_nxt         = '0;
        keep_pending_nxt  = 1'b0;
        if (i_hrsp_word.count <= CHAINS_W'(1)) begin
          head_nxt[0]      = i_hrsp_word.head;
          free_nxt         = '0;
          free_nxt[0]      = !req_head.keep;
          row_nxt[0]       = req_head.row;
          beats_nxt        = req_head.beats;
          keep_pending_nxt = req_head.keep;
          keep_slot_nxt    = i_hrsp_word.head;
          load_pending_nxt = 1'b1;
          req_pop          = 1'b1;
          state_nxt        = S_FINISH;
        end else begin
          state_nxt = S_WALK;
        end
      end

      S_WALK: begin
        o_dreq_valid = 1'b1;
        if (i_dreq_grant) begin
          state_nxt = S_WALK_RSP;
        end
      end

      S_WALK_RSP: begin
        chain_slot_nxt[index_r[CHAIN_IDX_W-1:0]]  = walk_slot_r;
        chain_child_nxt[index_r[CHAIN_IDX_W-1:0]] = i_drsp.child;
        walk_slot_nxt                             = i_drsp.prev;
        if (index_r == count_r - CHAINS_W'(1)) begin
          index_nxt = '0;
          free_nxt  = '0;
          state_nxt = S_GATHER;
        end else begin
          index_nxt = index_r + CHAINS_W'(1);
          state_nxt = S_WALK;
        end
      end

      S_GATHER: begin
        if (req_valid) begin
          req_pop                            = 1'b1;
          head_nxt[index_r[CHAIN_IDX_W-1:0]] = chain_slot_r[match_index];
          free_nxt[index_r[CHAIN_IDX_W-1:0]] = !req_head.keep;
          row_nxt[index_r[CHAIN_IDX_W-1:0]]  = req_head.row;
          beats_nxt                          = req_head.beats;
          if (req_head.keep) begin
            keep_pending_nxt = 1'b1;
            keep_slot_nxt    = chain_slot_r[match_index];
          end
          if (index_r == count_r - CHAINS_W'(1)) begin
            load_pending_nxt = 1'b1;
            state_nxt        = S_FINISH;
          end else begin
            index_nxt = index_r + CHAINS_W'(1);
          end
        end
      end

      S_FINISH: begin
        o_hreq_valid = keep_pending_r;
        o_hreq.op    = HOP_KEEP;
        o_hreq.entry = entry_r;
        o_hreq.slot  = keep_slot_r;
        if (keep_pending_r && i_hreq_grant) begin
          keep_pending_nxt = 1'b0;
        end
        if (load_pending_r && i_can_load) begin
          load_pending_nxt = 1'b0;
        end
        if (!keep_pending_nxt && !load_pending_nxt) begin
          state_nxt = S_IDLE;
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase
  end

  assign o_load  = (state_r == S_FINISH) && load_pending_r && i_can_load;
  assign o_count = count_r;
  assign o_beats = beats_r;
  assign o_entry = entry_r;
  assign o_head  = head_r;
  assign o_free  = free_r;
  assign o_row   = row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      count_r        <= '0;
      index_r        <= '0;
      keep_pending_r <= 1'b0;
      load_pending_r <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      count_r        <= count_nxt;
      index_r        <= index_nxt;
      keep_pending_r <= keep_pending_nxt;
      load_pending_r <= load_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r       <= entry_nxt;
    walk_slot_r   <= walk_slot_nxt;
    chain_slot_r  <= chain_slot_nxt;
    chain_child_r <= chain_child_nxt;
    head_r        <= head_nxt;
    free_r        <= free_nxt;
    row_r         <= row_nxt;
    beats_r       <= beats_nxt;
    keep_slot_r   <= keep_slot_nxt;
  end

  // ---------------------------------------------------------------------------
  // Row credits, flushed per set or every MAX_BEATS slots
  // ---------------------------------------------------------------------------
  logic             [               GROUP_W-1:0] credit_group_r;
  logic             [               BEATS_W-1:0] credit_count_r;
  logic             [               BEATS_W-1:0] credit_count_nxt;
  logic                                          credit_push;
  kin_credit_item_t                              credit_item;
  logic             [$clog2(CREDIT_DEPTH+1)-1:0] credit_fill;
  logic                                          credit_room;

  always_comb begin
    credit_count_nxt = credit_count_r + BEATS_W'(i_freed);
    credit_push       = (credit_count_nxt != '0) &&
        (i_set_done || credit_count_nxt == BEATS_W'(MAX_BEATS));
    credit_item.group = credit_group_r;
    credit_item.count = credit_count_nxt;
    if (credit_push) begin
      credit_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_count_r <= '0;
    end else begin
      credit_count_r <= credit_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_load) begin
      credit_group_r <= entry_r[ENTRY_W-1-:GROUP_W];
    end
  end

  kin_fifo #(
      .WIDTH($bits(kin_credit_item_t)),
      .DEPTH(CREDIT_DEPTH)
  ) u_credits (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(credit_push),
      .o_ready(credit_room),
      .i_data (credit_item),
      .o_valid(o_credit_valid),
      .i_ready(i_credit_ready),
      .o_data (o_credit),
      .o_count(credit_fill)
  );

  // The reads reserved before the hold can still free one more set
  assign o_hold = (int'(credit_fill) >= CREDIT_DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_push |-> credit_room);

  a_chains_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_TAKE_RSP |-> i_hrsp_valid && i_hrsp_word.count != '0 &&
      int'(i_hrsp_word.count) <= CHAINS_MAX);

  a_same_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_GATHER && req_valid |-> req_head.entry == entry_r && match_found);

  a_same_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_GATHER && req_valid && index_r != '0 |-> req_head.beats == beats_r);

  a_walk_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_WALK_RSP |-> i_drsp_valid);

  a_request_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> i_req.beats != '0 && int'(i_req.beats) <= MAX_BEATS);
`endif

endmodule
