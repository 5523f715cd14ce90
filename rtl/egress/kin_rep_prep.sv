// =============================================================================
// kin_rep_prep.sv : jobs prepared at issue, armed by result beat 0
// =============================================================================

module kin_rep_prep
  import kin_pkg::*;
  import kin_egress_pkg::*;
#(
    parameter logic LANE  = 1'b1,
    parameter int   DEPTH = PREP_DEPTH,
    parameter int   IDX_W = $clog2(DEPTH)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // chunk issued with a result for this lane
    input  logic                       i_prep_valid,
    // The lane is chosen by the root flag upstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  kin_prep_t                  i_prep,
    /* verilator lint_on UNUSEDSIGNAL */
    // context lookup, answered two cycles after the take
    output logic                       o_lookup_req,
    output logic         [GROUP_W-1:0] o_lookup_group,
    input  logic                       i_lookup_take,
    // Only the fields a job needs are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  kin_ctx_t                   i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    // result beat 0 written
    input  logic                       i_arm_valid,
    input  logic         [ENTRY_W-1:0] i_arm_entry,
    // start into the lane's read and emit stages
    output logic                       o_start_valid,
    output logic         [  IDX_W-1:0] o_start_slot,
    output kin_rep_job_t               o_start_job,
    input  logic                       i_start_take,
    // emission of a prepared job ended
    input  logic                       i_end_valid,
    input  logic         [  IDX_W-1:0] i_end_slot,
    output logic                       o_end_done,
    // slots whose emission ended before the tracker's job came
    output kin_served_t                o_served,
    // tracker job at the lane input
    input  logic                       i_job_valid,
    // Only kind, entry and sequence are matched, the rest is checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  kin_job_t                   i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_absorb,
    // done of a job absorbed after its emission ended, or cancelled before it began
    output logic                       o_done_valid,
    output logic         [ENTRY_W-1:0] o_done_entry,
    input  logic                       i_done_take,
    // cancel and busy query
    input  logic                       i_cancel_valid,
    input  logic                       i_cancel_group,
    input  logic         [ENTRY_W-1:0] i_cancel_entry,
    input  logic         [GROUP_W-1:0] i_query_group,
    output logic                       o_query_match
);

  localparam kin_job_e KIND = LANE ? JOB_MULTICAST : JOB_UP;

  typedef enum logic [2:0] {
    PS_FREE   = 3'd0,
    PS_LOOKUP = 3'd1,
    PS_CTX    = 3'd2,
    PS_HELD   = 3'd3,
    PS_ARMED  = 3'd4,
    PS_RUN    = 3'd5,
    PS_ENDED  = 3'd6,
    PS_DONE   = 3'd7
  } prep_state_e;

  // The tracker's own job for a prepared result is matched by entry and
  // sequence and absorbed whenever it arrives, so it runs once and its done
  // is returned once. Only a group cancel reaches a slot, and one that finds
  // an armed job not yet absorbed means the tracker dropped or cancelled that
  // job, so the prepared job leaves without a done.
  // The tracker marks its queued jobs at the edge after a cancel, so a job it
  // hands over in the cancel cycle reaches the lane one cycle later. A slot
  // that has sent or is sending its packet stays open to that job for the
  // one cycle after a group cancel (grace), or the packet would leave twice.
  // A tracker job that finds its slot still without a context is not absorbed.
  // The slot is dropped instead and the job runs from the queue, because the
  // context may yet come back closing and free the slot with the done owed.

  prep_state_e              state_r      [DEPTH];
  prep_state_e              state_nxt    [DEPTH];
  logic                     early_r      [DEPTH];
  logic                     early_nxt    [DEPTH];
  logic                     absorbed_r   [DEPTH];
  logic                     absorbed_nxt [DEPTH];
  logic                     orphan_r     [DEPTH];
  logic                     orphan_nxt   [DEPTH];
  logic                     cancelled_r  [DEPTH];
  logic                     cancelled_nxt[DEPTH];
  logic                     grace_r      [DEPTH];
  logic                     grace_nxt    [DEPTH];
  kin_rep_job_t             job_r        [DEPTH];

  logic         [DEPTH-1:0] free_vec;
  logic         [DEPTH-1:0] lookup_vec;
  logic         [DEPTH-1:0] start_vec;
  logic         [DEPTH-1:0] done_vec;
  logic         [DEPTH-1:0] arm_hit;
  logic         [DEPTH-1:0] cancel_hit;
  logic         [DEPTH-1:0] job_hit;
  logic         [DEPTH-1:0] yield_hit;
  logic         [DEPTH-1:0] taking;
  logic         [DEPTH-1:0] query_hit;

  logic                     free_found;
  logic         [IDX_W-1:0] free_index;
  logic                     lookup_found;
  logic         [IDX_W-1:0] lookup_index;
  logic                     done_found;
  logic         [IDX_W-1:0] done_index;
  logic                     push;

  // ---------------------------------------------------------------------------
  // Slot matches
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      logic busy;
      logic ctx_known;
      logic tag_hit;
      busy = (state_r[slot] != PS_FREE);
      ctx_known        = (state_r[slot] == PS_ARMED) || (state_r[slot] == PS_RUN) ||
          (state_r[slot] == PS_ENDED);
      free_vec[slot] = !busy;
      lookup_vec[slot] = (state_r[slot] == PS_LOOKUP);
      done_vec[slot] = (state_r[slot] == PS_DONE);
      arm_hit[slot]    = i_arm_valid && (job_r[slot].job.entry == i_arm_entry) && !early_r[slot] &&
          ((state_r[slot] == PS_LOOKUP) || (state_r[slot] == PS_CTX) || (state_r[slot] == PS_HELD));
      cancel_hit[slot] = i_cancel_valid && busy && (state_r[slot] != PS_DONE) &&
          job_matches(job_r[slot].job, i_cancel_group, i_cancel_entry);
      tag_hit          = i_job_valid && (i_job.kind == KIND) &&
          (job_r[slot].job.entry == i_job.entry) && (job_r[slot].job.seq == i_job.seq);
      job_hit[slot] = tag_hit && ctx_known && !absorbed_r[slot] && (!orphan_r[slot] || grace_r[slot]);
      yield_hit[slot]  = tag_hit &&
          ((state_r[slot] == PS_LOOKUP) || (state_r[slot] == PS_CTX) || (state_r[slot] == PS_HELD));
      query_hit[slot] = busy && (job_r[slot].job.entry[ENTRY_W-1:3] == i_query_group);
      // An arm on a held job starts it in the same cycle
      start_vec[slot]  = !cancel_hit[slot] && !yield_hit[slot] &&
          ((state_r[slot] == PS_ARMED) || (arm_hit[slot] && state_r[slot] == PS_HELD));
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      taking[slot] = i_lookup_take && (lookup_index == IDX_W'(slot));
    end
  end

  kin_ffs #(
      .N    (DEPTH),
      .IDX_W(IDX_W)
  ) u_free (
      .i_vec  (free_vec),
      .o_found(free_found),
      .o_index(free_index)
  );

  kin_ffs #(
      .N    (DEPTH),
      .IDX_W(IDX_W)
  ) u_lookup (
      .i_vec  (lookup_vec),
      .o_found(lookup_found),
      .o_index(lookup_index)
  );

  kin_ffs #(
      .N    (DEPTH),
      .IDX_W(IDX_W)
  ) u_start (
      .i_vec  (start_vec),
      .o_found(o_start_valid),
      .o_index(o_start_slot)
  );

  kin_ffs #(
      .N    (DEPTH),
      .IDX_W(IDX_W)
  ) u_done (
      .i_vec  (done_vec),
      .o_found(done_found),
      .o_index(done_index)
  );

  // A prepared job is dropped when every slot is taken, and the tracker's job
  // then runs the ordinary way.
  assign push           = i_prep_valid && free_found;

  assign o_lookup_req   = lookup_found;
  assign o_lookup_group = job_r[lookup_index].job.entry[ENTRY_W-1:3];
  assign o_start_job    = job_r[o_start_slot];
  assign o_absorb       = (job_hit != '0);
  assign o_end_done     = i_end_valid && (absorbed_r[i_end_slot] || job_hit[i_end_slot]);
  assign o_done_valid   = done_found;
  assign o_done_entry   = job_r[done_index].job.entry;
  assign o_query_match  = (query_hit != '0);

  // ---------------------------------------------------------------------------
  // Context answer
  // ---------------------------------------------------------------------------
  logic [1:0]            ctx_valid_r;
  logic [1:0][IDX_W-1:0] ctx_slot_r;
  logic                  ctx_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= '0;
    end else begin
      ctx_valid_r <= {ctx_valid_r[0], i_lookup_take};
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_slot_r <= {ctx_slot_r[0], lookup_index};
  end

  assign ctx_ok = (i_ctx.state == GS_ACTIVE) && (i_ctx.root == LANE);

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      state_nxt[slot]     = state_r[slot];
      early_nxt[slot]     = early_r[slot];
      absorbed_nxt[slot]  = absorbed_r[slot] || job_hit[slot];
      orphan_nxt[slot]    = orphan_r[slot];
      cancelled_nxt[slot] = cancelled_r[slot];
      grace_nxt[slot]     = 1'b0;

      if (push && free_index == IDX_W'(slot)) begin
        state_nxt[slot]     = PS_LOOKUP;
        early_nxt[slot]     = 1'b0;
        absorbed_nxt[slot]  = 1'b0;
        orphan_nxt[slot]    = 1'b0;
        cancelled_nxt[slot] = 1'b0;
      end

      if (taking[slot]) begin
        state_nxt[slot] = PS_CTX;
      end

      if (ctx_valid_r[1] && ctx_slot_r[1] == IDX_W'(slot)) begin
        if (cancelled_r[slot] || cancel_hit[slot] || yield_hit[slot] || !ctx_ok) begin
          state_nxt[slot] = PS_FREE;
        end else begin
          state_nxt[slot] = (early_r[slot] || arm_hit[slot]) ? PS_ARMED : PS_HELD;
        end
      end else if (arm_hit[slot]) begin
        if (state_r[slot] == PS_HELD) begin
          state_nxt[slot] = PS_ARMED;
        end else begin
          early_nxt[slot] = 1'b1;
        end
      end

      if (i_start_take && o_start_slot == IDX_W'(slot)) begin
        state_nxt[slot] = PS_RUN;
      end

      if (i_end_valid && i_end_slot == IDX_W'(slot)) begin
        state_nxt[slot] = (absorbed_nxt[slot] || orphan_r[slot]) ? PS_FREE : PS_ENDED;
      end

      // Absorbed after the end: the done is still owed
      if (state_r[slot] == PS_ENDED && job_hit[slot]) begin
        state_nxt[slot] = PS_DONE;
      end else if (state_r[slot] == PS_ENDED && orphan_r[slot]) begin
        state_nxt[slot] = PS_FREE;
      end

      // A slot whose lookup is in flight waits for the answer before it is
      // freed, so that the answer never lands on a reused slot.
      if (cancel_hit[slot] || yield_hit[slot]) begin
        case (state_r[slot])
          PS_LOOKUP: begin
            if (taking[slot]) begin
              cancelled_nxt[slot] = 1'b1;
            end else begin
              state_nxt[slot] = PS_FREE;
            end
          end
          PS_HELD:  state_nxt[slot] = PS_FREE;
          PS_CTX:   cancelled_nxt[slot] = 1'b1;
          PS_ARMED: state_nxt[slot] = absorbed_nxt[slot] ? PS_DONE : PS_FREE;
          PS_RUN: begin
            orphan_nxt[slot] = !absorbed_nxt[slot];
            grace_nxt[slot]  = !absorbed_nxt[slot] && !orphan_r[slot];
          end
          PS_ENDED: begin
            if (job_hit[slot]) begin
              state_nxt[slot] = PS_DONE;
            end else if (orphan_r[slot]) begin
              state_nxt[slot] = PS_FREE;
            end else begin
              orphan_nxt[slot] = 1'b1;
              grace_nxt[slot]  = 1'b1;
            end
          end
          default:  ;
        endcase
      end

      if (i_done_take && done_found && done_index == IDX_W'(slot)) begin
        state_nxt[slot] = PS_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        state_r[slot]     <= PS_FREE;
        early_r[slot]     <= 1'b0;
        absorbed_r[slot]  <= 1'b0;
        orphan_r[slot]    <= 1'b0;
        cancelled_r[slot] <= 1'b0;
        grace_r[slot]     <= 1'b0;
      end
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        state_r[slot]     <= state_nxt[slot];
        early_r[slot]     <= early_nxt[slot];
        absorbed_r[slot]  <= absorbed_nxt[slot];
        orphan_r[slot]    <= orphan_nxt[slot];
        cancelled_r[slot] <= cancelled_nxt[slot];
        grace_r[slot]     <= grace_nxt[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Emission ended ahead of the tracker's job
  // ---------------------------------------------------------------------------
  // Every ended slot is shown to the tracker in every cycle until its job is
  // absorbed, so that the job is marked served wherever it waits, and no
  // rotation can pass over it. The view is taken from the slot registers
  // alone, because the absorb check depends on the job input.
  // A slot absorbed after its end stays shown until its done is taken, and
  // the done reaches the tracker a cycle later. A done that meets a shown slot
  // is therefore never that slot's own, which lets the tracker clear the
  // record of the job that really ended.
  always_comb begin
    o_served = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      o_served.valid[slot] = ((state_r[slot] == PS_ENDED) && !orphan_r[slot]) ||
          (state_r[slot] == PS_DONE);
      o_served.entry[slot] = job_r[slot].job.entry;
      o_served.seq[slot] = job_r[slot].job.seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Job words
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && free_index == IDX_W'(slot)) begin
        job_r[slot]            <= '0;
        job_r[slot].job.kind   <= KIND;
        job_r[slot].job.entry  <= i_prep.entry;
        job_r[slot].job.seq    <= i_prep.seq;
        job_r[slot].job.count  <= i_prep.count;
        job_r[slot].job.beats  <= i_prep.beats;
        job_r[slot].job.opcode <= i_prep.opcode;
        job_r[slot].job.dtype  <= i_prep.dtype;
        job_r[slot].job.bank   <= i_prep.bank;
        job_r[slot].last_bytes <= last_beat_bytes(i_prep.count, i_prep.dtype);
      end
      if (ctx_valid_r[1] && ctx_slot_r[1] == IDX_W'(slot)) begin
        job_r[slot].job.epoch <= i_ctx.epoch;
        job_r[slot].job.child <= LANE ? '0 : i_ctx.parent_child;
        job_r[slot].children <= i_ctx.children;
        job_r[slot].child_port <= i_ctx.child_port;
        job_r[slot].parent_child <= i_ctx.parent_child;
        job_r[slot].parent_port <= i_ctx.parent_port;
        job_r[slot].reads <= LANE ? READS_W'((i_ctx.children + NCHILD_W'(7)) >> 3) : READS_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_take |-> o_start_valid);

  a_lookup_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_take |-> o_lookup_req);

  a_end_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid |-> state_r[i_end_slot] == PS_RUN);

  a_absorb_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(job_hit));

  a_absorb_or_yield :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (job_hit & yield_hit) == '0);

  a_ctx_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_valid_r[1] |-> state_r[ctx_slot_r[1]] == PS_CTX);

  // The tracker's job names the same result as the prepared one
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_checks
    a_absorb_same :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_hit[slot] |-> i_job.epoch == job_r[slot].job.epoch &&
        i_job.seq == job_r[slot].job.seq && i_job.count == job_r[slot].job.count &&
        i_job.bank == job_r[slot].job.bank && i_job.child == job_r[slot].job.child);

    // A slot that took the tracker's job returns its done when it is freed
    a_free_owes_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[slot] != PS_FREE && state_nxt[slot] == PS_FREE && (absorbed_r[slot] || job_hit[slot]) |->
        (i_end_valid && i_end_slot == IDX_W'(slot) && o_end_done) ||
        (state_r[slot] == PS_DONE && i_done_take && done_index == IDX_W'(slot)));

    // An orphan is claimed only in the cycle after its cancel
    a_orphan_unclaimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_valid && (state_r[slot] != PS_FREE) && orphan_r[slot] && !grace_r[slot] |->
        !(i_job.kind == KIND && i_job.entry == job_r[slot].job.entry &&
          i_job.seq == job_r[slot].job.seq));

    // A slot can still wait for the tracker's job of an entry's earlier result
    for (genvar other = slot + 1; other < DEPTH; other++) begin : g_pair
      a_result_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          state_r[slot] != PS_FREE && state_r[other] != PS_FREE |->
          job_r[slot].job.entry != job_r[other].job.entry ||
          job_r[slot].job.seq != job_r[other].job.seq);
    end
  end
`endif

endmodule
