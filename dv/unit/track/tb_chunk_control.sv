// =============================================================================
// tb_chunk_control.sv : chunk control unit testbench
// =============================================================================

// The reference model works in int on purpose, so width changes are not flagged here
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`timescale 1ns / 1ps

module tb_chunk_control;

  import kin_pkg::*;
  import kin_track_pkg::kin_discard_req_t;
  import kin_track_pkg::TIME_W;
  import kin_track_pkg::RES_DISC;
  import kin_track_pkg::LOP_PORT;
  import kin_track_pkg::LOP_RES_START;
  import kin_track_pkg::RELEASE_DEPTH;
  import kin_track_pkg::JOB_SENT_DEPTH;
  import kin_track_pkg::ISSUE_FREE;
  import kin_track_pkg::RES_START_DEPTH;
  import kin_track_pkg::RES_START_HOLD;
  import kin_track_pkg::RES_START_AFTER_HOLD;
  import kin_track_pkg::LATE_BOUND;
  import kin_track_pkg::LATE_PATH;
  import kin_track_pkg::FINAL_BOUND;
  import kin_track_pkg::JOB_QUEUE_DEPTH;
  import kin_track_pkg::SWEEP_INTERVAL;
  import tb_track_model::*;

  localparam int P = NUM_PORTS;
  localparam int V = NUM_VCS;
  localparam int K = NUM_BANKS;
  localparam int S = P * V;
  localparam int WATCHDOG = 400_000;

  // ===========================================================================
  // Clock, reset and the block
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic            [      P-1:0][        V-1:0]                 adm_valid;
  logic            [      P-1:0][        V-1:0]                 adm_ready;
  kin_adm_req_t    [      P-1:0][        V-1:0]                 adm_req;
  logic            [      P-1:0][        V-1:0]                 rsp_valid;
  kin_adm_rsp_t    [      P-1:0][        V-1:0]                 rsp;
  logic            [        1:0]                                lookup_valid;
  logic            [        1:0][  GROUP_W-1:0]                 lookup_group;
  kin_ctx_t        [        1:0]                                lookup_ctx;
  logic            [        1:0]                                charge_valid;
  kin_charge_t     [        1:0]                                charge;
  logic            [        1:0]                                charge_ok;
  logic                                                         return_valid;
  logic                                                         return_ready;
  kin_return_t                                                  return_item;
  logic            [RESEND_DELAY_W-1:0]                         resend_delay;
  logic                                                         acct_valid;
  logic            [GROUP_W-1:0]                                acct_group;
  logic                                                         acct_done;
  logic                                                         acct_zero;
  logic                                                         grp_valid;
  logic                                                         grp_ready;
  kin_grp_op_t                                                  grp_op;
  logic                                                         grp_done;
  kin_cmd_status_e                                              grp_status;
  logic                                                         grp_refused;
  kin_landing_t    [      P-1:0][        V-1:0][LAND_SLOTS-1:0] landing;
  logic                                                         stop_valid;
  logic                                                         stop_group;
  logic            [ENTRY_W-1:0]                                stop_entry;
  logic            [      P-1:0]                                late_valid;
  logic            [      P-1:0][  ENTRY_W-1:0]                 late_entry;
  logic            [      P-1:0]                                final_valid;
  logic            [      P-1:0][  ENTRY_W-1:0]                 final_entry;
  logic            [        1:0]                                cand_valid;
  kin_chunk_t      [        1:0]                                cand;
  logic                                                         withdraw_valid;
  logic            [ENTRY_W-1:0]                                withdraw_entry;
  logic                                                         issue_valid;
  logic                                                         res_start_valid;
  logic            [ENTRY_W-1:0]                                res_start_entry;
  logic                                                         res_done_valid;
  logic            [ENTRY_W-1:0]                                res_done_entry;
  logic                                                         reduce_hold;
  logic                                                         reduce_idle;
  logic            [        1:0]                                job_valid;
  logic            [        1:0]                                job_ready;
  kin_job_t        [        1:0]                                job;
  logic            [        1:0]                                job_spared;
  logic            [        1:0]                                job_done_valid;
  logic            [        1:0][  ENTRY_W-1:0]                 job_done_entry;
  logic                                                       served_valid;
  logic            [  ENTRY_W-1:0]                            served_entry;
  logic            [    SEQ_W-1:0]                            served_seq;
  kin_served_t                                                served;
  logic                                                         cancel_valid;
  logic                                                         cancel_group;
  logic            [ENTRY_W-1:0]                                cancel_entry;
  logic                                                         busy_query_valid;
  logic            [GROUP_W-1:0]                                busy_query_group;
  logic                                                         busy;
  logic            [      K-1:0]                                free_valid;
  logic            [      K-1:0]                                free_ready;
  kin_free_req_t   [      K-1:0]                                free_req;
  logic            [      K-1:0]                                free_done_valid;
  logic            [      K-1:0][  ENTRY_W-1:0]                 free_done_entry;
  kin_drop_event_t [        1:0]                                adm_event;
  kin_error_t      [        1:0]                                error;
  logic                                                         result_final;
  logic                                                         timeout;

  // The model of the replicator shows one ended slot at a time in slot 0, and
  // one send-up in slot 1 from a given cycle until its done
  logic view_valid;
  int   view_entry = -1;
  int   view_from;
  bit   view_done;

  always_comb begin
    served          = '0;
    served.valid[0] = served_valid;
    served.entry[0] = served_entry;
    served.seq[0]   = served_seq;
    served.valid[1] = view_valid;
    served.entry[1] = ENTRY_W'(view_entry);
    served.seq[1]   = '0;
  end

  kin_chunk_control u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_adm_valid       (adm_valid),
      .o_adm_ready       (adm_ready),
      .i_adm_req         (adm_req),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .o_lookup_valid    (lookup_valid),
      .o_lookup_group    (lookup_group),
      .i_lookup_ctx      (lookup_ctx),
      .o_charge_valid    (charge_valid),
      .o_charge          (charge),
      .i_charge_ok       (charge_ok),
      .o_return_valid    (return_valid),
      .i_return_ready    (return_ready),
      .o_return_item     (return_item),
      .i_resend_delay    (resend_delay),
      .o_acct_valid      (acct_valid),
      .o_acct_group      (acct_group),
      .i_acct_done       (acct_done),
      .i_acct_zero       (acct_zero),
      .i_grp_valid       (grp_valid),
      .o_grp_ready       (grp_ready),
      .i_grp_op          (grp_op),
      .o_grp_done        (grp_done),
      .o_grp_status      (grp_status),
      .o_grp_refused     (grp_refused),
      .i_landing         (landing),
      .o_stop_valid      (stop_valid),
      .o_stop_group      (stop_group),
      .o_stop_entry      (stop_entry),
      .i_late_valid      (late_valid),
      .i_late_entry      (late_entry),
      .i_final_valid     (final_valid),
      .i_final_entry     (final_entry),
      .o_cand_valid      (cand_valid),
      .o_cand            (cand),
      .o_withdraw_valid  (withdraw_valid),
      .o_withdraw_entry  (withdraw_entry),
      .i_issue_valid     (issue_valid),
      .i_res_start_valid (res_start_valid),
      .i_res_start_entry (res_start_entry),
      .i_res_done_valid  (res_done_valid),
      .i_res_done_entry  (res_done_entry),
      .o_reduce_hold     (reduce_hold),
      .i_reduce_idle     (reduce_idle),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_job_spared      (job_spared),
      .i_job_done_valid  (job_done_valid),
      .i_job_done_entry  (job_done_entry),
      .i_served          (served),
      .o_cancel_valid    (cancel_valid),
      .o_cancel_group    (cancel_group),
      .o_cancel_entry    (cancel_entry),
      .o_busy_query_valid(busy_query_valid),
      .o_busy_query_group(busy_query_group),
      .i_busy            (busy),
      .o_free_valid      (free_valid),
      .i_free_ready      (free_ready),
      .o_free_req        (free_req),
      .i_free_done_valid (free_done_valid),
      .i_free_done_entry (free_done_entry),
      .o_adm_event       (adm_event),
      .o_error           (error),
      .o_result_final    (result_final),
      .o_timeout         (timeout)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  int unsigned  cycle = 0;
  int unsigned  reset_cycle = 0;
  int unsigned  errors = 0;
  int unsigned  charge_ok_pct = 100;
  int unsigned  refuse_charges = 0;
  int unsigned  job_ready_pct = 100;
  int unsigned  free_ready_pct = 80;
  int unsigned  free_delay_max = 8;
  bit           strict_window = 0;
  int unsigned  start_delay_min = 8;
  bit           auto_sequencer = 1;

  kin_ctx_t     ctx_table                [      NUM_GROUPS];

  // Per-stream requests waiting, and decisions expected
  kin_adm_req_t send_q                   [               S] [$];
  m_out_t       expect_q                 [               S] [$];
  kin_adm_req_t answered_q               [               S] [$];
  kin_adm_req_t taken_q                  [               S] [$];

  // Reference tracker
  m_entry_t     resolved                 [int];
  m_entry_t     last_view                [int];
  // Write stage of the last charge of each entry, its answer, and the last refusal
  int           charge_at                [int];
  bit           charge_ok_at             [int];
  int           refused_at               [int];
  // Returns the model expects, and the write stage of each entry's last mark
  kin_return_t  returns_expected         [$];
  int           mark_at                  [int];
  int           last_time                [int];
  int           complete_at              [int];

  // Counts
  int unsigned  n_rsp = 0;
  int unsigned  n_reason                 [NUM_DROP_REASONS];
  int unsigned  n_cand = 0;
  int unsigned  n_jobs = 0;
  int unsigned  n_frees_result = 0;
  int unsigned  n_expect_free_result = 0;
  int unsigned  n_timeouts = 0;
  int unsigned  n_model_timeouts = 0;
  int unsigned  n_finals = 0;
  int unsigned  n_model_finals = 0;
  int unsigned  max_release_level = 0;
  int unsigned  max_res_start = 0;
  int unsigned  start_wait            [2];
  int unsigned  max_start_wait = 0;
  // A result start must bring its entry to the next state within a few
  // cycles of result beat 0, whatever the job queues hold
  localparam int START_WAIT_BOUND = 8;
  int unsigned  max_past_issue = 0;
  int unsigned  n_issue_hold = 0;
  int unsigned  n_started = 0;
  int unsigned  n_replay_jobs = 0;
  int unsigned  n_charges = 0;
  int unsigned  n_followers = 0;
  int unsigned  n_model_notices = 0;
  int unsigned  n_notices = 0;
  int unsigned  n_returns = 0;
  int unsigned  n_resend_ops = 0;
  int unsigned  n_resets = 0;
  // An abort's stop reaches the ports within ABORT_STOP_BOUND cycles of the
  // write to CMD, of which the register block and the context table take
  // CMD_TO_ABORT before chunk control takes the abort
  localparam int ABORT_STOP_BOUND = 96;
  localparam int CMD_TO_ABORT = 5;
  int           abort_at = -1;
  int unsigned  max_stop_delay = 0;
  int unsigned  return_ready_pct = 70;
  int unsigned  return_every = 0;
  bit           retransmit_no_space = 1;
  bit           late_results = 0;
  bit           reset_request = 0;
  kin_return_t  returns_seen             [$];
  kin_job_t     notices_seen             [$];
  int unsigned  resend_job_at            [int];

  // Cover points of the test plan, printed at the end of every run
  int unsigned  cover_timeout_full [2] = '{0, 0};
  int unsigned  cover_late_bound = 0;
  int unsigned  cover_final_bound = 0;
  int unsigned  cover_replay_half = 0;
  int unsigned  cover_replay_queued = 0;
  int unsigned  cover_free_hold = 0;
  int unsigned  cover_release_wait = 0;

  int unsigned  result_frees[int];
  int unsigned  n_counted = 0;
  int unsigned  n_expect_counted = 0;
  bit           abort_window = 0;
  bit           command_running = 0;
  int unsigned  n_releases = 0;
  int unsigned  n_discards = 0;
  int unsigned  n_stops = 0;
  int           stored_once              [string];
  int           released_once            [string];

  task automatic fail(input string why);
    $display("TEST FAILED: %s (cycle %0d)", why, cycle);
    errors++;
    $fatal(1, "TEST FAILED: %s", why);
  endtask

  function automatic kin_ctx_t make_ctx(int unsigned group, int unsigned children, bit root,
                                        int unsigned epoch, int unsigned timeout_units);
    kin_ctx_t ctx;
    ctx              = '0;
    ctx.state        = GS_ACTIVE;
    ctx.epoch        = EPOCH_W'(epoch);
    ctx.children     = NCHILD_W'(children);
    ctx.opcode       = OP_SUM;
    ctx.dtype        = DT_FP32;
    ctx.root         = root;
    ctx.parent_port  = EXT_PORT_W'((group * 7 + 3) % 64);
    ctx.parent_child = CHILD_W'(group % 32);
    ctx.reserve      = ACCOUNT_W'(16);
    ctx.timeout      = TIMEOUT_W'(timeout_units);
    for (int child = 0; child < MAX_CHILDREN; child++) begin
      ctx.child_port[child] = EXT_PORT_W'((group + child * 5) % 64);
    end
    return ctx;
  endfunction

  function automatic kin_adm_req_t make_req(int unsigned group, int unsigned seq,
                                            int unsigned child, kin_kind_e kind, int unsigned count,
                                            int unsigned stream);
    kin_adm_req_t req;
    kin_ctx_t     ctx;
    ctx          = ctx_table[group];
    req          = '0;
    req.port     = PORT_W'(stream / V);
    req.vc       = 1'(stream % V);
    req.kind     = 2'(kind);
    req.opcode   = 2'(ctx.opcode);
    req.dtype    = 3'(ctx.dtype);
    req.group    = GROUP_W'(group);
    req.epoch    = ctx.epoch;
    req.seq      = SEQ_W'(seq);
    req.child    = CHILD_W'(child);
    req.count    = COUNT_W'(count);
    req.beats    = (kind == KIND_ACK || kind == KIND_RETRY) ? '0 :
        count_to_beats(COUNT_W'(count), 3'(ctx.dtype));
    req.ext_port = (kind == KIND_RESULT || kind == KIND_RETRY) ? ctx.parent_port :
        ctx.child_port[child];
    return req;
  endfunction

  function automatic int unsigned stream_of(int unsigned child, kin_kind_e kind);
    return (child % P) * V + ((kind == KIND_RESULT || kind == KIND_RETRY) ? 1 : 0);
  endfunction

  // ===========================================================================
  // Behavioural neighbours
  // ===========================================================================
  // Context lookups answer two cycles updated the request
  logic [1:0][GROUP_W-1:0] lookup_d1, lookup_d2;
  // Charge answers three cycles after the charge
  logic [1:0] charge_d1, charge_d2, charge_d3;
  // Sequencer: chunks given, start and done times
  typedef struct {
    int unsigned entry;
    int unsigned start_at;
    int unsigned done_at;
    bit          issued;
    bit          started;
  } seq_job_t;
  seq_job_t seq_q[$];
  // The scheduler issues one chunk a cycle while the hold is low, and the
  // reduction holds at most RES_START_AFTER_HOLD chunks past issue
  bit hold_last = 0;
  int issue_lane = -1;
  // Replicator: accepted jobs finish updated a delay
  typedef struct {
    int unsigned lane;
    int unsigned entry;
    int unsigned done_at;
    bit          multicast;
    bit          served;
  } rep_job_t;
  rep_job_t    rep_q[$];
  // Send-ups that a prepared job has sent, and the upward lane held not ready
  int unsigned served_q[$];
  int unsigned served_seqs[int];
  bit          up_held = 0;
  // Served reports placed against the tracker's own send-up: in the cycle it
  // is pushed, or in the cycle after the replicator takes it
  int          served_on_push = -1;
  int          served_after_take = -1;
  int          served_late_at = -1;
  int unsigned served_late_entry;
  int unsigned served_late_seq;
  int unsigned served_placed = 0;
  int unsigned up_done_delay = 0;
  // Send-up whose done is held back
  int          up_hold_entry = -1;
  // Multicast lane ready only in the cycle of a cancel of this entry
  int          ready_on_cancel = -1;
  kin_job_t    jobs_seen[$];
  int unsigned spared_seen[$];
  // A lane whose multicasts are taken and then held without a done
  bit          hold_done[2] = '{0, 0};
  int unsigned res_start_at[int];
  // Banks: free requests finish updated a delay
  typedef struct {
    int unsigned bank;
    int unsigned entry;
    int unsigned done_at;
    bit          result;
  } free_job_t;
  free_job_t free_q[$];
  kin_free_req_t frees_seen[$];
  // Events to the ports, each with the stream whose landing register it frees
  // (-1 for none). A port takes a header only into a free landing register.
  int unsigned late_q[P][$];
  int          late_slot_q[P][$];
  int unsigned final_q[P][$];
  int          final_slot_q[P][$];
  int unsigned outstanding[S];
  int          late_every_port = -1;
  int unsigned max_late_level = 0;
  // Late events whose landing register a stop freed while they were still in
  // the port's event path, at most LATE_PATH per port. They are held back
  // while the port may still take headers.
  int          late_early_port = -1;
  int unsigned late_early_q[P][$];
  int unsigned max_final_level = 0;

  task automatic raise_late(input int unsigned port, input int unsigned entry, input int slot);
    late_q[port].push_back(entry);
    late_slot_q[port].push_back(slot);
  endtask

  task automatic raise_final(input int unsigned port, input int unsigned entry, input int slot);
    final_q[port].push_back(entry);
    final_slot_q[port].push_back(slot);
  endtask
  int unsigned busy_query_at = 0;
  int unsigned acct_at = 0;

  function automatic int unsigned jobs_of_group(int unsigned group);
    int unsigned count = 0;
    foreach (rep_q[index]) if (rep_q[index].entry / 8 == group) count++;
    return count;
  endfunction

  // ===========================================================================
  // Reference model step, at the write stage of each lane
  // ===========================================================================
  typedef struct {
    bit           valid;
    int           op;
    int unsigned  entry;
    int unsigned  seq;
    int unsigned  epoch;
    bit           disc_slot;
    bit           due;
    kin_adm_req_t req;
  } seen_op_t;

  seen_op_t          op_hist          [2] [8];
  kin_ctx_t          ctx_hist         [2] [8];
  bit          [1:0] room_hist        [2] [8];
  bit                up_busy_hist     [2] [8];
  bit                abort_hist       [8];
  int unsigned       abort_group_hist [8];
  int unsigned       now_hist         [8];
  bit                charge_hist      [2] [8];
  kin_charge_t       charge_word_hist [2] [8];
  bit                mark_room_hist   [2] [8];
  m_out_t            out_pending      [2];
  bit                out_pending_valid[2];
  int unsigned       out_entry        [2];
  seen_op_t          out_op           [2];
  m_entry_t          out_word         [2];
  kin_ctx_t          out_ctx          [2];

  function automatic int unsigned tb_now();
    // The block counts from the first rising edge after reset, one cycle before the first sample
    return ((cycle - reset_cycle + 1) / 1024) % 8192;
  endfunction

  function automatic string key_of(int unsigned entry, int unsigned seq, int unsigned child);
    return $sformatf("%0d/%0d/%0d", entry, seq, child);
  endfunction

  bit early_take_now[2];

  task automatic model_step(input int lane, input bit ok);
    seen_op_t           op;
    kin_ctx_t           ctx;
    m_entry_t           view;
    m_entry_t           prior;
    m_entry_t           updated;
    m_out_t             out;
    bit          [31:0] own;
    bit          [31:0] mask;
    bit                 granted;
    bit                 refused;
    bit                 pending;
    bit                 stored_now;
    bit                 state_write;
    bit                 stored_write;
    bit                 count_write;
    bit                 own_set;
    bit                 advanced;
    bit                 contrib;
    m_entry_t           v0;
    int unsigned        entry;

    op = op_hist[lane][7];
    ctx = ctx_hist[lane][4];
    out_pending_valid[lane] = 0;
    if (!op.valid) return;

    entry = op.entry;
    if (!resolved.exists(entry)) begin
      resolved[entry] = '{
          seq: 0,
          state: M_DONE,
          marked: 0,
          seen: 0,
          stored: 0,
          count_valid: 0,
          count: 0,
          epoch: 0,
          start: 0
      };
    end
    prior = resolved[entry];
    // Operations up to three cycles apart on one entry see the older decision
    // with its charge taken as granted. A refusal answered before this
    // operation's decision, three cycles ago, has taken the chunk back to no
    // charge in the words of the operations then in flight.
    if (last_time.exists(entry) && (cycle - last_time[entry]) <= 3) begin
      view = last_view[entry];
      if (refused_at.exists(entry) && last_time[entry] <= refused_at[entry] + 3 &&
          refused_at[entry] < cycle - 3) begin
        view.stored      = 0;
        view.count_valid = 0;
      end
    end else begin
      view = prior;
    end
    // A charge of the entry answered after this decision is still open for it
    pending = charge_at.exists(entry) && cycle > charge_at[entry] && cycle - charge_at[entry] <= 3;

    v0 = view;
    out = m_decide(
        m_op_e'(op.op),
        op.req,
        op.seq,
        op.epoch,
        ctx,
        entry / 8,
        entry % 8,
        now_hist[3],
        abort_hist[3] && (abort_group_hist[3] == entry / 8),
        room_hist[lane][3],
        up_busy_hist[lane][3],
        op.disc_slot,
        op.due,
        pending,
        mark_room_hist[lane][3],
        view
    );
    last_view[entry] = view;
    last_time[entry] = cycle;
    // A completion written since this decision moves the word to issued for
    // the operations after it
    if (complete_at.exists(entry) && cycle - complete_at[entry] inside {[1 : 3]} &&
        last_view[entry].state == M_COLLECT)
      last_view[entry].state = M_ISSUED;

    if (out.charge != charge_hist[lane][3]) fail($sformatf("lane %0d charge mismatch", lane));
    if (out.charge) begin
      kin_charge_t got = charge_word_hist[lane][3];
      if (got.group != GROUP_W'(entry / 8) || got.children != ctx.children ||
          got.beats != op.req.beats || got.reserve != ctx.reserve)
        fail($sformatf("lane %0d charge fields: group %0d children %0d beats %0d reserve %0d",
                       lane, got.group, got.children, got.beats, got.reserve));
      n_charges++;
      charge_at[entry] = cycle;
      charge_ok_at[entry] = ok;
      if (!ok) refused_at[entry] = cycle;
    end

    own = 32'd1 << op.req.child;
    mask = m_mask(ctx.children);
    contrib = m_op_e'(op.op) == MOP_PORT && op.req.kind == 2'(KIND_CONTRIB);
    granted = out.charge && ok;
    refused = (out.charge && !ok) || (out.follow && !charge_ok_at[entry]);
    if (out.follow) n_followers++;
    own_set = (contrib && out.write) || (m_op_e'(op.op) == MOP_PORT &&
                                         op.req.kind == 2'(KIND_ACK) && out.reason == DROP_NONE);
    stored_now = own_set && !refused;
    advanced = m_op_e'(op.op) == MOP_RELEASE && v0.seq == op.seq &&
        v0.state inside {M_FINAL, M_DONE};
    case (m_op_e'(op.op))
      MOP_PORT: begin
        state_write  = out.overwrite || (op.req.kind == 2'(KIND_ACK) && out.reason == DROP_NONE &&
                                         view.state == M_DONE);
        stored_write = 0;
        count_write = 0;
      end
      MOP_RES_START: begin
        state_write  = (v0.state == M_ISSUED);
        stored_write = (v0.state == M_ISSUED) && ctx.root;
        count_write  = 0;
      end
      MOP_FINAL: begin
        state_write  = (v0.state == M_OVERWRITE);
        stored_write = state_write;
        count_write  = 0;
      end
      MOP_RELEASE, MOP_DISCARD_END, MOP_INIT: begin
        state_write  = advanced || (m_op_e'(op.op) == MOP_INIT) ||
            (m_op_e'(op.op) == MOP_DISCARD_END && v0.state == M_DISCARD);
        stored_write = state_write;
        count_write = state_write;
      end
      MOP_LATE: begin
        state_write  = !out.stop_only;
        stored_write = 0;
        count_write  = 0;
      end
      MOP_SWEEP, MOP_EXPIRE: begin
        state_write  = (view.state != v0.state);
        stored_write = 0;
        count_write  = 0;
      end
      default: begin
        state_write  = 0;
        stored_write = 0;
        count_write  = 0;
      end
    endcase

    updated       = view;
    updated.state = state_write ? view.state : prior.state;
    if (!stored_write) updated.stored = prior.stored | (stored_now ? own : 0);
    if (!count_write && !granted) begin
      updated.count_valid = prior.count_valid;
      updated.count       = prior.count;
    end
    if (stored_now && contrib && prior.state == M_COLLECT && (updated.stored & mask) == mask) begin
      updated.state = M_ISSUED;
      out.cand    = 1;
      complete_at[entry] = cycle;
    end
    if (contrib && out.write) begin
      out.reason = refused ? DROP_NO_SPACE : DROP_NONE;
      out.write  = !refused;
    end
    // A refused contribution gets a notice when the half-free rule allows it at
    // the write and no replay of the lane takes a place in the same cycle
    if (out.notice && refused && room_hist[lane][0][1] && !early_take_now[lane]) begin
      out.job_down      = 1;
      out.job_down_kind = JOB_RETRY;
      out.job_child     = op.req.child;
      n_model_notices++;
    end
    resolved[entry] = updated;

    // Never-written slots of a discarded or aborted chunk
    if (out.give) begin
      kin_return_t item;
      item.group   = GROUP_W'(entry / 8);
      item.missing = mask & ~v0.stored;
      item.beats   = count_to_beats(COUNT_W'(v0.count), 3'(ctx.dtype));
      returns_expected.push_back(item);
    end
    if (out.mark) mark_at[entry] = cycle;

    // Invariants: one stored contribution per child and sequence, one release per sequence
    if (stored_now && contrib) begin
      string key = key_of(entry, updated.seq, op.req.child);
      if (stored_once.exists(key)) fail($sformatf("contribution %s stored twice", key));
      stored_once[key] = 1;
    end
    if (m_op_e'(op.op) == MOP_DISCARD_END && v0.state == M_DISCARD) begin
      for (int child = 0; child < 32; child++) stored_once.delete(key_of(entry, prior.seq, child));
    end
    if (advanced) begin
      string key = $sformatf("%0d/%0d", entry, prior.seq);
      if (released_once.exists(key)) fail($sformatf("sequence %s released twice", key));
      released_once[key] = 1;
      n_releases++;
    end
    if (out.free_result) n_expect_free_result++;
    if (out.timeout) n_model_timeouts++;
    if (out.result_final) n_model_finals++;

    out_pending[lane]       = out;
    out_pending_valid[lane] = 1;
    out_entry[lane]         = entry;
    out_op[lane]            = op;
    out_word[lane]          = updated;
    out_ctx[lane]           = ctx;
    if (m_op_e'(op.op) == MOP_PORT) begin
      expect_q[op.req.port*V+op.req.vc].push_back(out);
      answered_q[op.req.port*V+op.req.vc].push_back(op.req);
    end
  endtask

  // Lane results one cycle updated the write stage
  task automatic check_lane(input int lane);
    m_out_t out;
    logic cand_v, final_v, timeout_v, free_v, disc_v, rel_v, probe_v, expire_v;
    logic [1:0] job_v;
    kin_job_t [1:0] lane_job;
    kin_discard_req_t disc;
    out = out_pending[lane];
    case (lane)
      0: begin
        cand_v    = u_dut.u_tracker.g_lane[0].u_lane.o_cand_valid;
        final_v   = u_dut.u_tracker.g_lane[0].u_lane.o_result_final;
        timeout_v = u_dut.u_tracker.g_lane[0].u_lane.o_timeout;
        expire_v  = u_dut.u_tracker.g_lane[0].u_lane.o_expire_valid;
        free_v    = u_dut.u_tracker.g_lane[0].u_lane.o_free_valid;
        disc_v    = u_dut.u_tracker.g_lane[0].u_lane.o_discard_valid;
        rel_v     = u_dut.u_tracker.g_lane[0].u_lane.o_release_valid;
        probe_v   = u_dut.u_tracker.g_lane[0].u_lane.o_probe_valid;
        job_v     = u_dut.u_tracker.g_lane[0].u_lane.o_job_valid;
        lane_job  = u_dut.u_tracker.g_lane[0].u_lane.o_job;
        disc      = u_dut.u_tracker.g_lane[0].u_lane.o_discard;
      end
      default: begin
        cand_v    = u_dut.u_tracker.g_lane[1].u_lane.o_cand_valid;
        final_v   = u_dut.u_tracker.g_lane[1].u_lane.o_result_final;
        timeout_v = u_dut.u_tracker.g_lane[1].u_lane.o_timeout;
        expire_v  = u_dut.u_tracker.g_lane[1].u_lane.o_expire_valid;
        free_v    = u_dut.u_tracker.g_lane[1].u_lane.o_free_valid;
        disc_v    = u_dut.u_tracker.g_lane[1].u_lane.o_discard_valid;
        rel_v     = u_dut.u_tracker.g_lane[1].u_lane.o_release_valid;
        probe_v   = u_dut.u_tracker.g_lane[1].u_lane.o_probe_valid;
        job_v     = u_dut.u_tracker.g_lane[1].u_lane.o_job_valid;
        lane_job  = u_dut.u_tracker.g_lane[1].u_lane.o_job;
        disc      = u_dut.u_tracker.g_lane[1].u_lane.o_discard;
      end
    endcase
    if (!out_pending_valid[lane]) begin
      if (cand_v || final_v || timeout_v || free_v || disc_v || rel_v || expire_v || job_v != 0)
        fail($sformatf("lane %0d result without an operation: %b", lane,
                       {cand_v, final_v, timeout_v, free_v, disc_v, rel_v, expire_v, job_v}));
      return;
    end
    if (cand_v !== out.cand)
      fail($sformatf("lane %0d candidate %0d, expected %0d", lane, cand_v, out.cand));
    if (final_v !== out.result_final) fail($sformatf("lane %0d result final mismatch", lane));
    if (timeout_v !== out.timeout) fail($sformatf("lane %0d timeout mismatch", lane));
    if (expire_v !== out.expire_wait) fail($sformatf("lane %0d waiting timeout mismatch", lane));
    if (free_v !== out.free_result) fail($sformatf("lane %0d result free mismatch", lane));
    if (disc_v !== out.discard) fail($sformatf("lane %0d discard mismatch", lane));
    if (disc_v && disc.stop_only !== out.stop_only)
      fail($sformatf("lane %0d stop-only mismatch", lane));
    if (disc_v && disc.charged !== (out.give && out.discard))
      fail($sformatf("lane %0d discard return mismatch", lane));
    if (rel_v !== out.release_op) fail($sformatf("lane %0d release mismatch", lane));
    if (probe_v !== (m_op_e'(out_op[lane].op) == MOP_PROBE)) fail("probe mismatch");
    if (job_v[0] !== out.job_up || job_v[1] !== out.job_down)
      fail($sformatf("lane %0d jobs %b, expected %b%b", lane, job_v, out.job_down, out.job_up));
    if (job_v[0] && lane_job[0].kind != out.job_up_kind) fail("upward job kind");
    if (job_v[1] && lane_job[1].kind != out.job_down_kind) fail("downward job kind");
    // A notice carries the group's epoch, the refused child and no payload
    if (job_v[1] && out.job_down_kind == JOB_RETRY) begin
      if (lane_job[1].entry != out_entry[lane] || lane_job[1].seq != SEQ_W'(out_op[lane].req.seq) ||
          lane_job[1].epoch != out_ctx[lane].epoch || lane_job[1].child != CHILD_W'(out.job_child) ||
          lane_job[1].count != '0 || lane_job[1].beats != '0 ||
          lane_job[1].opcode != out_ctx[lane].opcode || lane_job[1].dtype != out_ctx[lane].dtype)
        fail($sformatf("lane %0d notice fields", lane));
      job_v[1] = 1'b0;
    end
    for (int up = 0; up < 2; up++) begin
      if (job_v[up]) begin
        if (lane_job[up].entry != out_entry[lane]) fail("job entry");
        if (lane_job[up].seq != SEQ_W'(out_word[lane].seq)) fail("job sequence");
        if (lane_job[up].epoch != EPOCH_W'(out_word[lane].epoch)) fail("job epoch");
        if (lane_job[up].count != COUNT_W'(out_word[lane].count)) fail("job count");
        if (lane_job[up].bank != BANK_W'(m_result_child(
                out_entry[lane] % 8, out_entry[lane] / 8, out_ctx[lane].children
            )))
          fail("job bank");
        if (up == 1 && out.job_down_kind == JOB_REPLAY && lane_job[1].child != CHILD_W'(out.job_child))
          fail("replay child");
        if (up == 0 && lane_job[0].child != out_ctx[lane].parent_child) fail("upward job child");
      end
    end
    if (cand_v) begin
      kin_chunk_t c;
      c = (lane == 0) ? cand[0] : cand[1];
      if (c.entry != out_entry[lane] || c.seq != SEQ_W'(out_word[lane].seq) ||
          c.count != COUNT_W'(out_word[lane].count) || c.children != out_ctx[lane].children ||
          c.root != out_ctx[lane].root ||
          c.result_bank != BANK_W'(m_result_child(
              out_entry[lane] % 8, out_entry[lane] / 8, out_ctx[lane].children
          )))
        fail("candidate fields");
    end
  endtask

  // ===========================================================================
  // Traffic agents
  // ===========================================================================
  typedef struct {
    bit          active;
    int unsigned children;
    bit          root;
    int unsigned start;
    int unsigned next_seq;
    int unsigned delivered;
    int unsigned chunks;
    int unsigned count[int];
    bit          final_seen[int];
  } group_t;

  group_t       groups          [NUM_GROUPS];
  int unsigned  junk_pct = 0;
  int unsigned  dup_pct = 0;
  int unsigned  ack_pct = 100;
  int unsigned  partial_pct = 0;
  int unsigned  result_q_at     [         $];
  kin_adm_req_t result_q        [         $];
  int unsigned  n_multicast = 0;
  bit           early_result = 0;
  bit           hold_results = 0;
  int unsigned  n_result_refused = 0;
  int unsigned  n_up = 0;

  task automatic send(input kin_adm_req_t req);
    send_q[req.port*V+req.vc].push_back(req);
  endtask

  task automatic send_chunk(input int unsigned group, input int unsigned seq);
    int unsigned count;
    int unsigned order [$];
    count = 1 + $urandom_range(0, 1023);
    groups[group].count[seq] = count;
    for (int child = 0; child < int'(groups[group].children); child++) order.push_back(child);
    order.shuffle();
    foreach (order[index]) begin
      kin_adm_req_t req;
      if ($urandom_range(0, 99) < partial_pct && index == 0) continue;
      req = make_req(
          group,
          seq,
          order[index],
          KIND_CONTRIB,
          count,
          stream_of(
              order[index], KIND_CONTRIB
          ) + 2 * $urandom_range(
              0, 1) * 0
      );
      if ($urandom_range(0, 99) < junk_pct) begin
        send(req);
        case ($urandom_range(
            0, 5
        ))
          0: req.epoch = req.epoch + 1;
          1: req.ext_port = req.ext_port + 1;
          2: req.seq = req.seq - 8;
          3: req.seq = req.seq + 8;
          4: req.count = req.count + 1;
          default: req.group = req.group ^ 10'h200;
        endcase
      end
      send(req);
      if ($urandom_range(0, 99) < dup_pct) send(req);
    end
  endtask

  // A job the replicator took: deliver results and answer like the far side
  task automatic on_job(input kin_job_t j, input int unsigned done_at);
    int unsigned group = j.entry / 8;
    n_jobs++;
    if (j.kind == JOB_MULTICAST) begin
      n_multicast++;
      // Results may become final out of order, the window follows the oldest
      if (groups[group].active) begin
        groups[group].final_seen[j.seq] = 1;
        while (groups[group].final_seen.exists(
            16'(groups[group].delivered)
        )) begin
          groups[group].delivered++;
        end
      end
      for (int child = 0; child < int'(groups[group].children); child++) begin
        if ($urandom_range(0, 99) < ack_pct) begin
          send(make_req(group, j.seq, child, KIND_ACK, j.count, stream_of(child, KIND_ACK)));
        end
      end
    end else if (j.kind == JOB_UP && served_seqs.exists(j.entry) && served_seqs[j.entry] == j.seq) begin
      served_seqs.delete(j.entry);
    end else if (j.kind == JOB_UP || j.kind == JOB_RESEND) begin
      kin_adm_req_t req;
      n_up++;
      req = make_req(group, j.seq, ctx_table[group].parent_child, KIND_RESULT, j.count,
                     (j.seq % P) * V + 1);
      result_q.push_back(req);
      // The parent answers after the partial has left, or at once to test a refusal
      if (early_result) begin
        result_q.push_back(req);
        result_q_at.push_back(cycle + 1);
        early_result = 0;
      end
      result_q_at.push_back(done_at + 20 + $urandom_range(0, 20));
    end
  endtask

  // Keep every agent inside its window
  task automatic pump_groups();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (groups[group].active && groups[group].next_seq < groups[group].start + groups[group].chunks &&
          groups[group].next_seq < groups[group].delivered + CHUNK_WINDOW) begin
        send_chunk(group, groups[group].next_seq);
        groups[group].next_seq++;
      end
    end
  endtask

  // ===========================================================================
  // One cycle: drive updated the falling edge, sample just prior the rising one
  // ===========================================================================
  kin_grp_op_t     grp_pending        [$];
  int unsigned     grp_done_count = 0;
  kin_cmd_status_e last_status;
  logic            last_refused;
  int unsigned     n_cancel_group = 0;
  int unsigned     n_stop_group = 0;
  int unsigned     n_hold = 0;
  int unsigned     n_release_wait = 0;
  int unsigned     n_busy_query = 0;
  int unsigned     n_acct = 0;
  int unsigned     n_free_mode        [3];
  int unsigned     n_withdraw = 0;
  int unsigned     busy_group = 0;
  bit              answer_busy = 0;

  task automatic drive();
    for (int stream = 0; stream < S; stream++) begin
      adm_valid[stream/V][stream%V] = (send_q[stream].size() != 0) &&
          (outstanding[stream] < LAND_SLOTS);
      adm_req[stream/V][stream%V] = adm_valid[stream/V][stream%V] ? send_q[stream][0] : '0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      lookup_ctx[lane] = ctx_table[lookup_d2[lane]];
      charge_ok[lane]  = charge_d3[lane];
    end

    issue_valid     = 1'b0;
    res_start_valid = 1'b0;
    res_done_valid  = 1'b0;
    if (!reduce_hold) begin
      int unsigned inflight = 0;
      foreach (seq_q[index]) inflight += (seq_q[index].issued && !seq_q[index].started);
      foreach (seq_q[index]) begin
        if (!seq_q[index].issued && inflight < RES_START_AFTER_HOLD &&
            (issue_lane < 0 || seq_q[index].entry % 2 == issue_lane)) begin
          seq_q[index].issued   = 1;
          issue_valid           = 1'b1;
          seq_q[index].start_at = cycle + start_delay_min + $urandom_range(0, 20);
          seq_q[index].done_at  = seq_q[index].start_at + 22 + $urandom_range(0, 20);
          break;
        end
      end
    end
    foreach (seq_q[index]) begin
      if (seq_q[index].issued && !seq_q[index].started && seq_q[index].start_at <= cycle &&
          !res_start_valid) begin
        res_start_valid = 1'b1;
        res_start_entry = ENTRY_W'(seq_q[index].entry);
        n_started++;
        seq_q[index].started = 1;
        res_start_at[seq_q[index].entry] = cycle;
        // The bank keeps the new result's slots at beat 0, in place of any
        // earlier result of the entry, which must be freed by then
        if (result_frees.exists(seq_q[index].entry) && result_frees[seq_q[index].entry] != 0)
          fail($sformatf("entry %0d: result started while the free of its earlier result is pending",
                         seq_q[index].entry));
      end
    end
    foreach (seq_q[index]) begin
      if (seq_q[index].started && seq_q[index].done_at <= cycle && !res_done_valid &&
          !(res_start_valid && res_start_entry == ENTRY_W'(seq_q[index].entry))) begin
        res_done_valid = 1'b1;
        res_done_entry = ENTRY_W'(seq_q[index].entry);
        seq_q.delete(index);
        break;
      end
    end
    reduce_idle = 1'b1;
    foreach (seq_q[index]) if (seq_q[index].issued) reduce_idle = 1'b0;

    for (int lane = 0; lane < 2; lane++) begin
      job_ready[lane]      = ($urandom_range(0, 99) < job_ready_pct) && !(lane == 0 && up_held);
      if (lane == 1 && ready_on_cancel >= 0)
        job_ready[lane] = cancel_valid && !cancel_group && cancel_entry == ENTRY_W'(ready_on_cancel);
      job_done_valid[lane] = 1'b0;
      job_done_entry[lane] = '0;
      foreach (rep_q[index]) begin
        if (rep_q[index].lane == lane && rep_q[index].done_at <= cycle &&
            !(hold_done[lane] && rep_q[index].multicast)) begin
          job_done_valid[lane] = 1'b1;
          job_done_entry[lane] = ENTRY_W'(rep_q[index].entry);
          if (lane == 0 && rep_q[index].served && int'(rep_q[index].entry) == view_entry)
            view_done = 1;
          rep_q.delete(index);
          break;
        end
      end
    end
    view_valid = view_entry >= 0 && int'(cycle) >= view_from && !view_done;

    served_valid = (served_q.size() != 0);
    if (served_valid) begin
      int unsigned entry = served_q.pop_front();
      served_entry = ENTRY_W'(entry);
      served_seq   = SEQ_W'(served_seqs[entry]);
    end
    if (!served_valid && served_on_push >= 0) begin
      for (int port = 0; port < 2; port++) begin
        if (u_dut.u_tracker.g_jobs[0].u_jobs.i_push_valid[port] &&
            u_dut.u_tracker.g_jobs[0].u_jobs.i_push_job[port].kind == JOB_UP &&
            u_dut.u_tracker.g_jobs[0].u_jobs.i_push_job[port].entry == ENTRY_W'(served_on_push)) begin
          served_valid = 1'b1;
          served_entry = ENTRY_W'(served_on_push);
          served_seq   = u_dut.u_tracker.g_jobs[0].u_jobs.i_push_job[port].seq;
          served_seqs[served_on_push] = served_seq;
          served_on_push = -1;
          served_placed++;
          break;
        end
      end
    end
    if (!served_valid && served_late_at == int'(cycle)) begin
      served_valid = 1'b1;
      served_entry = ENTRY_W'(served_late_entry);
      served_seq   = SEQ_W'(served_late_seq);
      served_late_at = -1;
      served_placed++;
    end

    for (int bank = 0; bank < K; bank++) begin
      free_ready[bank]      = ($urandom_range(0, 99) < free_ready_pct);
      free_done_valid[bank] = 1'b0;
      free_done_entry[bank] = '0;
      foreach (free_q[index]) begin
        if (free_q[index].bank == bank && free_q[index].done_at <= cycle) begin
          free_done_valid[bank] = 1'b1;
          free_done_entry[bank] = ENTRY_W'(free_q[index].entry);
          if (free_q[index].result) result_frees[free_q[index].entry]--;
          free_q.delete(index);
          break;
        end
      end
    end

    busy      = answer_busy;
    return_ready = (return_every != 0) ? (cycle % return_every == 0) :
        ($urandom_range(0, 99) < return_ready_pct);
    acct_done = (acct_at != 0 && acct_at == cycle);
    acct_zero = 1'b1;

    for (int port = 0; port < P; port++) begin
      late_valid[port]  = (late_q[port].size() != 0);
      late_entry[port]  = '0;
      final_valid[port] = (final_q[port].size() != 0);
      final_entry[port] = '0;
      if (late_early_q[port].size() != 0 &&
          (late_early_port != port || !u_dut.u_admission.port_open_r[port])) begin
        late_valid[port] = 1'b1;
        late_entry[port] = ENTRY_W'(late_early_q[port].pop_front());
      end else if (late_valid[port]) begin
        int slot = late_slot_q[port].pop_front();
        late_entry[port] = ENTRY_W'(late_q[port].pop_front());
        if (slot >= 0) outstanding[slot]--;
      end
      if (final_valid[port]) begin
        int slot = final_slot_q[port].pop_front();
        final_entry[port] = ENTRY_W'(final_q[port].pop_front());
        if (slot >= 0) outstanding[slot]--;
      end
    end

    grp_valid = (grp_pending.size() != 0);
    grp_op    = (grp_pending.size() != 0) ? grp_pending[0] : '0;

    for (int index = 0; index < result_q.size(); index++) begin
      if (!hold_results && result_q_at[index] <= cycle) begin
        send(result_q[index]);
        result_q.delete(index);
        result_q_at.delete(index);
        break;
      end
    end
  endtask

  task automatic sample ();
    // Requests taken
    for (int stream = 0; stream < S; stream++) begin
      if (adm_valid[stream/V][stream%V] && adm_ready[stream/V][stream%V]) begin
        taken_q[stream].push_back(send_q[stream].pop_front());
        outstanding[stream]++;
      end
    end

    // Operation history for the reference model
    for (int lane = 0; lane < 2; lane++) begin
      for (int age = 7; age > 0; age--) begin
        op_hist[lane][age]     = op_hist[lane][age-1];
        ctx_hist[lane][age]    = ctx_hist[lane][age-1];
        room_hist[lane][age]   = room_hist[lane][age-1];
        up_busy_hist[lane][age] = up_busy_hist[lane][age-1];
        charge_hist[lane][age] = charge_hist[lane][age-1];
        charge_word_hist[lane][age] = charge_word_hist[lane][age-1];
        mark_room_hist[lane][age] = mark_room_hist[lane][age-1];
      end
      op_hist[lane][0].valid = u_dut.u_admission.o_op_valid[lane];
      op_hist[lane][0].op    = int'(u_dut.u_admission.o_op[lane].op);
      op_hist[lane][0].entry = u_dut.u_admission.o_op[lane].entry;
      op_hist[lane][0].seq   = u_dut.u_admission.o_op[lane].seq;
      op_hist[lane][0].epoch = u_dut.u_admission.o_op[lane].epoch;
      op_hist[lane][0].req   = u_dut.u_admission.o_op[lane].req;
      op_hist[lane][0].disc_slot = u_dut.u_admission.o_op[lane].resv[RES_DISC];
      op_hist[lane][0].due       = u_dut.u_admission.o_op[lane].due;
      ctx_hist[lane][0]      = lookup_ctx[lane];
      room_hist[lane][0]     = u_dut.u_admission.o_extra_ok[lane];
      charge_hist[lane][0]   = charge_valid[lane];
      charge_word_hist[lane][0] = charge[lane];
      mark_room_hist[lane][0] = u_dut.mark_ok[lane];
    end
    for (int age = 7; age > 0; age--) begin
      abort_hist[age] = abort_hist[age-1];
      abort_group_hist[age] = abort_group_hist[age-1];
      now_hist[age]   = now_hist[age-1];
    end
    abort_hist[0] = u_dut.u_recovery.o_abort_active;
    abort_group_hist[0] = u_dut.u_recovery.o_abort_group;
    up_busy_hist[0][0] = u_dut.u_tracker.g_lane[0].u_lane.up_busy;
    up_busy_hist[1][0] = u_dut.u_tracker.g_lane[1].u_lane.up_busy;

    // The abort flag is taken from the block above, so it is checked here
    // against the command: set from the cycle after an abort is accepted to
    // its completion, and never set outside a command.
    if (abort_window && !u_dut.u_recovery.o_abort_active) fail("abort flag low during an abort");
    if (!command_running && u_dut.u_recovery.o_abort_active) fail("abort flag set with no command");
    if (grp_done) begin
      abort_window    = 0;
      command_running = 0;
    end
    if (grp_valid && grp_ready) begin
      command_running = 1;
      abort_window    = (grp_op.op == GOP_ABORT);
      abort_at        = (grp_op.op == GOP_ABORT) ? int'(cycle) : -1;
    end

    // A running upward job of the entry must refuse the parent's result
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned entry;
      bit          s4_result;
      bit          running_up;
      if (lane == 0) begin
        s4_result = u_dut.u_tracker.g_lane[0].u_lane.valid_r[4] &&
            u_dut.u_tracker.g_lane[0].u_lane.op_r[4].op == LOP_PORT &&
            u_dut.u_tracker.g_lane[0].u_lane.op_r[4].req.kind == 2'(KIND_RESULT);
        entry = u_dut.u_tracker.g_lane[0].u_lane.op_r[4].entry;
      end else begin
        s4_result = u_dut.u_tracker.g_lane[1].u_lane.valid_r[4] &&
            u_dut.u_tracker.g_lane[1].u_lane.op_r[4].op == LOP_PORT &&
            u_dut.u_tracker.g_lane[1].u_lane.op_r[4].req.kind == 2'(KIND_RESULT);
        entry = u_dut.u_tracker.g_lane[1].u_lane.op_r[4].entry;
      end
      running_up = 0;
      foreach (rep_q[index])
        running_up |= (rep_q[index].lane == 0 && rep_q[index].entry == entry && !rep_q[index].served);
      if (s4_result && running_up && !up_busy_hist[lane][0])
        fail($sformatf("lane %0d: parent's result not refused under a running send-up", lane));
    end

    // A replay or resend is queued only with half the job places free, where
    // a job holds its place until the replicator reports it done
    for (int lane = 0; lane < 2; lane++) begin
      logic [1:0] extra;
      extra = (lane == 0) ? u_dut.u_tracker.g_lane[0].u_lane.o_extra_take :
          u_dut.u_tracker.g_lane[1].u_lane.o_extra_take;
      for (int job = 0; job < 2; job++) begin
        if (extra[job] && u_dut.job_places[job] > JOB_QUEUE_DEPTH / 2)
          fail($sformatf("replay or resend queued with %0d of %0d job places taken",
                         u_dut.job_places[job], JOB_QUEUE_DEPTH));
      end
      if (u_dut.u_tracker.lane_job_valid[lane][1] && u_dut.u_tracker.lane_job[lane][1].kind == JOB_REPLAY)
        n_replay_jobs++;
    end

    // Result frees from the lanes until their bank reports them done
    for (int lane = 0; lane < 2; lane++) begin
      if (u_dut.u_tracker.lane_free_valid[lane]) begin
        int unsigned entry = u_dut.u_tracker.lane_free[lane].entry;
        result_frees[entry] = (result_frees.exists(entry) ? result_frees[entry] : 0) + 1;
      end
    end

    // Never-written returns: each one the model expects, once
    if (return_valid && return_ready) begin
      int found = -1;
      foreach (returns_expected[index]) begin
        if (found < 0 && returns_expected[index] == return_item) found = index;
      end
      if (found < 0)
        fail($sformatf("return of group %0d missing %h beats %0d not expected", return_item.group,
                       return_item.missing, return_item.beats));
      else returns_expected.delete(found);
      returns_seen.push_back(return_item);
      n_returns++;
    end

    // Notices queued, and resends once their delay is over
    for (int lane = 0; lane < 2; lane++) begin
      if (u_dut.u_tracker.lane_job_valid[lane][1] && u_dut.u_tracker.lane_job[lane][1].kind == JOB_RETRY) begin
        n_notices++;
        notices_seen.push_back(u_dut.u_tracker.lane_job[lane][1]);
      end
      if (u_dut.u_tracker.lane_job_valid[lane][0] && u_dut.u_tracker.lane_job[lane][0].kind == JOB_RESEND)
        resend_job_at[u_dut.u_tracker.lane_job[lane][0].entry] = cycle;
      if (u_dut.u_admission.o_op_valid[lane] && u_dut.u_admission.o_op[lane].op == kin_track_pkg::LOP_RESEND) begin
        int unsigned entry = u_dut.u_admission.o_op[lane].entry;
        n_resend_ops++;
        if (!mark_at.exists(entry)) fail($sformatf("resend of entry %0d without a mark", entry));
        else if (cycle - (mark_at[entry] + 1) < resend_delay * 16)
          fail($sformatf("entry %0d: resend offered %0d cycles after its notice, delay %0d", entry,
                         cycle - (mark_at[entry] + 1), resend_delay * 16));
      end
    end

    // Port counters: a decision that writes is counted later by its port
    for (int lane = 0; lane < 2; lane++) n_counted += adm_event[lane].valid;

    // Event queue levels
    for (int port = 0; port < P; port++) begin
      if (u_dut.u_admission.late_count[port] > max_late_level)
        max_late_level = u_dut.u_admission.late_count[port];
      if (u_dut.u_admission.final_count[port] > max_final_level)
        max_final_level = u_dut.u_admission.final_count[port];
    end
    for (int lane = 0; lane < 2; lane++) begin
      int unsigned level;
      level = u_dut.u_admission.lane_headers_r[lane] + u_dut.u_admission.release_count[lane];
      if (level > max_release_level) max_release_level = level;
      if (u_dut.u_admission.res_start_count[lane] > max_res_start)
        max_res_start = u_dut.u_admission.res_start_count[lane];
      start_wait[lane] = (u_dut.u_admission.res_start_valid[lane] &&
                          !u_dut.u_admission.res_start_pop[lane]) ? start_wait[lane] + 1 : 0;
      if (start_wait[lane] > max_start_wait) max_start_wait = start_wait[lane];
    end
    now_hist[0]   = tb_now();
    if (rst_n && u_dut.u_recovery.o_now != TIME_W'(tb_now())) fail("time base");

    // Selected operations enter the lane only from a request that was taken,
    // in order, and at most one taken request per stream waits
    for (int lane = 0; lane < 2; lane++) begin
      if (op_hist[lane][0].valid && op_hist[lane][0].op == 0) begin
        int unsigned stream = op_hist[lane][0].req.port * V + op_hist[lane][0].req.vc;
        if (taken_q[stream].size() == 0) fail("port operation without a handshake");
        else if (taken_q[stream].pop_front() != op_hist[lane][0].req)
          fail($sformatf("stream %0d: selected request differs from the one taken", stream));
      end
    end
    for (int stream = 0; stream < S; stream++) begin
      if (taken_q[stream].size() > 1)
        fail($sformatf("stream %0d: %0d taken requests wait for selection", stream,
                       taken_q[stream].size()));
    end

    // Lane results of the last step, then this step
    for (int lane = 0; lane < 2; lane++) check_lane(lane);
    early_take_now[0] = u_dut.u_tracker.g_lane[0].u_lane.early_take[1];
    early_take_now[1] = u_dut.u_tracker.g_lane[1].u_lane.early_take[1];
    for (int lane = 0; lane < 2; lane++) model_step(lane, charge_ok[lane]);

    // Decisions, in order per stream
    for (int stream = 0; stream < S; stream++) begin
      if (rsp_valid[stream/V][stream%V]) begin
        m_out_t       exp;
        kin_adm_rsp_t got;
        got = rsp[stream/V][stream%V];
        if (expect_q[stream].size() == 0)
          fail($sformatf("stream %0d: decision not expected", stream));
        exp = expect_q[stream].pop_front();
        // A child retransmits what found no space
        if (answered_q[stream].size() != 0) begin
          kin_adm_req_t again;
          again = answered_q[stream].pop_front();
          if (got.reason == DROP_NO_SPACE && retransmit_no_space) send(again);
          if (again.kind == 2'(KIND_RESULT) && got.reason == DROP_DUPLICATE) n_result_refused++;
        end
        // Children that keep the window never overrun it
        if (strict_window && got.reason == DROP_OVERRUN)
          fail($sformatf("stream %0d: contribution to entry %0d within the window dropped as an overrun",
                         stream, got.entry));
        if (got.reason != exp.reason || got.write != exp.write || got.overwrite != exp.overwrite ||
            (got.write && got.bank != BANK_W'(exp.bank)))
          fail($sformatf(
               "stream %0d: decision %s write %0d, expected %s write %0d",
               stream,
               got.reason.name(),
               got.write,
               exp.reason.name(),
               exp.write
               ));
        n_rsp++;
        n_reason[got.reason]++;
        if (got.reason == DROP_REPLAY && u_dut.job_places[1] > JOB_QUEUE_DEPTH / 2) cover_replay_half++;
        if (!got.write) n_expect_counted++;
        if (debug)
          $display(
              "%0d stream %0d entry %0d %s write %0d",
              cycle,
              stream,
              got.entry,
              got.reason.name(),
              got.write
          );
        // The landing register is held until the packet's event is raised
        if (late_every_port == int'(stream / V) && late_early_port == late_every_port &&
            late_early_q[stream/V].size() < LATE_PATH) begin
          late_early_q[stream/V].push_back(got.entry);
          outstanding[stream]--;
        end else if (late_every_port == int'(stream / V)) begin
          raise_late(stream / V, got.entry, stream);
        end else if (got.write && got.overwrite && late_results) begin
          raise_late(stream / V, got.entry, stream);
        end else if (got.write && got.overwrite) begin
          raise_final(stream / V, got.entry, stream);
        end else begin
          outstanding[stream]--;
        end
      end
    end

    // Candidates to the sequencer
    for (int lane = 0; lane < 2; lane++) begin
      if (cand_valid[lane]) begin
        n_cand++;
        if (auto_sequencer) begin
          seq_q.push_back('{entry: cand[lane].entry, start_at: 0, done_at: 0, issued: 0,
                          started: 0});
        end
      end
    end

    // Jobs taken by the replicator
    for (int lane = 0; lane < 2; lane++) begin
      if (job_valid[lane] && job_ready[lane]) begin
        kin_job_t    j;
        int unsigned done_at;
        bit          served;
        j = job[lane];
        if (lane == 0 && served_after_take >= 0 && j.kind == JOB_UP &&
            j.entry == ENTRY_W'(served_after_take)) begin
          served_seqs[j.entry] = j.seq;
          served_late_entry    = j.entry;
          served_late_seq      = j.seq;
          served_late_at       = int'(cycle) + 1;
          served_after_take    = -1;
        end
        served = j.kind == JOB_UP && served_seqs.exists(j.entry) && served_seqs[j.entry] == j.seq;
        if ((lane == 0) != (j.kind inside {JOB_UP, JOB_RESEND, JOB_ACK_UP}))
          fail("job on the wrong lane");
        done_at = cycle + 4 + ((early_result && lane == 0) ? 40 : $urandom_range(0, 30));
        if (lane == 0 && up_done_delay != 0) done_at = cycle + up_done_delay;
        if (lane == 0 && j.kind == JOB_UP && int'(j.entry) == up_hold_entry) done_at = cycle + 400;
        rep_q.push_back('{lane: lane, entry: j.entry, done_at: done_at,
                          multicast: j.kind == JOB_MULTICAST, served: served});
        jobs_seen.push_back(j);
        if (job_spared[lane]) begin
          if (!(j.kind inside {JOB_MULTICAST, JOB_UP})) fail("spared job of a kind that is never prepared");
          spared_seen.push_back(int'(j.entry));
        end
        on_job(j, done_at);
      end
    end

    // Frees taken by the banks; a result is never freed under a job reading it
    for (int bank = 0; bank < K; bank++) begin
      if (free_valid[bank] && free_ready[bank]) begin
        free_q.push_back('{bank: bank, entry: free_req[bank].entry,
                         done_at: cycle + 3 + $urandom_range(0, free_delay_max),
                         result: free_req[bank].mode == FREE_RESULT});
        frees_seen.push_back(free_req[bank]);
        n_free_mode[free_req[bank].mode]++;
        if (free_req[bank].mode == FREE_RESULT) begin
          n_frees_result++;
          foreach (rep_q[index]) begin
            if (rep_q[index].entry == free_req[bank].entry && rep_q[index].lane == 1)
              fail("result freed while a job of its entry runs");
          end
        end
      end
    end

    if (stop_valid) begin
      n_stops++;
      if (stop_group) n_stop_group++;
      if (stop_group && abort_at >= 0) begin
        int unsigned delay = cycle - abort_at;
        if (delay > max_stop_delay) max_stop_delay = delay;
        if (delay > ABORT_STOP_BOUND - CMD_TO_ABORT)
          fail($sformatf("abort's stop %0d cycles after its start, bound %0d", delay,
                         ABORT_STOP_BOUND - CMD_TO_ABORT));
      end
      if (!withdraw_valid || withdraw_entry != stop_entry) fail("withdraw not with its stop");
    end
    if (withdraw_valid) begin
      n_withdraw++;
      // Withdrawn chunks not yet issued leave the scheduler
      for (int index = seq_q.size() - 1; index >= 0; index--) begin
        if (!seq_q[index].issued && (stop_group ? seq_q[index].entry / 8 == withdraw_entry / 8 :
                                     seq_q[index].entry == withdraw_entry)) begin
          seq_q.delete(index);
        end
      end
    end
    hold_last = reduce_hold;
    if (cancel_valid && cancel_group) n_cancel_group++;
    if (reduce_hold) n_hold++;
    if (u_dut.u_admission.issue_hold_r) n_issue_hold++;
    begin
      int unsigned past_issue = 0;
      foreach (seq_q[index]) past_issue += (seq_q[index].issued && !seq_q[index].started);
      if (past_issue > max_past_issue) max_past_issue = past_issue;
    end
    n_release_wait += u_dut.u_tracker.cand_release[0] + u_dut.u_tracker.cand_release[1];
    answer_busy = busy_query_valid && (jobs_of_group(busy_query_group) != 0);
    if (busy_query_valid) n_busy_query++;
    if (acct_valid) begin
      n_acct++;
      acct_at = cycle + 2;
    end
    if (timeout) n_timeouts++;
    if (result_final) n_finals++;
    if (grp_valid && grp_ready) void'(grp_pending.pop_front());
    if (grp_done) begin
      grp_done_count++;
      last_status  = grp_status;
      last_refused = grp_refused;
    end

    // Context lookups answered two cycles later, charges three
    for (int lane = 0; lane < 2; lane++) begin
      lookup_d2[lane] = lookup_d1[lane];
      lookup_d1[lane] = lookup_group[lane];
      charge_d3[lane] = charge_d2[lane];
      charge_d2[lane] = charge_d1[lane];
      charge_d1[lane] = charge_valid[lane] && ($urandom_range(0, 99) < charge_ok_pct) &&
          (refuse_charges == 0);
      if (charge_valid[lane] && refuse_charges != 0) refuse_charges--;
    end
  endtask

  // Every cycle is driven and sampled here, and tests only wait on the clock
  bit running = 0;
  bit debug = 0;

  // Context lookups, charge answers and operation history of both lanes
  task automatic clear_lanes();
    for (int lane = 0; lane < 2; lane++) begin
      lookup_d1[lane] = '0;
      lookup_d2[lane] = '0;
      charge_d1[lane] = 1'b0;
      charge_d2[lane] = 1'b0;
      charge_d3[lane] = 1'b0;
      for (int age = 0; age < 8; age++) op_hist[lane][age] = '{default: 0};
      out_pending_valid[lane] = 0;
    end
  endtask

  // Reset of the block in mid-traffic: every neighbour and the model start
  // again, and a request waits for the first cycle out of reset
  task automatic clear_state();
    for (int stream = 0; stream < S; stream++) begin
      send_q[stream] = {};
      expect_q[stream] = {};
      answered_q[stream] = {};
      taken_q[stream] = {};
      outstanding[stream] = 0;
    end
    for (int port = 0; port < P; port++) begin
      late_q[port] = {};
      late_slot_q[port] = {};
      final_q[port] = {};
      final_slot_q[port] = {};
      late_early_q[port] = {};
    end
    resolved.delete();
    last_view.delete();
    last_time.delete();
    complete_at.delete();
    charge_at.delete();
    charge_ok_at.delete();
    refused_at.delete();
    mark_at.delete();
    returns_expected = {};
    stored_once.delete();
    released_once.delete();
    result_frees.delete();
    res_start_at.delete();
    seq_q = {};
    rep_q = {};
    free_q = {};
    result_q = {};
    result_q_at = {};
    grp_pending = {};
    for (int group = 0; group < NUM_GROUPS; group++) begin
      ctx_table[group] = '0;
      groups[group].active = 0;
    end
    clear_lanes();
    n_frees_result       = 0;
    n_expect_free_result = 0;
    n_counted            = 0;
    n_expect_counted     = 0;
    n_timeouts           = 0;
    n_model_timeouts     = 0;
    n_finals             = 0;
    n_model_finals       = 0;
    n_notices            = 0;
    n_model_notices      = 0;
    abort_window         = 0;
    command_running      = 0;
    answer_busy          = 0;
    acct_at              = 0;
    landing              = '0;
  endtask

  task automatic hold_reset();
    rst_n           = 1'b0;
    adm_valid       = '0;
    late_valid      = '0;
    final_valid     = '0;
    issue_valid     = 1'b0;
    res_start_valid = 1'b0;
    res_done_valid  = 1'b0;
    job_done_valid  = '0;
    served_valid    = 1'b0;
    free_done_valid = '0;
    grp_valid       = 1'b0;
    charge_ok       = '0;
    return_ready    = 1'b0;
    repeat (5) begin
      @(negedge clk);
      cycle++;
    end
    clear_state();
    rst_n = 1'b1;
    n_resets++;
    send(make_req(3, 0, 0, KIND_CONTRIB, 8, 0));
    @(negedge clk);
    cycle++;
    reset_cycle   = cycle;
    reset_request = 0;
  endtask

  initial begin
    wait (running);
    forever begin
      @(negedge clk);
      if (reset_request) hold_reset();
      drive();
      #4;
      sample ();
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog");
    end
  end

  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
  endtask

  // ===========================================================================
  // Group operations
  // ===========================================================================
  task automatic wait_done(input int unsigned limit = 5000);
    int unsigned prior = grp_done_count;
    int unsigned waited = 0;
    while (grp_done_count == prior) begin
      step();
      if (++waited > limit) fail("group operation never completed");
    end
  endtask

  task automatic install(input int unsigned group, input int unsigned children, input bit root,
                         input int unsigned start, input int unsigned epoch,
                         input int unsigned timeout_units, input int unsigned chunks);
    kin_grp_op_t gop;
    int unsigned frees_before = n_free_mode[FREE_CLEAR];
    gop           = '0;
    gop.op        = GOP_INSTALL;
    gop.group     = GROUP_W'(group);
    gop.start_seq = SEQ_W'(start);
    gop.children  = NCHILD_W'(children);
    gop.epoch     = EPOCH_W'(epoch);
    grp_pending.push_back(gop);
    wait_done();
    if (last_status != CST_OK) fail("install status");
    if (n_free_mode[FREE_CLEAR] - frees_before != ENTRIES_PER_GROUP * K) fail("install clears");
    ctx_table[group]        = make_ctx(group, children, root, epoch, timeout_units);
    groups[group].active    = 1;
    groups[group].children  = children;
    groups[group].root      = root;
    groups[group].start     = start;
    groups[group].next_seq  = start;
    groups[group].delivered = start;
    groups[group].chunks    = chunks;
    // Entries hold the first eight sequences from the start
    for (int index = 0; index < 8; index++) begin
      int unsigned entry = group * 8 + index;
      if (resolved[entry].seq != (start + ((index - start) & 7)) % 65536) fail("install sequence");
    end
  endtask

  task automatic group_command(input kin_grp_op_e op, input int unsigned group);
    kin_grp_op_t gop;
    gop                    = '0;
    gop.op                 = op;
    gop.group              = GROUP_W'(group);
    gop.epoch              = ctx_table[group].epoch + 1;
    // The context table bumps the epoch prior the operation
    ctx_table[group].epoch = ctx_table[group].epoch + 1;
    grp_pending.push_back(gop);
    wait_done(20000);
  endtask

  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    forever begin
      bit busy_any = (seq_q.size() != 0) || (rep_q.size() != 0) || (free_q.size() != 0) ||
          (result_q.size() != 0);
      for (int stream = 0; stream < S; stream++) busy_any |= (send_q[stream].size() != 0);
      for (int stream = 0; stream < S; stream++) busy_any |= (expect_q[stream].size() != 0);
      busy_any |= (returns_expected.size() != 0) || return_valid;
      if (!busy_any && waited > 40) break;
      pump_groups();
      step();
      if (++waited > limit) fail("traffic did not drain");
    end
  endtask

  function automatic bit all_delivered();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (groups[group].active && groups[group].delivered < groups[group].start + groups[group].chunks)
        return 0;
    end
    return 1;
  endfunction

  task automatic run_until_delivered(input int unsigned limit);
    int unsigned waited = 0;
    while (!all_delivered()) begin
      pump_groups();
      step();
      if (++waited > limit) begin
        for (int group = 0; group < NUM_GROUPS; group++) begin
          if (groups[group].active && groups[group].delivered < groups[group].start + groups[group].chunks) begin
            $display("group %0d delivered %0d next %0d start %0d", group, groups[group].delivered,
                     groups[group].next_seq, groups[group].start);
            for (int index = 0; index < 8; index++) begin
              if (resolved.exists(group * 8 + index))
                $display(
                    "  entry %0d seq %0d state %s seen %h stored %h",
                    index,
                    resolved[group*8+index].seq,
                    resolved[group*8+index].state.name(),
                    resolved[group*8+index].seen,
                    resolved[group*8+index].stored
                );
            end
          end
        end
        for (int slot = 0; slot < 8; slot++)
          $display("result free %0d state %0d entry %0d bank %0d", slot,
                   u_dut.u_tracker.u_free.state_r[slot], u_dut.u_tracker.u_free.slot_r[slot].entry,
                   u_dut.u_tracker.u_free.slot_r[slot].bank);
        $display("held candidates %b", u_dut.u_tracker.hold_valid_r);
        $display("jobs %0d %0d free_q %0d seq_q %0d", u_dut.job_count[0], u_dut.job_count[1], free_q.size(), seq_q.size());
        for (int stream = 0; stream < S; stream++) if (send_q[stream].size() != 0)
          $display("stream %0d waiting %0d outstanding %0d kind %0d", stream, send_q[stream].size(), outstanding[stream], send_q[stream][0].kind);
        fail("chunks not delivered");
      end
    end
    drain(limit);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  string test_name;

  task automatic test_basic();
    install(5, 4, 1, 100, 7, 0, 12);
    install(6, 1, 1, 65530, 2, 0, 12);
    install(9, 8, 1, 3, 1, 0, 12);
    install(12, 32, 1, 0, 4, 0, 8);
    run_until_delivered(60000);
    if (n_cand < 44) fail("candidates missing");
    if (n_releases == 0) fail("no release");
  endtask

  task automatic test_classes();
    kin_adm_req_t req;
    ack_pct = 0;
    install(20, 3, 1, 40, 9, 0, 0);
    // Wrong epoch, bad port, bad child, unknown group, stale, overrun, result at a root, stray ack
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.epoch++;
    send(req);
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.ext_port++;
    send(req);
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.child = 5;
    send(req);
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.group = 777;
    send(req);
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.seq = 32;
    send(req);
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.seq = 48;
    send(req);
    req = make_req(20, 40, 0, KIND_RESULT, 64, 1);
    send(req);
    req = make_req(20, 40, 1, KIND_ACK, 64, 2);
    send(req);
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    req.opcode = 2'(OP_MAX);
    send(req);
    // Duplicate back to back and updated a gap, count mismatch, then completion
    req = make_req(20, 40, 0, KIND_CONTRIB, 64, 0);
    send(req);
    send(req);
    step(30);
    send(req);
    req = make_req(20, 40, 1, KIND_CONTRIB, 65, 2);
    send(req);
    step(30);
    req = make_req(20, 40, 1, KIND_CONTRIB, 64, 2);
    send(req);
    req = make_req(20, 40, 2, KIND_CONTRIB, 64, 4);
    send(req);
    step(80);
    // Final now: retransmission is replayed, acks free the result, late ack is a duplicate
    req = make_req(20, 40, 2, KIND_CONTRIB, 64, 4);
    send(req);
    step(30);
    for (int child = 0; child < 3; child++) send(make_req(20, 40, child, KIND_ACK, 64, child * 2));
    step(60);
    send(make_req(20, 40, 1, KIND_ACK, 64, 2));
    send(make_req(20, 40, 1, KIND_CONTRIB, 64, 2));
    drain(5000);
    foreach (n_reason[reason]) begin
      if (reason inside {DROP_NONE, DROP_DUPLICATE, DROP_STALE, DROP_OVERRUN, DROP_EPOCH,
                         DROP_BAD_FIELD, DROP_UNKNOWN_GROUP, DROP_COUNT, DROP_UNEXPECTED,
                         DROP_REPLAY} && n_reason[reason] == 0)
        fail($sformatf("reason %s never seen", kin_drop_e'(reason)));
    end
    if (n_frees_result != 1) fail("acked result not freed once");
    ack_pct = 100;
  endtask

  task automatic test_nonroot();
    install(30, 2, 0, 8, 3, 0, 10);
    run_until_delivered(40000);
    if (n_up == 0) fail("no partial sent up");
    // A retransmission while the partial is out is sent up again
    groups[30].chunks += 1;
    auto_sequencer = 1;
    send_chunk(30, groups[30].next_seq);
    groups[30].next_seq++;
    step(60);
    send(make_req(
         30,
         groups[30].next_seq - 1,
         1,
         KIND_CONTRIB,
         groups[30].count[groups[30].next_seq-1],
         stream_of(
             1, KIND_CONTRIB)
         ));
    run_until_delivered(40000);
    // A parent's result that lands while the send-up still reads the partial is refused
    groups[30].chunks += 1;
    early_result = 1;
    send_chunk(30, groups[30].next_seq);
    groups[30].next_seq++;
    run_until_delivered(40000);
    if (n_result_refused == 0) fail("parent's result not refused under its send-up");
  endtask

  task automatic test_no_space();
    charge_ok_pct = 0;
    install(40, 4, 1, 0, 1, 0, 1);
    send_chunk(40, 0);
    step(40);
    charge_ok_pct = 100;
    for (int child = 0; child < 4; child++) begin
      send(make_req(40, 0, child, KIND_CONTRIB, groups[40].count[0], stream_of(child, KIND_CONTRIB)
           ));
    end
    groups[40].next_seq = 1;
    run_until_delivered(20000);
    if (n_reason[DROP_NO_SPACE] == 0) fail("no space never seen");
  endtask

  task automatic test_timeout();
    int unsigned frees_before = n_free_mode[FREE_ENTRY];
    install(50, 4, 1, 0, 1, 1, 0);
    send(make_req(50, 0, 0, KIND_CONTRIB, 100, stream_of(0, KIND_CONTRIB)));
    send(make_req(50, 0, 1, KIND_CONTRIB, 100, stream_of(1, KIND_CONTRIB)));
    for (int waited = 0; n_timeouts == 0; waited++) begin
      step();
      if (waited > 20000) fail("chunk never timed out");
    end
    step(300);
    if (n_free_mode[FREE_ENTRY] - frees_before != K) begin
      $display("frees %0d state %s stored %h", n_free_mode[FREE_ENTRY] - frees_before, resolved[50*8].state.name(), resolved[50*8].stored);
      fail("discard did not free every bank");
    end
    if (resolved[50*8].state != M_COLLECT || resolved[50*8].stored != 0) fail("discard did not end");
    if (resolved[50*8].seen != 32'h3) fail("discard did not keep the seen bitmap");
    // Children 2 and 3 were charged and never written, four beats each
    if (!returned(50, 32'hC, 4) || returns_of(50) != 1) fail("timeout discard return");
    // Retransmissions collect the chunk again
    groups[50].chunks = 1;
    send_chunk(50, 0);
    groups[50].next_seq = 1;
    run_until_delivered(20000);
  endtask

  // Four late errors hold every discard slot while their packets still land.
  // A chunk that times out meanwhile is timed out within the sweep bound and
  // discarded once a slot is free. The lane argument puts every entry on one
  // tracker lane.
  localparam int SWEEP_PERIOD = 32768;
  localparam int SWEEP_SLACK = 16;
  localparam int TICK = 1024;

  int unsigned lane_timeout_at = 0;
  int unsigned admit_at = 0;
  int unsigned admit_stream = 0;
  bit          watch_admit = 0;

  always @(posedge clk) begin
    if (u_dut.lane_timeout != '0) lane_timeout_at = cycle;
    if (watch_admit && rsp_valid[admit_stream/V][admit_stream%V] &&
        rsp[admit_stream/V][admit_stream%V].write) begin
      admit_at    = cycle;
      watch_admit = 0;
    end
  end

  task automatic test_timeout_full(input int unsigned lane);
    localparam int unsigned UNITS = 1;
    int unsigned frees_before;
    int unsigned waited;
    int unsigned boundary;
    int unsigned visit_index;
    int unsigned entry;
    int unsigned group;
    int unsigned interval;
    int unsigned stream;

    // Every discard slot held by a late error. The late errors arrive at each
    // of the eight phases of the forced sweeps, and the last set stays.
    for (int index = 0; index < 4; index++) begin
      install(150 + index, 2, 1, 0, 1, 0, 0);
      send(make_req(150 + index, lane, 0, KIND_CONTRIB, 300, stream_of(0, KIND_CONTRIB)));
    end
    step(40);
    for (int phase = 0; phase < 8; phase++) begin
      while (u_dut.u_recovery.interval_r != 3'(phase)) step();
      for (int index = 0; index < 4; index++) begin
        landing[index][0][1] = '{valid: 1'b1, entry: ENTRY_W'((150 + index) * 8 + lane)};
        raise_late(index, (150 + index) * 8 + lane, -1);
      end
      waited = 0;
      while (u_dut.u_recovery.o_discard_count != 4) begin
        step();
        if (++waited > 2000) begin
          for (int index = 0; index < 4; index++)
            $display("entry %0d state %s", (150 + index) * 8 + lane,
                     resolved[(150+index)*8+lane].state.name());
          fail($sformatf("phase %0d: discard slots not all taken: %0d", phase,
                         u_dut.u_recovery.o_discard_count));
        end
      end
      $display("phase %0d: every discard slot taken %0d cycles after the late errors", phase, waited);
      if (phase == 7) break;
      for (int index = 0; index < 4; index++) landing[index][0][1] = '0;
      waited = 0;
      while (u_dut.u_recovery.o_discard_count != 0) begin
        step();
        if (++waited > 2000) fail("discards never ended");
      end
      step(20);
    end

    // Aim for the worst case: admitted just after a tick, and the sweep
    // visiting the entry just before the chunk becomes late. With every slot
    // taken only due sweeps run, one per lane every eight cycles.
    boundary = ((cycle - reset_cycle + 1) / TICK + 4) * TICK + reset_cycle - 1;
    for (int back = 2; ; back++) begin
      visit_index = (u_dut.u_recovery.sweep_index_r[lane] +
                     (boundary + (UNITS + 1) * TICK - cycle) / 8 - back) % (NUM_ENTRIES / 2);
      entry = visit_index * 2 + lane;
      group = entry / 8;
      if (!(group inside {[150 : 153], 3}) && !groups[group].active) break;
    end
    install(group, 4, 1, 0, 1, UNITS, 0);
    if (cycle + 8 > boundary) fail("install ran past the aimed tick");
    step(boundary - cycle - 4);
    frees_before = n_free_mode[FREE_ENTRY];
    stream       = stream_of(0, KIND_CONTRIB);
    admit_stream = stream;
    watch_admit  = 1;
    lane_timeout_at = 0;
    send(make_req(group, entry % 8, 0, KIND_CONTRIB, 100, stream));

    // Timed out after more than T units and within the sweep bound
    waited = 0;
    while (n_timeouts == 0) begin
      step();
      if (u_dut.u_recovery.o_discard_count != 4) fail("a discard slot was freed while its packet lands");
      if (++waited > (UNITS + 1) * TICK + SWEEP_PERIOD + 200) fail("chunk never timed out");
    end
    if (admit_at == 0 || lane_timeout_at <= admit_at) fail("admission or timeout not seen");
    interval = lane_timeout_at - admit_at;
    $display("entry %0d timed out %0d cycles after admission with every discard slot taken (bound %0d to %0d)",
             entry, interval, UNITS * TICK, (UNITS + 1) * TICK + SWEEP_PERIOD + SWEEP_SLACK);
    if (interval <= UNITS * TICK) fail("timed out before its timeout");
    if (interval > (UNITS + 1) * TICK + SWEEP_PERIOD + SWEEP_SLACK)
      fail("timeout bound missed with every discard slot taken");
    if (interval < (UNITS + 1) * TICK + SWEEP_PERIOD - 64)
      fail("stimulus missed the worst case of the sweep bound");

    step(20);
    if (resolved[entry].state != M_TIMED_OUT) fail("timed-out chunk not waiting for a slot");
    send(make_req(group, entry % 8, 1, KIND_CONTRIB, 100, stream_of(1, KIND_CONTRIB)));
    step(40);
    if (n_free_mode[FREE_ENTRY] != frees_before) fail("freed while every slot was taken");
    for (int index = 0; index < 4; index++) landing[index][0][1] = '0;
    waited = 0;
    while (resolved[entry].state != M_COLLECT) begin
      step();
      if (++waited > 40000) fail("timed-out chunk never discarded");
    end
    step(100);
    if (resolved[entry].stored != 0 || resolved[entry].seen != 32'h3) fail("discard end state");
    drain(5000);
  endtask

  // Four late errors hold every discard slot, and a chunk times out on the
  // given lane. Its discard must start as soon as a slot frees, not at the
  // sweep's next visit, which is thousands of cycles away once the sweep has
  // just passed the entry. With late_waits a further late error waits for a
  // slot on the same lane and must take the first one. With loaded, sixteen
  // groups keep headers waiting on both lanes as the slots free, so the owed
  // sweeps and the waiting chunk yield to them, and lane 0 must hold its
  // urgent sweep for lane 1's chunk.
  localparam int EXPIRE_BOUND = 400;

  task automatic test_timeout_wait(input int unsigned lane, input bit late_waits, input bit loaded = 0);
    int unsigned held_urgent = 0;
    int unsigned waited;
    int unsigned group;
    int unsigned entry;
    int unsigned late_entry_id;
    int          late_at = -1;
    int          discard_at = -1;
    int unsigned freed_at;

    for (int index = 0; index < 4; index++) begin
      install(150 + index, 2, 1, 0, 1, 0, 0);
      send(make_req(150 + index, lane, 0, KIND_CONTRIB, 300, stream_of(0, KIND_CONTRIB)));
    end
    late_entry_id = 154 * 8 + lane;
    if (late_waits) begin
      install(154, 2, 1, 0, 1, 0, 0);
      send(make_req(154, lane, 0, KIND_CONTRIB, 300, stream_of(0, KIND_CONTRIB)));
    end
    step(40);
    for (int index = 0; index < 4; index++) begin
      landing[index][0][1] = '{valid: 1'b1, entry: ENTRY_W'((150 + index) * 8 + lane)};
      raise_late(index, (150 + index) * 8 + lane, -1);
    end
    waited = 0;
    while (u_dut.u_recovery.o_discard_count != 4) begin
      step();
      if (++waited > 2000) fail("discard slots not all taken");
    end

    // A chunk with a timeout of one unit, children 1 to 3 never sent
    group = 160;
    entry = group * 8 + lane;
    install(group, 4, 1, 0, 1, 1, 0);
    send(make_req(group, lane, 0, KIND_CONTRIB, 100, stream_of(0, KIND_CONTRIB)));
    waited = 0;
    while (n_timeouts == 0) begin
      step();
      if (++waited > 2 * TICK + SWEEP_PERIOD + 200) fail("chunk never timed out");
    end
    step(20);
    if (resolved[entry].state != M_TIMED_OUT) fail("timed-out chunk not waiting for a slot");
    if (late_waits) begin
      raise_late(4, late_entry_id, -1);
      step(20);
      if (resolved[late_entry_id].state != M_COLLECT) fail("late error discarded with no slot free");
    end

    if (loaded) begin
      for (int group = 170; group < 186; group++) install(group, P, 1, 0, 1, 0, 0);
      for (int group = 170; group < 186; group++) begin
        for (int seq = 0; seq < 8; seq++) send_chunk(group, seq);
      end
      while (!u_dut.u_admission.port_found[0] || !u_dut.u_admission.port_found[1]) step();
    end

    // The packets end, and their discards free the slots one by one
    for (int index = 0; index < 4; index++) landing[index][0][1] = '0;
    freed_at = cycle;
    waited = 0;
    while (discard_at < 0) begin
      step();
      held_urgent += u_dut.u_recovery.lane0_hold && u_dut.u_recovery.urgent[0];
      if (late_waits && late_at < 0 && resolved[late_entry_id].state != M_COLLECT)
        late_at = int'(cycle);
      if (resolved[entry].state != M_TIMED_OUT) discard_at = int'(cycle);
      if (++waited > EXPIRE_BOUND)
        fail($sformatf("timed-out chunk not discarded within %0d cycles of its slots freeing",
                       EXPIRE_BOUND));
    end
    $display("timed-out chunk on lane %0d discarded %0d cycles after the late errors' packets ended",
             lane, discard_at - int'(freed_at));
    if (loaded) begin
      $display("lane 0 held an urgent sweep in %0d cycles", held_urgent);
      if (held_urgent == 0) fail("lane 0 never held an urgent sweep for lane 1's chunk");
    end
    if (late_waits) begin
      if (late_at < 0 || late_at > discard_at) fail("timed-out chunk took a slot ahead of a late error");
      $display("waiting late error discarded %0d cycles after the packets ended",
               late_at - int'(freed_at));
    end
    step(200);
    if (resolved[entry].state != M_COLLECT || resolved[entry].stored != 0) fail("discard end state");
    // Children 1 to 3 were charged and never written, four beats each
    if (!returned(group, 32'hE, 4) || returns_of(group) != 1) fail("timeout discard return");
    drain(5000);
  endtask

  // ===========================================================================
  // Eight headers of one chunk in every sweep phase
  // ===========================================================================
  // The eight children send chunk s in the same cycle, one per port, so their
  // headers share a lane, and they are sent at each of the sixteen offsets
  // from the start of a sweep interval. Offsets 8 to 15 follow a longer idle
  // gap, which changes the pattern of idle sweeps before the headers.
  int unsigned burst_entry = 0;
  int          burst_first = -1;
  int          burst_last = -1;
  int unsigned burst_count = 0;
  bit          burst_watch = 0;

  always @(posedge clk) begin
    if (burst_watch) begin
      for (int child = 0; child < P; child++) begin
        int unsigned stream;
        stream = stream_of(child, KIND_CONTRIB);
        if (rsp_valid[stream/V][stream%V] && rsp[stream/V][stream%V].entry == ENTRY_W'(burst_entry)) begin
          if (burst_first < 0) burst_first = int'(cycle);
          burst_last = int'(cycle);
          burst_count++;
        end
      end
    end
  end

  task automatic test_sweep_phase();
    int unsigned group = 410;
    int unsigned seq;
    int unsigned waited;
    int unsigned missed = 0;

    install(group, P, 1, 0, 1, 0, 0);
    for (int offset = 0; offset < 2 * SWEEP_INTERVAL; offset++) begin
      seq = offset;
      drain(5000);
      step((offset < SWEEP_INTERVAL) ? 3 : 40);
      while (u_dut.u_recovery.interval_r != '0) step();
      step(offset % SWEEP_INTERVAL);
      burst_entry = group * 8 + seq % 8;
      burst_first = -1;
      burst_last  = -1;
      burst_count = 0;
      burst_watch = 1;
      send_chunk(group, seq);
      waited = 0;
      while (burst_count < P) begin
        step();
        if (++waited > 100) fail($sformatf("offset %0d: decisions missing", offset));
      end
      burst_watch = 0;
      $display("offset %0d: %0d decisions in %0d cycles", offset, burst_count,
               burst_last - burst_first + 1);
      if (burst_last - burst_first + 1 != P) missed++;
      groups[group].next_seq = seq + 1;
    end
    groups[group].chunks = 2 * SWEEP_INTERVAL;
    run_until_delivered(5000);
    if (missed != 0)
      fail($sformatf("%0d of %0d offsets took more than %0d cycles for %0d decisions", missed,
                     2 * SWEEP_INTERVAL, P, P));
  endtask

  // ===========================================================================
  // Forced sweeps under a full lane
  // ===========================================================================
  // Sixteen groups of eight children send their even chunks at once, which
  // keeps headers waiting on lane 0 for hundreds of cycles. The owed sweeps
  // yield to them for one interval at most, so the longest run of waiting
  // headers must still take one forced sweep per interval.
  bit          load_watch = 0;
  int unsigned load_run = 0;
  int unsigned load_run_sweeps = 0;
  int unsigned load_run_headers = 0;
  int unsigned load_longest = 0;
  int unsigned load_longest_sweeps = 0;
  int unsigned load_longest_headers = 0;

  always @(posedge clk) begin
    if (load_watch) begin
      if (u_dut.u_admission.port_found[0]) begin
        load_run++;
        load_run_sweeps += u_dut.u_admission.pick_sweep[0];
        load_run_headers += u_dut.u_admission.pick_port[0];
      end else begin
        load_run         = 0;
        load_run_sweeps  = 0;
        load_run_headers = 0;
      end
      if (load_run > load_longest) begin
        load_longest         = load_run;
        load_longest_sweeps  = load_run_sweeps;
        load_longest_headers = load_run_headers;
      end
    end
  end

  task automatic test_sweep_load();
    int unsigned first_group = 420;
    int unsigned expected;

    for (int group = first_group; group < first_group + 16; group++) install(group, P, 1, 0, 1, 0, 0);
    load_watch = 1;
    for (int group = first_group; group < first_group + 16; group++) begin
      for (int seq = 0; seq < 8; seq += 2) send_chunk(group, seq);
    end
    drain(20000);
    load_watch = 0;
    expected = load_longest / SWEEP_INTERVAL;
    $display("longest run of waiting headers on lane 0: %0d cycles, %0d sweeps, %0d headers",
             load_longest, load_longest_sweeps, load_longest_headers);
    if (load_longest < 20 * SWEEP_INTERVAL) fail("lane 0 was never kept full");
    if (load_longest_sweeps + 1 < expected || load_longest_sweeps > expected + 1)
      fail($sformatf("%0d sweeps in %0d cycles of waiting headers, %0d expected", load_longest_sweeps,
                     load_longest, expected));
  endtask

  task automatic test_late();
    int unsigned frees_before = n_free_mode[FREE_ENTRY];
    int unsigned stops_before = n_stops;
    install(60, 2, 1, 0, 1, 0, 0);
    send(make_req(60, 0, 0, KIND_CONTRIB, 300, stream_of(0, KIND_CONTRIB)));
    step(20);
    landing[0][0][1] = '{valid: 1'b1, entry: ENTRY_W'(60 * 8)};
    raise_late(0, 60 * 8, -1);
    step(100);
    if (n_stops - stops_before != 1) fail("late error not stopped");
    if (n_free_mode[FREE_ENTRY] != frees_before) fail("freed while landing");
    landing[0][0][1] = '0;
    step(100);
    if (n_free_mode[FREE_ENTRY] - frees_before != K) fail("late discard not freed");
    send(make_req(60, 0, 1, KIND_CONTRIB, 300, stream_of(1, KIND_CONTRIB)));
    step(30);
    if (resolved[60*8].state != M_COLLECT) fail("entry not collecting updated discard");
    // Child 1 was charged and never written, ten beats
    if (!returned(60, 32'h2, 10) || returns_of(60) != 1) fail("late error return");
    drain(5000);
  endtask

  task automatic test_abort();
    int unsigned frees_before = n_free_mode[FREE_ENTRY];
    // Three of eight children stored in chunk 0, and chunk 1 charged by a
    // contribution still collecting at the abort
    install(71, 8, 1, 0, 5, 0, 0);
    for (int child = 0; child < 3; child++)
      send(make_req(71, 0, child, KIND_CONTRIB, 96, stream_of(child, KIND_CONTRIB)));
    send(make_req(71, 1, 7, KIND_CONTRIB, 1024, stream_of(7, KIND_CONTRIB)));
    wait_answers();
    group_command(GOP_ABORT, 71);
    if (last_status != CST_OK) fail("abort status");
    if (!returned(71, 32'hF8, 3) || !returned(71, 32'h7F, 32) || returns_of(71) != 2)
      fail("abort returns");
    ctx_table[71].state = GS_INVALID;
    install(70, 8, 1, 0, 5, 0, 6);
    for (int index = 0; index < 200; index++) begin
      pump_groups();
      step();
    end
    group_command(GOP_ABORT, 70);
    if (last_status != CST_OK) fail("abort status");
    if (n_cancel_group == 0 || n_stop_group < 8 || n_hold == 0 || n_busy_query == 0 || n_acct == 0)
      fail("abort sequence incomplete");
    if (n_free_mode[FREE_ENTRY] - frees_before < ENTRIES_PER_GROUP * K) fail("abort frees");
    if (jobs_of_group(70) != 0) fail("abort finished under a running job");
    ctx_table[70].state = GS_INVALID;
    groups[70].active   = 0;
    for (int stream = 0; stream < S; stream++) send_q[stream] = {};
    drain(20000);
  endtask

  // An abort of a group whose eight entries each hold a charged chunk still
  // collecting, with the slot allocator taking a return only every sixth
  // cycle, the slowest it may be. The stop must still meet its bound.
  task automatic test_abort_stop();
    retransmit_no_space = 0;
    ack_pct = 0;
    install(86, 8, 1, 0, 3, 0, 0);
    for (int seq = 0; seq < 8; seq++)
      send(make_req(86, seq, seq % 8, KIND_CONTRIB, 200, stream_of(seq % 8, KIND_CONTRIB)));
    drain(2000);
    return_every = 6;
    max_stop_delay = 0;
    group_command(GOP_ABORT, 86);
    if (last_status != CST_OK) fail("abort status");
    if (returns_of(86) != 8) fail($sformatf("%0d returns of the abort, 8 expected", returns_of(86)));
    $display("abort with eight returns: stop %0d cycles after chunk control took it", max_stop_delay);
    return_every = 0;
    ctx_table[86].state = GS_INVALID;
    retransmit_no_space = 1;
    ack_pct = 100;
  endtask

  task automatic test_retire();
    int unsigned finals_before;
    install(80, 2, 1, 0, 1, 0, 4);
    run_until_delivered(20000);
    group_command(GOP_RETIRE, 80);
    if (last_status != CST_OK || last_refused) fail("retire of a drained group");
    ctx_table[80].state = GS_INVALID;
    groups[80].active   = 0;
    install(81, 2, 1, 0, 1, 0, 0);
    send(make_req(81, 0, 0, KIND_CONTRIB, 10, stream_of(0, KIND_CONTRIB)));
    drain(2000);
    group_command(GOP_RETIRE, 81);
    if (last_status != CST_BUSY || !last_refused) fail("retire of a collecting group");

    // A final result whose multicast cannot start keeps its group
    finals_before = n_finals;
    install(82, 2, 1, 0, 1, 0, 1);
    job_ready_pct = 0;
    for (int index = 0; index < 3000; index++) begin
      pump_groups();
      step();
    end
    if (n_finals == finals_before || groups[82].delivered != 0) fail("group 82 result not held final");
    group_command(GOP_RETIRE, 82);
    if (last_status != CST_BUSY || !last_refused) fail("retire of a group with a waiting job");
    job_ready_pct = 100;
    run_until_delivered(20000);
    drain(2000);
    group_command(GOP_RETIRE, 82);
    if (last_status != CST_OK || last_refused) fail("retire once the job has run");
    ctx_table[82].state = GS_INVALID;
    groups[82].active   = 0;
  endtask

  // A chunk left empty by a discard or a refused charge keeps its seen bitmap
  // but holds no charge, so it does not hold back a retire
  task automatic test_retire_empty();
    retransmit_no_space = 0;
    install(84, 3, 1, 0, 1, 1, 0);
    send(make_req(84, 0, 1, KIND_CONTRIB, 40, stream_of(1, KIND_CONTRIB)));
    drain(2000);
    group_command(GOP_RETIRE, 84);
    if (last_status != CST_BUSY || !last_refused) fail("retire of a group with a charged chunk");
    for (int waited = 0; n_timeouts == 0; waited++) begin
      step();
      if (waited > 40000) fail("chunk never timed out");
    end
    drain(2000);
    if (resolved[84*8].state != M_COLLECT || resolved[84*8].count_valid || resolved[84*8].seen != 32'h2)
      fail("discard did not leave the chunk empty with its child seen");
    group_command(GOP_RETIRE, 84);
    if (last_status != CST_OK || last_refused) fail("retire after the discard");
    ctx_table[84].state = GS_INVALID;

    install(85, 2, 1, 0, 1, 0, 0);
    refuse_charges = 1;
    send(make_req(85, 0, 0, KIND_CONTRIB, 40, stream_of(0, KIND_CONTRIB)));
    drain(2000);
    if (refuse_charges != 0 || resolved[85*8].count_valid || resolved[85*8].seen != 32'h1)
      fail("refused charge did not leave the chunk empty with its child seen");
    group_command(GOP_RETIRE, 85);
    if (last_status != CST_OK || last_refused) fail("retire after a refused charge");
    ctx_table[85].state = GS_INVALID;
    retransmit_no_space = 1;
  endtask

  task automatic test_random(input int unsigned groups_count);
    junk_pct      = 3;
    dup_pct       = 5;
    ack_pct       = 70;
    charge_ok_pct = 90;
    job_ready_pct = 70;
    for (int index = 0; index < int'(groups_count); index++) begin
      int unsigned group = 100 + index * 13;
      int unsigned children = (index % 4 == 0) ? 1 + $urandom_range(
          0, 31
      ) : 1 + $urandom_range(
          0, 7
      );
      install(group, children, 1, $urandom_range(0, 65535), $urandom_range(0, 255), 0, 16);
    end
    // One more group is aborted in mid-traffic
    install(99, 8, 1, 0, 3, 0, 400);
    for (int index = 0; index < 400; index++) begin
      pump_groups();
      step();
    end
    group_command(GOP_ABORT, 99);
    if (last_status != CST_OK) fail("abort status");
    ctx_table[99].state = GS_INVALID;
    groups[99].active   = 0;
    for (int stream = 0; stream < S; stream++) begin
      for (int index = send_q[stream].size() - 1; index >= 0; index--) begin
        if (send_q[stream][index].group == GROUP_W'(99)) send_q[stream].delete(index);
      end
    end
    run_until_delivered(300000);
  endtask

  // Blocked job queues hold the reduction at issue while every result start
  // enters its lane at once, and blocked result frees fill the release queue
  // up to its header limit.
  task automatic test_queues();
    ack_pct = 0;
    for (int index = 0; index < 48; index++) begin
      install(200 + index, 1 + index % 3, 1, index * 7, 1, 0, 40);
    end
    job_ready_pct = 0;
    start_delay_min = 2;
    for (int index = 0; index < 3000; index++) begin
      pump_groups();
      step();
    end
    $display("result start queue reached %0d, longest wait %0d cycles, issue held %0d cycles",
             max_res_start, max_start_wait, n_issue_hold);
    if (n_issue_hold == 0) fail("reduction never held for job room");
    if (max_start_wait > START_WAIT_BOUND) fail("a result start waited for the job queues");
    job_ready_pct  = 100;
    free_ready_pct = 0;
    for (int index = 0; index < 6000; index++) begin
      pump_groups();
      step();
    end
    if (max_release_level < RELEASE_DEPTH - 1) fail("release queue never reached its limit");
    free_ready_pct = 80;
    start_delay_min = 8;
    run_until_delivered(200000);
  endtask


  // Late errors that find every discard slot taken, and parents' results
  // that find a job queue full, stay queued. One port then takes headers
  // until its queue reaches the bound. The late bound includes the events
  // whose landing registers a stop freed early.
  task automatic test_event_bound();
    int unsigned  waited;
    kin_adm_req_t results[$];

    // Late errors: every discard slot held, a late error for every packet of port 4
    for (int index = 0; index < 4; index++) begin
      install(150 + index, 2, 1, 0, 1, 0, 0);
      send(make_req(150 + index, 0, 0, KIND_CONTRIB, 300, stream_of(0, KIND_CONTRIB)));
    end
    step(40);
    for (int index = 0; index < 4; index++) begin
      landing[index][0][1] = '{valid: 1'b1, entry: ENTRY_W'((150 + index) * 8)};
      raise_late(index, (150 + index) * 8, -1);
    end
    waited = 0;
    while (u_dut.u_recovery.o_discard_count != 4) begin
      step();
      if (++waited > 2000) fail("discard slots not all taken");
    end
    install(170, 2, 1, 0, 1, 0, 0);
    late_every_port = 4;
    late_early_port = 4;
    // A forced sweep takes each lane every 8 cycles. The headers start at a
    // fixed phase of the sweep interval, so that no sweep falls in the cycles
    // in which the last headers before the port closes are selected.
    while (u_dut.u_recovery.interval_r != '0) step();
    for (int index = 0; index < 12; index++) begin
      send(make_req(170, 0, 0, KIND_CONTRIB, 50, 4 * V));
      send(make_req(170, 1, 1, KIND_CONTRIB, 50, 4 * V + 1));
    end
    step(400);
    $display("late queue of port 4 reached %0d of bound %0d", max_late_level, LATE_BOUND);
    if (max_late_level != LATE_BOUND) fail("late queue not driven to its bound");
    if (send_q[4*V].size() + send_q[4*V+1].size() == 0) fail("port 4 took every header");
    late_every_port = -1;
    late_early_port = -1;
    for (int index = 0; index < 4; index++) landing[index][0][1] = '0;
    drain(20000);

    // Parents' results held while their partials are sent up
    hold_results = 1;
    for (int index = 0; index < 16; index++) begin
      install(180 + index, 1, 0, 0, 1, 0, 1);
      send_chunk(180 + index, 0);
      groups[180+index].next_seq = 1;
    end
    waited = 0;
    while (result_q.size() != 16) begin
      step();
      if (++waited > 5000) fail("partials not sent up");
    end

    // Multicasts fill the room that issue leaves, and the first finals fill
    // the rest of the multicast queue, which then holds every final event
    job_ready_pct = 0;
    for (int index = 0; index < 8; index++) install(200 + index, 1, 1, 0, 1, 0, 4);
    waited = 0;
    while (u_dut.job_count[1] < JOB_QUEUE_DEPTH - ISSUE_FREE) begin
      pump_groups();
      step();
      if (++waited > 5000) begin
        $display("job queues %0d %0d, start queue %0d %0d", u_dut.job_count[0], u_dut.job_count[1],
                 u_dut.u_admission.res_start_count[0], u_dut.u_admission.res_start_count[1]);
        fail("multicast queue never filled");
      end
    end

    // The first six results fill the multicast queue from port 3, and every
    // later one arrives on port 4
    results = result_q;
    foreach (results[index]) begin
      kin_adm_req_t req = results[index];
      req.port = PORT_W'(index < 6 ? 3 : 4);
      req.vc   = 1'b1;
      send(req);
      if (index == 5) begin
        waited = 0;
        while (u_dut.job_count[1] != JOB_QUEUE_DEPTH) begin
          step();
          if (++waited > 2000) fail("multicast queue never filled");
        end
      end
    end
    result_q    = {};
    result_q_at = {};
    hold_results = 0;
    step(400);
    $display("final queue of port 4 reached %0d of bound %0d", max_final_level, FINAL_BOUND);
    if (max_final_level != FINAL_BOUND) fail("final queue not driven to its bound");
    if (send_q[4*V+1].size() == 0) fail("port 4 took every result");
    job_ready_pct = 100;
    run_until_delivered(40000);
  endtask

  // With the job queues blocked and every chunk on lane 0, the chunks past
  // issue take the job room, the reduction is held before they can exceed
  // it, and their result starts, 300 cycles later, enter the lane at once.
  task automatic test_start_bound();
    int unsigned started;
    ack_pct = 0;
    for (int index = 0; index < 48; index++) begin
      install(200 + index, 1 + index % 3, 1, index * 8, 1, 0, 8);
    end
    job_ready_pct   = 0;
    issue_lane      = 0;
    start_delay_min = 300;
    started         = n_started;
    for (int index = 0; index < 6000; index++) begin
      pump_groups();
      step();
    end
    $display("chunks past issue reached %0d, job places %0d %0d, longest result start wait %0d",
             max_past_issue, u_dut.job_places[0], u_dut.job_places[1], max_start_wait);
    if (max_past_issue > JOB_QUEUE_DEPTH) fail("more chunks past issue than job room");
    if (max_past_issue < JOB_QUEUE_DEPTH - ISSUE_FREE) fail("chunks past issue held below the job room");
    if (u_dut.job_places[0] + u_dut.job_places[1] != n_started - started)
      fail("a result start left no job or more than one");
    if (max_start_wait > START_WAIT_BOUND) fail("a result start waited for the job queues");
    job_ready_pct   = 100;
    issue_lane      = -1;
    start_delay_min = 8;
    ack_pct         = 100;
    run_until_delivered(200000);
  endtask

  // Retransmissions of a retained result are replayed only while half the
  // multicast queue is free
  task automatic test_replay_half();
    int unsigned waited;
    int unsigned replays_before;
    ack_pct = 0;
    install(210, 2, 1, 0, 1, 0, 1);
    run_until_delivered(20000);
    if (resolved[210*8].state != M_FINAL) fail("result not retained");

    // Ten of the sixteen multicast places taken, which leaves room for a
    // replay only under a weaker rule
    job_ready_pct = 0;
    for (int index = 0; index < 3; index++) install(211 + index, 1, 1, 0, 1, 0, 4);
    waited = 0;
    while (u_dut.job_places[1] < 10) begin
      pump_groups();
      step();
      if (++waited > 5000) fail("multicasts never took 10 places");
    end
    replays_before = n_replay_jobs;
    for (int index = 0; index < 4; index++) begin
      for (int child = 0; child < 2; child++) begin
        send(make_req(210, 0, child, KIND_CONTRIB, groups[210].count[0], stream_of(child, KIND_CONTRIB)));
      end
      step(20);
    end
    step(40);
    if (n_replay_jobs != replays_before) fail("replay queued with less than half the queue free");

    // With every multicast done the same retransmission is replayed
    job_ready_pct = 100;
    waited = 0;
    while (u_dut.job_places[1] != 0) begin
      step();
      if (++waited > 5000) fail("multicast queue never drained");
    end
    send(make_req(210, 0, 1, KIND_CONTRIB, groups[210].count[0], stream_of(1, KIND_CONTRIB)));
    step(40);
    if (n_replay_jobs == replays_before) fail("replay not queued with the queue empty");
    ack_pct = 100;
    run_until_delivered(40000);
  endtask

  // Multicasts that the replicator takes and holds without a done keep their
  // places for the half-free rule, yet hold back neither a send-up nor an
  // acknowledgement up
  function automatic int unsigned held_jobs(input int unsigned lane);
    int unsigned held = 0;
    foreach (rep_q[index]) held += (rep_q[index].lane == lane);
    return held;
  endfunction

  function automatic bit job_taken(input kin_job_e kind, input int unsigned entry);
    foreach (jobs_seen[index]) begin
      if (jobs_seen[index].kind == kind && jobs_seen[index].entry == ENTRY_W'(entry)) return 1;
    end
    return 0;
  endfunction

  // Group 210's result retained, then the replicator holding multicasts of
  // the given number of four-chunk groups until it holds the given count
  task automatic retain_and_hold(input int unsigned hold_groups, input int unsigned held,
                                 input string never_held);
    int unsigned waited;
    ack_pct = 0;
    install(210, 2, 1, 0, 1, 0, 1);
    run_until_delivered(20000);
    if (resolved[210*8].state != M_FINAL) fail("result not retained");

    hold_done[1] = 1;
    for (int index = 0; index < hold_groups; index++) install(211 + index, 1, 1, 0, 1, 0, 4);
    waited = 0;
    while (held_jobs(1) < held) begin
      pump_groups();
      step();
      if (++waited > 5000) fail(never_held);
    end
  endtask

  task automatic test_jobs_held();
    int unsigned waited;
    int unsigned replays_before;
    retain_and_hold(4, JOB_SENT_DEPTH, "replicator never held a full table of multicasts");
    if (u_dut.job_places[1] < JOB_SENT_DEPTH) fail("held multicasts without their places");

    // No replay while the held jobs take more than half the places
    replays_before = n_replay_jobs;
    for (int child = 0; child < 2; child++) begin
      send(make_req(210, 0, child, KIND_CONTRIB, groups[210].count[0], stream_of(child, KIND_CONTRIB)));
      step(20);
    end
    step(40);
    if (n_replay_jobs != replays_before) fail("replay queued while the replicator held 16 multicasts");

    // The send-up of a non-root chunk follows its result start at once
    install(216, 2, 0, 0, 1, 0, 1);
    waited = 0;
    while (!res_start_at.exists(216 * 8)) begin
      pump_groups();
      step();
      if (++waited > 5000) fail("non-root chunk never started its result");
    end
    waited = 0;
    while (!job_taken(JOB_UP, 216 * 8)) begin
      step();
      if (++waited > 40) fail("send-up held back by multicasts waiting in the replicator");
    end

    // The parent's result becomes final and is acknowledged up
    waited = 0;
    while (!job_taken(JOB_ACK_UP, 216 * 8)) begin
      step();
      if (++waited > 400) fail("acknowledgement up held back by multicasts waiting in the replicator");
    end

    hold_done[1] = 0;
    ack_pct = 100;
    run_until_delivered(40000);
  endtask

  // The replicator holds eight multicasts, which leaves exactly half the result
  // job places free, while first contributions charge chunks on lane 0 every
  // cycle. A granted charge takes no place, so every retransmission of a
  // retained result on lane 0 is replayed while the charges flow. The
  // retransmissions are 50 cycles apart, so each replay is done before the
  // next one asks.
  localparam int FLOW_GROUPS = 160;
  localparam int FLOW_ASKS = 12;

  task automatic test_charge_places();
    int unsigned waited;
    int unsigned replays_before;
    int unsigned charges_before;
    int unsigned asks = 0;
    retain_and_hold(2, 8, "replicator never held eight multicasts");
    step(40);
    if (u_dut.job_places[1] != 8)
      fail($sformatf("%0d multicast places taken, 8 expected", u_dut.job_places[1]));

    // One contribution for each even chunk of the flow's eight-child groups,
    // from children 2 to 7, so that no chunk completes
    for (int index = 0; index < FLOW_GROUPS; index++) install(500 + index, 8, 1, 0, 1, 0, 0);
    charges_before = n_charges;
    replays_before = n_replay_jobs;
    for (int index = 0; index < FLOW_GROUPS; index++) begin
      for (int seq = 0; seq < 8; seq += 2) begin
        int unsigned child = 2 + (index * 4 + seq / 2) % 6;
        send(make_req(500 + index, seq, child, KIND_CONTRIB, 64, stream_of(child, KIND_CONTRIB)));
      end
    end
    step(20);
    for (int index = 0; index < FLOW_ASKS; index++) begin
      send(make_req(210, 0, index % 2, KIND_CONTRIB, groups[210].count[0],
                    stream_of(index % 2, KIND_CONTRIB)));
      asks++;
      step(50);
      if (n_charges - charges_before >= FLOW_GROUPS * 4 - 8) fail("charges ended before the last ask");
    end
    $display("%0d of %0d retransmissions replayed while %0d first contributions were charged",
             n_replay_jobs - replays_before, asks, n_charges - charges_before);
    if (n_replay_jobs - replays_before != asks)
      fail("retransmissions not replayed while first contributions were charged");

    hold_done[1] = 0;
    ack_pct = 100;
    drain(20000);
  endtask

  // The last contribution of a timed-out chunk is offered as the sweep reaches
  // its entry. Idle sweeps wait for discard reservations, so the gap between
  // the two varies. Sixteen chunks are tried, each offered zero to three
  // cycles after the sweep's index reaches its entry. Where the sweep is
  // decided within three cycles of the contribution, the completion is still
  // in flight and the sweep must leave the chunk to issue. A chunk whose
  // sweep comes first times out and is not expected to deliver.
  task automatic test_sweep_complete();
    int unsigned waited;
    int unsigned races = 0;
    int unsigned early = 0;
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned group = 250 + 10 * attempt;
      install(group, 2, 1, 0, 1, 1, 1);
      groups[group].chunks   = 0;
      groups[group].count[0] = 16;
      send(make_req(group, 0, 0, KIND_CONTRIB, 16, stream_of(0, KIND_CONTRIB)));
    end
    step(20);

    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned group = 250 + 10 * attempt;
      int unsigned entry = group * 8;
      int unsigned timeouts_before;
      int          header_at = -1;
      int          sweep_at = -1;
      bit          swept_first = 0;
      waited = 0;
      while (!(tb_now() - resolved[entry].start > 1 &&
               u_dut.u_recovery.sweep_index_r[0] == kin_track_pkg::HALF_W'(entry >> 1))) begin
        step();
        if (++waited > 40000) fail("sweep never reached the timed-out entry");
      end
      timeouts_before = n_timeouts;
      for (int index = 0; index < 12 + attempt % 4; index++) begin
        if (index == attempt % 4) send(make_req(group, 0, 1, KIND_CONTRIB, 16, stream_of(1, KIND_CONTRIB)));
        step();
        if (op_hist[0][0].valid && op_hist[0][0].entry == ENTRY_W'(entry)) begin
          if (op_hist[0][0].op == int'(LOP_PORT)) begin
            header_at  = int'(cycle);
            swept_first = u_dut.u_recovery.sweep_index_r[0] != kin_track_pkg::HALF_W'(entry >> 1);
          end
          if (op_hist[0][0].op == int'(kin_track_pkg::LOP_SWEEP) && sweep_at < 0) sweep_at = int'(cycle);
        end
      end
      step(20);
      if (header_at >= 0 && sweep_at - header_at >= 1 && sweep_at - header_at <= 3) begin
        races++;
        if (n_timeouts != timeouts_before)
          fail($sformatf("group %0d: sweep timed out a chunk whose completion was in flight", group));
      end
      // A sweep ahead of the contribution times the chunk out, which is right
      if (swept_first) begin
        early++;
      end else begin
        groups[group].chunks   = 1;
        groups[group].next_seq = 1;
      end
    end
    $display("%0d of 16 sweeps were decided while the completion was in flight, %0d before it",
             races, early);
    if (races == 0) fail("no sweep met a completion in flight");
    run_until_delivered(20000);
  endtask

  // Copies of both contributions keep the entry of a completed chunk in flight
  // until its result starts, so every decision on it comes from the decided
  // word of an older operation, none from the tracker RAM
  task automatic test_complete_chain();
    install(330, 2, 1, 0, 1, 0, 1);
    groups[330].chunks = 0;
    send_chunk(330, 0);
    groups[330].next_seq = 1;
    for (int copy = 0; copy < 40; copy++) begin
      for (int child = 0; child < 2; child++) begin
        send(make_req(330, 0, child, KIND_CONTRIB, groups[330].count[0], stream_of(child, KIND_CONTRIB)));
      end
    end
    run_until_delivered(20000);
    groups[330].chunks = 1;
  endtask

  // One-child groups whose child sends chunk s + 4 and the acknowledgement of
  // s together, with slow result frees
  task automatic test_free_reuse();
    free_ready_pct = 10;
    free_delay_max = 200;
    for (int index = 0; index < 8; index++) install(220 + index, 1, 1, index, 1, 0, 40);
    run_until_delivered(200000);
    free_ready_pct = 80;
    free_delay_max = 8;
  endtask

  // A full result free queue holds the release of chunk s - 4 while chunk s
  // completes. The children then send chunk s + 4, which must find its entry
  // released.
  task automatic test_release_order();
    int unsigned waited;
    strict_window = 1;
    for (int index = 0; index < 9; index++) install(230 + index, 1, 1, 0, 1, 0, 1);
    install(245, 2, 1, 0, 1, 0, 12);
    groups[245].chunks = 0;

    // One free waits in the bank port and eight in the queue
    free_ready_pct = 0;
    for (int index = 0; index < 9; index++) begin
      send_chunk(230 + index, 0);
      groups[230+index].next_seq = 1;
    end
    waited = 0;
    while (u_dut.free_count != 8) begin
      step();
      if (++waited > 5000) fail("result free queue never filled");
    end

    ack_pct = 0;
    groups[245].chunks = 12;
    for (int index = 0; index < 3000; index++) begin
      pump_groups();
      step();
    end
    $display("%0d candidates waited for the release of the chunk four behind", n_release_wait);
    if (n_release_wait == 0) fail("no chunk completed while its release waited");
    free_ready_pct = 80;
    ack_pct = 100;
    run_until_delivered(40000);
    strict_window = 0;
  endtask


  // ===========================================================================
  // Chunk charges, returns and notices
  // ===========================================================================
  function automatic int unsigned reason_count(input kin_drop_e reason);
    return n_reason[reason];
  endfunction

  function automatic bit returned(input int unsigned group, input bit [31:0] missing,
                                  input int unsigned beats);
    foreach (returns_seen[index]) begin
      if (returns_seen[index].group == GROUP_W'(group) &&
          returns_seen[index].missing == missing && returns_seen[index].beats == BEATS_W'(beats))
        return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned returns_of(input int unsigned group);
    int unsigned count = 0;
    foreach (returns_seen[index]) count += (returns_seen[index].group == GROUP_W'(group));
    return count;
  endfunction

  task automatic wait_answers(input int unsigned limit = 2000);
    int unsigned waited = 0;
    forever begin
      bit busy_any = 0;
      for (int stream = 0; stream < S; stream++)
        busy_any |= (send_q[stream].size() != 0) || (expect_q[stream].size() != 0);
      if (!busy_any) break;
      step();
      if (++waited > limit) fail("decisions never came");
    end
    step(10);
  endtask

  // The first admitted contribution charges the whole chunk, later ones and
  // followers of an open charge charge nothing, and a refused charge refuses
  // its followers with a notice each
  task automatic test_charge();
    int unsigned charges;
    int unsigned followers;
    int unsigned none;
    int unsigned no_space;
    int unsigned notices;
    int unsigned counts;
    retransmit_no_space = 0;
    ack_pct = 0;
    install(400, 10, 1, 0, 1, 0, 0);

    // Two first headers of one entry in one cycle, charge granted
    charges = n_charges;
    followers = n_followers;
    none = reason_count(DROP_NONE);
    send(make_req(400, 0, 0, KIND_CONTRIB, 200, stream_of(0, KIND_CONTRIB)));
    send(make_req(400, 0, 1, KIND_CONTRIB, 200, stream_of(1, KIND_CONTRIB)));
    wait_answers();
    if (n_charges - charges != 1) fail($sformatf("one cycle: %0d charges", n_charges - charges));
    if (n_followers == followers) fail("one cycle: second header did not follow the charge");
    if (reason_count(DROP_NONE) - none != 2) fail("one cycle: both headers not admitted");
    // Later contributions charge nothing
    for (int child = 2; child < 10; child++)
      send(make_req(400, 0, child, KIND_CONTRIB, 200, stream_of(child, KIND_CONTRIB)));
    wait_answers();
    if (n_charges - charges != 1) fail("later contributions charged the chunk again");

    // Two first headers of one entry in consecutive cycles, charge granted
    charges = n_charges;
    followers = n_followers;
    send(make_req(400, 1, 2, KIND_CONTRIB, 64, stream_of(2, KIND_CONTRIB)));
    step();
    send(make_req(400, 1, 3, KIND_CONTRIB, 64, stream_of(3, KIND_CONTRIB)));
    wait_answers();
    if (n_charges - charges != 1) fail($sformatf("consecutive: %0d charges", n_charges - charges));
    if (n_followers == followers) fail("consecutive: second header did not follow the charge");

    // Refused charge: the follower is refused with it and both get a notice
    charge_ok_pct = 0;
    charges = n_charges;
    followers = n_followers;
    no_space = reason_count(DROP_NO_SPACE);
    notices = n_notices;
    send(make_req(400, 2, 4, KIND_CONTRIB, 64, stream_of(4, KIND_CONTRIB)));
    send(make_req(400, 2, 5, KIND_CONTRIB, 64, stream_of(5, KIND_CONTRIB)));
    step();
    send(make_req(400, 2, 6, KIND_CONTRIB, 64, stream_of(6, KIND_CONTRIB)));
    wait_answers();
    if (n_charges - charges != 1) fail($sformatf("refused: %0d charges", n_charges - charges));
    if (n_followers - followers != 2) fail("refused: headers did not follow the charge");
    if (reason_count(DROP_NO_SPACE) - no_space != 3) fail("refused: followers not refused");
    if (n_notices - notices != 3) fail("refused: notices missing");
    if (resolved[400*8+2].stored != 0 || resolved[400*8+2].count_valid ||
        (resolved[400*8+2].seen & 32'h70) != 32'h70)
      fail("refused: entry not left collecting with nothing stored and the children seen");
    // The next contribution asks for the charge again
    charge_ok_pct = 100;
    charges = n_charges;
    send(make_req(400, 2, 5, KIND_CONTRIB, 64, stream_of(5, KIND_CONTRIB)));
    wait_answers();
    if (n_charges - charges != 1 || resolved[400*8+2].stored != 32'h20) fail("charge not asked again");

    // A count change after the charge is dropped, as a follower and later
    counts = reason_count(DROP_COUNT);
    charges = n_charges;
    send(make_req(400, 3, 0, KIND_CONTRIB, 64, stream_of(0, KIND_CONTRIB)));
    send(make_req(400, 3, 1, KIND_CONTRIB, 32, stream_of(1, KIND_CONTRIB)));
    wait_answers();
    send(make_req(400, 3, 2, KIND_CONTRIB, 128, stream_of(2, KIND_CONTRIB)));
    wait_answers();
    if (reason_count(DROP_COUNT) - counts != 2) fail("count change after the charge not dropped");
    if (n_charges - charges != 1) fail("count change charged again");
    charge_ok_pct = 100;
    retransmit_no_space = 1;
    ack_pct = 100;
  endtask

  // Decisions on one entry at lane 0's decision stage, and the cycles in which
  // its refused charges were answered
  typedef struct {
    int unsigned cycle;
    int unsigned child;
    bit          charge;
    bit          follow;
    bit          on_follower;
  } decision_t;

  decision_t   decisions     [$];
  int unsigned refusals      [$];
  int unsigned watch_entry = 0;
  bit          watching = 0;

  always @(posedge clk) begin
    if (rst_n && watching) begin
      if (u_dut.u_tracker.g_lane[0].u_lane.valid_r[4] &&
          u_dut.u_tracker.g_lane[0].u_lane.op_r[4].op == LOP_PORT &&
          u_dut.u_tracker.g_lane[0].u_lane.op_r[4].entry == ENTRY_W'(watch_entry)) begin
        decision_t got;
        got.cycle = cycle;
        got.child = u_dut.u_tracker.g_lane[0].u_lane.op_r[4].req.child;
        got.charge = u_dut.u_tracker.g_lane[0].u_lane.o_charge_valid;
        got.follow = u_dut.u_tracker.g_lane[0].u_lane.follow;
        got.on_follower =
            (u_dut.u_tracker.g_lane[0].u_lane.hit_near_r && u_dut.u_tracker.g_lane[0].u_lane.follow_r[5]) ||
            (u_dut.u_tracker.g_lane[0].u_lane.hit_far_r && u_dut.u_tracker.g_lane[0].u_lane.follow_r[6]) ||
            (u_dut.u_tracker.g_lane[0].u_lane.hit_last_r && u_dut.u_tracker.g_lane[0].u_lane.follow_r[7]);
        decisions.push_back(got);
      end
      if (u_dut.u_tracker.g_lane[0].u_lane.refused_now &&
          u_dut.u_tracker.g_lane[0].u_lane.op_r[7].entry == ENTRY_W'(watch_entry))
        refusals.push_back(cycle);
    end
  end

  // A refused charge leaves its entry collecting with nothing stored and no
  // count. Contributions decided within three cycles of the charge follow it
  // and are refused, and a contribution decided later charges the chunk
  // afresh, also when it is decided on the word of a follower still in flight.
  // Each round sends four contributions of one entry at once and a fifth and
  // sixth up to seven cycles later, or up to three cycles after the first
  // decision, which spaces the later decisions from three to about ten cycles
  // after the refused charge. The selection of the streams shifts
  // them by a cycle or two from round to round, so the rounds are run twice.
  task automatic test_follow_refused();
    int unsigned group;
    int unsigned seq;
    int unsigned gaps_seen[int];
    int unsigned no_space;
    int unsigned notices;
    int unsigned charges;
    int unsigned answers;
    int unsigned waited;
    retransmit_no_space = 0;
    ack_pct = 0;
    for (int index = 0; index < 6; index++) install(470 + 2 * index, 8, 1, 0, 1, 0, 0);
    watching = 1;
    for (int round = 0; round < 24; round++) begin
      bit [31:0] expected;
      int unsigned first;
      int unsigned refused;
      bit          fresh;
      group = 470 + 2 * (round / 4);
      seq = 2 * (round % 4);
      watch_entry = group * 8 + seq;
      decisions = {};
      refusals = {};
      no_space = reason_count(DROP_NO_SPACE);
      notices = n_notices;
      charges = n_charges;
      answers = n_rsp;
      refuse_charges = 1;
      for (int child = 0; child < 4; child++)
        send(make_req(group, seq, child, KIND_CONTRIB, 96, stream_of(child, KIND_CONTRIB)));
      if (round % 12 < 8) begin
        step(round % 12);
      end else begin
        waited = 0;
        while (decisions.size() == 0) begin
          step();
          if (++waited > 200) fail($sformatf("round %0d: no decision on the entry", round));
        end
        step(round % 12 - 8);
      end
      for (int child = 4; child < 6; child++)
        send(make_req(group, seq, child, KIND_CONTRIB, 96, stream_of(child, KIND_CONTRIB)));
      // Every decision answered, and any notice queued
      waited = 0;
      while (n_rsp - answers != 6) begin
        step();
        if (++waited > 2000) fail($sformatf("round %0d: decisions never came", round));
      end
      step(10);
      if (debug) begin
        foreach (decisions[index])
          $display("round %0d: child %0d decided at %0d charge %0d follow %0d on a follower's word %0d",
                   round, decisions[index].child, decisions[index].cycle, decisions[index].charge,
                   decisions[index].follow, decisions[index].on_follower);
      end
      if (refuse_charges != 0) fail($sformatf("round %0d: no charge to refuse", round));
      if (decisions.size() != 6)
        fail($sformatf("round %0d: %0d decisions on the entry", round, decisions.size()));
      if (!decisions[0].charge) fail($sformatf("round %0d: first contribution did not charge", round));
      first = decisions[0].cycle;
      if (refusals.size() != 1 || refusals[0] != first + 3)
        fail($sformatf("round %0d: charge of cycle %0d not refused three cycles later", round, first));

      // Followers of the refused charge, then a fresh charge and its followers
      expected = 0;
      refused = 1;
      fresh = 0;
      for (int index = 1; index < decisions.size(); index++) begin
        int unsigned gap = decisions[index].cycle - first;
        if (gap <= 3) begin
          if (!decisions[index].follow || decisions[index].charge)
            fail($sformatf("round %0d: child %0d decided %0d cycles after the charge did not follow it",
                           round, decisions[index].child, gap));
          refused++;
        end else if (!fresh) begin
          if (!decisions[index].charge || decisions[index].follow)
            fail($sformatf("round %0d: child %0d decided %0d cycles after the refused charge saw %s",
                           round, decisions[index].child, gap,
                           decisions[index].follow ? "an open charge" : "a charged entry"));
          if (decisions[index].on_follower) gaps_seen[gap] = 1;
          fresh = 1;
          expected |= 32'd1 << decisions[index].child;
        end else begin
          expected |= 32'd1 << decisions[index].child;
        end
      end
      if (!fresh) fail($sformatf("round %0d: no contribution decided after the refusal", round));
      if (n_charges - charges != 2) fail($sformatf("round %0d: %0d charges", round, n_charges - charges));
      if (reason_count(DROP_NO_SPACE) - no_space != refused)
        fail($sformatf("round %0d: %0d refused, %0d dropped for space", round, refused,
                       reason_count(DROP_NO_SPACE) - no_space));
      if (n_notices - notices != refused) fail($sformatf("round %0d: notices missing", round));
      if (resolved[watch_entry].stored != expected || !resolved[watch_entry].count_valid ||
          resolved[watch_entry].seen != 32'h3f)
        fail($sformatf("round %0d: entry stored %h seen %h, expected stored %h", round,
                       resolved[watch_entry].stored, resolved[watch_entry].seen, expected));
    end
    watching = 0;

    // A fresh charge decided four, five and six cycles after the refused one,
    // each on the word of a follower still in flight
    for (int gap = 4; gap <= 6; gap++) begin
      if (!gaps_seen.exists(gap))
        fail($sformatf("no fresh charge decided %0d cycles after a refused one on a follower's word",
                       gap));
    end
    retransmit_no_space = 1;
    ack_pct = 100;
  endtask

  // A contribution dropped for space gets a notice, unless the multicast
  // queue has less than half its places free
  task automatic test_notice();
    int unsigned waited;
    int unsigned notices;
    retransmit_no_space = 0;
    ack_pct = 0;
    install(410, 4, 1, 0, 1, 0, 0);
    charge_ok_pct = 0;
    notices = n_notices;
    send(make_req(410, 0, 2, KIND_CONTRIB, 64, stream_of(2, KIND_CONTRIB)));
    wait_answers();
    if (n_notices - notices != 1) fail("no notice for a refused contribution");
    if (notices_seen[$].child != CHILD_W'(2) || notices_seen[$].seq != 0 ||
        notices_seen[$].entry != ENTRY_W'(410 * 8))
      fail("notice fields");
    waited = 0;
    while (!job_taken(JOB_RETRY, 410 * 8)) begin
      step();
      if (++waited > 200) fail("notice never reached the replicator");
    end

    // Twelve of the sixteen multicast places taken
    charge_ok_pct = 100;
    job_ready_pct = 0;
    for (int index = 0; index < 3; index++) install(411 + index, 1, 1, 0, 1, 0, 4);
    waited = 0;
    while (u_dut.job_places[1] < 12) begin
      pump_groups();
      step();
      if (++waited > 5000) fail("multicasts never took 12 places");
    end
    charge_ok_pct = 0;
    notices = n_notices;
    send(make_req(410, 0, 3, KIND_CONTRIB, 64, stream_of(3, KIND_CONTRIB)));
    wait_answers();
    if (n_notices != notices) fail("notice queued with less than half the job places free");
    if (reason_count(DROP_NO_SPACE) == 0) fail("no refusal seen");
    charge_ok_pct = 100;
    job_ready_pct = 100;
    retransmit_no_space = 1;
    ack_pct = 100;
    run_until_delivered(40000);
  endtask

  // A notice from the parent marks the partial, and the resend is queued only
  // after the delay, and not at all once the parent's result has landed
  task automatic test_parent_notice();
    int unsigned waited;
    int unsigned taken_at;
    int unsigned entry;
    int unsigned group = 420;
    int unsigned none;
    int unsigned duplicates;
    int unsigned unexpected;
    kin_adm_req_t notice;
    resend_delay = RESEND_DELAY_W'(5);
    hold_results = 1;
    install(group, 2, 0, 0, 1, 0, 0);
    groups[group].chunks = 0;
    send_chunk(group, 0);
    entry = group * 8;
    waited = 0;
    while (resolved[entry].state != M_PARTIAL || rep_q.size() != 0) begin
      step();
      if (++waited > 5000) fail("partial never sent up");
    end
    if (resend_job_at.exists(entry)) resend_job_at.delete(entry);

    // Taken once, then a duplicate while marked, unexpected elsewhere and at a root
    none = reason_count(DROP_NONE);
    duplicates = reason_count(DROP_DUPLICATE);
    unexpected = reason_count(DROP_UNEXPECTED);
    notice = make_req(group, 0, ctx_table[group].parent_child, KIND_RETRY, 0, 1);
    send(notice);
    step();
    send(notice);
    send(make_req(group, 1, ctx_table[group].parent_child, KIND_RETRY, 0, 3));
    wait_answers();
    if (reason_count(DROP_NONE) - none != 1) fail("notice not taken");
    if (reason_count(DROP_DUPLICATE) - duplicates != 1) fail("second notice not a duplicate");
    if (reason_count(DROP_UNEXPECTED) - unexpected != 1) fail("notice to a collecting entry not unexpected");
    if (!mark_at.exists(entry)) fail("partial not marked");
    taken_at = mark_at[entry];
    waited = 0;
    while (!resend_job_at.exists(entry)) begin
      step();
      if (++waited > 2000) fail("marked partial never resent");
    end
    $display("resend queued %0d cycles after the notice, delay %0d", resend_job_at[entry] - taken_at,
             resend_delay * 16);
    if (resend_job_at[entry] - taken_at < resend_delay * 16) fail("resend before its delay");
    if (resend_job_at[entry] - taken_at > resend_delay * 16 + 40) fail("resend long after its delay");

    // The parent's result lands during the delay: no resend
    resend_job_at.delete(entry);
    result_q = {};
    result_q_at = {};
    send(notice);
    wait_answers();
    if (!resolved[entry].marked) fail("partial not marked again");
    hold_results = 0;
    send(make_req(group, 0, ctx_table[group].parent_child, KIND_RESULT,
                  groups[group].count[0], 1));
    waited = 0;
    while (resolved[entry].state != M_FINAL) begin
      step();
      if (++waited > 2000) fail("parent's result never became final");
    end
    step(resend_delay * 16 + 60);
    if (resend_job_at.exists(entry)) fail("resend queued after the parent's result");
    if (resolved[entry].marked) fail("mark not cleared after its delay");
    resend_delay = RESEND_DELAY_W'(2);
    groups[group].chunks = 1;
    groups[group].next_seq = 1;
    groups[group].final_seen[0] = 1;
    groups[group].delivered = 1;
    drain(20000);
  endtask

  // A late error on a parent's result discards the chunk, which returns
  // nothing that it charged, and the children's retransmissions repair it
  task automatic test_late_result();
    int unsigned waited;
    int unsigned group = 430;
    int unsigned entry = group * 8;
    int unsigned returns_before;
    install(group, 2, 0, 0, 1, 0, 0);
    groups[group].chunks = 0;
    late_results = 1;
    send_chunk(group, 0);
    waited = 0;
    while (resolved[entry].state != M_DISCARD) begin
      step();
      if (++waited > 5000) fail("parent's result never failed late");
    end
    late_results = 0;
    returns_before = returns_of(group);
    waited = 0;
    while (resolved[entry].state != M_COLLECT) begin
      step();
      if (++waited > 5000) fail("discard never ended");
    end
    step(20);
    if (!returned(group, 0, count_to_beats(COUNT_W'(groups[group].count[0]), 3'(DT_FP32))))
      fail("late error on a parent's result: return of nothing unwritten not seen");
    result_q = {};
    result_q_at = {};
    groups[group].chunks = 1;
    send_chunk(group, 0);
    groups[group].next_seq = 1;
    run_until_delivered(20000);
  endtask

  // Chunk control is reset in mid-traffic, and a request waits for the first
  // cycle out of reset
  task automatic test_reset();
    for (int index = 0; index < 6; index++) install(440 + index, 1 + index, index % 2, index, 1, 0, 40);
    charge_ok_pct = 80;
    for (int index = 0; index < 700; index++) begin
      pump_groups();
      step();
    end
    reset_request = 1;
    while (reset_request) step();
    step(20);
    if (n_resets != 1) fail("reset not applied");
    charge_ok_pct = 90;
    for (int index = 0; index < 4; index++) install(450 + index, 3 + index, index % 2, 100, 2, 0, 12);
    run_until_delivered(60000);
    charge_ok_pct = 100;
  endtask

  // ===========================================================================
  // Cover points of the test plan
  // ===========================================================================
  // A result free of the entry queued or sent to its bank
  function automatic bit free_pending(input logic [ENTRY_W-1:0] entry);
    for (int slot = 0; slot < kin_track_pkg::FREE_DEPTH; slot++) begin
      if ((u_dut.u_tracker.queue_pend_valid[slot] && u_dut.u_tracker.queue_pend_entry[slot] == entry) ||
          (u_dut.u_tracker.sent_valid_r[slot] && u_dut.u_tracker.sent_entry_r[slot] == entry))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < $size(u_dut.u_tracker.hold_valid_r); slot++) begin
        cover_free_hold += u_dut.u_tracker.hold_valid_r[slot] && free_pending(u_dut.u_tracker.hold_r[slot].entry);
      end
      if (u_dut.u_recovery.o_discard_count == kin_track_pkg::DISCARD_DEPTH) begin
        cover_timeout_full[0] += u_dut.u_tracker.g_lane[0].u_lane.o_timeout;
        cover_timeout_full[1] += u_dut.u_tracker.g_lane[1].u_lane.o_timeout;
      end
      for (int port = 0; port < P; port++) begin
        cover_late_bound  += (u_dut.u_admission.late_count[port] == LATE_BOUND);
        cover_final_bound += (u_dut.u_admission.final_count[port] == FINAL_BOUND);
      end
      for (int lane = 0; lane < 2; lane++) begin
        cover_replay_queued += u_dut.u_tracker.lane_job_valid[lane][1] &&
            (u_dut.u_tracker.lane_job[lane][1].kind == JOB_REPLAY);
        cover_free_hold     += u_dut.u_tracker.lane_cand_valid[lane] &&
            free_pending(u_dut.u_tracker.lane_cand[lane].entry);
        cover_release_wait  += u_dut.u_tracker.cand_release[lane];
      end
    end
  end

  final begin
    $display("COVER track_timeout_full_lane0 %0d", cover_timeout_full[0]);
    $display("COVER track_timeout_full_lane1 %0d", cover_timeout_full[1]);
    $display("COVER track_late_queue_bound %0d", cover_late_bound);
    $display("COVER track_final_queue_bound %0d", cover_final_bound);
    $display("COVER track_issue_held %0d", n_issue_hold);
    $display("COVER track_replay_over_half %0d", cover_replay_half);
    $display("COVER track_replay_queued %0d", cover_replay_queued);
    $display("COVER track_free_hold %0d", cover_free_hold);
    $display("COVER track_release_wait %0d", cover_release_wait);
  end

  // Each test runs in an initial block of its own, which keeps every
  // process of the compiled testbench to the size of one test
  bit tests_go = 0;
  bit tests_done = 0;

  initial begin
    wait (tests_go);
    if (test_name == "basic") begin
      test_basic();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "classes") begin
      test_classes();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "nonroot") begin
      test_nonroot();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "space") begin
      test_no_space();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "timeout") begin
      test_timeout();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "late") begin
      test_late();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "timeout_full") begin
      test_timeout_full(0);
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "timeout_full_odd") begin
      test_timeout_full(1);
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "timeout_wait") begin
      test_timeout_wait(0, 0);
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "timeout_wait_late") begin
      test_timeout_wait(1, 1);
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "timeout_wait_load") begin
      test_timeout_wait(1, 0, 1);
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "charge_places") begin
      test_charge_places();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "abort") begin
      test_abort();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "abort_stop") begin
      test_abort_stop();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "retire") begin
      test_retire();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "retire_empty") begin
      test_retire_empty();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "random") begin
      test_random(24);
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "queues") begin
      test_queues();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "event_bound") begin
      test_event_bound();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "start_bound") begin
      test_start_bound();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "replay_half") begin
      test_replay_half();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "jobs_held") begin
      test_jobs_held();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "sweep_complete") begin
      test_sweep_complete();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "complete_chain") begin
      test_complete_chain();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "free_reuse") begin
      test_free_reuse();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "release_order") begin
      test_release_order();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "charge") begin
      test_charge();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "follow_refused") begin
      test_follow_refused();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "notice") begin
      test_notice();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "parent_notice") begin
      test_parent_notice();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "late_result") begin
      test_late_result();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "reset") begin
      test_reset();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "all") begin
      test_classes();
      test_basic();
      test_nonroot();
      test_no_space();
      test_late();
      test_abort();
      test_retire();
      tests_done = 1;
    end
  end

  // ===========================================================================
  // Resends after an abort, under retransmissions, and the parent's child index
  // ===========================================================================
  int          resend_watch_group = -1;
  int unsigned resend_watch_ops = 0;
  int unsigned resend_watch_jobs = 0;

  always @(posedge clk) begin
    if (rst_n && resend_watch_group >= 0) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_dut.u_admission.o_op_valid[lane] &&
            u_dut.u_admission.o_op[lane].op == kin_track_pkg::LOP_RESEND &&
            u_dut.u_admission.o_op[lane].entry / 8 == resend_watch_group)
          resend_watch_ops++;
        if (u_dut.u_tracker.lane_job_valid[lane][0] &&
            u_dut.u_tracker.lane_job[lane][0].kind == JOB_RESEND &&
            u_dut.u_tracker.lane_job[lane][0].entry / 8 == resend_watch_group)
          resend_watch_jobs++;
      end
    end
  end

  // The invariants start again for a group installed anew
  task automatic forget_group(input int unsigned group);
    string keys[$];
    foreach (stored_once[key]) keys.push_back(key);
    foreach (released_once[key]) keys.push_back(key);
    foreach (keys[index]) begin
      int unsigned entry;
      if ($sscanf(keys[index], "%d/", entry) == 1 && entry / 8 == group) begin
        stored_once.delete(keys[index]);
        released_once.delete(keys[index]);
      end
    end
  endtask

  task automatic wait_partial_sent(input int unsigned entry);
    int unsigned waited = 0;
    while (resolved[entry].state != M_PARTIAL || rep_q.size() != 0) begin
      step();
      if (++waited > 5000) fail("partial never sent up");
    end
  endtask

  // A notice marks the partial, and the group is aborted during the resend
  // delay, then installed again with the same epoch and start, and its chunk
  // 0 sent up again. The old mark must not be offered or resent.
  task automatic test_resend_abort();
    int unsigned group = 470;
    int unsigned entry = group * 8;
    int unsigned taken_at;
    kin_adm_req_t notice;
    resend_delay = RESEND_DELAY_W'(40);
    hold_results = 1;
    install(group, 2, 0, 0, 1, 0, 0);
    groups[group].chunks = 0;
    send_chunk(group, 0);
    wait_partial_sent(entry);
    notice = make_req(group, 0, ctx_table[group].parent_child, KIND_RETRY, 0, 1);
    send(notice);
    wait_answers();
    if (!mark_at.exists(entry)) fail("partial not marked");
    taken_at = mark_at[entry];

    step(100);
    resend_watch_group = group;
    resend_watch_ops   = 0;
    resend_watch_jobs  = 0;
    group_command(GOP_ABORT, group);
    if (last_status != CST_OK) fail("abort status");
    ctx_table[group].state = GS_INVALID;
    forget_group(group);
    result_q = {};
    result_q_at = {};
    $display("abort done %0d cycles after the notice, delay %0d", cycle - taken_at, resend_delay * 16);
    if (cycle - taken_at >= resend_delay * 16) fail("abort ended after the resend delay");

    install(group, 2, 0, 0, 1, 0, 0);
    groups[group].chunks = 0;
    send_chunk(group, 0);
    wait_partial_sent(entry);
    while (cycle < taken_at + resend_delay * 16 + 200) step();
    $display("resend operations %0d and resend jobs %0d of group %0d since its abort", resend_watch_ops,
             resend_watch_jobs, group);
    if (resend_watch_ops != 0) fail("a mark taken before the abort was offered after it");
    if (resend_watch_jobs != 0) fail("a resend of an aborted group was queued");
    resend_watch_group = -1;

    hold_results = 0;
    resend_delay = RESEND_DELAY_W'(2);
    groups[group].chunks = 1;
    groups[group].next_seq = 1;
    drain(20000);
  endtask

  // Eight children retransmit chunk 0 once a cycle between them while its
  // partial is up. The parent answers every copy, and one answer must land.
  task automatic test_resend_spacing();
    int unsigned group = 471;
    int unsigned entry = group * 8;
    int unsigned started;
    int unsigned retransmissions = 0;
    int unsigned refused_before;
    hold_results = 1;
    install(group, 8, 0, 0, 1, 0, 0);
    groups[group].chunks = 0;
    send_chunk(group, 0);
    wait_partial_sent(entry);
    // Only the copies that the retransmissions bring are answered
    result_q = {};
    result_q_at = {};
    hold_results = 0;
    refused_before = n_result_refused;
    resend_watch_group = group;
    resend_watch_jobs = 0;
    started = cycle;
    while (resolved[entry].state == M_PARTIAL) begin
      int unsigned child = cycle % 8;
      int unsigned stream = stream_of(child, KIND_CONTRIB);
      if (send_q[stream].size() == 0) begin
        send(make_req(group, 0, child, KIND_CONTRIB, groups[group].count[0], stream));
        retransmissions++;
      end
      step();
      if (cycle - started > 6000) begin
        $display("%0d retransmissions, %0d resends, %0d parent's results refused", retransmissions,
                 resend_watch_jobs, n_result_refused - refused_before);
        fail("parent's result never taken while the children retransmit");
      end
    end
    $display("parent's result taken %0d cycles into the retransmissions: %0d retransmissions, %0d resends, %0d results refused",
             cycle - started, retransmissions, resend_watch_jobs, n_result_refused - refused_before);
    if (resend_watch_jobs == 0) fail("no resend for the retransmissions");
    resend_watch_group = -1;
    groups[group].chunks = 1;
    groups[group].next_seq = 1;
    drain(20000);
  endtask

  // A result or notice from the parent's port with another child index is
  // dropped as BAD_FIELD, with and without the partial up, and the parent's
  // own result is taken afterwards
  task automatic test_parent_child();
    int unsigned group = 472;
    int unsigned entry = group * 8;
    int unsigned wrong;
    int unsigned bad_before;
    kin_adm_req_t req;
    hold_results = 1;
    install(group, 2, 0, 0, 1, 0, 0);
    groups[group].chunks = 0;
    wrong = (ctx_table[group].parent_child + 1) % 32;

    bad_before = reason_count(DROP_BAD_FIELD);
    send(make_req(group, 0, wrong, KIND_RESULT, 64, 1));
    send(make_req(group, 0, wrong, KIND_RETRY, 0, 1));
    wait_answers();
    if (reason_count(DROP_BAD_FIELD) - bad_before != 2)
      fail("result and notice with another child index not dropped as BAD_FIELD with no partial up");

    send_chunk(group, 0);
    wait_partial_sent(entry);
    bad_before = reason_count(DROP_BAD_FIELD);
    req = make_req(group, 0, wrong, KIND_RESULT, groups[group].count[0], 1);
    send(req);
    send(make_req(group, 0, wrong, KIND_RETRY, 0, 1));
    wait_answers();
    if (reason_count(DROP_BAD_FIELD) - bad_before != 2)
      fail("result and notice with another child index not dropped as BAD_FIELD");
    if (resolved[entry].state != M_PARTIAL || resolved[entry].marked)
      fail("partial not kept after the wrong result and notice");

    hold_results = 0;
    while (resolved[entry].state != M_FINAL) begin
      step();
      if (cycle > WATCHDOG - 30000) fail("parent's own result never became final");
    end
    groups[group].chunks = 1;
    groups[group].next_seq = 1;
    drain(20000);
  endtask

  // Two non-root chunks send up while the upward lane takes no job, so the
  // first send-up waits at the queue output and the second in the queue. The
  // prepared job has sent the second partial, and its parent's result comes
  // back before the send-up reaches the replicator. It must be taken. The
  // first send-up is not served, and its parent's result is still refused.
  task automatic test_served_result();
    localparam int unsigned WAITING = 473;
    localparam int unsigned SERVED = 474;
    int unsigned waited;
    int unsigned none;
    int unsigned duplicates;
    hold_results = 1;
    up_held      = 1;
    install(WAITING, 2, 0, 0, 1, 0, 0);
    install(SERVED, 2, 0, 0, 1, 0, 0);
    groups[WAITING].chunks = 0;
    groups[SERVED].chunks  = 0;

    send_chunk(WAITING, 0);
    waited = 0;
    while (!(job_valid[0] && job[0].kind == JOB_UP && job[0].entry == ENTRY_W'(WAITING * 8))) begin
      step();
      if (++waited > 5000) fail("first send-up never offered");
    end
    send_chunk(SERVED, 0);
    waited = 0;
    while (resolved[SERVED*8].state != M_PARTIAL) begin
      step();
      if (++waited > 5000) fail("second chunk never sent up");
    end
    step(10);
    if (!(job_valid[0] && job[0].entry == ENTRY_W'(WAITING * 8)))
      fail("first send-up no longer at the queue output");

    served_seqs[SERVED*8] = 0;
    served_q.push_back(SERVED * 8);
    step(4);
    none       = reason_count(DROP_NONE);
    duplicates = reason_count(DROP_DUPLICATE);
    send(make_req(SERVED, 0, ctx_table[SERVED].parent_child, KIND_RESULT, groups[SERVED].count[0], 1));
    send(make_req(WAITING, 0, ctx_table[WAITING].parent_child, KIND_RESULT, groups[WAITING].count[0],
                  1));
    wait_answers();
    if (reason_count(DROP_NONE) - none != 1 || resolved[SERVED*8].state == M_PARTIAL)
      fail("parent's result refused after its send-up was served");
    if (reason_count(DROP_DUPLICATE) - duplicates != 1 || resolved[WAITING*8].state != M_PARTIAL)
      fail("parent's result taken under a waiting send-up");

    // The first partial is answered once its send-up is taken
    up_held = 0;
    result_q = {};
    result_q_at = {};
    hold_results = 0;
    waited = 0;
    while (!(resolved[SERVED*8].state inside {M_FINAL, M_DONE}) ||
           !(resolved[WAITING*8].state inside {M_FINAL, M_DONE})) begin
      step();
      if (++waited > 5000) fail("parent's results never became final");
    end
    groups[WAITING].chunks   = 1;
    groups[WAITING].next_seq = 1;
    groups[SERVED].chunks    = 1;
    groups[SERVED].next_seq  = 1;
    drain(20000);
  endtask

  // The replicator reports a send-up served only in the cycle that the
  // tracker pushes it, while the upward lane takes nothing, and another only
  // in the cycle after the replicator took it, with its done held back. Each
  // parent's result then comes at once and must be taken.
  task automatic test_served_handover();
    localparam int unsigned PUSHED = 476;
    localparam int unsigned TAKEN = 477;
    int unsigned waited;
    int unsigned none;
    int unsigned duplicates;
    hold_results = 1;

    // Report in the push cycle, job held at the queue output
    up_held = 1;
    install(PUSHED, 2, 0, 0, 1, 0, 0);
    groups[PUSHED].chunks = 0;
    served_on_push = int'(PUSHED * 8);
    send_chunk(PUSHED, 0);
    waited = 0;
    while (!(job_valid[0] && job[0].kind == JOB_UP && job[0].entry == ENTRY_W'(PUSHED * 8))) begin
      step();
      if (++waited > 5000) fail("send-up of the pushed case never offered");
    end
    if (served_on_push >= 0 || served_placed != 1) fail("no report in the push cycle");
    step(4);
    none       = reason_count(DROP_NONE);
    duplicates = reason_count(DROP_DUPLICATE);
    send(make_req(PUSHED, 0, ctx_table[PUSHED].parent_child, KIND_RESULT, groups[PUSHED].count[0], 1));
    wait_answers();
    if (reason_count(DROP_DUPLICATE) != duplicates || reason_count(DROP_NONE) - none != 1 ||
        resolved[PUSHED*8].state == M_PARTIAL)
      fail("parent's result refused after a report in the push cycle of its send-up");
    up_held = 0;

    // Report in the cycle after the take, done held back
    up_done_delay = 400;
    install(TAKEN, 2, 0, 0, 1, 0, 0);
    groups[TAKEN].chunks = 0;
    served_after_take = int'(TAKEN * 8);
    send_chunk(TAKEN, 0);
    waited = 0;
    while (served_placed != 2) begin
      step();
      if (++waited > 5000) fail("send-up of the taken case never taken");
    end
    step(2);
    none       = reason_count(DROP_NONE);
    duplicates = reason_count(DROP_DUPLICATE);
    send(make_req(TAKEN, 0, ctx_table[TAKEN].parent_child, KIND_RESULT, groups[TAKEN].count[0], 1));
    wait_answers();
    if (reason_count(DROP_DUPLICATE) != duplicates || reason_count(DROP_NONE) - none != 1 ||
        resolved[TAKEN*8].state == M_PARTIAL)
      fail("parent's result refused after a report of its send-up already taken");
    up_done_delay = 0;

    result_q     = {};
    result_q_at  = {};
    hold_results = 0;
    waited       = 0;
    while (!(resolved[PUSHED*8].state inside {M_FINAL, M_DONE}) ||
           !(resolved[TAKEN*8].state inside {M_FINAL, M_DONE})) begin
      step();
      if (++waited > 5000) fail("parent's results never became final");
    end
    groups[PUSHED].chunks   = 1;
    groups[PUSHED].next_seq = 1;
    groups[TAKEN].chunks    = 1;
    groups[TAKEN].next_seq  = 1;
    drain(20000);
  endtask

  // Result start and parent's answer on tracker lane 0
  int probe_entry = -1;
  int probe_start_s1;
  int probe_answer_take;
  int probe_answer_s4;

  always @(posedge clk) begin
    if (rst_n && probe_entry >= 0) begin
      if (u_dut.u_tracker.g_lane[0].u_lane.valid_r[1] &&
          u_dut.u_tracker.g_lane[0].u_lane.op_r[1].op == LOP_RES_START &&
          int'(u_dut.u_tracker.g_lane[0].u_lane.op_r[1].entry) == probe_entry)
        probe_start_s1 = int'(cycle) - 1;
      if (adm_valid[0][1] && adm_ready[0][1] && adm_req[0][1].kind == 2'(KIND_RESULT) &&
          int'(adm_req[0][1].group) == probe_entry / 8)
        probe_answer_take = int'(cycle) - 1;
      if (u_dut.u_tracker.g_lane[0].u_lane.valid_r[4] &&
          u_dut.u_tracker.g_lane[0].u_lane.op_r[4].op == LOP_PORT &&
          u_dut.u_tracker.g_lane[0].u_lane.op_r[4].req.kind == 2'(KIND_RESULT) &&
          int'(u_dut.u_tracker.g_lane[0].u_lane.op_r[4].entry) == probe_entry)
        probe_answer_s4 = int'(cycle) - 1;
    end
  end

  // A one-beat partial's result start is held in selection behind forced
  // sweeps that waiting headers left owed. The prepared send-up is shown
  // served from 5 cycles after the result start, and the parent answers 0 to
  // 6 cycles after the earliest last beat (6 cycles after the start), so the
  // answer can reach s4 while the start is still in the later stages. Every
  // answer must be taken, and some must have met the start in flight.
  task automatic test_served_start();
    localparam int unsigned FIRST = 600;
    localparam int unsigned UNKNOWN = 1000;
    int unsigned trial = 0;
    int unsigned met = 0;
    int unsigned met_first = 0;
    int unsigned held = 0;
    int unsigned waited;
    hold_results    = 1;
    start_delay_min = 5000;

    for (int burst = 12; burst < 28; burst++) begin
      for (int answer = 0; answer <= 6; answer++) begin
        int unsigned group;
        int unsigned entry;
        int          start;
        int          wait_cycles;
        int          stage;
        int unsigned none;
        int unsigned duplicates;
        bit          issued;
        group = FIRST + trial;
        entry = group * 8;
        trial++;
        install(group, 1, 0, 0, 1, 0, 0);
        groups[group].chunks = 0;
        send_chunk(group, 0);
        waited = 0;
        issued = 0;
        while (!issued) begin
          foreach (seq_q[index]) issued |= (seq_q[index].entry == entry && seq_q[index].issued);
          step();
          if (++waited > 5000) fail("served start: chunk never issued");
        end
        wait_answers();

        // Headers on lane 0 from an unknown group, starting on an interval
        waited = 0;
        while (u_dut.u_recovery.interval_r != '0) begin
          step();
          if (++waited > 100) fail("served start: no sweep interval");
        end
        for (int index = 0; index < burst; index++)
          send(make_req(UNKNOWN, 0, index % P, KIND_CONTRIB, 8, index % S));

        // The start is given once two sweeps are owed
        probe_entry    = int'(entry);
        probe_start_s1 = -1;
        waited         = 0;
        while (u_dut.u_recovery.owed_r[0] != 2'd2 && waited < 60) begin
          step();
          #1;
          waited++;
        end
        foreach (seq_q[index]) if (seq_q[index].entry == entry) seq_q[index].start_at = cycle;
        step();
        start           = int'(res_start_at[entry]);
        view_entry      = int'(entry);
        view_from       = start + 5;
        view_done       = 0;
        served_seqs[entry] = 0;
        waited          = 0;
        while (probe_start_s1 < 0) begin
          step();
          if (++waited > 100) fail("served start: result start never selected");
        end
        wait_cycles = probe_start_s1 - start - 1;
        if (wait_cycles >= 2) held++;

        // The answer, taken at the earliest last beat plus the answer delay
        while (int'(cycle) < start + 6 + answer) step();
        none       = reason_count(DROP_NONE);
        duplicates = reason_count(DROP_DUPLICATE);
        probe_answer_take = -1;
        probe_answer_s4   = -1;
        send(make_req(group, 0, ctx_table[group].parent_child, KIND_RESULT, groups[group].count[0], 1));
        waited = 0;
        while (probe_answer_s4 < 0) begin
          step();
          if (++waited > 200) fail("served start: answer never decided");
        end
        step(6);
        wait_answers();
        if (probe_answer_take < start + 6 || probe_answer_s4 < 0)
          fail($sformatf("served start: answer taken at %0d, start at %0d", probe_answer_take, start));
        stage = probe_answer_s4 - probe_start_s1 + 1;
        if (stage >= 5 && stage <= 9) begin
          met++;
          if (probe_answer_take == start + 6) met_first++;
        end
        if (reason_count(DROP_DUPLICATE) != duplicates || reason_count(DROP_NONE) - none != 1 ||
            resolved[entry].state == M_PARTIAL)
          fail($sformatf({"served start: parent's result refused, start held %0d cycles, ",
                          "answer %0d cycles after the last beat, start at stage %0d"},
                         wait_cycles, probe_answer_take - start - 6, stage));

        waited = 0;
        while (!(resolved[entry].state inside {M_FINAL, M_DONE}) || !view_done) begin
          step();
          if (++waited > 5000) fail("served start: result never final");
        end
        view_entry  = -1;
        probe_entry = -1;
        groups[group].chunks   = 1;
        groups[group].next_seq = 1;
      end
    end

    $display("served start: %0d trials, %0d starts held 2 cycles or more, %0d answers met the start in flight, %0d of them at the last beat",
             trial, held, met, met_first);
    if (met_first == 0) fail("served start: no answer at the last beat met the start in flight");
    start_delay_min = 8;
    result_q        = {};
    result_q_at     = {};
    hold_results    = 0;
    drain(20000);
  endtask

  // A resend of a partial runs beside its send-up, which the replicator took
  // after its prepared job had ended and whose done it holds back. The resend's
  // done must clear the resend's own record, because the send-up's slot is
  // still shown, so the parent's result that follows is taken.
  task automatic test_served_resend();
    localparam int unsigned GROUP = 478;
    localparam int unsigned ENTRY = GROUP * 8;
    int unsigned waited;
    int unsigned none;
    int unsigned duplicates;
    bit          resend_seen;
    hold_results = 1;
    up_held      = 1;
    install(GROUP, 1, 0, 0, 1, 0, 0);
    groups[GROUP].chunks = 0;
    send_chunk(GROUP, 0);
    waited = 0;
    while (!(job_valid[0] && job[0].kind == JOB_UP && job[0].entry == ENTRY_W'(ENTRY))) begin
      step();
      if (++waited > 5000) fail("served resend: send-up never offered");
    end

    // The prepared job has ended, so the send-up no longer holds back a resend
    served_seqs[ENTRY] = 0;
    view_entry         = int'(ENTRY);
    view_from          = int'(cycle);
    view_done          = 0;
    up_hold_entry      = int'(ENTRY);
    resend_seen        = 0;
    waited             = 0;
    while (!resend_seen) begin
      if (waited % 200 == 0)
        send(make_req(GROUP, 0, 0, KIND_CONTRIB, groups[GROUP].count[0], stream_of(0, KIND_CONTRIB)));
      step();
      for (int port = 0; port < 2; port++)
        resend_seen |= u_dut.u_tracker.g_jobs[0].u_jobs.i_push_valid[port] &&
            u_dut.u_tracker.g_jobs[0].u_jobs.i_push_job[port].kind == JOB_RESEND &&
            u_dut.u_tracker.g_jobs[0].u_jobs.i_push_job[port].entry == ENTRY_W'(ENTRY);
      if (++waited > 20000) fail("served resend: no resend queued");
    end
    wait_answers();

    // Both are handed over, and the resend is done first
    up_held = 0;
    waited  = 0;
    while (jobs_of_group(GROUP) != 2) begin
      step();
      if (++waited > 1000) fail("served resend: jobs not taken");
    end
    waited = 0;
    while (jobs_of_group(GROUP) != 1) begin
      step();
      if (++waited > 1000) fail("served resend: resend never done");
    end
    step(4);
    if (view_done) fail("served resend: send-up done too early");
    none       = reason_count(DROP_NONE);
    duplicates = reason_count(DROP_DUPLICATE);
    send(make_req(GROUP, 0, ctx_table[GROUP].parent_child, KIND_RESULT, groups[GROUP].count[0], 1));
    wait_answers();
    if (view_done) fail("served resend: send-up done before the answer");
    if (reason_count(DROP_DUPLICATE) != duplicates || reason_count(DROP_NONE) - none != 1 ||
        resolved[ENTRY].state == M_PARTIAL)
      fail("served resend: parent's result refused after the resend's done");

    waited = 0;
    while (!(resolved[ENTRY].state inside {M_FINAL, M_DONE}) || !view_done) begin
      step();
      if (++waited > 5000) fail("served resend: result never final");
    end
    view_entry              = -1;
    up_hold_entry           = -1;
    result_q                = {};
    result_q_at             = {};
    hold_results            = 0;
    groups[GROUP].chunks    = 1;
    groups[GROUP].next_seq  = 1;
    drain(20000);
  endtask

  // Two non-root chunks send up while the upward lane takes no job, so both
  // send-ups hold a place. The replicator reports the second one served,
  // which gives its place back while it still waits in the queue. The first
  // keeps its place until its done, and every place returns once the lane
  // runs again.
  task automatic test_served_place();
    localparam int unsigned WAITING = 490;
    localparam int unsigned SERVED = 491;
    localparam int unsigned RETURN_BOUND = 8;
    int unsigned waited;
    hold_results = 1;
    up_held      = 1;
    install(WAITING, 2, 0, 0, 1, 0, 0);
    install(SERVED, 2, 0, 0, 1, 0, 0);
    groups[WAITING].chunks = 0;
    groups[SERVED].chunks  = 0;

    send_chunk(WAITING, 0);
    waited = 0;
    while (!(job_valid[0] && job[0].kind == JOB_UP && job[0].entry == ENTRY_W'(WAITING * 8))) begin
      step();
      if (++waited > 5000) fail("first send-up never offered");
    end
    send_chunk(SERVED, 0);
    waited = 0;
    while (resolved[SERVED*8].state != M_PARTIAL) begin
      step();
      if (++waited > 5000) fail("second chunk never sent up");
    end
    step(10);
    if (u_dut.job_places[0] != 2)
      fail($sformatf("%0d upward places taken by two send-ups, 2 expected", u_dut.job_places[0]));

    served_seqs[SERVED*8] = 0;
    served_q.push_back(SERVED * 8);
    waited = 0;
    while (u_dut.job_places[0] != 1) begin
      step();
      if (++waited > RETURN_BOUND) fail("served send-up kept its place in the queue");
    end
    step(20);
    if (u_dut.job_places[0] != 1)
      fail($sformatf("%0d upward places taken with one send-up served, 1 expected",
                     u_dut.job_places[0]));
    if (u_dut.job_count[0] != 1 || !job_valid[0])
      fail("send-ups left the queue with the upward lane held");
    send(make_req(SERVED, 0, ctx_table[SERVED].parent_child, KIND_RESULT, groups[SERVED].count[0], 1));
    wait_answers();

    up_held      = 0;
    result_q     = {};
    result_q_at  = {};
    hold_results = 0;
    waited       = 0;
    while (!(resolved[SERVED*8].state inside {M_FINAL, M_DONE}) ||
           !(resolved[WAITING*8].state inside {M_FINAL, M_DONE})) begin
      step();
      if (++waited > 5000) fail("parent's results never became final");
    end
    groups[WAITING].chunks   = 1;
    groups[WAITING].next_seq = 1;
    groups[SERVED].chunks    = 1;
    groups[SERVED].next_seq  = 1;
    drain(20000);
  endtask

  // A root result's multicast waits at the head of the job queue behind a
  // multicast held at the queue output. Both children acknowledge the result,
  // and the replicator takes the held job in exactly the cycle of the cancel
  // of the completed entry, so the head is handed over in that cycle. It must
  // still reach the replicator marked as spared.
  task automatic test_spare_handover();
    localparam int unsigned FILLER = 250;
    localparam int unsigned GROUP = 251;
    localparam int unsigned ENTRY = GROUP * 8;
    int unsigned waited;
    ack_pct       = 0;
    job_ready_pct = 0;
    install(FILLER, 1, 1, 0, 1, 0, 1);
    waited = 0;
    while (!(job_valid[1] && job[1].entry == ENTRY_W'(FILLER * 8))) begin
      pump_groups();
      step();
      if (++waited > 2000) fail("filler multicast never offered");
    end
    install(GROUP, 2, 1, 0, 1, 0, 1);
    waited = 0;
    while (!res_start_at.exists(ENTRY)) begin
      pump_groups();
      step();
      if (++waited > 2000) fail("result never started");
    end
    step(12);
    if (u_dut.job_count[1] != 1 || !(job_valid[1] && job[1].entry == ENTRY_W'(FILLER * 8)))
      fail("multicast not at the head behind the held filler");

    ready_on_cancel = int'(ENTRY);
    for (int child = 0; child < 2; child++) begin
      send(make_req(GROUP, 0, child, KIND_ACK, groups[GROUP].count[0], stream_of(child, KIND_ACK)));
    end
    wait_answers();
    if (resolved[ENTRY].state != M_DONE) fail("entry not done after both acknowledgements");
    waited = 0;
    while (!(job_valid[1] && job[1].entry == ENTRY_W'(ENTRY))) begin
      step();
      if (++waited > 200) fail("multicast not handed over in the cycle of the cancel");
    end
    ready_on_cancel = -1;
    job_ready_pct   = 100;
    waited          = 0;
    while (!job_taken(JOB_MULTICAST, ENTRY)) begin
      step();
      if (++waited > 200) fail("multicast of the completed entry never taken");
    end
    if (!(ENTRY inside {spared_seen}))
      fail("multicast handed over in the cycle of its entry's cancel not marked as spared");
    ack_pct = 100;
    run_until_delivered(40000);
  endtask

  // ===========================================================================
  // Result start under blocked job queues
  // ===========================================================================
  // A root chunk issues first, and its result start is held back until the
  // multicasts of 32 other chunks have filled what the multicast queue takes.
  // Its prepared job would have sent the result at once, so both children
  // acknowledge 12 cycles after the result start. Both acknowledgements must
  // be taken, and the multicast of the completed entry must still reach the
  // replicator, where the prepared job absorbs it.
  task automatic test_start_blocked();
    localparam int unsigned GROUP = 230;
    localparam int unsigned ENTRY = GROUP * 8;
    int unsigned waited;
    int unsigned unexpected;
    ack_pct         = 0;
    job_ready_pct   = 0;
    start_delay_min = 100;
    install(GROUP, 2, 1, 0, 1, 0, 1);
    waited = 0;
    forever begin
      bit issued = 0;
      foreach (seq_q[index]) begin
        if (seq_q[index].entry == ENTRY && seq_q[index].issued) begin
          seq_q[index].start_at = cycle + 100000;
          issued = 1;
        end
      end
      if (issued) break;
      pump_groups();
      step();
      if (++waited > 2000) fail("chunk never issued");
    end

    for (int index = 0; index < 8; index++) install(231 + index, 1, 1, 0, 1, 0, 4);
    for (int index = 0; index < 1500; index++) begin
      pump_groups();
      step();
    end
    foreach (seq_q[index]) begin
      if (seq_q[index].entry == ENTRY) seq_q[index].start_at = cycle;
    end
    waited = 0;
    while (!res_start_at.exists(ENTRY)) begin
      pump_groups();
      step();
      if (++waited > 2000) fail("result never started");
    end
    $display("result start with job queues %0d %0d, result start queues %0d %0d",
             u_dut.job_count[0], u_dut.job_count[1], u_dut.u_admission.res_start_count[0],
             u_dut.u_admission.res_start_count[1]);
    step(12);
    unexpected = reason_count(DROP_UNEXPECTED);
    for (int child = 0; child < 2; child++) begin
      send(make_req(GROUP, 0, child, KIND_ACK, groups[GROUP].count[0], stream_of(child, KIND_ACK)));
    end
    wait_answers();
    if (reason_count(DROP_UNEXPECTED) != unexpected)
      fail("acknowledgement of a sent result dropped as unexpected");
    if (resolved[ENTRY].state != M_DONE) fail("entry not done after both acknowledgements");
    if (max_start_wait > START_WAIT_BOUND)
      fail($sformatf("a result start waited %0d cycles for the job queues", max_start_wait));

    job_ready_pct = 100;
    waited = 0;
    while (!job_taken(JOB_MULTICAST, ENTRY)) begin
      step();
      if (++waited > 2000) fail("multicast of the completed entry never reached the replicator");
    end
    ack_pct = 100;
    run_until_delivered(40000);
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "resend_abort") begin
      test_resend_abort();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "resend_spacing") begin
      test_resend_spacing();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "parent_child") begin
      test_parent_child();
      tests_done = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Result free behind a spared multicast
  // ---------------------------------------------------------------------------
  // A root result's multicast waits in the job queue behind eight other
  // multicasts while the replicator takes nothing. Both children acknowledge
  // the result, which the job prepared at issue has sent, so the cancel of
  // the entry spares the multicast and the result's slots must be freed at
  // once. The multicast must then reach the replicator marked as spared.
  task automatic test_free_spared();
    localparam int unsigned GROUP = 240;
    localparam int unsigned ENTRY = GROUP * 8;
    localparam int unsigned FREE_BOUND = 200;
    int unsigned waited;
    bit          freed;
    ack_pct       = 0;
    job_ready_pct = 0;
    for (int index = 0; index < 8; index++) install(241 + index, 1, 1, 0, 1, 0, 1);
    for (int index = 0; index < 600; index++) begin
      pump_groups();
      step();
    end
    install(GROUP, 2, 1, 0, 1, 0, 1);
    waited = 0;
    while (!res_start_at.exists(ENTRY)) begin
      pump_groups();
      step();
      if (++waited > 2000) fail("result never started");
    end
    step(12);
    if (job_taken(JOB_MULTICAST, ENTRY)) fail("multicast left the queue with the replicator blocked");
    for (int child = 0; child < 2; child++) begin
      send(make_req(GROUP, 0, child, KIND_ACK, groups[GROUP].count[0], stream_of(child, KIND_ACK)));
    end
    wait_answers();
    if (resolved[ENTRY].state != M_DONE) fail("entry not done after both acknowledgements");

    freed  = 0;
    waited = 0;
    while (!freed) begin
      foreach (frees_seen[index]) begin
        freed |= (frees_seen[index].mode == FREE_RESULT && int'(frees_seen[index].entry) == ENTRY);
      end
      if (freed) break;
      step();
      if (++waited > FREE_BOUND) fail("result of a completed entry held by its spared multicast");
    end
    $display("result freed %0d cycles after the acknowledgements with its multicast queued", waited);

    job_ready_pct = 100;
    waited = 0;
    while (!job_taken(JOB_MULTICAST, ENTRY)) begin
      step();
      if (++waited > 2000) fail("spared multicast never reached the replicator");
    end
    if (!(ENTRY inside {spared_seen})) fail("multicast of the completed entry not marked as spared");
    ack_pct = 100;
    run_until_delivered(40000);
  endtask

  initial begin
    wait (tests_go);
    if (test_name == "free_spared") begin
      test_free_spared();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "spare_handover") begin
      test_spare_handover();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "served_handover") begin
      test_served_handover();
      tests_done = 1;
    end
    if (test_name == "served_start") begin
      test_served_start();
      tests_done = 1;
    end
    if (test_name == "served_resend") begin
      test_served_resend();
      tests_done = 1;
    end
    if (test_name == "served_place") begin
      test_served_place();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "served_result") begin
      test_served_result();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "start_blocked") begin
      test_start_blocked();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "sweep_phase") begin
      test_sweep_phase();
      tests_done = 1;
    end
  end

  initial begin
    wait (tests_go);
    if (test_name == "sweep_load") begin
      test_sweep_load();
      tests_done = 1;
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    debug = $test$plusargs("debug");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int group = 0; group < NUM_GROUPS; group++) begin
      ctx_table[group] = '0;
      groups[group].active = 0;
    end
    landing         = '0;
    late_valid      = '0;
    late_entry      = '0;
    final_valid     = '0;
    final_entry     = '0;
    issue_valid     = 1'b0;
    res_start_valid = 1'b0;
    res_start_entry = '0;
    res_done_valid  = 1'b0;
    res_done_entry  = '0;
    reduce_idle     = 1'b1;
    job_ready       = '0;
    job_done_valid  = '0;
    job_done_entry  = '0;
    served_valid    = 1'b0;
    served_entry    = '0;
    served_seq      = '0;
    free_ready      = '0;
    free_done_valid = '0;
    free_done_entry = '0;
    grp_valid       = 1'b0;
    grp_op          = '0;
    acct_done       = 1'b0;
    acct_zero       = 1'b1;
    busy            = 1'b0;
    charge_ok       = '0;
    return_ready    = 1'b0;
    resend_delay    = RESEND_DELAY_W'(2);
    lookup_ctx      = '0;
    adm_valid       = '0;
    adm_req         = '0;
    clear_lanes();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = 0;
    cycle = 0;
    running = 1;
    // The first cycle out of reset already offers a request
    send(make_req(3, 0, 0, KIND_CONTRIB, 8, 0));
    step(20);

    if (!(test_name inside {"basic", "classes", "nonroot", "space", "timeout", "late", "timeout_full", "timeout_full_odd", "timeout_wait", "timeout_wait_late", "charge_places", "abort", "abort_stop", "retire", "retire_empty", "random", "queues", "event_bound", "start_bound", "replay_half", "jobs_held", "sweep_complete", "complete_chain", "free_reuse", "release_order", "charge", "follow_refused", "notice", "parent_notice", "late_result", "reset", "resend_abort", "resend_spacing", "parent_child", "start_blocked", "served_result", "served_handover", "served_start", "served_resend", "free_spared", "served_place", "spare_handover", "sweep_phase", "sweep_load", "timeout_wait_load", "all"}))
      fail({"unknown test ", test_name});
    tests_go = 1;
    wait (tests_done);
    drain(20000);
    for (int job = 0; job < 2; job++) begin
      if (u_dut.job_places[job] != 0)
        fail($sformatf("%0d places of job queue %0d not returned after every job was done",
                       u_dut.job_places[job], job));
    end
    $display("responses %0d candidates %0d jobs %0d releases %0d result frees %0d/%0d timeouts %0d",
             n_rsp, n_cand, n_jobs, n_releases, n_frees_result, n_expect_free_result, n_timeouts);
    if (n_frees_result != n_expect_free_result) fail("result frees differ from the model");
    if (n_counted != n_expect_counted)
      fail($sformatf("%0d decisions counted, expected %0d without a payload write", n_counted,
                     n_expect_counted));
    $display("timeout pulses %0d/%0d final pulses %0d/%0d release level %0d/%0d start queue %0d/%0d",
             n_timeouts, n_model_timeouts, n_finals, n_model_finals, max_release_level,
             RELEASE_DEPTH, max_res_start, RES_START_DEPTH);
    if (n_timeouts != n_model_timeouts) fail("timeout pulses differ from the model");
    if (n_finals != n_model_finals) fail("result final pulses differ from the model");
    $display("charges %0d followers %0d notices %0d/%0d returns %0d resends offered %0d",
             n_charges, n_followers, n_notices, n_model_notices, n_returns, n_resend_ops);
    $display("longest abort to stop %0d cycles", max_stop_delay);
    if (n_notices != n_model_notices) fail("notices differ from the model");
    if (returns_expected.size() != 0)
      fail($sformatf("%0d returns the model expects were never sent", returns_expected.size()));
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
