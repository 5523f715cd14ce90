// =============================================================================
// kin_tracker.sv : tracker lanes, job queues and result frees
// =============================================================================

module kin_tracker
  import kin_pkg::*;
  import kin_track_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // operations from selection
    input logic [1:0] i_op_valid,
    input kin_lane_op_t [1:0] i_op,
    input logic [TIME_W-1:0] i_now,
    input logic i_abort_active,
    input logic [GROUP_W-1:0] i_abort_group,
    input logic [1:0][1:0] i_extra_ok,
    output logic [1:0][1:0] o_extra_take,
    output logic [1:0][NUM_RES-1:0] o_resv_return,
    // context lookups and slot charges
    output logic [1:0] o_lookup_valid,
    output logic [1:0][GROUP_W-1:0] o_lookup_group,
    input kin_ctx_t [1:0] i_lookup_ctx,
    output logic [1:0] o_charge_valid,
    output kin_charge_t [1:0] o_charge,
    input logic [1:0] i_charge_ok,
    // notice marks
    input logic [1:0] i_mark_ok,
    output logic [1:0] o_mark_take,
    output logic [1:0] o_mark_valid,
    output kin_int_op_t [1:0] o_mark,
    // decisions and counters
    output logic [1:0] o_rsp_valid,
    output logic [1:0][PORT_W-1:0] o_rsp_port,
    output logic [1:0] o_rsp_vc,
    output kin_adm_rsp_t [1:0] o_rsp,
    output kin_drop_event_t [1:0] o_event,
    output kin_error_t [1:0] o_error,
    output logic [1:0] o_result_final,
    output logic [1:0] o_timeout,
    output logic [1:0] o_expire_valid,
    // scheduler
    output logic [1:0] o_cand_valid,
    output kin_chunk_t [1:0] o_cand,
    input logic i_withdraw_valid,
    input logic i_withdraw_group,
    input logic [ENTRY_W-1:0] i_withdraw_entry,
    // recovery
    output logic [1:0] o_discard_valid,
    output kin_discard_req_t [1:0] o_discard,
    output logic [1:0] o_release_valid,
    output kin_int_op_t [1:0] o_release,
    output logic [1:0][1:0][ENTRY_W-1:0] o_release_query_entry,
    input logic [1:0][1:0] i_release_query_hit,
    output logic [1:0] o_probe_valid,
    output logic [1:0] o_probe_busy,
    output logic [1:0] o_probe_give,
    output kin_return_t [1:0] o_give_item,
    // replicator
    output logic [1:0] o_job_valid,
    input logic [1:0] i_job_ready,
    output kin_job_t [1:0] o_job,
    output logic [1:0] o_job_spared,
    input logic [1:0] i_job_done_valid,
    input logic [1:0][ENTRY_W-1:0] i_job_done_entry,
    input kin_served_t i_served,
    input logic i_cancel_valid,
    input logic i_cancel_group,
    input logic [ENTRY_W-1:0] i_cancel_entry,
    output logic [1:0][$clog2(JOB_QUEUE_DEPTH+1)-1:0] o_job_count,
    output logic [1:0][JOB_PLACES_W-1:0] o_job_places,
    // result frees
    output logic [$clog2(FREE_DEPTH+1)-1:0] o_free_count,
    output logic o_free_cancel_valid,
    output logic [ENTRY_W-1:0] o_free_cancel_entry,
    input logic i_free_cancel_grant,
    output logic o_result_free_valid,
    output kin_free_pend_t o_result_free,
    input logic i_result_free_grant,
    input logic [NUM_BANKS-1:0] i_free_done_valid,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] i_free_done_entry,
    // quiesce checks
    input logic [GROUP_W-1:0] i_query_group,
    output logic o_jobs_group_busy,
    output logic o_frees_group_busy
);

  // ---------------------------------------------------------------------------
  // Lanes, split by entry parity
  // ---------------------------------------------------------------------------
  logic           [1:0][        1:0] lane_job_valid;
  kin_job_t       [1:0][        1:0] lane_job;
  logic           [1:0]              lane_free_valid;
  kin_free_pend_t [1:0]              lane_free;
  logic           [1:0]              lane_cand_valid;
  kin_chunk_t     [1:0]              lane_cand;
  logic           [1:0][ENTRY_W-1:0] up_query_entry;
  // Only the upward queue is asked
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [1:0][        1:0] lane_query_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    kin_tracker_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_op_valid      (i_op_valid[lane]),
        .i_op            (i_op[lane]),
        .i_now           (i_now),
        .i_abort_active  (i_abort_active),
        .i_abort_group   (i_abort_group),
        .i_extra_ok      (i_extra_ok[lane]),
        .o_extra_take    (o_extra_take[lane]),
        .o_up_query_entry(up_query_entry[lane]),
        .i_up_query_busy (lane_query_busy[0][lane]),
        .i_served        (i_served),
        .o_lookup_valid  (o_lookup_valid[lane]),
        .o_lookup_group  (o_lookup_group[lane]),
        .i_lookup_ctx    (i_lookup_ctx[lane]),
        .o_charge_valid  (o_charge_valid[lane]),
        .o_charge        (o_charge[lane]),
        .i_charge_ok     (i_charge_ok[lane]),
        .i_mark_ok       (i_mark_ok[lane]),
        .o_mark_take     (o_mark_take[lane]),
        .o_mark_valid    (o_mark_valid[lane]),
        .o_mark          (o_mark[lane]),
        .o_rsp_valid     (o_rsp_valid[lane]),
        .o_rsp_port      (o_rsp_port[lane]),
        .o_rsp_vc        (o_rsp_vc[lane]),
        .o_rsp           (o_rsp[lane]),
        .o_event         (o_event[lane]),
        .o_error         (o_error[lane]),
        .o_cand_valid    (lane_cand_valid[lane]),
        .o_cand          (lane_cand[lane]),
        .o_job_valid     (lane_job_valid[lane]),
        .o_job           (lane_job[lane]),
        .o_free_valid    (lane_free_valid[lane]),
        .o_free          (lane_free[lane]),
        .o_discard_valid (o_discard_valid[lane]),
        .o_discard       (o_discard[lane]),
        .o_release_valid (o_release_valid[lane]),
        .o_release       (o_release[lane]),
        .o_result_final  (o_result_final[lane]),
        .o_timeout       (o_timeout[lane]),
        .o_expire_valid  (o_expire_valid[lane]),
        .o_probe_valid   (o_probe_valid[lane]),
        .o_probe_busy    (o_probe_busy[lane]),
        .o_probe_give    (o_probe_give[lane]),
        .o_give_item     (o_give_item[lane]),
        .o_resv_return   (o_resv_return[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Job queues, one per replicator lane
  // ---------------------------------------------------------------------------
  logic [ENTRY_W-1:0] query_entry;
  logic [        1:0] entry_busy;
  logic [        1:0] group_busy;

  for (genvar job = 0; job < 2; job++) begin : g_jobs
    kin_tracker_jobs u_jobs (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_push_valid      ({lane_job_valid[1][job], lane_job_valid[0][job]}),
        .i_push_job        ({lane_job[1][job], lane_job[0][job]}),
        .o_count           (o_job_count[job]),
        .o_places          (o_job_places[job]),
        .o_job_valid       (o_job_valid[job]),
        .i_job_ready       (i_job_ready[job]),
        .o_job             (o_job[job]),
        .o_job_spared      (o_job_spared[job]),
        .i_done_valid      (i_job_done_valid[job]),
        .i_done_entry      (i_job_done_entry[job]),
        .i_served          (job == 0 ? i_served : '0),
        .i_cancel_valid    (i_cancel_valid),
        .i_cancel_group    (i_cancel_group),
        .i_cancel_entry    (i_cancel_entry),
        .i_query_entry     (query_entry),
        .o_entry_busy      (entry_busy[job]),
        .i_lane_query_entry(up_query_entry),
        .o_lane_query_busy (lane_query_busy[job]),
        .i_query_group     (i_query_group),
        .o_group_busy      (group_busy[job])
    );
  end

  assign o_jobs_group_busy = |group_busy;

  // ---------------------------------------------------------------------------
  // Result frees
  // ---------------------------------------------------------------------------
  logic [FREE_DEPTH-1:0]              queue_pend_valid;
  logic [FREE_DEPTH-1:0][ENTRY_W-1:0] queue_pend_entry;
  logic                               free_out_valid;

  kin_tracker_free u_free (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_alloc_valid (lane_free_valid),
      .i_alloc       (lane_free),
      .o_count       (o_free_count),
      .o_cancel_valid(o_free_cancel_valid),
      .o_cancel_entry(o_free_cancel_entry),
      .i_cancel_grant(i_free_cancel_grant),
      .o_query_entry (query_entry),
      .i_entry_busy  (|entry_busy),
      .o_free_valid  (free_out_valid),
      .o_free        (o_result_free),
      .i_free_grant  (i_result_free_grant),
      .o_pend_valid  (queue_pend_valid),
      .o_pend_entry  (queue_pend_entry),
      .i_query_group (i_query_group),
      .o_group_busy  (o_frees_group_busy)
  );

  // ---------------------------------------------------------------------------
  // Releases on their way to the lanes
  // ---------------------------------------------------------------------------
  // A release is raised by a header of its own lane, so each lane asks its own
  // release queue whether the release of the chunk four behind still waits
  // there. A held candidate is let go once that release has been selected,
  // which is seen here a cycle later from the lane's operation input.
  logic [1:0]              rel_pop_r;
  logic [1:0][ENTRY_W-1:0] rel_pop_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_pop_r <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        rel_pop_r[lane] <= i_op_valid[lane] && (i_op[lane].op == LOP_RELEASE);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      rel_pop_entry_r[lane] <= i_op[lane].entry;
    end
  end

  // Entry of the chunk four behind, whose release the chunk raised
  function automatic logic [ENTRY_W-1:0] behind(input logic [ENTRY_W-1:0] entry);
    return {entry[ENTRY_W-1:3], ~entry[2], entry[1:0]};
  endfunction

  // A release selected in the last cycle has entered its lane
  function automatic logic release_entering(input logic [ENTRY_W-1:0] entry, input logic [1:0] pop,
                                            input logic [1:0][ENTRY_W-1:0] popped);
    return (pop[0] && popped[0] == entry) || (pop[1] && popped[1] == entry);
  endfunction

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_release_query_entry[lane][0] = behind(lane_cand[lane].entry);
      o_release_query_entry[lane][1] = behind(o_cand[lane].entry);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates held behind a result free or a release
  // ---------------------------------------------------------------------------
  // The bank keeps a result's slots in the entry's head word from result beat
  // 0, so a chunk may not be issued while the entry's earlier result is still
  // being freed. Chunk s also waits until the release of s - 4 that it raised
  // has entered its lane. Otherwise, with the result free queue full, the
  // result of s could reach the children before the release, and their chunk
  // s + 4 would find the entry still serving s - 4 and be dropped as an
  // overrun. Held candidates have distinct entries, and each has a free of
  // its own entry queued or sent (at most 2 x FREE_DEPTH) or a release queued
  // or selected in the last cycle (at most RELEASE_DEPTH + 1 per lane). Lane 1
  // always writes the second empty place, which keeps the hold's write enables
  // off the checks, so the hold has one place more than it can keep.
  localparam int HOLD_DEPTH = 2 * FREE_DEPTH + 2 * (RELEASE_DEPTH + 1) + 1;

  logic [        FREE_DEPTH-1:0]              sent_valid_r;
  logic [        FREE_DEPTH-1:0][ENTRY_W-1:0] sent_entry_r;
  logic [        FREE_DEPTH-1:0][ BANK_W-1:0] sent_bank_r;
  logic [        FREE_DEPTH-1:0]              sent_done;
  logic                                       sent_found;
  logic [$clog2(FREE_DEPTH)-1:0]              sent_index;

  // Result frees sent to a bank until the bank reports them done. A free
  // waits for a place here, which keeps the candidates' check complete.
  kin_ffs #(
      .N(FREE_DEPTH)
  ) u_sent_free (
      .i_vec  (~sent_valid_r),
      .o_found(sent_found),
      .o_index(sent_index)
  );

  assign o_result_free_valid = free_out_valid && sent_found;

  always_comb begin
    for (int slot = 0; slot < FREE_DEPTH; slot++) begin
      sent_done[slot] = sent_valid_r[slot] && i_free_done_valid[sent_bank_r[slot]] &&
          (i_free_done_entry[sent_bank_r[slot]] == sent_entry_r[slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= '0;
    end else begin
      for (int slot = 0; slot < FREE_DEPTH; slot++) begin
        if (sent_done[slot]) begin
          sent_valid_r[slot] <= 1'b0;
        end
      end
      if (o_result_free_valid && i_result_free_grant) begin
        sent_valid_r[sent_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_result_free_valid && i_result_free_grant) begin
      sent_entry_r[sent_index] <= o_result_free.entry;
      sent_bank_r[sent_index]  <= o_result_free.bank;
    end
  end

  // Held candidates
  logic       [        HOLD_DEPTH-1:0]                         hold_valid_r;
  kin_chunk_t [        HOLD_DEPTH-1:0]                         hold_r;
  logic       [        HOLD_DEPTH-1:0]                         hold_release_r;
  logic       [        HOLD_DEPTH-1:0]                         hold_released;
  logic       [        HOLD_DEPTH-1:0]                         hold_blocked;
  logic       [        HOLD_DEPTH-1:0]                         hold_withdrawn;
  logic       [                   1:0]                         cand_blocked;
  logic       [                   1:0]                         cand_release;
  logic       [                   1:0]                         hold_out_found;
  logic       [                   1:0][$clog2(HOLD_DEPTH)-1:0] hold_out_index;
  logic       [                   1:0][        HOLD_DEPTH-1:0] hold_out_vec;
  logic       [        HOLD_DEPTH-1:0]                         hold_empty_vec;
  logic       [        HOLD_DEPTH-1:0]                         hold_empty_second_vec;
  logic                                                        hold_first_found;
  logic       [$clog2(HOLD_DEPTH)-1:0]                         hold_first_index;
  logic                                                        hold_second_found;
  logic       [$clog2(HOLD_DEPTH)-1:0]                         hold_second_index;

  function automatic logic pending_for(input logic [ENTRY_W-1:0] entry,
                                       input logic [FREE_DEPTH-1:0] valid,
                                       input logic [FREE_DEPTH-1:0][ENTRY_W-1:0] entries);
    logic hit;
    hit = 1'b0;
    for (int slot = 0; slot < FREE_DEPTH; slot++) begin
      hit |= valid[slot] && (entries[slot] == entry);
    end
    return hit;
  endfunction

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cand_release[lane] = lane_cand_valid[lane] && i_release_query_hit[lane][0];
      cand_blocked[lane] = cand_release[lane] ||
          (lane_cand_valid[lane] &&
           (pending_for(lane_cand[lane].entry, queue_pend_valid, queue_pend_entry) ||
            pending_for(lane_cand[lane].entry, sent_valid_r, sent_entry_r)));
    end
    for (int slot = 0; slot < HOLD_DEPTH; slot++) begin
      hold_released[slot] =
          release_entering(behind(hold_r[slot].entry), rel_pop_r, rel_pop_entry_r);
      hold_blocked[slot] = hold_release_r[slot] ||
          pending_for(hold_r[slot].entry, queue_pend_valid, queue_pend_entry) ||
          pending_for(hold_r[slot].entry, sent_valid_r, sent_entry_r);
      hold_withdrawn[slot] = i_withdraw_valid && (i_withdraw_group ?
          hold_r[slot].entry[ENTRY_W-1-:GROUP_W] == i_withdraw_entry[ENTRY_W-1-:GROUP_W] :
          hold_r[slot].entry == i_withdraw_entry);
      hold_empty_vec[slot] = !hold_valid_r[slot];
      for (int lane = 0; lane < 2; lane++) begin
        hold_out_vec[lane][slot] = hold_valid_r[slot] && !hold_blocked[slot] &&
            (hold_r[slot].entry[0] == 1'(lane));
      end
    end
  end

  always_comb begin
    hold_empty_second_vec = hold_empty_vec;
    hold_empty_second_vec[hold_first_index] = 1'b0;
  end

  kin_ffs #(
      .N(HOLD_DEPTH)
  ) u_hold_first (
      .i_vec  (hold_empty_vec),
      .o_found(hold_first_found),
      .o_index(hold_first_index)
  );

  kin_ffs #(
      .N(HOLD_DEPTH)
  ) u_hold_second (
      .i_vec  (hold_empty_second_vec),
      .o_found(hold_second_found),
      .o_index(hold_second_index)
  );

  for (genvar lane = 0; lane < 2; lane++) begin : g_hold_out
    kin_ffs #(
        .N(HOLD_DEPTH)
    ) u_hold_out (
        .i_vec  (hold_out_vec[lane]),
        .o_found(hold_out_found[lane]),
        .o_index(hold_out_index[lane])
    );
  end

  // A lane's own candidate goes first, a released one takes an idle cycle
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_cand_valid[lane]) begin
        o_cand_valid[lane] = !cand_blocked[lane];
        o_cand[lane]       = lane_cand[lane];
      end else begin
        o_cand_valid[lane] = hold_out_found[lane];
        o_cand[lane]       = hold_r[hold_out_index[lane]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int slot = 0; slot < HOLD_DEPTH; slot++) begin
        if (hold_withdrawn[slot]) begin
          hold_valid_r[slot] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (!lane_cand_valid[lane] && hold_out_found[lane]) begin
          hold_valid_r[hold_out_index[lane]] <= 1'b0;
        end
      end
      if (cand_blocked[0]) begin
        hold_valid_r[hold_first_index] <= 1'b1;
      end
      if (cand_blocked[1]) begin
        hold_valid_r[hold_second_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_release_r <= '0;
    end else begin
      for (int slot = 0; slot < HOLD_DEPTH; slot++) begin
        if (hold_released[slot]) begin
          hold_release_r[slot] <= 1'b0;
        end
      end
      if (cand_blocked[0]) begin
        hold_release_r[hold_first_index] <= cand_release[0];
      end
      if (cand_blocked[1]) begin
        hold_release_r[hold_second_index] <= cand_release[1];
      end
    end
  end

  // Empty places take every candidate, and only the valid bit says it is held
  always_ff @(posedge i_clk) begin
    if (lane_cand_valid[0]) begin
      hold_r[hold_first_index] <= lane_cand[0];
    end
    if (lane_cand_valid[1]) begin
      hold_r[hold_second_index] <= lane_cand[1];
    end
  end

`ifndef SYNTHESIS
  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_blocked[0] |-> hold_first_found);

  a_hold_room_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_blocked[1] |-> hold_second_found);

  // No candidate leaves while the release of the chunk four behind is queued
  for (genvar lane = 0; lane < 2; lane++) begin : g_release_first
    a_release_before_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cand_valid[lane] |-> !i_release_query_hit[lane][1]);
  end
`endif

endmodule
