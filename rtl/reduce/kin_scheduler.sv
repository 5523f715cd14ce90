// =============================================================================
// kin_scheduler.sv : ready scheduler, oldest chunk of next group
// =============================================================================

module kin_scheduler
  import kin_pkg::*;
  import kin_reduce_pkg::*;
#(
    parameter int ARB_BLOCKS  = 32,
    parameter int ISSUE_DEPTH = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [            1:0] i_cand_valid,
    input  kin_chunk_t   [            1:0] i_cand,
    input  logic                           i_withdraw_valid,
    input  logic         [    ENTRY_W-1:0] i_withdraw_entry,
    input  kin_landing_t [NUM_LANDING-1:0] i_landing,
    input  logic                           i_hold,
    output logic                           o_issue_valid,
    input  logic                           i_issue_ready,
    output kin_issue_t                     o_issue,
    output logic                           o_prep_valid,
    output kin_prep_t                      o_prep,
    output logic                           o_idle
);

  localparam int GROUP_SIZE = ENTRIES_PER_GROUP;
  localparam int SUB_W = $clog2(GROUP_SIZE);
  localparam int CREDIT_W = $clog2(ISSUE_DEPTH + 1);
  localparam int ISSUE_W = $bits(kin_issue_t);
  localparam int HIGH_W = SEQ_W - SUB_W;
  localparam int WORD_W = HIGH_W + 1 + DESC_W;

  // ---------------------------------------------------------------------------
  // Registered inputs
  // ---------------------------------------------------------------------------
  logic       [        1:0] cand_valid_r;
  kin_chunk_t [        1:0] cand_r;
  logic                     withdraw_valid_r;
  logic       [ENTRY_W-1:0] withdraw_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r     <= '0;
      withdraw_valid_r <= 1'b0;
    end else begin
      cand_valid_r     <= i_cand_valid;
      withdraw_valid_r <= i_withdraw_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cand_r           <= i_cand;
    withdraw_entry_r <= i_withdraw_entry;
  end

  // ---------------------------------------------------------------------------
  // Descriptor store, one copy per candidate lane
  // ---------------------------------------------------------------------------
  // Two candidates can arrive in one cycle with no backpressure, so each lane
  // writes its own copy. Candidate lane k only carries entries with bit 0 equal
  // to k, so the entry itself names the current copy.
  logic                           pick_valid;
  logic [ENTRY_W-1:0]             pick_entry;
  logic                           pick_read;
  logic                           early_read;
  logic [ENTRY_W-1:0]             early_entry;
  logic [        1:0][WORD_W-1:0] desc_rdata;

  for (genvar lane = 0; lane < 2; lane++) begin : g_desc
    kin_desc_t desc_wdata;

    assign desc_wdata = '{
            count: cand_r[lane].count,
            beats: cand_r[lane].beats,
            children: cand_r[lane].children,
            opcode: cand_r[lane].opcode,
            dtype: cand_r[lane].dtype,
            result_bank: cand_r[lane].result_bank
        };

    kin_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH(WORD_W)
    ) u_desc (
        .i_clk  (i_clk),
        .i_re   (pick_read || early_read),
        .i_raddr(pick_read ? pick_entry : early_entry),
        .o_rdata(desc_rdata[lane]),
        .i_we   (cand_valid_r[lane]),
        .i_waddr(cand_r[lane].entry),
        .i_wdata({cand_r[lane].seq[SEQ_W-1:SUB_W], cand_r[lane].root, desc_wdata}),
        .i_wmask('1)
    );
  end

  // ---------------------------------------------------------------------------
  // Landing watch
  // ---------------------------------------------------------------------------
  logic [1:0]              new_valid_r;
  logic [1:0][ENTRY_W-1:0] new_entry_r;
  logic [1:0]              drain_valid;
  logic [1:0][ENTRY_W-1:0] drain_entry;
  logic                    early_valid;

  // One more cycle before the snapshot so that a landing register set in the
  // cycle after its candidate is still seen
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        new_valid_r[lane] <= cand_valid_r[lane] &&
            !(withdraw_valid_r && withdraw_entry_r == cand_r[lane].entry);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      new_entry_r[lane] <= cand_r[lane].entry;
    end
  end

  kin_sched_pending u_pending (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_landing       (i_landing),
      .i_new_valid     (new_valid_r),
      .i_new_entry     (new_entry_r),
      .i_withdraw_valid(withdraw_valid_r),
      .i_withdraw_entry(withdraw_entry_r),
      .o_ready_valid   (drain_valid),
      .o_ready_entry   (drain_entry),
      .o_early_valid   (early_valid),
      .o_early_entry   (early_entry)
  );

  // ---------------------------------------------------------------------------
  // Ready array, one slice per arbiter block
  // ---------------------------------------------------------------------------
  // Each slice holds the ready bits and sequence bit 3 of 32 groups. Sets come
  // from the drains, clears from the pick and the withdrawal, and a clear wins.
  localparam int SLICES = ARB_BLOCKS;
  localparam int SLICE_GROUPS = NUM_GROUPS / SLICES;
  localparam int SLICE_W = $clog2(SLICES);
  localparam int LOCAL_W = $clog2(SLICE_GROUPS);
  localparam int SLICE_SPAN = SLICE_GROUPS * GROUP_SIZE;

  logic                                   express;
  logic [            1:0]                 set_valid;
  logic [            1:0]                 clear_valid;
  logic [            1:0][   ENTRY_W-1:0] clear_entry;
  logic [            1:0]                 upper_bit;
  logic [    GROUP_W-1:0]                 arb_group;
  logic [     SLICES-1:0][GROUP_SIZE-1:0] slice_mask;
  logic [     SLICES-1:0][GROUP_SIZE-1:0] slice_upper;
  logic [ NUM_GROUPS-1:0]                 group_ready;
  logic [     SLICES-1:0]                 block_any_r;
  logic [NUM_ENTRIES-1:0]                 ready_bits;

  assign set_valid   = {drain_valid[1], drain_valid[0] && !express};
  assign clear_valid = {withdraw_valid_r, pick_valid};
  assign clear_entry = {withdraw_entry_r, pick_entry};
  assign upper_bit   = {cand_r[1].seq[SUB_W], cand_r[0].seq[SUB_W]};

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    kin_sched_slice #(
        .GROUPS(SLICE_GROUPS)
    ) u_slice (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_slice      (SLICE_W'(slice)),
        .i_set_valid  (set_valid),
        .i_set_entry  (drain_entry),
        .i_clear_valid(clear_valid),
        .i_clear_entry(clear_entry),
        .i_upper_valid(cand_valid_r),
        .i_upper_entry({cand_r[1].entry, cand_r[0].entry}),
        .i_upper_bit  (upper_bit),
        .i_read_group (arb_group[LOCAL_W-1:0]),
        .o_read_ready (slice_mask[slice]),
        .o_read_upper (slice_upper[slice]),
        .o_group_ready(group_ready[slice*SLICE_GROUPS+:SLICE_GROUPS]),
        .o_any_r      (block_any_r[slice]),
        .o_ready      (ready_bits[slice*SLICE_SPAN+:SLICE_SPAN])
    );
  end

  // ---------------------------------------------------------------------------
  // Express issue
  // ---------------------------------------------------------------------------
  // A chunk that drains while the ready array is empty and no grant is in
  // flight is picked at once, skipping the array and the arbiter. The block
  // flags are a cycle old, so a ready bit set last cycle also counts as busy,
  // while an express pick sets none and the next drain can follow it at once.
  logic set_r;
  logic array_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r <= 1'b0;
    end else begin
      set_r <= (drain_valid[1] || (drain_valid[0] && !express));
    end
  end

  assign array_empty = (block_any_r == '0) && !set_r;

  // ---------------------------------------------------------------------------
  // Group arbiter
  // ---------------------------------------------------------------------------
  logic                arb_valid;
  logic                arb_take;
  logic                repeat_take;
  logic                take;
  logic                group_more;
  logic [CREDIT_W-1:0] credit_r;

  kin_rr_arb2 #(
      .BLOCKS   (ARB_BLOCKS),
      .PER_BLOCK(NUM_GROUPS / ARB_BLOCKS)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (group_ready),
      .i_take (arb_take),
      .o_valid(arb_valid),
      .o_index(arb_group)
  );

  // The block summaries are a cycle old, so after the last group of a block is
  // taken the arbiter can land on a block that has just emptied and grant
  // nothing. That cycle goes to the group granted last if it still holds a
  // second ready chunk, to avoid a bubble when few groups are ready.
  assign arb_take    = arb_valid && !i_hold && (credit_r != '0);
  assign repeat_take = !arb_valid && group_more && !i_hold && (credit_r != '0);
  assign take        = arb_take || repeat_take;

  // ---------------------------------------------------------------------------
  // Pick the oldest ready chunk of the granted group
  // ---------------------------------------------------------------------------
  logic                  grant_valid_r;
  logic [   GROUP_W-1:0] grant_group_r;
  logic [GROUP_SIZE-1:0] group_mask;
  logic [GROUP_SIZE-1:0] group_upper;
  logic [GROUP_SIZE-1:0] wins;
  logic                  wins_found;
  logic [     SUB_W-1:0] wins_index;
  logic                  mask_found;
  logic [     SUB_W-1:0] mask_index;
  logic                  pick_lane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      grant_group_r <= '0;
    end else begin
      grant_valid_r <= take;
      if (arb_take) begin
        grant_group_r <= arb_group;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Granted group's bits, kept in step with the array
  // ---------------------------------------------------------------------------
  // The granted group's ready and sequence bits are read from the slices in the
  // cycle of the take and registered with that cycle's sets, clears and writes
  // applied, so the pick starts from flops and not from the slice multiplexers.
  // The registers follow the group between takes, so they always equal the
  // array's bits of grant_group_r.
  logic [   GROUP_W-1:0] next_group;
  logic [GROUP_SIZE-1:0] next_mask;
  logic [GROUP_SIZE-1:0] next_upper;

  assign next_group = arb_take ? arb_group : grant_group_r;

  always_comb begin
    if (arb_take) begin
      next_mask  = slice_mask[arb_group[GROUP_W-1-:SLICE_W]];
      next_upper = slice_upper[arb_group[GROUP_W-1-:SLICE_W]];
    end else begin
      next_mask  = group_mask;
      next_upper = group_upper;
    end

    for (int lane = 0; lane < 2; lane++) begin
      if (set_valid[lane] && drain_entry[lane][ENTRY_W-1:SUB_W] == next_group) begin
        next_mask[drain_entry[lane][SUB_W-1:0]] = 1'b1;
      end
    end
    for (int port = 0; port < 2; port++) begin
      if (clear_valid[port] && clear_entry[port][ENTRY_W-1:SUB_W] == next_group) begin
        next_mask[clear_entry[port][SUB_W-1:0]] = 1'b0;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (cand_valid_r[lane] && cand_r[lane].entry[ENTRY_W-1:SUB_W] == next_group) begin
        next_upper[cand_r[lane].entry[SUB_W-1:0]] = upper_bit[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_mask <= '0;
    end else begin
      group_mask <= next_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    group_upper <= next_upper;
  end

  // Sequences of one group in flight span fewer than eight, so bit 3 and the
  // entry index order them modulo 16.
  always_comb begin
    for (int cand = 0; cand < GROUP_SIZE; cand++) begin
      logic [SUB_W:0] seq_cand;
      seq_cand   = {group_upper[cand], SUB_W'(cand)};
      wins[cand] = group_mask[cand];
      for (int other = 0; other < GROUP_SIZE; other++) begin
        logic [SUB_W:0] seq_other;
        logic [SUB_W:0] diff;
        seq_other = {group_upper[other], SUB_W'(other)};
        diff      = seq_cand - seq_other;
        if (other != cand && group_mask[other] && !diff[SUB_W]) begin
          wins[cand] = 1'b0;
        end
      end
    end
  end

  kin_ffs #(
      .N    (GROUP_SIZE),
      .IDX_W(SUB_W)
  ) u_wins (
      .i_vec  (wins),
      .o_found(wins_found),
      .o_index(wins_index)
  );

  kin_ffs #(
      .N    (GROUP_SIZE),
      .IDX_W(SUB_W)
  ) u_any (
      .i_vec  (group_mask),
      .o_found(mask_found),
      .o_index(mask_index)
  );

  // Two or more ready, so one is left after this pick
  always_comb begin
    int unsigned count;
    count = 0;
    for (int cand = 0; cand < GROUP_SIZE; cand++) begin
      count += int'(group_mask[cand]);
    end
    group_more = grant_valid_r && (count >= 2);
  end

  assign express = drain_valid[0] && array_empty && !grant_valid_r && !i_hold &&
      (credit_r != '0) && !(withdraw_valid_r && withdraw_entry_r == drain_entry[0]);

  // A grant can be stale by one cycle, so it may find the group empty
  assign pick_entry = express ? drain_entry[0] : {grant_group_r, wins_found ? wins_index : mask_index};
  assign pick_valid = express || (grant_valid_r && mask_found &&
      !(withdraw_valid_r && withdraw_entry_r == pick_entry));
  assign pick_lane = pick_entry[0];

  // ---------------------------------------------------------------------------
  // Descriptor read and issue queue
  // ---------------------------------------------------------------------------
  logic                                   read_valid_r;
  logic       [              ENTRY_W-1:0] read_entry_r;
  logic                                   read_lane_r;
  logic                                   read_kill;
  logic                                   early_r;
  logic                                   fast;
  logic       [              ENTRY_W-1:0] push_entry;
  logic                                   word_lane;
  logic       [               WORD_W-1:0] read_word;
  logic                                   push;
  kin_issue_t                             push_data;
  logic                                   queue_ready;
  logic                                   pop;
  logic       [$clog2(ISSUE_DEPTH+1)-1:0] queue_count;

  // A lane 0 drain reads its descriptor in the drain cycle when no pick
  // needs the port, so an express pick of it issues at once. An express pick
  // that was read early leaves the port free, so a chain of drains one cycle
  // apart keeps issuing one chunk per cycle.
  assign pick_read  = pick_valid && !fast;
  assign early_read = early_valid && !pick_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      early_r      <= 1'b0;
    end else begin
      read_valid_r <= pick_read;
      early_r      <= early_read;
    end
  end

  always_ff @(posedge i_clk) begin
    read_entry_r <= pick_entry;
    read_lane_r  <= pick_lane;
  end

  // A withdraw taken now reaches the pick of the old path as a read kill, so
  // the early push honours it at the input
  assign fast = express && early_r && !(i_withdraw_valid && i_withdraw_entry == drain_entry[0]);
  assign read_kill = withdraw_valid_r && withdraw_entry_r == read_entry_r;
  assign push = (read_valid_r && !read_kill) || fast;
  assign push_entry = fast ? drain_entry[0] : read_entry_r;
  assign word_lane = fast ? drain_entry[0][0] : read_lane_r;
  assign read_word = desc_rdata[word_lane];
  assign push_data = '{entry: push_entry, desc: read_word[DESC_W-1:0]};

  // Replicator job prepared as the chunk issues. It is registered so that the
  // descriptor RAM output does not reach the replicator's slot flops in one
  // cycle, which costs nothing because the arm follows some twenty cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prep_valid <= 1'b0;
    end else begin
      o_prep_valid <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    o_prep <= '{
        entry: push_entry,
        seq: {read_word[WORD_W-1-:HIGH_W], push_entry[SUB_W-1:0]},
        count: push_data.desc.count,
        beats: push_data.desc.beats,
        opcode: push_data.desc.opcode,
        dtype: push_data.desc.dtype,
        root: read_word[DESC_W],
        bank: push_data.desc.result_bank
    };
  end

  kin_bypass_fifo #(
      .WIDTH(ISSUE_W),
      .DEPTH(ISSUE_DEPTH)
  ) u_issue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(queue_ready),
      .i_data (push_data),
      .o_valid(o_issue_valid),
      .i_ready(i_issue_ready),
      .o_data (o_issue),
      .o_count(queue_count)
  );

  assign pop = o_issue_valid && i_issue_ready;

  // ---------------------------------------------------------------------------
  // Issue credits: queue places not yet claimed by a grant in flight
  // ---------------------------------------------------------------------------
  logic [CREDIT_W-1:0] credit_nxt;

  always_comb begin
    credit_nxt = credit_r;
    if (take || express) begin
      credit_nxt = credit_nxt - CREDIT_W'(1);
    end
    if (pop) begin
      credit_nxt = credit_nxt + CREDIT_W'(1);
    end
    if (grant_valid_r && !pick_valid) begin
      credit_nxt = credit_nxt + CREDIT_W'(1);
    end
    if (read_valid_r && read_kill) begin
      credit_nxt = credit_nxt + CREDIT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(ISSUE_DEPTH);
    end else begin
      credit_r <= credit_nxt;
    end
  end

  assign o_idle = !grant_valid_r && !read_valid_r && !o_issue_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(credit_r) <= ISSUE_DEPTH);

  a_credit_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(credit_r) + int'(queue_count) + int'(grant_valid_r) + int'(read_valid_r) == ISSUE_DEPTH);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> queue_ready);

  a_issue_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_valid && !i_issue_ready |=> o_issue_valid && $stable(
      o_issue
  ));

  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid && !express |-> ready_bits[pick_entry]);

  // Express only when nothing else could be picked
  a_express_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      express |-> ready_bits == '0 && !take && !grant_valid_r);

  a_group_mirror :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_mask == ready_bits[grant_group_r*GROUP_SIZE+:GROUP_SIZE]);

  // The early read was of the entry that the express pick issues
  logic [ENTRY_W-1:0] early_entry_r;

  always_ff @(posedge i_clk) early_entry_r <= early_entry;

  a_fast_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fast |-> early_entry_r == drain_entry[0]);

  a_fast_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fast |-> !read_valid_r);

  a_wins_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid_r |-> $onehot0(wins));

  a_hold_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !take);

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(arb_take && repeat_take));

  a_cand_lane_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_cand_valid[0] || i_cand[0].entry[0] == 1'b0) &&
      (!i_cand_valid[1] || i_cand[1].entry[0] == 1'b1));

  a_cand_lanes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &i_cand_valid |-> i_cand[0].entry != i_cand[1].entry);

  // A new candidate never names a chunk still held here
  for (genvar lane = 0; lane < 2; lane++) begin : g_cand_fresh
    a_cand_not_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cand_valid_r[lane] |-> !ready_bits[cand_r[lane].entry] &&
        !(pick_valid && pick_entry == cand_r[lane].entry));

    a_cand_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cand_valid[lane] |-> i_cand[lane].seq[SUB_W-1:0] == i_cand[lane].entry[SUB_W-1:0] &&
        i_cand[lane].children != '0 && int'(i_cand[lane].children) <= MAX_CHILDREN &&
        i_cand[lane].beats == count_to_beats(
        i_cand[lane].count, i_cand[lane].dtype
    ) && i_cand[lane].result_bank == result_child(
        i_cand[lane].seq, i_cand[lane].entry[ENTRY_W-1:SUB_W], i_cand[lane].children
    ));
  end
`endif

endmodule
