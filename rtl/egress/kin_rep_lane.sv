// =============================================================================
// kin_rep_lane.sv : replicator lane of one virtual channel
// =============================================================================

module kin_rep_lane
  import kin_pkg::*;
  import kin_egress_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // jobs
    input  logic                            i_job_valid,
    output logic                            o_job_ready,
    input  kin_job_t                        i_job,
    // spared by a cancel of its entry, run only as the prepared job
    input  logic                            i_job_spared,
    output logic                            o_done_valid,
    output logic            [  ENTRY_W-1:0] o_done_entry,
    // prepared jobs ended before the tracker's job came
    output kin_served_t                     o_served,
    // job prepared at issue and armed when result beat 0 is written
    input  logic                            i_prep_valid,
    input  kin_prep_t                       i_prep,
    input  logic                            i_arm_valid,
    input  logic            [  ENTRY_W-1:0] i_arm_entry,
    input  logic                            i_cancel_valid,
    input  logic                            i_cancel_group,
    input  logic            [  ENTRY_W-1:0] i_cancel_entry,
    // running jobs of a group
    input  logic            [  GROUP_W-1:0] i_query_group,
    output logic                            o_query_match,
    // context lookup, shared with the other lane
    output logic                            o_lookup_req,
    output logic            [  GROUP_W-1:0] o_lookup_group,
    input  logic                            i_lookup_grant,
    // Only the child ports, counts and parent fields are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  kin_ctx_t                        i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    // result reads of this lane, one per bank
    output logic            [NUM_BANKS-1:0] o_rread_valid,
    input  logic            [NUM_BANKS-1:0] i_rread_ready,
    output kin_rread_req_t                  o_rread_req,
    input  logic            [NUM_BANKS-1:0] i_rbeat_valid,
    output logic            [NUM_BANKS-1:0] o_rbeat_ready,
    input  kin_rread_beat_t [NUM_BANKS-1:0] i_rbeat,
    input  logic            [NUM_BANKS-1:0] i_rbeat_soon,
    // beats to the ports
    output logic            [NUM_PORTS-1:0] o_push,
    input  logic            [NUM_PORTS-1:0] i_port_ready,
    output kin_lane_beat_t                  o_beat
);

  localparam int STARTED_COUNT_W = $clog2(STARTED_DEPTH + 1);
  localparam int RUN_PTR_W = $clog2(RUN_DEPTH);
  localparam int RUN_COUNT_W = $clog2(RUN_DEPTH + 1);
  localparam int REP_JOB_W = $bits(kin_rep_job_t);
  localparam int PREP_IDX_W = $clog2(PREP_DEPTH);
  localparam int EMIT_READS_W = $clog2(EMIT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  logic                   head_valid;
  logic                   head_cancelled;
  kin_job_t               head_job;
  logic                   head_pop;
  logic                   drop_valid;
  logic     [ENTRY_W-1:0] drop_entry;
  logic                   drop_take;
  logic                   start;
  logic                   emit_end;
  logic                   queue_push_ready;
  logic                   absorb;
  logic                   queue_lookup;
  logic                   prep_lookup;
  logic                   prep_take;
  logic     [GROUP_W-1:0] prep_group;
  logic                   prep_query;

  // A tracker job that a prepared job already serves never enters the queue.
  // A spared job that no prepared job serves enters it cancelled and leaves
  // with its done, unread, because its result slots may already be freed.
  assign o_job_ready = queue_push_ready || absorb;

  kin_rep_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push_valid    (i_job_valid && !absorb),
      .o_push_ready    (queue_push_ready),
      .i_push_job      (i_job),
      .i_push_cancelled(i_job_spared),
      .i_cancel_valid  (i_cancel_valid),
      .i_cancel_group  (i_cancel_group),
      .i_cancel_entry  (i_cancel_entry),
      .o_head_valid    (head_valid),
      .o_head_cancelled(head_cancelled),
      .o_head_job      (head_job),
      .i_pop           (head_pop),
      .o_drop_valid    (drop_valid),
      .o_drop_entry    (drop_entry),
      .i_drop_take     (drop_take)
  );

  assign start    = queue_lookup && i_lookup_grant;
  assign head_pop = start;

  // ---------------------------------------------------------------------------
  // Context lookup
  // ---------------------------------------------------------------------------
  logic                               lookup_valid_r  [2];
  kin_job_t                           lookup_job_r    [2];
  logic         [STARTED_COUNT_W-1:0] started_count;
  logic         [    RUN_COUNT_W-1:0] run_count_r;
  logic         [STARTED_COUNT_W+1:0] started_claimed;
  logic                               started_push;
  kin_rep_job_t                       started_job;

  assign started_claimed = (STARTED_COUNT_W + 2)'(started_count) +
      (STARTED_COUNT_W + 2)'(lookup_valid_r[0]) + (STARTED_COUNT_W + 2)'(lookup_valid_r[1]);

  assign queue_lookup = head_valid && !head_cancelled &&
      (started_claimed < (STARTED_COUNT_W + 2)'(STARTED_DEPTH)) &&
      (run_count_r < RUN_COUNT_W'(RUN_DEPTH));
  assign prep_take = !queue_lookup && prep_lookup && i_lookup_grant;
  assign o_lookup_req = queue_lookup || prep_lookup;
  assign o_lookup_group = queue_lookup ? head_job.entry[ENTRY_W-1:3] : prep_group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r[0] <= 1'b0;
      lookup_valid_r[1] <= 1'b0;
    end else begin
      lookup_valid_r[0] <= start;
      lookup_valid_r[1] <= lookup_valid_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_job_r[0] <= head_job;
    lookup_job_r[1] <= lookup_job_r[0];
  end

  // Context arrives with the job in the second stage
  always_comb begin
    started_job              = '0;
    started_job.job          = lookup_job_r[1];
    started_job.children     = i_ctx.children;
    started_job.child_port   = i_ctx.child_port;
    started_job.parent_child = i_ctx.parent_child;
    started_job.parent_port  = i_ctx.parent_port;
    started_job.last_bytes   = last_beat_bytes(lookup_job_r[1].count, lookup_job_r[1].dtype);
    case (lookup_job_r[1].kind)
      JOB_MULTICAST: started_job.reads = READS_W'((i_ctx.children + NCHILD_W'(7)) >> 3);
      JOB_ACK_UP:    started_job.reads = '0;
      JOB_RETRY:     started_job.reads = '0;
      default:       started_job.reads = READS_W'(1);
    endcase
  end

  assign started_push = lookup_valid_r[1];

  // ---------------------------------------------------------------------------
  // Started jobs
  // ---------------------------------------------------------------------------
  logic         started_valid;
  logic         started_pop;
  kin_rep_job_t started_head;
  logic         started_ready;

  kin_fifo #(
      .WIDTH(REP_JOB_W),
      .DEPTH(STARTED_DEPTH)
  ) u_started (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(started_push),
      .o_ready(started_ready),
      .i_data (started_job),
      .o_valid(started_valid),
      .i_ready(started_pop),
      .o_data (started_head),
      .o_count(started_count)
  );

  // ---------------------------------------------------------------------------
  // Result read requests
  // ---------------------------------------------------------------------------
  // A job moves to the emit FIFO when its reads begin, so that the bank finds
  // the chain while the jobs ahead are sent. A header-only job reads nothing,
  // so it does not count against the reading jobs of the emit FIFO.
  logic         [     READS_W-1:0] reads_left_r;
  logic         [     ENTRY_W-1:0] read_entry_r;
  logic         [     BEATS_W-1:0] read_beats_r;
  logic         [      BANK_W-1:0] read_bank_r;
  logic                            read_whole_r;
  logic                            read_accept;
  logic         [EMIT_READS_W-1:0] emit_reads_r;
  logic                            emit_ready;
  logic                            emit_valid;
  kin_rep_job_t                    emit_head;
  logic                            emit_head_prep;
  logic         [  PREP_IDX_W-1:0] emit_head_slot;
  logic                            emit_pop;
  logic                            load_free;
  logic                            prep_start;
  logic         [  PREP_IDX_W-1:0] prep_slot;
  kin_rep_job_t                    prep_job;
  logic                            prep_load;
  logic                            load;
  logic                            load_reads;
  kin_rep_job_t                    load_job;

  // An armed prepared job goes ahead of the started jobs, because its header
  // is what the latency target counts.
  assign load_job = prep_start ? prep_job : started_head;
  assign load_reads = (load_job.reads != '0);
  assign load_free   = emit_ready && (reads_left_r == '0) &&
      (!load_reads || (emit_reads_r < EMIT_READS_W'(EMIT_DEPTH)));
  assign prep_load = prep_start && load_free;
  assign started_pop = started_valid && load_free && !prep_start;
  assign load = prep_load || started_pop;
  assign read_accept = (reads_left_r != '0) && i_rread_ready[read_bank_r];

  always_comb begin
    o_rread_valid = '0;
    if (reads_left_r != '0) begin
      o_rread_valid[read_bank_r] = 1'b1;
    end
  end

  assign o_rread_req.entry = read_entry_r;
  assign o_rread_req.beats = read_beats_r;
  assign o_rread_req.lane  = LANE;
  assign o_rread_req.whole = read_whole_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_left_r <= '0;
    end else if (load) begin
      reads_left_r <= load_job.reads;
    end else if (read_accept) begin
      reads_left_r <= reads_left_r - READS_W'(1);
    end
  end

  // Reading jobs in the emit FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_reads_r <= '0;
    end else begin
      emit_reads_r <= emit_reads_r + EMIT_READS_W'(load && load_reads) -
          EMIT_READS_W'(emit_pop && (emit_head.reads != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      read_entry_r <= load_job.job.entry;
      read_beats_r <= load_job.job.beats;
      read_bank_r  <= load_job.job.bank;
      read_whole_r <= (load_job.children > NCHILD_W'(NUM_PORTS));
    end
  end

  // The emit FIFO needs no count, its ready alone gates the pop above
  /* verilator lint_off PINCONNECTEMPTY */
  kin_fifo #(
      .WIDTH(REP_JOB_W + 1 + PREP_IDX_W),
      .DEPTH(EMIT_SLOTS)
  ) u_emit_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(load),
      .o_ready(emit_ready),
      .i_data ({prep_load, prep_slot, load_job}),
      .o_valid(emit_valid),
      .i_ready(emit_pop),
      .o_data ({emit_head_prep, emit_head_slot, emit_head}),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Emit stage
  // ---------------------------------------------------------------------------
  kin_rep_emit #(
      .LANE(LANE)
  ) u_emit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (emit_valid),
      .i_job        (emit_head),
      .o_job_pop    (emit_pop),
      .i_rbeat_valid(i_rbeat_valid),
      .o_rbeat_ready(o_rbeat_ready),
      .i_rbeat      (i_rbeat),
      .i_rbeat_soon (i_rbeat_soon),
      .o_end        (emit_end),
      .o_push       (o_push),
      .i_port_ready (i_port_ready),
      .o_beat       (o_beat)
  );

  // ---------------------------------------------------------------------------
  // Running jobs, in start order
  // ---------------------------------------------------------------------------
  logic [RUN_DEPTH-1:0]              run_valid_r;
  logic [RUN_DEPTH-1:0][GROUP_W-1:0] run_group_r;
  logic [RUN_DEPTH-1:0][ENTRY_W-1:0] run_entry_r;
  logic [RUN_PTR_W-1:0]              run_head_r;
  logic [RUN_PTR_W-1:0]              run_tail_r;
  logic [RUN_DEPTH-1:0]              run_match;
  logic                              queue_end;

  assign queue_end = emit_end && !emit_head_prep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= '0;
      run_head_r  <= '0;
      run_tail_r  <= '0;
      run_count_r <= '0;
    end else begin
      if (start) begin
        run_valid_r[run_tail_r] <= 1'b1;
        run_tail_r              <= run_tail_r + RUN_PTR_W'(1);
      end
      if (queue_end) begin
        run_valid_r[run_head_r] <= 1'b0;
        run_head_r              <= run_head_r + RUN_PTR_W'(1);
      end
      run_count_r <= run_count_r + RUN_COUNT_W'(start) - RUN_COUNT_W'(queue_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      run_group_r[run_tail_r] <= head_job.entry[ENTRY_W-1:3];
      run_entry_r[run_tail_r] <= head_job.entry;
    end
  end

  always_comb begin
    for (int slot = 0; slot < RUN_DEPTH; slot++) begin
      run_match[slot] = run_valid_r[slot] && (run_group_r[slot] == i_query_group);
    end
  end

  assign o_query_match = (|run_match) || prep_query;

  // ---------------------------------------------------------------------------
  // Prepared jobs
  // ---------------------------------------------------------------------------
  logic               prep_end_done;
  logic               prep_done_valid;
  logic [ENTRY_W-1:0] prep_done_entry;
  logic               prep_done_take;
  logic               end_done;

  kin_rep_prep #(
      .LANE (LANE),
      .DEPTH(PREP_DEPTH)
  ) u_prep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_prep_valid  (i_prep_valid),
      .i_prep        (i_prep),
      .o_lookup_req  (prep_lookup),
      .o_lookup_group(prep_group),
      .i_lookup_take (prep_take),
      .i_ctx         (i_ctx),
      .i_arm_valid   (i_arm_valid),
      .i_arm_entry   (i_arm_entry),
      .o_start_valid (prep_start),
      .o_start_slot  (prep_slot),
      .o_start_job   (prep_job),
      .i_start_take  (prep_load),
      .i_end_valid   (emit_end && emit_head_prep),
      .i_end_slot    (emit_head_slot),
      .o_end_done    (prep_end_done),
      .o_served      (o_served),
      .i_job_valid   (i_job_valid),
      .i_job         (i_job),
      .o_absorb      (absorb),
      .o_done_valid  (prep_done_valid),
      .o_done_entry  (prep_done_entry),
      .i_done_take   (prep_done_take),
      .i_cancel_valid(i_cancel_valid),
      .i_cancel_group(i_cancel_group),
      .i_cancel_entry(i_cancel_entry),
      .i_query_group (i_query_group),
      .o_query_match (prep_query)
  );

  // ---------------------------------------------------------------------------
  // Job done
  // ---------------------------------------------------------------------------
  // One done pulse per cycle: a job end first, then a prepared job absorbed
  // after its end, then a cancelled queue job.
  assign end_done       = queue_end || prep_end_done;
  assign prep_done_take = !end_done;
  assign drop_take      = !end_done && !prep_done_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= end_done || prep_done_valid || drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_end) begin
      o_done_entry <= run_entry_r[run_head_r];
    end else if (end_done) begin
      o_done_entry <= emit_head.job.entry;
    end else if (prep_done_valid) begin
      o_done_entry <= prep_done_entry;
    end else if (drop_valid) begin
      o_done_entry <= drop_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_run_depth_power_of_two :
  assert property (@(posedge i_clk) (RUN_DEPTH & (RUN_DEPTH - 1)) == 0);

  a_run_depth_covers :
  assert property (@(posedge i_clk) RUN_DEPTH >= 2 + STARTED_DEPTH + EMIT_SLOTS);

  a_emit_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit_reads_r <= EMIT_READS_W'(EMIT_DEPTH));

  a_started_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_push |-> started_ready);

  a_end_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_end |-> run_valid_r[run_head_r]);

  a_end_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_end |-> run_entry_r[run_head_r] == emit_head.job.entry);

  a_run_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_count_r == RUN_COUNT_W'($countones(
      run_valid_r
  )));

  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !run_valid_r[run_tail_r]);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_grant |-> o_lookup_req);

  a_read_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rread_valid != '0 && !read_accept |=> $stable(
      o_rread_valid
  ) && $stable(
      o_rread_req
  ));

  a_read_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rread_valid));

  a_rbeat_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rbeat_ready));

  a_job_kind_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> (LANE == 1'b1) == (i_job.kind == JOB_MULTICAST ||
      i_job.kind == JOB_REPLAY || i_job.kind == JOB_RETRY));

  a_job_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> i_job.kind <= JOB_RETRY);

  a_job_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid);
`endif

endmodule
