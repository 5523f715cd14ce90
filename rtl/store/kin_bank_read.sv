// =============================================================================
// kin_bank_read.sv : chain read engine, one beat per cycle
// =============================================================================

module kin_bank_read
  import kin_pkg::*;
  import kin_store_pkg::*;
#(
    parameter int   CHAINS = 1,
    parameter int   DEPTH  = 4,
    parameter int   META_W = 1,
    parameter logic BYPASS = 1'b0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // new set of chains read in lockstep
    output logic                              o_can_load,
    input  logic                              i_load,
    input  logic [  CHAINS_W-1:0]             i_count,
    input  logic [   BEATS_W-1:0]             i_beats,
    input  logic [   ENTRY_W-1:0]             i_entry,
    input  logic [    CHAINS-1:0][SLOT_W-1:0] i_head,
    input  logic [    CHAINS-1:0]             i_free,
    input  logic [    CHAINS-1:0][META_W-1:0] i_meta,
    // throttles
    input  logic                              i_hold,
    // written-beat limit of the beat planned again, the next beat and beat 0
    input  logic                              i_limit_stay,
    input  logic                              i_limit_step,
    input  logic                              i_limit_load,
    output logic [BEAT_IDX_W-1:0]             o_plan_beat,
    // quarter reserved one cycle ahead
    output logic                              o_plan_valid,
    output logic [ QUARTER_W-1:0]             o_plan_quarter,
    input  logic                              i_plan_grant,
    // read issued this cycle in the reserved quarter
    output logic                              o_reserved,
    output logic [ QUARTER_W-1:0]             o_reserved_quarter,
    output logic                              o_read,
    output logic [   INDEX_W-1:0]             o_read_index,
    input  logic [  QUARTERS-1:0][BEAT_W-1:0] i_rdata,
    input  logic [  QUARTERS-1:0][LINK_W-1:0] i_rlink,
    // slot freed by the read
    output logic                              o_free_valid,
    output logic [    SLOT_W-1:0]             o_free_slot,
    output logic                              o_done,
    output logic                              o_idle,
    // beat 0 read, and the next plan is for a later beat of the chain
    output logic                              o_begun,
    // output FIFO holds all but one of its places
    output logic                              o_in_hand,
    // beats out
    output logic                              o_valid,
    input  logic                              i_ready,
    output logic [    SLOT_W-1:0]             o_slot,
    output logic [BEAT_IDX_W-1:0]             o_beat,
    output logic [    META_W-1:0]             o_meta,
    output logic                              o_last,
    output logic [    BEAT_W-1:0]             o_data
);

  localparam int CHAIN_IDX_W = (CHAINS > 1) ? $clog2(CHAINS) : 1;
  localparam int OCC_W = $clog2(DEPTH + 1);
  localparam int TAG_W = SLOT_W + BEAT_IDX_W + META_W + 1;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [BEAT_IDX_W-1:0] beat;
    logic [META_W-1:0]     meta;
    logic                  last;
  } tag_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                       active_r;
  logic                                       active_nxt;
  logic      [   CHAINS_W-1:0]                count_r;
  logic      [   CHAINS_W-1:0]                count_nxt;
  logic      [    BEATS_W-1:0]                beats_r;
  logic      [    BEATS_W-1:0]                beats_nxt;
  logic      [    ENTRY_W-1:0]                entry_r;
  logic      [    ENTRY_W-1:0]                entry_nxt;
  logic      [CHAIN_IDX_W-1:0]                chain_r;
  logic      [CHAIN_IDX_W-1:0]                chain_nxt;
  logic      [ BEAT_IDX_W-1:0]                beat_r;
  logic      [ BEAT_IDX_W-1:0]                beat_nxt;
  logic      [     CHAINS-1:0][   SLOT_W-1:0] slot_r;
  logic      [     CHAINS-1:0][   SLOT_W-1:0] slot_nxt;
  logic      [     CHAINS-1:0]                known_r;
  logic      [     CHAINS-1:0]                known_nxt;
  logic      [     CHAINS-1:0][QUARTER_W-1:0] last_quarter_r;
  logic      [     CHAINS-1:0][QUARTER_W-1:0] last_quarter_nxt;
  logic      [     CHAINS-1:0]                free_r;
  logic      [     CHAINS-1:0]                free_nxt;
  logic      [     CHAINS-1:0][   META_W-1:0] meta_r;
  logic      [     CHAINS-1:0][   META_W-1:0] meta_nxt;
  logic                                       reserved_r;
  logic      [  QUARTER_W-1:0]                reserved_quarter_r;
  logic      [      OCC_W-1:0]                occupancy_r;
  logic      [      OCC_W-1:0]                occupancy_nxt;

  logic                                       return_r;
  logic      [  QUARTER_W-1:0]                return_quarter_r;
  logic      [CHAIN_IDX_W-1:0]                return_chain_r;
  logic      [    ENTRY_W-1:0]                return_entry_r;
  tag_t                                       return_tag_r;
  tag_t                                       return_tag_nxt;

  kin_link_t                                  link;
  logic                                       bypass;
  logic      [     SLOT_W-1:0]                target_slot;
  logic                                       target_ready;
  logic                                       issue;
  logic                                       final_read;
  logic                                       chain_wrap;
  logic      [CHAIN_IDX_W-1:0]                next_chain;
  logic      [ BEAT_IDX_W-1:0]                next_beat;
  logic                                       more;
  logic      [  QUARTER_W-1:0]                plan_quarter;
  logic                                       plan_room;
  logic                                       plan_limit;
  logic                                       pop;
  logic                                       fifo_ready;
  logic                                       fifo_valid;
  logic                                       fifo_push;
  logic                                       pass;
  tag_t                                       fifo_tag;
  logic      [     BEAT_W-1:0]                fifo_data;
  tag_t                                       out_tag;

  // ---------------------------------------------------------------------------
  // Issue in the reserved quarter
  // ---------------------------------------------------------------------------
  // The next slot of a chain read last cycle comes straight from the link
  // macro output into the quarter address. Only the enable depends on the
  // quarter compare, because the quarter itself was reserved a cycle earlier.
  assign link = kin_link_t'(i_rlink[return_quarter_r]);
  assign bypass = return_r && (return_chain_r == chain_r) && !return_tag_r.last;
  assign target_slot = known_r[chain_r] ? slot_r[chain_r] : link.next;
  assign target_ready = known_r[chain_r] || bypass;
  assign issue = active_r && reserved_r && target_ready && (quarter_of(
      target_slot
  ) == reserved_quarter_r);

  assign final_read = (beat_r == BEAT_IDX_W'(beats_r - BEATS_W'(1))) &&
      (CHAINS_W'(chain_r) == count_r - CHAINS_W'(1));
  assign chain_wrap = (CHAINS_W'(chain_r) == count_r - CHAINS_W'(1));

  assign o_reserved = reserved_r;
  assign o_reserved_quarter = reserved_quarter_r;
  assign o_read = issue;
  assign o_read_index = index_of(target_slot);
  assign o_free_valid = issue && free_r[chain_r];
  assign o_free_slot = target_slot;
  assign o_done = issue && final_read;
  assign o_idle = !active_r;
  assign o_begun = active_r && (beat_r != '0 || reserved_r) && !(final_read && issue);
  assign o_in_hand = (occupancy_r >= OCC_W'(DEPTH - 1));
  assign o_plan_beat = beat_r;
  assign o_can_load = !active_r || (issue && final_read);

  // ---------------------------------------------------------------------------
  // Plan the next read
  // ---------------------------------------------------------------------------
  // A chain loaded in the cycle of the last read of the one before plans its
  // first read at once, so back-to-back one-beat chains read every cycle.
  always_comb begin
    if (i_load) begin
      next_chain = '0;
      next_beat  = '0;
      more       = 1'b1;
    end else if (issue) begin
      next_chain = chain_wrap ? '0 : chain_r + CHAIN_IDX_W'(1);
      next_beat  = chain_wrap ? beat_r + BEAT_IDX_W'(1) : beat_r;
      more       = !final_read;
    end else begin
      next_chain = chain_r;
      next_beat  = beat_r;
      more       = active_r;
    end

    // Exact quarter when the slot is known, else the rotation guess
    if (i_load) begin
      plan_quarter = quarter_of(i_head[0]);
    end else if (issue && next_chain == chain_r) begin
      plan_quarter = quarter_of(target_slot) + QUARTER_W'(1);
    end else if (known_r[next_chain] && !(issue && next_chain == chain_r)) begin
      plan_quarter = quarter_of(slot_r[next_chain]);
    end else if (return_r && return_chain_r == next_chain && !return_tag_r.last) begin
      plan_quarter = quarter_of(link.next);
    end else begin
      plan_quarter = last_quarter_r[next_chain] + QUARTER_W'(1);
    end
  end

  assign plan_room = (occupancy_r < OCC_W'(DEPTH));
  // The limits are found from registers, and the load and the issue only
  // select among them
  assign plan_limit = i_load ? i_limit_load : (issue && chain_wrap) ? i_limit_step : i_limit_stay;
  assign o_plan_valid = more && !i_hold && plan_room && plan_limit;
  assign o_plan_quarter = plan_quarter;

  // ---------------------------------------------------------------------------
  // Chain state
  // ---------------------------------------------------------------------------
  always_comb begin
    active_nxt       = active_r;
    count_nxt        = count_r;
    beats_nxt        = beats_r;
    entry_nxt        = entry_r;
    chain_nxt        = chain_r;
    beat_nxt         = beat_r;
    slot_nxt         = slot_r;
    known_nxt        = known_r;
    last_quarter_nxt = last_quarter_r;
    free_nxt         = free_r;
    meta_nxt         = meta_r;

    // Link of the beat read last cycle
    if (return_r && !return_tag_r.last) begin
      slot_nxt[return_chain_r]  = link.next;
      known_nxt[return_chain_r] = 1'b1;
    end

    if (issue) begin
      known_nxt[chain_r]        = 1'b0;
      last_quarter_nxt[chain_r] = quarter_of(target_slot);
      chain_nxt                 = next_chain;
      beat_nxt                  = next_beat;
      if (final_read) begin
        active_nxt = 1'b0;
      end
    end

    if (i_load) begin
      active_nxt = 1'b1;
      count_nxt  = i_count;
      beats_nxt  = i_beats;
      entry_nxt  = i_entry;
      chain_nxt  = '0;
      beat_nxt   = '0;
      slot_nxt   = i_head;
      free_nxt   = i_free;
      meta_nxt   = i_meta;
      for (int chain = 0; chain < CHAINS; chain++) begin
        known_nxt[chain]        = (CHAINS_W'(chain) < i_count);
        last_quarter_nxt[chain] = quarter_of(i_head[chain]) - QUARTER_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output room: reservations granted and beats not yet popped
  // ---------------------------------------------------------------------------
  assign pop = o_valid && i_ready;

  always_comb begin
    occupancy_nxt = occupancy_r;
    if (o_plan_valid && i_plan_grant) begin
      occupancy_nxt = occupancy_nxt + OCC_W'(1);
    end
    if (reserved_r && !issue) begin
      occupancy_nxt = occupancy_nxt - OCC_W'(1);
    end
    if (pop) begin
      occupancy_nxt = occupancy_nxt - OCC_W'(1);
    end
  end

  always_comb begin
    return_tag_nxt.slot = target_slot;
    return_tag_nxt.beat = beat_r;
    return_tag_nxt.meta = meta_r[chain_r];
    return_tag_nxt.last = (beat_r == BEAT_IDX_W'(beats_r - BEATS_W'(1)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      known_r     <= '0;
      reserved_r  <= 1'b0;
      occupancy_r <= '0;
      return_r    <= 1'b0;
      chain_r     <= '0;
      beat_r      <= '0;
      count_r     <= '0;
      beats_r     <= '0;
    end else begin
      active_r    <= active_nxt;
      known_r     <= known_nxt;
      reserved_r  <= o_plan_valid && i_plan_grant;
      occupancy_r <= occupancy_nxt;
      return_r    <= issue;
      chain_r     <= chain_nxt;
      beat_r      <= beat_nxt;
      count_r     <= count_nxt;
      beats_r     <= beats_nxt;
    end
  end

  // Datapath registers qualified by the control state above
  always_ff @(posedge i_clk) begin
    entry_r            <= entry_nxt;
    slot_r             <= slot_nxt;
    last_quarter_r     <= last_quarter_nxt;
    free_r             <= free_nxt;
    meta_r             <= meta_nxt;
    reserved_quarter_r <= plan_quarter;
    if (issue) begin
      return_quarter_r <= reserved_quarter_r;
      return_chain_r   <= chain_r;
      return_entry_r   <= entry_r;
      return_tag_r     <= return_tag_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  // With BYPASS a beat returned to an empty FIFO is offered in the cycle it
  // leaves the quarter, and enters the FIFO only when it is not taken there.
  assign pass = BYPASS && return_r && !fifo_valid;
  assign fifo_push = return_r && !(pass && i_ready);

  kin_fifo #(
      .WIDTH(TAG_W + BEAT_W),
      .DEPTH(DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data ({return_tag_r, i_rdata[return_quarter_r]}),
      .o_valid(fifo_valid),
      .i_ready(i_ready),
      .o_data ({fifo_tag, fifo_data}),
      .o_count()
  );

  assign o_valid = fifo_valid || pass;
  assign out_tag = (fifo_valid || !BYPASS) ? fifo_tag : return_tag_r;
  assign o_data  = (fifo_valid || !BYPASS) ? fifo_data : i_rdata[return_quarter_r];

  assign o_slot  = out_tag.slot;
  assign o_beat  = out_tag.beat;
  assign o_meta  = out_tag.meta;
  assign o_last  = out_tag.last;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);

  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= OCC_W'(DEPTH));

  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_can_load);

  a_load_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> i_count != '0 && int'(i_count) <= CHAINS && i_beats != '0 &&
      int'(i_beats) <= MAX_BEATS);

  a_link_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_r |-> link.entry == return_entry_r && link.beat == return_tag_r.beat);
`endif

endmodule
