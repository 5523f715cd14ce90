// =============================================================================
// kin_tracker_lane.sv : one admission lane over half the tracker
// =============================================================================

module kin_tracker_lane
  import kin_pkg::*;
  import kin_track_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_op_valid,
    input  kin_lane_op_t                   i_op,
    input  logic             [ TIME_W-1:0] i_now,
    input  logic                           i_abort_active,
    input  logic             [GROUP_W-1:0] i_abort_group,
    input  logic             [        1:0] i_extra_ok,
    output logic             [        1:0] o_extra_take,
    // upward jobs of an entry, queued or running
    output logic             [ENTRY_W-1:0] o_up_query_entry,
    input  logic                           i_up_query_busy,
    // send-ups whose prepared jobs have ended
    input  kin_served_t                    i_served,
    // context lookup
    output logic                           o_lookup_valid,
    output logic             [GROUP_W-1:0] o_lookup_group,
    input  kin_ctx_t                       i_lookup_ctx,
    // chunk charge
    output logic                           o_charge_valid,
    output kin_charge_t                    o_charge,
    input  logic                           i_charge_ok,
    // notice marks waiting for the resend delay
    input  logic                           i_mark_ok,
    output logic                           o_mark_take,
    output logic                           o_mark_valid,
    output kin_int_op_t                    o_mark,
    // results, one cycle after the write stage
    output logic                           o_rsp_valid,
    output logic             [ PORT_W-1:0] o_rsp_port,
    output logic                           o_rsp_vc,
    output kin_adm_rsp_t                   o_rsp,
    output kin_drop_event_t                o_event,
    output kin_error_t                     o_error,
    output logic                           o_cand_valid,
    output kin_chunk_t                     o_cand,
    output logic             [        1:0] o_job_valid,
    output kin_job_t         [        1:0] o_job,
    output logic                           o_free_valid,
    output kin_free_pend_t                 o_free,
    output logic                           o_discard_valid,
    output kin_discard_req_t               o_discard,
    output logic                           o_release_valid,
    output kin_int_op_t                    o_release,
    output logic                           o_result_final,
    output logic                           o_timeout,
    output logic                           o_expire_valid,
    output logic                           o_probe_valid,
    output logic                           o_probe_busy,
    output logic                           o_probe_give,
    output kin_return_t                    o_give_item,
    output logic             [NUM_RES-1:0] o_resv_return
);

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  // s1 reads, s2 has the RAM word, s3 the context, s4 decides and charges,
  // s7 has the charge answer and writes, s8 holds the results.
  localparam int LAST = 7;

  logic                            valid_r            [1:LAST];
  kin_lane_op_t                    op_r               [1:LAST];
  kin_entry_t                      carry_r            [3:LAST];
  logic                            hazard_r;
  kin_entry_t                      hazard_word_r;
  logic                            late_hazard_r;
  kin_entry_t                      late_hazard_word_r;

  // The RAM write is one cycle behind the lane's write
  logic                            ram_we_r;
  logic         [     ENTRY_W-1:0] ram_wentry_r;
  kin_entry_t                      ram_wword_r;

  // Written this cycle
  logic                            wr_valid;
  kin_entry_t                      wr_word;
  logic         [     ENTRY_W-1:0] wr_entry;

  kin_entry_t                      ram_word;
  kin_entry_t                      s2_word;
  logic         [ENTRY_WORD_W-1:0] ram_rdata;

  // s3 context checks, kept to s4
  logic                            group_ok_r;
  kin_drop_e                       group_reason_r;
  logic                            ctx_active_r;
  logic                            root_r             [4:LAST];
  logic         [MAX_CHILDREN-1:0] child_mask_r       [4:LAST];
  logic         [    NCHILD_W-1:0] children_r         [4:LAST];
  kin_op_e                         opcode_r           [4:LAST];
  kin_dtype_e                      dtype_r            [4:LAST];
  logic         [      BANK_W-1:0] result_bank_r      [4:LAST];
  logic         [     CHILD_W-1:0] parent_child_r     [4:LAST];
  logic         [   TIMEOUT_W-1:0] timeout_r;
  logic         [   ACCOUNT_W-1:0] reserve_r;
  logic                            hit_near_r;
  logic                            hit_far_r;
  logic                            hit_last_r;
  logic                            up_busy_r;
  logic                            up_served_r;

  // s4 decision, kept to the write stage
  kin_entry_t                      decided_r          [5:LAST];
  logic                            charge_r           [5:LAST];
  kin_drop_e                       reason_r           [5:LAST];
  logic                            write_r            [5:LAST];
  logic                            overwrite_r        [5:LAST];
  logic         [      BANK_W-1:0] bank_r             [5:LAST];
  logic                            state_wr_r         [5:LAST];
  logic                            stored_wr_r        [5:LAST];
  logic                            count_wr_r         [5:LAST];
  logic                            own_set_r          [5:LAST];
  logic         [             1:0] job_valid_r        [5:LAST];
  kin_job_t     [             1:0] job_r              [5:LAST];
  logic                            free_r             [5:LAST];
  logic                            discard_r          [5:LAST];
  logic                            stop_only_r        [5:LAST];
  logic                            release_r          [5:LAST];
  logic                            final_r            [5:LAST];
  logic                            timeout_hit_r      [5:LAST];
  logic                            expire_wait_r      [5:LAST];
  logic                            probe_busy_r       [5:LAST];
  logic                            anomaly_r          [5:LAST];
  logic         [             1:0] extra_r            [5:LAST];
  logic                            follow_r           [5:LAST];
  logic                            follow_fail_r      [5:LAST];
  logic                            notice_r           [5:LAST];
  logic                            mark_r             [5:LAST];
  logic                            give_r             [5:LAST];
  kin_return_t                     item_r             [5:LAST];

  // ---------------------------------------------------------------------------
  // Operation pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LAST; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else begin
      valid_r[1] <= i_op_valid;
      for (int stage = 2; stage <= LAST; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_r[1] <= i_op;
    for (int stage = 2; stage <= LAST; stage++) begin
      op_r[stage] <= op_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // s1: read and lookup
  // ---------------------------------------------------------------------------
  assign o_lookup_valid   = valid_r[1];
  assign o_up_query_entry = op_r[3].entry;
  assign o_lookup_group   = op_r[1].entry[ENTRY_W-1-:GROUP_W];

  kin_ram_1r1w #(
      .DEPTH(HALF_ENTRIES),
      .WIDTH(ENTRY_WORD_W)
  ) u_entries (
      .i_clk  (i_clk),
      .i_re   (valid_r[1]),
      .i_raddr(op_r[1].entry[ENTRY_W-1:1]),
      .o_rdata(ram_rdata),
      .i_we   (ram_we_r),
      .i_waddr(ram_wentry_r[ENTRY_W-1:1]),
      .i_wdata(ram_wword_r),
      .i_wmask('1)
  );

  assign ram_word = kin_entry_t'(ram_rdata);

  // The written word goes to the RAM a cycle later through a register, which
  // keeps the charge answer off the RAM's write data fanout. A read misses
  // the lane's write of its own cycle and the RAM write of its own cycle
  // (the RAM returns X for one word read and written together), so both are
  // kept and used instead, the younger first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_we_r <= 1'b0;
    end else begin
      ram_we_r <= wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_wentry_r       <= wr_entry;
    ram_wword_r        <= wr_word;
    hazard_r           <= wr_valid && valid_r[1] && (wr_entry == op_r[1].entry);
    hazard_word_r      <= wr_word;
    late_hazard_r      <= ram_we_r && valid_r[1] && (ram_wentry_r == op_r[1].entry);
    late_hazard_word_r <= ram_wword_r;
  end

  // ---------------------------------------------------------------------------
  // s2 to s5: follow every write of the same entry
  // ---------------------------------------------------------------------------
  assign s2_word = hazard_r ? hazard_word_r : late_hazard_r ? late_hazard_word_r : ram_word;

  always_ff @(posedge i_clk) begin
    carry_r[3] <= (wr_valid && wr_entry == op_r[2].entry) ? wr_word : s2_word;
    for (int stage = 4; stage <= LAST; stage++) begin
      carry_r[stage] <= (wr_valid && wr_entry == op_r[stage-1].entry) ? wr_word : carry_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // s3: context checks
  // ---------------------------------------------------------------------------
  // Only some fields of the context and request are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  kin_ctx_t                   ctx;
  kin_adm_req_t               req3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       group_ok;
  kin_drop_e                  group_reason;
  logic         [GROUP_W-1:0] group3;

  // Upward jobs pushed now or in the write stage, less a send-up of the
  // operation's own entry and sequence that its prepared job has sent
  logic                       up_served3;
  logic                       up_pushed3;
  logic                       up_last3;

  function automatic logic up_served(input kin_job_e kind, input logic [SEQ_W-1:0] job_seq,
                                     input logic shown, input logic [SEQ_W-1:0] seq);
    return shown && (kind == JOB_UP) && (job_seq == seq);
  endfunction

  always_comb begin
    up_served3 = 1'b0;
    for (int slot = 0; slot < PREP_DEPTH; slot++) begin
      up_served3 |= i_served.valid[slot] && (i_served.entry[slot] == op_r[3].entry) &&
          (i_served.seq[slot] == op_r[3].seq);
    end
    up_pushed3 = o_job_valid[0] && (o_job[0].entry == op_r[3].entry) &&
        !up_served(o_job[0].kind, o_job[0].seq, up_served3, op_r[3].seq);
    up_last3 = valid_r[LAST] && job_valid_r[LAST][0] && (op_r[LAST].entry == op_r[3].entry) &&
        !up_served(job_r[LAST][0].kind, job_r[LAST][0].seq, up_served3, op_r[3].seq);
  end

  assign ctx    = i_lookup_ctx;
  assign req3   = op_r[3].req;
  assign group3 = op_r[3].entry[ENTRY_W-1-:GROUP_W];

  always_comb begin
    group_ok     = 1'b1;
    group_reason = DROP_NONE;
    if (ctx.state != GS_ACTIVE) begin
      group_ok     = 1'b0;
      group_reason = DROP_UNKNOWN_GROUP;
    end else if (req3.epoch != ctx.epoch) begin
      group_ok     = 1'b0;
      group_reason = DROP_EPOCH;
    end else if (req3.opcode != 2'(ctx.opcode) || req3.dtype != 3'(ctx.dtype)) begin
      group_ok     = 1'b0;
      group_reason = DROP_BAD_FIELD;
    end else if (req3.kind == 2'(KIND_RESULT) || req3.kind == 2'(KIND_RETRY)) begin
      if (ctx.root) begin
        group_ok     = 1'b0;
        group_reason = DROP_UNEXPECTED;
      end else if (req3.ext_port != ctx.parent_port || req3.child != ctx.parent_child) begin
        group_ok     = 1'b0;
        group_reason = DROP_BAD_FIELD;
      end
    end else if (NCHILD_W'(req3.child) >= ctx.children ||
                 req3.ext_port != ctx.child_port[req3.child]) begin
      group_ok     = 1'b0;
      group_reason = DROP_BAD_FIELD;
    end
  end

  always_ff @(posedge i_clk) begin
    group_ok_r        <= group_ok;
    group_reason_r    <= group_reason;
    ctx_active_r      <= (ctx.state == GS_ACTIVE);
    timeout_r         <= ctx.timeout;
    reserve_r         <= ctx.reserve;
    root_r[4]         <= ctx.root;
    children_r[4]     <= ctx.children;
    opcode_r[4]       <= ctx.opcode;
    dtype_r[4]        <= ctx.dtype;
    parent_child_r[4] <= ctx.parent_child;
    result_bank_r[4]  <= result_child(SEQ_W'(op_r[3].entry[2:0]), group3, ctx.children);
    for (int child = 0; child < MAX_CHILDREN; child++) begin
      child_mask_r[4][child] <= (NCHILD_W'(child) < ctx.children);
    end
    hit_near_r  <= valid_r[4] && (op_r[4].entry == op_r[3].entry);
    hit_far_r   <= valid_r[5] && (op_r[5].entry == op_r[3].entry);
    hit_last_r  <= valid_r[6] && (op_r[6].entry == op_r[3].entry);
    up_busy_r   <= i_up_query_busy || up_pushed3 || up_last3;
    up_served_r <= up_served3;
    for (int stage = 5; stage <= LAST; stage++) begin
      root_r[stage]         <= root_r[stage-1];
      children_r[stage]     <= children_r[stage-1];
      opcode_r[stage]       <= opcode_r[stage-1];
      dtype_r[stage]        <= dtype_r[stage-1];
      parent_child_r[stage] <= parent_child_r[stage-1];
      result_bank_r[stage]  <= result_bank_r[stage-1];
      child_mask_r[stage]   <= child_mask_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // s4: decide and charge
  // ---------------------------------------------------------------------------
  // Younger operations see the decided word of the three older ones still in
  // flight, with their charges taken as granted.
  kin_entry_t               view;
  kin_entry_t               decided;
  logic                     charge;
  logic                     follow;
  logic                     notice;
  logic                     mark;
  logic                     give;
  logic                     charge_pending;
  kin_return_t              item;
  kin_drop_e                reason;
  logic                     write;
  logic                     overwrite;
  logic        [BANK_W-1:0] bank;
  logic                     state_wr;
  logic                     stored_wr;
  logic                     count_wr;
  logic                     own_set;
  logic        [       1:0] job_valid;
  kin_job_e                 job_kind_up;
  kin_job_e                 job_kind_down;
  logic        [       1:0] extra_take;
  logic        [       1:0] early_take;
  logic                     notice_take;
  logic                     free_valid;
  logic                     discard_valid;
  logic                     stop_only;
  logic                     release_valid;
  logic                     result_final;
  logic                     timeout_hit;
  logic                     expire_wait;
  logic                     probe_busy;
  logic                     anomaly;
  logic                     aborting;
  logic                     up_busy;
  kin_job_t    [       1:0] job;

  assign view = hit_near_r ? decided_r[5] : hit_far_r ? decided_r[6] :
      hit_last_r ? decided_r[7] : carry_r[4];
  assign aborting = i_abort_active && (op_r[4].entry[ENTRY_W-1-:GROUP_W] == i_abort_group);

  // A charge of the entry in the three stages ahead is still unanswered here
  assign charge_pending = (hit_near_r && charge_r[5]) || (hit_far_r && charge_r[6]) ||
      (hit_last_r && charge_r[7]);

  // Upward jobs that the query missed are still in the three stages ahead.
  // A result start's send-up that its prepared job has already sent reads
  // nothing more, though the start can wait in selection and reach the job
  // queue after the parent's answer.
  always_comb begin
    logic [LAST:5] ahead;
    ahead   = {hit_last_r, hit_far_r, hit_near_r};
    up_busy = up_busy_r;
    for (int stage = 5; stage <= LAST; stage++) begin
      up_busy |= ahead[stage] && job_valid_r[stage][0] &&
          !up_served(job_r[stage][0].kind, job_r[stage][0].seq, up_served_r, op_r[4].seq);
    end
  end

  kin_tracker_classify u_classify (
      .i_op               (op_r[4]),
      .i_entry            (view),
      .i_group_ok         (group_ok_r),
      .i_group_reason     (group_reason_r),
      .i_ctx_active       (ctx_active_r),
      .i_root             (root_r[4]),
      .i_child_mask       (child_mask_r[4]),
      .i_result_bank      (result_bank_r[4]),
      .i_timeout          (timeout_r),
      .i_now              (i_now),
      .i_aborting         (aborting),
      .i_extra_ok         (i_extra_ok),
      .i_up_busy          (up_busy),
      .i_charge_pending   (charge_pending),
      .i_mark_ok          (i_mark_ok),
      .o_entry            (decided),
      .o_charge           (charge),
      .o_follow           (follow),
      .o_notice           (notice),
      .o_mark             (mark),
      .o_give             (give),
      .o_reason           (reason),
      .o_write            (write),
      .o_overwrite        (overwrite),
      .o_bank             (bank),
      .o_state_write      (state_wr),
      .o_stored_write     (stored_wr),
      .o_count_write      (count_wr),
      .o_own_set          (own_set),
      .o_job_valid        (job_valid),
      .o_job_kind_up      (job_kind_up),
      .o_job_kind_down    (job_kind_down),
      .o_extra_take       (extra_take),
      .o_free_valid       (free_valid),
      .o_discard_valid    (discard_valid),
      .o_discard_stop_only(stop_only),
      .o_release_valid    (release_valid),
      .o_result_final     (result_final),
      .o_timeout          (timeout_hit),
      .o_expire_wait      (expire_wait),
      .o_probe_busy       (probe_busy),
      .o_anomaly          (anomaly)
  );

  assign early_take        = valid_r[4] ? extra_take : '0;
  assign o_extra_take      = early_take | {notice_take, 1'b0};
  assign o_mark_take       = valid_r[4] && mark;
  assign o_charge_valid    = valid_r[4] && charge;
  assign o_charge.group    = op_r[4].entry[ENTRY_W-1-:GROUP_W];
  assign o_charge.children = children_r[4];
  assign o_charge.beats    = op_r[4].req.beats;
  assign o_charge.reserve  = reserve_r;

  // Never-written slots of a discarded or aborted chunk: the children below
  // n not stored, at the chunk's payload length
  always_comb begin
    item.group   = op_r[4].entry[ENTRY_W-1-:GROUP_W];
    item.missing = child_mask_r[4] & ~view.stored;
    item.beats   = count_to_beats(view.count, 3'(dtype_r[4]));
  end

  // Jobs: lane 0 towards the parent, lane 1 towards the children
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      job[lane].kind = (lane == 0) ? job_kind_up : job_kind_down;
      job[lane].entry = op_r[4].entry;
      job[lane].seq = view.seq;
      job[lane].epoch = view.epoch;
      job[lane].count = view.count;
      job[lane].beats = count_to_beats(view.count, 3'(dtype_r[4]));
      job[lane].opcode = opcode_r[4];
      job[lane].dtype = dtype_r[4];
      job[lane].child  = (lane == 0) ? parent_child_r[4] :
          (job_kind_down == JOB_REPLAY || job_kind_down == JOB_RETRY) ? op_r[4].req.child : '0;
      job[lane].bank = result_bank_r[4];
    end
    // A notice carries the group's epoch and no payload
    if (job_kind_down == JOB_RETRY) begin
      job[1].epoch = op_r[4].req.epoch;
      job[1].count = '0;
      job[1].beats = '0;
    end
  end

  // A refused charge takes the chunk back to no charge in the decided words of
  // the younger operations on its entry, so that it is taken as granted for
  // three cycles only. Nothing was stored before the charge, and the followers
  // it refuses lose their stored bits with it. A completion is written at s7
  // only, so the younger words of its entry are moved to issued in the same
  // way, or a chain of operations on the entry would keep showing it collecting.
  logic refused_now;
  logic completed_now;

  assign refused_now = valid_r[LAST] && charge_r[LAST] && !i_charge_ok;

  always_ff @(posedge i_clk) begin
    decided_r[5] <= decided;
    if (refused_now && op_r[4].entry == op_r[LAST].entry) begin
      decided_r[5].stored      <= '0;
      decided_r[5].count_valid <= 1'b0;
    end
    if (completed_now && op_r[4].entry == op_r[LAST].entry && decided.state == ES_COLLECT) begin
      decided_r[5].state <= ES_ISSUED;
    end
    for (int stage = 6; stage <= LAST; stage++) begin
      decided_r[stage] <= decided_r[stage-1];
      if (refused_now && op_r[stage-1].entry == op_r[LAST].entry) begin
        decided_r[stage].stored      <= '0;
        decided_r[stage].count_valid <= 1'b0;
      end
      if (completed_now && op_r[stage-1].entry == op_r[LAST].entry &&
          decided_r[stage-1].state == ES_COLLECT) begin
        decided_r[stage].state <= ES_ISSUED;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    charge_r[5]      <= valid_r[4] && charge;
    reason_r[5]      <= reason;
    write_r[5]       <= write;
    overwrite_r[5]   <= overwrite;
    bank_r[5]        <= bank;
    state_wr_r[5]    <= state_wr;
    stored_wr_r[5]   <= stored_wr;
    count_wr_r[5]    <= count_wr;
    own_set_r[5]     <= own_set;
    job_valid_r[5]   <= job_valid;
    job_r[5]         <= job;
    free_r[5]        <= free_valid;
    discard_r[5]     <= discard_valid;
    stop_only_r[5]   <= stop_only;
    release_r[5]     <= release_valid;
    final_r[5]       <= result_final;
    timeout_hit_r[5] <= timeout_hit;
    expire_wait_r[5] <= expire_wait;
    probe_busy_r[5]  <= probe_busy;
    anomaly_r[5]     <= anomaly;
    extra_r[5]       <= valid_r[4] ? extra_take : '0;
    follow_r[5]      <= valid_r[4] && follow;
    follow_fail_r[5] <= valid_r[4] && follow && refused_now && op_r[4].entry == op_r[LAST].entry;
    notice_r[5]      <= valid_r[4] && notice;
    mark_r[5]        <= valid_r[4] && mark;
    give_r[5]        <= give;
    item_r[5]        <= item;

    for (int stage = 6; stage <= LAST; stage++) begin
      charge_r[stage] <= charge_r[stage-1];
      reason_r[stage] <= reason_r[stage-1];
      write_r[stage] <= write_r[stage-1];
      overwrite_r[stage] <= overwrite_r[stage-1];
      bank_r[stage] <= bank_r[stage-1];
      state_wr_r[stage] <= state_wr_r[stage-1];
      stored_wr_r[stage] <= stored_wr_r[stage-1];
      count_wr_r[stage] <= count_wr_r[stage-1];
      own_set_r[stage] <= own_set_r[stage-1];
      job_valid_r[stage] <= job_valid_r[stage-1];
      job_r[stage] <= job_r[stage-1];
      free_r[stage] <= free_r[stage-1];
      discard_r[stage] <= discard_r[stage-1];
      stop_only_r[stage] <= stop_only_r[stage-1];
      release_r[stage] <= release_r[stage-1];
      final_r[stage] <= final_r[stage-1];
      timeout_hit_r[stage] <= timeout_hit_r[stage-1];
      expire_wait_r[stage] <= expire_wait_r[stage-1];
      probe_busy_r[stage] <= probe_busy_r[stage-1];
      anomaly_r[stage] <= anomaly_r[stage-1];
      extra_r[stage] <= extra_r[stage-1];
      follow_r[stage] <= follow_r[stage-1];
      follow_fail_r[stage] <= follow_fail_r[stage-1] ||
          (follow_r[stage-1] && refused_now && op_r[stage-1].entry == op_r[LAST].entry);
      notice_r[stage] <= notice_r[stage-1];
      mark_r[stage] <= mark_r[stage-1];
      give_r[stage] <= give_r[stage-1];
      item_r[stage] <= item_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // s7: charge answer and write
  // ---------------------------------------------------------------------------
  // Fields that a charge answer or an older completion can still change come
  // from the followed word, the rest from the decision.
  // The write stage uses part of the operation and of the followed word
  /* verilator lint_off UNUSEDSIGNAL */
  kin_lane_op_t                    op6;
  kin_entry_t                      follow_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            granted;
  logic                            refused6;
  logic                            admitted6;
  logic                            stored_now;
  logic                            contrib6;
  logic         [MAX_CHILDREN-1:0] own6;
  logic                            complete;
  kin_drop_e                       reason6;

  assign op6         = op_r[LAST];
  assign follow_word = carry_r[LAST];
  assign granted     = charge_r[LAST] && i_charge_ok;
  assign refused6    = (charge_r[LAST] && !i_charge_ok) || follow_fail_r[LAST];
  assign admitted6   = write_r[LAST] && !refused6;
  assign own6        = {{(MAX_CHILDREN - 1) {1'b0}}, 1'b1} << op6.req.child;
  assign stored_now  = own_set_r[LAST] && !refused6;
  assign contrib6    = (op6.op == LOP_PORT) && (op6.req.kind == 2'(KIND_CONTRIB));

  always_comb begin
    wr_word = decided_r[LAST];
    if (!state_wr_r[LAST]) begin
      wr_word.state = follow_word.state;
    end
    if (!stored_wr_r[LAST]) begin
      wr_word.stored = follow_word.stored | (stored_now ? own6 : '0);
    end
    if (!count_wr_r[LAST] && !granted) begin
      wr_word.count_valid = follow_word.count_valid;
      wr_word.count       = follow_word.count;
    end
    complete = stored_now && contrib6 && (follow_word.state == ES_COLLECT) &&
        ((wr_word.stored & child_mask_r[LAST]) == child_mask_r[LAST]);
    if (complete) begin
      wr_word.state = ES_ISSUED;
    end
  end

  assign completed_now = valid_r[LAST] && complete;
  assign wr_valid = valid_r[LAST];
  assign wr_entry = op6.entry;
  assign reason6 = refused6 ? DROP_NO_SPACE : reason_r[LAST];

  // A refused contribution takes its notice's place here under the half-free
  // rule. A replay decided at s4 in the same cycle has the lane's one take,
  // and the notice is then not sent.
  assign notice_take = valid_r[LAST] && notice_r[LAST] && refused6 && i_extra_ok[1] &&
      !early_take[1];

  // ---------------------------------------------------------------------------
  // s8: results
  // ---------------------------------------------------------------------------
  logic is_port6;
  logic logged6;

  assign is_port6 = valid_r[LAST] && (op6.op == LOP_PORT);
  assign logged6  = (reason6 >= DROP_UNKNOWN_GROUP) && (reason6 <= DROP_UNEXPECTED);

  // Reservation returns
  // A reservation that the decision left unused goes back from the stage
  // before the write, so that it is held as long as before the charge answer
  // was registered. A forced sweep comes every 8 cycles per lane, and a hold
  // of 9 would keep a second discard slot taken. An early return that meets
  // a return of the same kind waits one cycle.
  logic [NUM_RES-1:0] resv_early;
  logic [NUM_RES-1:0] resv_late;
  logic [NUM_RES-1:0] resv_waiting_r;

  always_comb begin
    logic [NUM_RES-1:0] held_early;
    logic [NUM_RES-1:0] held_late;
    logic [NUM_RES-1:0] used_early;
    logic [NUM_RES-1:0] used_late;
    held_early           = op_r[LAST-1].resv | NUM_RES'(extra_r[LAST-1]);
    held_late            = op6.resv | NUM_RES'(extra_r[LAST]);
    used_early           = '0;
    used_early[RES_JOB0] = job_valid_r[LAST-1][0];
    used_early[RES_JOB1] = job_valid_r[LAST-1][1];
    used_early[RES_FREE] = free_r[LAST-1];
    used_early[RES_DISC] = discard_r[LAST-1];
    used_late            = '0;
    used_late[RES_JOB0]  = job_valid_r[LAST][0];
    used_late[RES_JOB1]  = job_valid_r[LAST][1];
    used_late[RES_FREE]  = free_r[LAST];
    used_late[RES_DISC]  = discard_r[LAST];
    resv_early           = valid_r[LAST-1] ? (held_early & ~used_early) : '0;
    resv_late            = valid_r[LAST] ? (held_late & used_late) : '0;
    resv_late[RES_JOB1]  = resv_late[RES_JOB1] || notice_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_waiting_r <= '0;
    end else begin
      resv_waiting_r <= resv_early & (resv_late | resv_waiting_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid     <= 1'b0;
      o_event.valid   <= 1'b0;
      o_error.valid   <= 1'b0;
      o_cand_valid    <= 1'b0;
      o_job_valid     <= '0;
      o_free_valid    <= 1'b0;
      o_discard_valid <= 1'b0;
      o_release_valid <= 1'b0;
      o_result_final  <= 1'b0;
      o_timeout       <= 1'b0;
      o_expire_valid  <= 1'b0;
      o_probe_valid   <= 1'b0;
      o_probe_give    <= 1'b0;
      o_mark_valid    <= 1'b0;
      o_resv_return   <= '0;
    end else begin
      o_rsp_valid <= is_port6;
      // A packet that writes is counted by its port when it lands or fails
      o_event.valid <= is_port6 && !admitted6;
      o_error.valid   <= (is_port6 && logged6) || (valid_r[LAST] && op6.op == LOP_RELEASE &&
                                                   anomaly_r[LAST]);
      o_cand_valid <= valid_r[LAST] && complete;
      o_job_valid <= valid_r[LAST] ? (job_valid_r[LAST] | {notice_take, 1'b0}) : '0;
      o_free_valid <= valid_r[LAST] && free_r[LAST];
      o_discard_valid <= valid_r[LAST] && discard_r[LAST];
      o_release_valid <= valid_r[LAST] && release_r[LAST];
      o_result_final <= valid_r[LAST] && final_r[LAST];
      o_timeout <= valid_r[LAST] && timeout_hit_r[LAST];
      o_expire_valid <= valid_r[LAST] && expire_wait_r[LAST];
      o_probe_valid <= valid_r[LAST] && (op6.op == LOP_PROBE);
      o_probe_give <= valid_r[LAST] && (op6.op == LOP_PROBE) && give_r[LAST];
      o_mark_valid <= valid_r[LAST] && mark_r[LAST];
      o_resv_return <= resv_late | resv_waiting_r | (resv_early & ~(resv_late | resv_waiting_r));
    end
  end

  always_ff @(posedge i_clk) begin
    o_rsp_port          <= op6.req.port;
    o_rsp_vc            <= op6.req.vc;
    o_rsp.reason        <= reason6;
    o_rsp.write         <= admitted6;
    o_rsp.overwrite     <= overwrite_r[LAST];
    o_rsp.entry         <= op6.entry;
    o_rsp.bank          <= bank_r[LAST];
    o_event.port        <= op6.req.port;
    o_event.reason      <= reason6;
    o_error.reason      <= (op6.op == LOP_PORT) ? reason6 : DROP_UNEXPECTED;
    o_error.port        <= op6.req.port;
    o_error.group       <= op6.entry[ENTRY_W-1-:GROUP_W];
    o_error.seq         <= op6.seq;
    o_error.child       <= op6.req.child;
    o_cand.entry        <= op6.entry;
    o_cand.seq          <= wr_word.seq;
    o_cand.count        <= wr_word.count;
    o_cand.beats        <= count_to_beats(wr_word.count, 3'(dtype_r[LAST]));
    o_cand.children     <= children_r[LAST];
    o_cand.opcode       <= opcode_r[LAST];
    o_cand.dtype        <= dtype_r[LAST];
    o_cand.root         <= root_r[LAST];
    o_cand.result_bank  <= result_bank_r[LAST];
    o_job               <= job_r[LAST];
    o_free.entry        <= op6.entry;
    o_free.bank         <= result_bank_r[LAST];
    o_discard.entry     <= op6.entry;
    o_discard.stop_only <= stop_only_r[LAST];
    o_discard.charged   <= give_r[LAST];
    o_discard.item      <= item_r[LAST];
    o_give_item         <= item_r[LAST];
    o_mark.op           <= LOP_RESEND;
    o_mark.entry        <= op6.entry;
    o_mark.seq          <= op6.seq;
    o_mark.epoch        <= '0;
    o_release.op        <= LOP_RELEASE;
    o_release.entry     <= {op6.entry[ENTRY_W-1:3], op6.seq[2:0] - 3'(CHUNK_WINDOW)};
    o_release.seq       <= op6.seq - SEQ_W'(CHUNK_WINDOW);
    o_release.epoch     <= '0;
    o_probe_busy        <= probe_busy_r[LAST];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A granted charge never lands on an entry that an older operation completed
  a_charge_on_collect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && charge_r[LAST] |-> follow_word.state == ES_COLLECT);

  // A chunk is charged once: a charge finds no count in the written word
  a_charge_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && charge_r[LAST] |-> !follow_word.count_valid);

  // A follower whose charge held finds the charge's count written
  a_follow_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && follow_r[LAST] && !follow_fail_r[LAST] |-> follow_word.count_valid);

  // A contribution is stored only into a charged chunk
  a_stored_charged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && stored_now && contrib6 |-> wr_word.count_valid);

  a_charge_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && charge_r[LAST] |-> !$isunknown(
      i_charge_ok
  ));

  // Completion needs the sequencer to have been given the chunk
  a_res_start_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && op6.op == LOP_RES_START |-> !anomaly_r[LAST]);

  a_final_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && op6.op == LOP_FINAL |-> !anomaly_r[LAST]);

  a_discard_end_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && op6.op == LOP_DISCARD_END |-> !anomaly_r[LAST]);

  // Every child is stored at most once per sequence
  a_store_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAST] && stored_now && contrib6 |-> (follow_word.stored & own6) == '0);

  // A notice's place becomes its job in the next cycle
  a_notice_place_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      notice_take |=> o_job_valid[1] && o_job[1].kind == JOB_RETRY);

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid |-> !$isunknown(
      {wr_entry, wr_word.state, wr_word.seq}
  ));
`endif

endmodule
