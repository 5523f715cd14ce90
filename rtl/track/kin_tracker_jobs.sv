// =============================================================================
// kin_tracker_jobs.sv : replicator job queue and jobs in flight
// =============================================================================

module kin_tracker_jobs
  import kin_pkg::*;
  import kin_track_pkg::*;
#(
    parameter int QUEUE_DEPTH = JOB_QUEUE_DEPTH,
    parameter int SENT_DEPTH  = JOB_SENT_DEPTH,
    parameter int OCC_W       = $clog2(QUEUE_DEPTH + 1),
    parameter int PLACES_W    = JOB_PLACES_W
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // two pushes per cycle, port 0 first
    input  logic        [         1:0]              i_push_valid,
    input  kin_job_t    [         1:0]              i_push_job,
    output logic        [   OCC_W-1:0]              o_count,
    output logic        [PLACES_W-1:0]              o_places,
    // to the replicator
    output logic                                    o_job_valid,
    input  logic                                    i_job_ready,
    output kin_job_t                                o_job,
    output logic                                    o_job_spared,
    input  logic                                    i_done_valid,
    input  logic        [ ENTRY_W-1:0]              i_done_entry,
    // send-ups whose prepared jobs have ended
    input  kin_served_t                             i_served,
    // cancel of queued jobs, by entry or by group
    input  logic                                    i_cancel_valid,
    input  logic                                    i_cancel_group,
    input  logic        [ ENTRY_W-1:0]              i_cancel_entry,
    // jobs that may still read an entry, or belong to a group
    input  logic        [ ENTRY_W-1:0]              i_query_entry,
    output logic                                    o_entry_busy,
    input  logic        [         1:0][ENTRY_W-1:0] i_lane_query_entry,
    output logic        [         1:0]              o_lane_query_busy,
    input  logic        [ GROUP_W-1:0]              i_query_group,
    output logic                                    o_group_busy
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int SENT_W = $clog2(SENT_DEPTH);
  localparam int MARKS_W = $clog2(PREP_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  logic     [QUEUE_DEPTH-1:0] slot_valid_r;
  logic     [QUEUE_DEPTH-1:0] slot_cancel_r;
  logic     [QUEUE_DEPTH-1:0] slot_served_r;
  logic     [QUEUE_DEPTH-1:0] slot_spared_r;
  kin_job_t                   slot_job_r      [QUEUE_DEPTH];
  logic     [      PTR_W-1:0] head_r;
  logic     [      PTR_W-1:0] tail_r;
  logic     [      OCC_W-1:0] count_r;
  // A job holds a place from its push until the replicator reports it done,
  // or until it leaves the queue cancelled. A send-up marked served gives
  // its place back at the mark, because its prepared job has read every
  // beat, and is not counted again when it leaves. Only the half-free rule
  // reads the places. The room of a multicast or send-up is taken when its
  // chunk issues, because the job prepared at issue may already have sent
  // the result, and the entry's state must follow within a few cycles.
  logic     [   PLACES_W-1:0] places_r;

  // Output register, counted as sent
  logic                       out_valid_r;
  kin_job_t                   out_job_r;
  logic                       out_spared_r;

  // Jobs handed over and not yet done
  logic     [ SENT_DEPTH-1:0] sent_valid_r;
  logic     [    ENTRY_W-1:0] sent_entry_r    [ SENT_DEPTH];
  logic     [      SEQ_W-1:0] sent_seq_r      [ SENT_DEPTH];
  logic     [ SENT_DEPTH-1:0] sent_up_r;
  logic     [ SENT_DEPTH-1:0] sent_served_r;

  logic                       head_live;
  logic                       head_pop;
  logic                       load_out;
  logic                       sent_free_found;
  logic     [     SENT_W-1:0] sent_free_index;
  logic                       done_found;
  logic     [     SENT_W-1:0] done_index;
  logic     [ SENT_DEPTH-1:0] entry_done;
  logic     [ SENT_DEPTH-1:0] done_match;
  logic     [            1:0] pushes;
  logic     [      PTR_W-1:0] second_tail;
  logic     [QUEUE_DEPTH-1:0] served_hit;
  logic     [            1:0] push_served;
  logic     [ SENT_DEPTH-1:0] sent_hit;
  logic     [ SENT_DEPTH-1:0] sent_shown;
  logic     [QUEUE_DEPTH-1:0] spare_hit;
  logic     [    MARKS_W-1:0] served_return;
  logic                       cancel_return;
  logic                       done_return;

  assign head_live   = slot_valid_r[head_r] && !slot_cancel_r[head_r];
  assign load_out    = head_live && (!out_valid_r || i_job_ready) && sent_free_found;
  assign head_pop    = slot_valid_r[head_r] && (slot_cancel_r[head_r] || load_out);
  assign pushes      = 2'(i_push_valid[0]) + 2'(i_push_valid[1]);
  assign second_tail = i_push_valid[0] ? tail_r + PTR_W'(1) : tail_r;

  kin_ffs #(
      .N(SENT_DEPTH)
  ) u_sent_free (
      .i_vec  (~sent_valid_r),
      .o_found(sent_free_found),
      .o_index(sent_free_index)
  );

  // A done carries only the entry. A send-up whose slot is shown served has
  // not had its done yet, so the done never clears its record. Of the other
  // records of the entry a marked one goes first. Either the done is its own,
  // or the other job ended and only stays counted a little longer.
  always_comb begin
    for (int slot = 0; slot < SENT_DEPTH; slot++) begin
      entry_done[slot] = sent_valid_r[slot] && (sent_entry_r[slot] == i_done_entry) &&
          !sent_shown[slot];
    end
    done_match = ((entry_done & sent_served_r) != '0) ? (entry_done & sent_served_r) : entry_done;
  end

  kin_ffs #(
      .N(SENT_DEPTH)
  ) u_done (
      .i_vec  (done_match),
      .o_found(done_found),
      .o_index(done_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      head_r       <= '0;
      tail_r       <= '0;
      count_r      <= '0;
      places_r     <= '0;
    end else begin
      if (head_pop) begin
        slot_valid_r[head_r] <= 1'b0;
        head_r               <= head_r + PTR_W'(1);
      end
      if (i_push_valid[0]) begin
        slot_valid_r[tail_r] <= 1'b1;
      end
      if (i_push_valid[1]) begin
        slot_valid_r[second_tail] <= 1'b1;
      end
      tail_r <= tail_r + PTR_W'(pushes);
      count_r <= count_r + OCC_W'(pushes) - OCC_W'(head_pop);
      places_r <= places_r + PLACES_W'(pushes) - PLACES_W'(cancel_return) -
          PLACES_W'(done_return) - PLACES_W'(served_return);
    end
  end

  // A send-up already sent by its prepared job reads nothing more. It stops
  // answering the upward query, or a parent's result that comes back before
  // the job is absorbed would be refused with no copy of the partial left to
  // bring it again. Each ended slot is matched against the pushes of the
  // cycle, the queue and the jobs handed over, so the job is marked at the
  // edge after its slot is first shown ended, or at its push if later.
  // A record cleared by a done is never shown, so a mark and a done never
  // meet on one record.
  logic [PREP_DEPTH-1:0][QUEUE_DEPTH-1:0] queue_tag;
  logic [PREP_DEPTH-1:0][            1:0] push_tag;
  logic [PREP_DEPTH-1:0][ SENT_DEPTH-1:0] sent_tag;
  logic [PREP_DEPTH-1:0]                  new_mark;

  always_comb begin
    for (int tag = 0; tag < PREP_DEPTH; tag++) begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        queue_tag[tag][slot] = i_served.valid[tag] && slot_valid_r[slot] && !slot_cancel_r[slot] &&
            slot_job_r[slot].kind == JOB_UP && slot_job_r[slot].entry == i_served.entry[tag] &&
            slot_job_r[slot].seq == i_served.seq[tag];
      end
      for (int port = 0; port < 2; port++) begin
        push_tag[tag][port] = i_served.valid[tag] && i_push_valid[port] &&
            i_push_job[port].kind == JOB_UP && i_push_job[port].entry == i_served.entry[tag] &&
            i_push_job[port].seq == i_served.seq[tag];
      end
      for (int slot = 0; slot < SENT_DEPTH; slot++) begin
        sent_tag[tag][slot] = i_served.valid[tag] && sent_valid_r[slot] && sent_up_r[slot] &&
            sent_entry_r[slot] == i_served.entry[tag] && sent_seq_r[slot] == i_served.seq[tag];
      end
      new_mark[tag] = ((queue_tag[tag] & ~slot_served_r) != '0) || (push_tag[tag] != '0) ||
          ((sent_tag[tag] & ~sent_served_r) != '0);
    end
    served_hit  = '0;
    push_served = '0;
    sent_shown  = '0;
    for (int tag = 0; tag < PREP_DEPTH; tag++) begin
      served_hit |= queue_tag[tag];
      push_served |= push_tag[tag];
      sent_shown |= sent_tag[tag];
    end
    sent_hit = sent_shown & ~sent_served_r;
  end

  // A job handed over in the cycle of its entry's cancel takes the mark along
  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      spare_hit[slot] = i_cancel_valid && !i_cancel_group && slot_valid_r[slot] &&
          slot_job_r[slot].entry == i_cancel_entry &&
          slot_job_r[slot].kind inside {JOB_MULTICAST, JOB_UP};
    end
  end

  // Place returns, one send-up at most for each prepared slot
  assign served_return = MARKS_W'($countones(new_mark));
  assign cancel_return = head_pop && !load_out && !slot_served_r[head_r];
  assign done_return   = i_done_valid && done_found && !sent_served_r[done_index];

  // Cancel marks queued jobs only; a job already handed over is cancelled
  // by the replicator itself and still reports done. A cancel by entry spares
  // multicasts, send-ups and acknowledgements up, which are never dropped.
  // A child acknowledges a result, and sends the chunk that releases it, only
  // once it holds the result, so a spared multicast or send-up has had its
  // result sent by the job prepared at issue. It no longer holds back the
  // result free, and the replicator absorbs it or, finding no prepared job,
  // drops it unread.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (i_cancel_valid && slot_valid_r[slot] &&
          (i_cancel_group ? slot_job_r[slot].entry[ENTRY_W-1-:GROUP_W] ==
           i_cancel_entry[ENTRY_W-1-:GROUP_W] :
           (slot_job_r[slot].entry == i_cancel_entry &&
            !(slot_job_r[slot].kind inside {JOB_MULTICAST, JOB_UP, JOB_ACK_UP})))) begin
        slot_cancel_r[slot] <= 1'b1;
      end
      if (spare_hit[slot]) begin
        slot_spared_r[slot] <= 1'b1;
      end
    end
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (served_hit[slot]) begin
        slot_served_r[slot] <= 1'b1;
      end
    end
    if (i_push_valid[0]) begin
      slot_job_r[tail_r]    <= i_push_job[0];
      slot_cancel_r[tail_r] <= 1'b0;
      slot_served_r[tail_r] <= push_served[0];
      slot_spared_r[tail_r] <= 1'b0;
    end
    if (i_push_valid[1]) begin
      slot_job_r[second_tail]    <= i_push_job[1];
      slot_cancel_r[second_tail] <= 1'b0;
      slot_served_r[second_tail] <= push_served[1];
      slot_spared_r[second_tail] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output and jobs in flight
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      sent_valid_r <= '0;
    end else begin
      if (load_out) begin
        out_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        out_valid_r <= 1'b0;
      end
      if (i_done_valid && done_found) begin
        sent_valid_r[done_index] <= 1'b0;
      end
      if (load_out) begin
        sent_valid_r[sent_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SENT_DEPTH; slot++) begin
      if (sent_hit[slot]) begin
        sent_served_r[slot] <= 1'b1;
      end
    end
    if (load_out) begin
      out_job_r                      <= slot_job_r[head_r];
      out_spared_r                   <= slot_spared_r[head_r] || spare_hit[head_r];
      sent_entry_r[sent_free_index]  <= slot_job_r[head_r].entry;
      sent_seq_r[sent_free_index]    <= slot_job_r[head_r].seq;
      sent_up_r[sent_free_index]     <= slot_job_r[head_r].kind == JOB_UP;
      sent_served_r[sent_free_index] <= slot_served_r[head_r] || served_hit[head_r];
    end
  end

  assign o_job_valid  = out_valid_r;
  assign o_job        = out_job_r;
  assign o_job_spared = out_spared_r;
  assign o_count      = count_r;
  assign o_places     = places_r;

  // ---------------------------------------------------------------------------
  // Queries
  // ---------------------------------------------------------------------------
  always_comb begin
    o_entry_busy      = 1'b0;
    o_group_busy      = 1'b0;
    o_lane_query_busy = '0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (slot_valid_r[slot] && !slot_cancel_r[slot]) begin
        o_entry_busy |= (slot_job_r[slot].entry == i_query_entry) && !slot_spared_r[slot];
        o_group_busy |= (slot_job_r[slot].entry[ENTRY_W-1-:GROUP_W] == i_query_group);
        for (int lane = 0; lane < 2; lane++) begin
          o_lane_query_busy[lane] |= !slot_served_r[slot] &&
              (slot_job_r[slot].entry == i_lane_query_entry[lane]);
        end
      end
    end
    for (int slot = 0; slot < SENT_DEPTH; slot++) begin
      if (sent_valid_r[slot]) begin
        o_entry_busy |= (sent_entry_r[slot] == i_query_entry);
        o_group_busy |= (sent_entry_r[slot][ENTRY_W-1-:GROUP_W] == i_query_group);
        for (int lane = 0; lane < 2; lane++) begin
          o_lane_query_busy[lane] |= !sent_served_r[slot] &&
              (sent_entry_r[slot] == i_lane_query_entry[lane]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(count_r) + int'(pushes) - int'(head_pop) <= QUEUE_DEPTH);

  a_places :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(places_r) == int'(count_r) + $countones(
      sent_valid_r
  ) - $countones(
      slot_valid_r & slot_served_r
  ) - $countones(
      sent_valid_r & sent_served_r
  ));

  // Every prepared slot names one send-up at most, wherever it waits, and a
  // send-up that its slot names is marked at the next edge
  for (genvar tag = 0; tag < PREP_DEPTH; tag++) begin : g_served
    a_served_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {queue_tag[tag], push_tag[tag], sent_tag[tag]}
    ));

    a_served_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        new_mark[tag] |=> !(new_mark[tag] && $stable(
        i_served.entry[tag]
    ) && $stable(
        i_served.seq[tag]
    )));
  end

  a_done_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> done_found);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
`endif

endmodule
