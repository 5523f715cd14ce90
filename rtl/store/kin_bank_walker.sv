// =============================================================================
// kin_bank_walker.sv : free walker for entry, result and clear
// =============================================================================

module kin_bank_walker
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // free requests
    input  logic                                        i_req_valid,
    output logic                                        o_req_ready,
    input  kin_free_req_t                               i_req,
    output logic                                        o_done_valid,
    output logic             [ ENTRY_W-1:0]             o_done_entry,
    // head table
    output logic                                        o_hreq_valid,
    output kin_head_req_t                               o_hreq,
    input  logic                                        i_hreq_grant,
    input  logic                                        i_hrsp_valid,
    input  kin_head_t                                   i_hrsp_word,
    // descriptors
    output logic                                        o_dreq_valid,
    output logic             [  SLOT_W-1:0]             o_dreq_slot,
    input  logic                                        i_dreq_grant,
    input  logic                                        i_drsp_valid,
    input  kin_desc_t                                   i_drsp,
    // link reads
    output logic                                        o_link_request,
    output logic             [  SLOT_W-1:0]             o_link_slot,
    input  logic                                        i_link_grant,
    input  logic             [QUARTERS-1:0][LINK_W-1:0] i_rlink,
    // freed slots and their credits
    output logic                                        o_free_valid,
    output logic             [  SLOT_W-1:0]             o_free_slot,
    output logic                                        o_credit_valid,
    input  logic                                        i_credit_ready,
    output kin_credit_item_t                            o_credit
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_HEAD,
    S_HEAD_RSP,
    S_NEXT_CHAIN,
    S_DESC,
    S_DESC_RSP,
    S_FREE,
    S_LINK_RSP
  } state_e;

  state_e                       state_r;
  state_e                       state_nxt;
  kin_free_req_t                req_r;
  logic          [CHAINS_W-1:0] list_left_r;
  logic          [CHAINS_W-1:0] list_left_nxt;
  logic          [  SLOT_W-1:0] list_slot_r;
  logic          [  SLOT_W-1:0] list_slot_nxt;
  logic                         kept_pending_r;
  logic                         kept_pending_nxt;
  logic          [  SLOT_W-1:0] kept_slot_r;
  logic          [  SLOT_W-1:0] kept_slot_nxt;
  logic                         in_list_r;
  logic                         in_list_nxt;
  logic          [  SLOT_W-1:0] current_r;
  logic          [  SLOT_W-1:0] current_nxt;
  logic          [ BEATS_W-1:0] remaining_r;
  logic          [ BEATS_W-1:0] remaining_nxt;
  logic          [ BEATS_W-1:0] freed_r;
  logic          [ BEATS_W-1:0] freed_nxt;
  logic                         done_nxt;
  logic                         done_r;
  kin_link_t                    link;

  assign link = kin_link_t'(i_rlink[quarter_of(current_r)]);

  assign o_req_ready = (state_r == S_IDLE);

  assign o_hreq_valid = (state_r == S_HEAD);
  assign o_hreq.entry = req_r.entry;
  assign o_hreq.slot = '0;
  always_comb begin
    case (req_r.mode)
      FREE_ENTRY:  o_hreq.op = HOP_FREE_ENTRY;
      FREE_RESULT: o_hreq.op = HOP_FREE_RESULT;
      default:     o_hreq.op = HOP_CLEAR;
    endcase
  end

  assign o_dreq_valid = (state_r == S_DESC);
  assign o_dreq_slot = current_r;

  assign o_link_request = (state_r == S_FREE) && (remaining_r > BEATS_W'(1));
  assign o_link_slot = current_r;

  assign o_credit.group = req_r.entry[ENTRY_W-1-:GROUP_W];

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt        = state_r;
    list_left_nxt    = list_left_r;
    list_slot_nxt    = list_slot_r;
    kept_pending_nxt = kept_pending_r;
    kept_slot_nxt    = kept_slot_r;
    in_list_nxt      = in_list_r;
    current_nxt      = current_r;
    remaining_nxt    = remaining_r;
    freed_nxt        = freed_r;
    done_nxt         = 1'b0;
    o_free_valid     = 1'b0;
    o_free_slot      = current_r;
    o_credit_valid   = 1'b0;
    o_credit.count   = freed_r + BEATS_W'(1);

    case (state_r)
      S_IDLE: begin
        if (i_req_valid) begin
          state_nxt = S_HEAD;
        end
      end

      S_HEAD: begin
        if (i_hreq_grant) begin
          state_nxt = S_HEAD_RSP;
        end
      end

      S_HEAD_RSP: begin
        list_left_nxt    = (req_r.mode == FREE_ENTRY) ? i_hrsp_word.count : '0;
        list_slot_nxt    = i_hrsp_word.head;
        kept_pending_nxt = (req_r.mode != FREE_CLEAR) && i_hrsp_word.kept_valid;
        kept_slot_nxt    = i_hrsp_word.kept;
        state_nxt        = S_NEXT_CHAIN;
      end

      // List chains first, then the kept chain
      S_NEXT_CHAIN: begin
        freed_nxt = '0;
        if (list_left_r != '0) begin
          list_left_nxt = list_left_r - CHAINS_W'(1);
          current_nxt   = list_slot_r;
          in_list_nxt   = 1'b1;
          state_nxt     = S_DESC;
        end else if (kept_pending_r) begin
          kept_pending_nxt = 1'b0;
          current_nxt      = kept_slot_r;
          in_list_nxt      = 1'b0;
          state_nxt        = S_DESC;
        end else begin
          done_nxt  = 1'b1;
          state_nxt = S_IDLE;
        end
      end

      S_DESC: begin
        if (i_dreq_grant) begin
          state_nxt = S_DESC_RSP;
        end
      end

      S_DESC_RSP: begin
        remaining_nxt = i_drsp.slots;
        if (in_list_r) begin
          list_slot_nxt = i_drsp.prev;
        end
        state_nxt = (i_drsp.slots == '0) ? S_NEXT_CHAIN : S_FREE;
      end

      S_FREE: begin
        if (remaining_r == BEATS_W'(1)) begin
          o_credit_valid = 1'b1;
          if (i_credit_ready) begin
            o_free_valid = 1'b1;
            state_nxt    = S_NEXT_CHAIN;
          end
        end else if (i_link_grant) begin
          state_nxt = S_LINK_RSP;
        end
      end

      // Free a slot only after its link has been read
      S_LINK_RSP: begin
        o_free_valid  = 1'b1;
        current_nxt   = link.next;
        remaining_nxt = remaining_r - BEATS_W'(1);
        freed_nxt     = freed_r + BEATS_W'(1);
        state_nxt     = S_FREE;
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      list_left_r    <= '0;
      kept_pending_r <= 1'b0;
      remaining_r    <= '0;
      freed_r        <= '0;
      done_r         <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      list_left_r    <= list_left_nxt;
      kept_pending_r <= kept_pending_nxt;
      remaining_r    <= remaining_nxt;
      freed_r        <= freed_nxt;
      done_r         <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_req_valid) begin
      req_r <= i_req;
    end
    list_slot_r <= list_slot_nxt;
    kept_slot_r <= kept_slot_nxt;
    in_list_r   <= in_list_nxt;
    current_r   <= current_nxt;
  end

  assign o_done_valid = done_r;
  assign o_done_entry = req_r.entry;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_head_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_HEAD_RSP |-> i_hrsp_valid);

  a_desc_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_DESC_RSP |-> i_drsp_valid && int'(i_drsp.slots) <= MAX_BEATS);

  a_list_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_HEAD_RSP && req_r.mode == FREE_ENTRY |-> int'(i_hrsp_word.count) <= CHAINS_MAX);

  a_link_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_LINK_RSP |-> link.entry == req_r.entry);
`endif

endmodule
