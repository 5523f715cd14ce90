// =============================================================================
// kin_rep_queue.sv : replicator job queue with cancel marks
// =============================================================================

module kin_rep_queue
  import kin_pkg::*;
  import kin_egress_pkg::*;
#(
    parameter int DEPTH  = JOB_QUEUE_DEPTH,
    parameter int PTR_W  = $clog2(DEPTH),
    parameter int USED_W = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // jobs in
    input  logic                   i_push_valid,
    output logic                   o_push_ready,
    input  kin_job_t               i_push_job,
    input  logic                   i_push_cancelled,
    // cancel of queued jobs
    input  logic                   i_cancel_valid,
    input  logic                   i_cancel_group,
    input  logic     [ENTRY_W-1:0] i_cancel_entry,
    // head
    output logic                   o_head_valid,
    output logic                   o_head_cancelled,
    output kin_job_t               o_head_job,
    input  logic                   i_pop,
    // cancelled job leaving from any slot
    output logic                   o_drop_valid,
    output logic     [ENTRY_W-1:0] o_drop_entry,
    input  logic                   i_drop_take
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  // A cancelled job leaves its slot at once and leaves a hole behind, which
  // the head steps over later. Slots between head and tail are counted as
  // used until then, so that the ring keeps its order.
  logic     [ DEPTH-1:0] valid_r;
  logic     [ DEPTH-1:0] valid_nxt;
  logic     [ DEPTH-1:0] cancel_r;
  logic     [ DEPTH-1:0] cancel_nxt;
  kin_job_t              job_r      [DEPTH];
  logic     [ PTR_W-1:0] head_r;
  logic     [ PTR_W-1:0] tail_r;
  logic     [USED_W-1:0] used_r;
  logic                  push;
  logic                  push_match;
  logic                  head_step;
  logic                  hole;
  logic                  drop;
  logic     [ PTR_W-1:0] drop_slot;

  assign o_push_ready = (used_r != USED_W'(DEPTH));
  assign push = i_push_valid && o_push_ready;
  assign push_match = i_cancel_valid && job_matches(i_push_job, i_cancel_group, i_cancel_entry);

  // Any cancel holds the head for a cycle, whatever its entry, so that the
  // entry compare stays off the path from the cancel input to the lookup.
  // The mark it leaves removes a matching head job from the next cycle on.
  assign o_head_valid = valid_r[head_r];
  assign o_head_job = job_r[head_r];
  assign o_head_cancelled = cancel_r[head_r] || i_cancel_valid;

  assign hole = (used_r != '0) && !valid_r[head_r];
  assign head_step = i_pop || hole;

  kin_ffs #(
      .N(DEPTH)
  ) u_drop_pick (
      .i_vec  (valid_r & cancel_r),
      .o_found(o_drop_valid),
      .o_index(drop_slot)
  );

  assign o_drop_entry = job_r[drop_slot].entry;
  assign drop = o_drop_valid && i_drop_take;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  always_comb begin
    valid_nxt  = valid_r;
    cancel_nxt = cancel_r;

    if (i_cancel_valid) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (valid_r[slot] && job_matches(job_r[slot], i_cancel_group, i_cancel_entry)) begin
          cancel_nxt[slot] = 1'b1;
        end
      end
    end

    if (i_pop) begin
      valid_nxt[head_r]  = 1'b0;
      cancel_nxt[head_r] = 1'b0;
    end

    if (drop) begin
      valid_nxt[drop_slot]  = 1'b0;
      cancel_nxt[drop_slot] = 1'b0;
    end

    if (push) begin
      valid_nxt[tail_r]  = 1'b1;
      cancel_nxt[tail_r] = push_match || i_push_cancelled;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      cancel_r <= '0;
      head_r   <= '0;
      tail_r   <= '0;
      used_r   <= '0;
    end else begin
      valid_r  <= valid_nxt;
      cancel_r <= cancel_nxt;
      used_r   <= used_r + USED_W'(push) - USED_W'(head_step);
      if (head_step) begin
        head_r <= (head_r == LAST) ? '0 : head_r + PTR_W'(1);
      end
      if (push) begin
        tail_r <= (tail_r == LAST) ? '0 : tail_r + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      job_r[tail_r] <= i_push_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_depth_power_of_two :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid && !o_head_cancelled);

  a_pop_not_cancelled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop |-> !(i_cancel_valid && job_matches(
      job_r[head_r], i_cancel_group, i_cancel_entry
  )));

  a_cancel_only_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cancel_r & ~valid_r) == '0);

  a_used_covers_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r) >= $countones(
      valid_r
  ) && int'(used_r) <= DEPTH);

  a_ring_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_r == USED_W'(DEPTH) ? tail_r == head_r :
      int'(used_r) == (int'(tail_r) - int'(head_r) + DEPTH) % DEPTH);

  a_tail_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !valid_r[tail_r]);

  a_push_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid && !o_push_ready |=> i_push_valid && $stable(
      i_push_job
  ));
`endif

endmodule
