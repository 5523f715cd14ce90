// =============================================================================
// kin_recovery.sv : timeouts, chunk discard and group operations
// =============================================================================

module kin_recovery
  import kin_pkg::*;
  import kin_track_pkg::*;
#(
    parameter int P = NUM_PORTS,
    parameter int V = NUM_VCS,
    parameter int K = NUM_BANKS
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    output logic             [     TIME_W-1:0]                              o_now,
    // sweep operations, one source per lane
    output logic             [            1:0]                              o_sweep_valid,
    output logic             [            1:0]                              o_sweep_due,
    output logic             [            1:0]                              o_sweep_urgent,
    output kin_int_op_t      [            1:0]                              o_sweep_op,
    input  logic             [            1:0]                              i_sweep_take,
    // discard end, install and probe operations
    output logic             [            1:0]                              o_rec_valid,
    output kin_int_op_t      [            1:0]                              o_rec_op,
    input  logic             [            1:0]                              i_rec_take,
    output logic             [DISCARD_DEPTH:0]                              o_discard_count,
    // from the lanes
    input  logic             [            1:0]                              i_discard_valid,
    input  kin_discard_req_t [            1:0]                              i_discard,
    input  logic             [            1:0]                              i_expire_valid,
    input  logic             [            1:0]                              i_probe_valid,
    input  logic             [            1:0]                              i_probe_busy,
    input  logic             [            1:0]                              i_probe_give,
    input  kin_return_t      [            1:0]                              i_give_item,
    // never-written slots back to the slot allocator
    output logic                                                            o_return_valid,
    input  logic                                                            i_return_ready,
    output kin_return_t                                                     o_return_item,
    output logic                                                            o_abort_active,
    output logic             [    GROUP_W-1:0]                              o_abort_group,
    // group operations
    input  logic                                                            i_grp_valid,
    output logic                                                            o_grp_ready,
    input  kin_grp_op_t                                                     i_grp_op,
    output logic                                                            o_grp_done,
    output kin_cmd_status_e                                                 o_grp_status,
    output logic                                                            o_grp_refused,
    // landing registers and stop broadcast
    input  kin_landing_t     [          P-1:0][      V-1:0][LAND_SLOTS-1:0] i_landing,
    output logic                                                            o_stop_valid,
    output logic                                                            o_stop_group,
    output logic             [    ENTRY_W-1:0]                              o_stop_entry,
    output logic                                                            o_withdraw_valid,
    output logic             [    ENTRY_W-1:0]                              o_withdraw_entry,
    // cancel port, shared with the result frees
    input  logic                                                            i_free_cancel_valid,
    input  logic             [    ENTRY_W-1:0]                              i_free_cancel_entry,
    output logic                                                            o_free_cancel_grant,
    output logic                                                            o_cancel_valid,
    output logic                                                            o_cancel_group,
    output logic             [    ENTRY_W-1:0]                              o_cancel_entry,
    // result frees waiting for a bank
    input  logic                                                            i_result_free_valid,
    input  kin_free_pend_t                                                  i_result_free,
    output logic                                                            o_result_free_grant,
    // quiesce checks
    output logic             [    GROUP_W-1:0]                              o_query_group,
    input  logic                                                            i_jobs_group_busy,
    input  logic                                                            i_frees_group_busy,
    output logic                                                            o_reduce_hold,
    input  logic                                                            i_reduce_idle,
    output logic                                                            o_busy_query_valid,
    output logic             [    GROUP_W-1:0]                              o_busy_query_group,
    input  logic                                                            i_busy,
    output logic                                                            o_acct_valid,
    output logic             [    GROUP_W-1:0]                              o_acct_group,
    input  logic                                                            i_acct_done,
    input  logic                                                            i_acct_zero,
    // bank free walkers
    output logic             [          K-1:0]                              o_free_valid,
    input  logic             [          K-1:0]                              i_free_ready,
    output kin_free_req_t    [          K-1:0]                              o_free_req,
    input  logic             [          K-1:0]                              i_free_done_valid,
    input  logic             [          K-1:0][ENTRY_W-1:0]                 i_free_done_entry
);

  localparam int SLOT_INDEX_W = $clog2(DISCARD_DEPTH);
  localparam int SETTLE_CYCLES = 4;
  localparam int HOLD_CYCLES = 4;

  // ===========================================================================
  // Time base and sweep
  // ===========================================================================
  logic [                TICK_W-1:0]                             tick_r;
  logic [                TIME_W-1:0]                             now_r;
  logic [$clog2(SWEEP_INTERVAL)-1:0]                             interval_r;
  logic [                       1:0][                       1:0] owed_r;
  logic [                       1:0]                             due;
  logic [                       1:0]                             urgent;
  logic [                       1:0][                HALF_W-1:0] sweep_index_r;

  // Timed-out chunks that found no discard slot, one queue per lane. A chunk
  // that finds its queue full waits for the sweep's next visit.
  logic [                       1:0]                             expire_ready;
  logic [                       1:0]                             expire_valid;
  logic [                       1:0][               ENTRY_W-1:0] expire_entry;
  logic [                       1:0]                             expire_offer;
  logic                                                          lane1_expire_due;
  logic                                                          lane0_hold;
  logic                                                          lane0_hold_r;
  logic [                       1:0]                             expire_take;
  logic [                       1:0]                             expire_used_r;
  logic                                                          slot_free;
  logic [           DISCARD_DEPTH:0]                             disc_count_r;
  // Only the queue's handshake is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                       1:0][$clog2(EXPIRE_DEPTH+1)-1:0] expire_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < 2; lane++) begin : g_expire
    kin_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(EXPIRE_DEPTH)
    ) u_expire (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_expire_valid[lane] && expire_ready[lane]),
        .o_ready(expire_ready[lane]),
        .i_data (i_discard[lane].entry),
        .o_valid(expire_valid[lane]),
        .i_ready(expire_take[lane]),
        .o_data (expire_entry[lane]),
        .o_count(expire_count[lane])
    );
  end

  assign slot_free = (disc_count_r != (DISCARD_DEPTH + 1)'(DISCARD_DEPTH));

  // Forced sweeps owed
  // Every interval owes each lane one forced sweep, and any sweep taken pays
  // the oldest. An owed sweep yields to waiting headers, so that the headers
  // of one chunk that arrive together are decided back to back. Once the next
  // interval begins with it still owed (two owed), it is urgent and is taken
  // ahead of everything.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      due[lane]    = (owed_r[lane] != '0);
      urgent[lane] = owed_r[lane][1];
    end
  end

  // Expire queue heads
  // A waiting chunk takes its lane's forced sweep slot once per interval,
  // where the due sweep would take a free discard slot, and the due sweep
  // follows a cycle later. Outside the forced slots the waiting chunk stands
  // in for idle sweeps.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      expire_offer[lane] = expire_valid[lane] &&
          (!due[lane] || (!expire_used_r[lane] && slot_free));
      expire_take[lane] = i_sweep_take[lane] && expire_offer[lane];
    end
  end

  // Lane 0 hold for lane 1's expire
  // Lane 0 holds its due sweep back while the head of lane 1 has the forced
  // slot and lane 0 has no head of its own, or lane 0 would keep the last
  // free slot from lane 1. An urgent sweep of lane 0 is held one cycle at
  // most unless lane 1 is urgent too, which bounds its delay.
  assign lane1_expire_due = expire_offer[1] && due[1];
  assign lane0_hold = lane1_expire_due && !expire_offer[0] &&
      (urgent[1] || !urgent[0] || !lane0_hold_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r        <= '0;
      now_r         <= '0;
      interval_r    <= '0;
      owed_r        <= '0;
      sweep_index_r <= '0;
      expire_used_r <= '0;
      lane0_hold_r  <= 1'b0;
    end else begin
      tick_r       <= tick_r + TICK_W'(1);
      interval_r   <= interval_r + 1'b1;
      lane0_hold_r <= lane0_hold;
      if (tick_r == '1) begin
        now_r <= now_r + TIME_W'(1);
      end
      for (int lane = 0; lane < 2; lane++) begin
        logic boundary;
        logic swept;
        boundary = (interval_r == '1);
        swept    = i_sweep_take[lane] && !expire_offer[lane];
        // A sweep in the last cycle of an interval serves the next one
        owed_r[lane] <= owed_r[lane] + 2'(boundary) - 2'(swept && (due[lane] || boundary));
        if (swept) begin
          sweep_index_r[lane] <= sweep_index_r[lane] + HALF_W'(1);
          expire_used_r[lane] <= 1'b0;
        end
        if (expire_take[lane] && due[lane]) begin
          expire_used_r[lane] <= 1'b1;
        end
      end
    end
  end

  assign o_now = now_r;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_sweep_valid[lane] = 1'b1;
      o_sweep_due[lane] = due[lane];
      o_sweep_urgent[lane] = urgent[lane];
      o_sweep_op[lane].op = expire_offer[lane] ? LOP_EXPIRE : LOP_SWEEP;
      o_sweep_op[lane].entry = expire_offer[lane] ? expire_entry[lane] :
          {sweep_index_r[lane], 1'(lane)};
      o_sweep_op[lane].seq = '0;
      o_sweep_op[lane].epoch = '0;
    end
    if (lane0_hold) begin
      o_sweep_due[0]    = 1'b0;
      o_sweep_urgent[0] = 1'b0;
    end
  end

  // ===========================================================================
  // Discard table
  // ===========================================================================
  typedef enum logic [2:0] {
    DS_EMPTY  = 3'd0,
    DS_SETTLE = 3'd1,
    DS_STOP   = 3'd2,
    DS_LAND   = 3'd3,
    DS_FREE   = 3'd4,
    DS_END    = 3'd5
  } discard_state_e;

  discard_state_e                     disc_state_r          [DISCARD_DEPTH];
  logic           [      ENTRY_W-1:0] disc_entry_r          [DISCARD_DEPTH];
  logic                               disc_stop_only_r      [DISCARD_DEPTH];
  logic           [              1:0] disc_settle_r         [DISCARD_DEPTH];
  logic           [            K-1:0] disc_send_r           [DISCARD_DEPTH];
  logic           [            K-1:0] disc_done_r           [DISCARD_DEPTH];
  logic           [DISCARD_DEPTH-1:0] disc_landing_r;
  logic           [DISCARD_DEPTH-1:0] disc_give_r;
  kin_return_t                        disc_item_r           [DISCARD_DEPTH];

  logic           [DISCARD_DEPTH-1:0] disc_empty_vec;
  logic           [DISCARD_DEPTH-1:0] disc_empty_second_vec;
  logic           [DISCARD_DEPTH-1:0] disc_stop_vec;
  logic                               disc_first_found;
  logic           [ SLOT_INDEX_W-1:0] disc_first_index;
  logic                               disc_second_found;
  logic           [ SLOT_INDEX_W-1:0] disc_second_index;
  logic                               disc_stop_found;
  logic           [ SLOT_INDEX_W-1:0] disc_stop_index;
  logic           [ SLOT_INDEX_W-1:0] disc_alloc_index      [            2];

  always_comb begin
    for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
      disc_empty_vec[slot] = (disc_state_r[slot] == DS_EMPTY);
      disc_stop_vec[slot]  = (disc_state_r[slot] == DS_STOP);
    end
  end

  always_comb begin
    disc_empty_second_vec = disc_empty_vec;
    disc_empty_second_vec[disc_first_index] = 1'b0;
    disc_alloc_index[0] = disc_first_index;
    disc_alloc_index[1] = i_discard_valid[0] ? disc_second_index : disc_first_index;
  end

  assign o_discard_count = disc_count_r;

  kin_ffs #(
      .N(DISCARD_DEPTH)
  ) u_disc_first (
      .i_vec  (disc_empty_vec),
      .o_found(disc_first_found),
      .o_index(disc_first_index)
  );

  kin_ffs #(
      .N(DISCARD_DEPTH)
  ) u_disc_second (
      .i_vec  (disc_empty_second_vec),
      .o_found(disc_second_found),
      .o_index(disc_second_index)
  );

  kin_ffs #(
      .N(DISCARD_DEPTH)
  ) u_disc_stop (
      .i_vec  (disc_stop_vec),
      .o_found(disc_stop_found),
      .o_index(disc_stop_index)
  );

  // Landing registers that still name a slot's entry, or the group in work
  logic               group_landing_r;
  logic [GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    logic [DISCARD_DEPTH-1:0] slot_hit;
    logic                     group_hit;
    slot_hit  = '0;
    group_hit = 1'b0;
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        for (int tag = 0; tag < LAND_SLOTS; tag++) begin
          if (i_landing[port][vc][tag].valid) begin
            for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
              slot_hit[slot] |= (i_landing[port][vc][tag].entry == disc_entry_r[slot]);
            end
            group_hit |= (i_landing[port][vc][tag].entry[ENTRY_W-1-:GROUP_W] == group_r);
          end
        end
      end
    end
    disc_landing_r  <= slot_hit;
    group_landing_r <= group_hit;
  end

  // ===========================================================================
  // Group operations
  // ===========================================================================
  typedef enum logic [4:0] {
    G_IDLE      = 5'd0,
    G_INIT      = 5'd1,
    G_CLEAR     = 5'd2,
    G_PROBE     = 5'd3,
    G_DRAIN     = 5'd4,
    G_CANCEL    = 5'd5,
    G_STOP      = 5'd6,
    G_HOLD      = 5'd7,
    G_QUERY     = 5'd8,
    G_CHECK     = 5'd9,
    G_FREE      = 5'd10,
    G_ACCT      = 5'd11,
    G_ACCT_WAIT = 5'd12,
    G_DONE      = 5'd13,
    G_JOB_QUERY = 5'd14,
    G_JOB_CHECK = 5'd15,
    G_SCAN      = 5'd16
  } group_state_e;

  group_state_e                 gstate_r;
  group_state_e                 gstate_nxt;
  // Children and the operation code are not needed after acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  kin_grp_op_t                  gop_r;
  /* verilator lint_on UNUSEDSIGNAL */
  kin_cmd_status_e              status_r;
  logic            [  4:0]      count_r;
  logic            [  1:0][2:0] issued_r;
  logic            [  3:0]      probed_r;
  logic                         probe_busy_r;
  logic                         refused_r;
  logic            [K-1:0][3:0] bank_sent_r;
  logic            [K-1:0][3:0] bank_done_r;
  logic                         abort_active_r;
  logic                         group_free_phase;
  logic                         discard_group_busy;
  logic            [  1:0]      rec_from_group;
  kin_free_e                    group_free_mode;
  logic                         banks_sent;
  logic                         banks_done;
  logic                         returns_idle;
  logic                         scan_pending;

  assign o_query_group    = group_r;
  assign group_free_phase = (gstate_r == G_CLEAR) || (gstate_r == G_FREE);
  assign group_free_mode  = (gstate_r == G_CLEAR) ? FREE_CLEAR : FREE_ENTRY;

  always_comb begin
    banks_sent = 1'b1;
    banks_done = 1'b1;
    for (int bank = 0; bank < K; bank++) begin
      banks_sent &= (bank_sent_r[bank] == 4'(ENTRIES_PER_GROUP));
      banks_done &= (bank_done_r[bank] == 4'(ENTRIES_PER_GROUP));
    end
  end

  // Entry i of a group serves the first sequence at or after the start with low bits i
  function automatic logic [SEQ_W-1:0] first_seq(input logic [SEQ_W-1:0] start,
                                                 input logic [2:0] index);
    logic [2:0] offset;
    offset = index - start[2:0];
    return start + SEQ_W'(offset);
  endfunction

  always_comb begin
    gstate_nxt = gstate_r;
    case (gstate_r)
      G_IDLE: begin
        if (i_grp_valid) begin
          case (i_grp_op.op)
            GOP_INSTALL: gstate_nxt = G_INIT;
            GOP_ABORT:   gstate_nxt = G_DRAIN;
            default:     gstate_nxt = G_PROBE;
          endcase
        end
      end
      G_INIT:      if (issued_r[0] == 3'd4 && issued_r[1] == 3'd4) gstate_nxt = G_CLEAR;
      G_CLEAR:     if (banks_sent && banks_done) gstate_nxt = G_DONE;
      G_PROBE: begin
        if (probed_r == 4'd8) begin
          gstate_nxt = probe_busy_r ? G_DONE : G_JOB_QUERY;
        end
      end
      // A retained result whose job waits on a stalled port refuses the retire
      G_JOB_QUERY: gstate_nxt = G_JOB_CHECK;
      G_JOB_CHECK: gstate_nxt = (i_busy || i_jobs_group_busy) ? G_DONE : G_DRAIN;
      G_DRAIN:     if (count_r == 5'(DRAIN_CYCLES)) gstate_nxt = G_SCAN;
      // Every entry is read once more to give back what it charged and never wrote
      G_SCAN:      if (probed_r == 4'd8 && !scan_pending) gstate_nxt = G_CANCEL;
      G_CANCEL:    gstate_nxt = G_STOP;
      G_STOP:      if (count_r == 5'(ENTRIES_PER_GROUP - 1)) gstate_nxt = G_HOLD;
      G_HOLD:      if (count_r >= 5'(HOLD_CYCLES) && i_reduce_idle) gstate_nxt = G_QUERY;
      G_QUERY:     gstate_nxt = G_CHECK;
      G_CHECK: begin
        if (!i_busy && !i_jobs_group_busy && !i_frees_group_busy && !group_landing_r &&
            !discard_group_busy) begin
          gstate_nxt = G_FREE;
        end else begin
          gstate_nxt = G_QUERY;
        end
      end
      G_FREE:      if (banks_sent && banks_done && returns_idle) gstate_nxt = G_ACCT;
      G_ACCT:      gstate_nxt = G_ACCT_WAIT;
      G_ACCT_WAIT: if (i_acct_done) gstate_nxt = G_DONE;
      default:     gstate_nxt = G_IDLE;
    endcase
  end

  always_comb begin
    discard_group_busy = 1'b0;
    for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
      discard_group_busy |= (disc_state_r[slot] != DS_EMPTY) &&
          (disc_entry_r[slot][ENTRY_W-1-:GROUP_W] == group_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gstate_r       <= G_IDLE;
      count_r        <= '0;
      issued_r       <= '0;
      probed_r       <= '0;
      probe_busy_r   <= 1'b0;
      refused_r      <= 1'b0;
      abort_active_r <= 1'b0;
      status_r       <= CST_OK;
      group_r        <= '0;
    end else begin
      gstate_r <= gstate_nxt;
      count_r  <= (gstate_nxt != gstate_r) ? '0 : count_r + 5'(count_r != '1);

      if (gstate_r == G_IDLE && i_grp_valid) begin
        gop_r          <= i_grp_op;
        group_r        <= i_grp_op.group;
        issued_r       <= '0;
        probed_r       <= '0;
        probe_busy_r   <= 1'b0;
        refused_r      <= 1'b0;
        status_r       <= CST_OK;
        abort_active_r <= (i_grp_op.op == GOP_ABORT);
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (i_rec_take[lane] && rec_from_group[lane]) begin
          issued_r[lane] <= issued_r[lane] + 3'd1;
        end
      end

      if (gstate_r == G_SCAN) begin
        probed_r <= probed_r + 4'(i_probe_valid[0]) + 4'(i_probe_valid[1]);
      end

      if (gstate_r == G_JOB_CHECK) begin
        issued_r <= '0;
        probed_r <= '0;
      end

      if (gstate_r == G_PROBE) begin
        probed_r <= probed_r + 4'(i_probe_valid[0]) + 4'(i_probe_valid[1]);
        probe_busy_r <= probe_busy_r || (i_probe_valid[0] && i_probe_busy[0]) ||
            (i_probe_valid[1] && i_probe_busy[1]);
        if (probed_r == 4'd8) begin
          issued_r <= '0;
          if (probe_busy_r) begin
            status_r  <= CST_BUSY;
            refused_r <= 1'b1;
          end
        end
      end

      if (gstate_r == G_JOB_CHECK) begin
        if (i_busy || i_jobs_group_busy) begin
          status_r  <= CST_BUSY;
          refused_r <= 1'b1;
        end else begin
          abort_active_r <= 1'b1;
        end
      end

      if (gstate_r == G_ACCT_WAIT && i_acct_done && !i_acct_zero) begin
        status_r <= CST_BUSY;
      end

      if (gstate_r == G_DONE) begin
        abort_active_r <= 1'b0;
      end
    end
  end

  assign o_grp_ready        = (gstate_r == G_IDLE);
  assign o_grp_done         = (gstate_r == G_DONE);
  assign o_grp_status       = status_r;
  assign o_grp_refused      = refused_r;
  assign o_abort_active     = abort_active_r;
  assign o_abort_group      = group_r;
  assign o_reduce_hold      = (gstate_r == G_HOLD);

  assign o_busy_query_valid = (gstate_r == G_QUERY) || (gstate_r == G_JOB_QUERY);
  assign o_busy_query_group = group_r;
  assign o_acct_valid       = (gstate_r == G_ACCT);
  assign o_acct_group       = group_r;

  // ===========================================================================
  // Operations offered to the lanes
  // ===========================================================================
  logic [1:0]                    end_found;
  logic [1:0][ SLOT_INDEX_W-1:0] end_index;
  logic [1:0][DISCARD_DEPTH-1:0] end_vec;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
        end_vec[lane][slot] = (disc_state_r[slot] == DS_END) && (disc_entry_r[slot][0] == 1'(lane));
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_end
    kin_ffs #(
        .N(DISCARD_DEPTH)
    ) u_end (
        .i_vec  (end_vec[lane]),
        .o_found(end_found[lane]),
        .o_index(end_index[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [2:0] index;
      index = {issued_r[lane][1:0], 1'(lane)};
      rec_from_group[lane] = ((gstate_r == G_INIT) || (gstate_r == G_PROBE) ||
                              (gstate_r == G_SCAN)) && (issued_r[lane] < 3'd4);
      o_rec_op[lane].op = (gstate_r == G_INIT) ? LOP_INIT : LOP_PROBE;
      o_rec_op[lane].entry = {group_r, index};
      o_rec_op[lane].seq = first_seq(gop_r.start_seq, index);
      o_rec_op[lane].epoch = gop_r.epoch;
      if (!rec_from_group[lane]) begin
        o_rec_op[lane].op    = LOP_DISCARD_END;
        o_rec_op[lane].entry = disc_entry_r[end_index[lane]];
      end
      o_rec_valid[lane] = rec_from_group[lane] || end_found[lane];
    end
  end

  // ===========================================================================
  // Stop broadcast and cancel
  // ===========================================================================
  logic group_stop;
  logic disc_stop_grant;

  assign group_stop      = (gstate_r == G_STOP);
  assign disc_stop_grant = disc_stop_found && !group_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stop_valid     <= 1'b0;
      o_withdraw_valid <= 1'b0;
    end else begin
      o_stop_valid     <= group_stop || disc_stop_found;
      o_withdraw_valid <= group_stop || disc_stop_found;
    end
  end

  always_ff @(posedge i_clk) begin
    o_stop_group     <= group_stop;
    o_stop_entry     <= group_stop ? {group_r, count_r[2:0]} : disc_entry_r[disc_stop_index];
    o_withdraw_entry <= group_stop ? {group_r, count_r[2:0]} : disc_entry_r[disc_stop_index];
  end

  // The cancel leaves from a register, because the replicator takes it
  // into its context lookup. The job queues here see it in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cancel_valid <= 1'b0;
    end else begin
      o_cancel_valid <= (gstate_r == G_CANCEL) || i_free_cancel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cancel_group <= (gstate_r == G_CANCEL);
    o_cancel_entry <= (gstate_r == G_CANCEL) ? {group_r, 3'd0} : i_free_cancel_entry;
  end

  assign o_free_cancel_grant = (gstate_r != G_CANCEL);

  // ===========================================================================
  // Bank free ports: group operation, then discards, then result frees
  // ===========================================================================
  logic [K-1:0]                    port_free;
  logic [K-1:0]                    take_group;
  logic [K-1:0]                    take_disc;
  logic [K-1:0][ SLOT_INDEX_W-1:0] disc_bank_index;
  logic [K-1:0]                    disc_bank_found;
  logic [K-1:0][DISCARD_DEPTH-1:0] disc_bank_vec;
  logic                            take_result;

  always_comb begin
    for (int bank = 0; bank < K; bank++) begin
      port_free[bank] = !o_free_valid[bank] || i_free_ready[bank];
      for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
        disc_bank_vec[bank][slot] = (disc_state_r[slot] == DS_FREE) && disc_send_r[slot][bank];
      end
    end
  end

  for (genvar bank = 0; bank < K; bank++) begin : g_bank_pick
    kin_ffs #(
        .N(DISCARD_DEPTH)
    ) u_pick (
        .i_vec  (disc_bank_vec[bank]),
        .o_found(disc_bank_found[bank]),
        .o_index(disc_bank_index[bank])
    );
  end

  always_comb begin
    take_result = 1'b0;
    for (int bank = 0; bank < K; bank++) begin
      take_group[bank] = port_free[bank] && group_free_phase &&
          (bank_sent_r[bank] != 4'(ENTRIES_PER_GROUP));
      take_disc[bank] = port_free[bank] && !take_group[bank] && disc_bank_found[bank];
      if (port_free[bank] && !take_group[bank] && !take_disc[bank] && i_result_free_valid &&
          i_result_free.bank == BANK_W'(bank)) begin
        take_result = 1'b1;
      end
    end
  end

  assign o_result_free_grant = take_result;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_free_valid <= '0;
      bank_sent_r  <= '0;
      bank_done_r  <= '0;
    end else begin
      if (gstate_nxt != gstate_r) begin
        bank_sent_r <= '0;
        bank_done_r <= '0;
      end
      for (int bank = 0; bank < K; bank++) begin
        if (take_group[bank]) begin
          bank_sent_r[bank] <= bank_sent_r[bank] + 4'd1;
        end
        if (group_free_phase && i_free_done_valid[bank] &&
            i_free_done_entry[bank][ENTRY_W-1-:GROUP_W] == group_r) begin
          bank_done_r[bank] <= bank_done_r[bank] + 4'd1;
        end
        if (port_free[bank]) begin
          o_free_valid[bank] <= take_group[bank] || take_disc[bank] ||
              (take_result && i_result_free.bank == BANK_W'(bank));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < K; bank++) begin
      if (take_group[bank]) begin
        o_free_req[bank].mode  <= group_free_mode;
        o_free_req[bank].entry <= {group_r, bank_sent_r[bank][2:0]};
      end else if (take_disc[bank]) begin
        o_free_req[bank].mode  <= FREE_ENTRY;
        o_free_req[bank].entry <= disc_entry_r[disc_bank_index[bank]];
      end else if (take_result && i_result_free.bank == BANK_W'(bank)) begin
        o_free_req[bank].mode  <= FREE_RESULT;
        o_free_req[bank].entry <= i_result_free.entry;
      end
    end
  end

  // ===========================================================================
  // Discard slot progress
  // ===========================================================================
  // Slots taken, kept as a register because admission's resource checks
  // start from it. A slot empties after a stop-only stop or at its discard
  // end, which a lane takes as its recovery operation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_count_r <= '0;
    end else begin
      disc_count_r <= disc_count_r + (DISCARD_DEPTH + 1)'(i_discard_valid[0]) +
          (DISCARD_DEPTH + 1)'(i_discard_valid[1]) -
          (DISCARD_DEPTH + 1)'(disc_stop_grant && disc_stop_only_r[disc_stop_index]) -
          (DISCARD_DEPTH + 1)'(i_rec_take[0] && !rec_from_group[0]) -
          (DISCARD_DEPTH + 1)'(i_rec_take[1] && !rec_from_group[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
        disc_state_r[slot] <= DS_EMPTY;
      end
    end else begin
      for (int slot = 0; slot < DISCARD_DEPTH; slot++) begin
        case (disc_state_r[slot])
          DS_SETTLE: begin
            disc_settle_r[slot] <= disc_settle_r[slot] + 2'd1;
            if (disc_settle_r[slot] == 2'(SETTLE_CYCLES - 1)) begin
              disc_state_r[slot] <= DS_STOP;
            end
          end
          DS_STOP: begin
            if (disc_stop_grant && disc_stop_index == SLOT_INDEX_W'(slot)) begin
              disc_state_r[slot]  <= disc_stop_only_r[slot] ? DS_EMPTY : DS_LAND;
              disc_settle_r[slot] <= '0;
            end
          end
          // The landing check lags the stop by two cycles
          DS_LAND: begin
            if (disc_settle_r[slot] != 2'd3) begin
              disc_settle_r[slot] <= disc_settle_r[slot] + 2'd1;
            end else if (!disc_landing_r[slot]) begin
              disc_state_r[slot] <= DS_FREE;
              disc_send_r[slot]  <= '1;
              disc_done_r[slot]  <= '0;
            end
          end
          DS_FREE: begin
            for (int bank = 0; bank < K; bank++) begin
              if (take_disc[bank] && disc_bank_index[bank] == SLOT_INDEX_W'(slot)) begin
                disc_send_r[slot][bank] <= 1'b0;
              end
              if (i_free_done_valid[bank] && !disc_send_r[slot][bank] &&
                  i_free_done_entry[bank] == disc_entry_r[slot]) begin
                disc_done_r[slot][bank] <= 1'b1;
              end
            end
            // The slot ends only once its return has left
            if (disc_done_r[slot] == '1 && !disc_give_r[slot]) begin
              disc_state_r[slot] <= DS_END;
            end
          end
          DS_END: begin
            if (i_rec_take[disc_entry_r[slot][0]] && !rec_from_group[disc_entry_r[slot][0]] &&
                end_index[disc_entry_r[slot][0]] == SLOT_INDEX_W'(slot)) begin
              disc_state_r[slot] <= DS_EMPTY;
            end
          end
          default: ;
        endcase
      end
      for (int port = 0; port < 2; port++) begin
        if (i_discard_valid[port]) begin
          disc_state_r[disc_alloc_index[port]]     <= DS_SETTLE;
          disc_settle_r[disc_alloc_index[port]]    <= '0;
          disc_entry_r[disc_alloc_index[port]]     <= i_discard[port].entry;
          disc_stop_only_r[disc_alloc_index[port]] <= i_discard[port].stop_only;
          disc_item_r[disc_alloc_index[port]]      <= i_discard[port].item;
        end
      end
    end
  end

  // ===========================================================================
  // Never-written returns
  // ===========================================================================
  // A discard keeps its return in its slot, and an abort's scan keeps one per
  // entry of the group, so the returns waiting are bounded by the slots. The
  // abort's returns go first, because its scan waits for them.
  logic        [ENTRIES_PER_GROUP-1:0] scan_give_r;
  kin_return_t                         scan_item_r [ENTRIES_PER_GROUP];
  logic                                scan_found;
  logic        [                  2:0] scan_index;
  logic                                give_found;
  logic        [     SLOT_INDEX_W-1:0] give_index;
  logic                                return_load;

  kin_ffs #(
      .N(ENTRIES_PER_GROUP)
  ) u_scan_pick (
      .i_vec  (scan_give_r),
      .o_found(scan_found),
      .o_index(scan_index)
  );

  kin_ffs #(
      .N(DISCARD_DEPTH)
  ) u_give_pick (
      .i_vec  (disc_give_r),
      .o_found(give_found),
      .o_index(give_index)
  );

  assign return_load  = (scan_found || give_found) && (!o_return_valid || i_return_ready);
  assign returns_idle = !o_return_valid && !scan_found && !give_found;
  assign scan_pending = scan_found || (i_probe_give != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_return_valid <= 1'b0;
      scan_give_r    <= '0;
      disc_give_r    <= '0;
    end else begin
      if (return_load) begin
        o_return_valid <= 1'b1;
      end else if (i_return_ready) begin
        o_return_valid <= 1'b0;
      end
      if (return_load && scan_found) begin
        scan_give_r[scan_index] <= 1'b0;
      end
      if (return_load && !scan_found) begin
        disc_give_r[give_index] <= 1'b0;
      end
      // The discard request names the entry of every lane operation
      for (int lane = 0; lane < 2; lane++) begin
        if (i_probe_give[lane]) begin
          scan_give_r[i_discard[lane].entry[2:0]] <= 1'b1;
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (i_discard_valid[port]) begin
          disc_give_r[disc_alloc_index[port]] <= i_discard[port].charged;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (return_load) begin
      o_return_item <= scan_found ? scan_item_r[scan_index] : disc_item_r[give_index];
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (i_probe_give[lane]) begin
        scan_item_r[i_discard[lane].entry[2:0]] <= i_give_item[lane];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_discard_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(disc_count_r) == DISCARD_DEPTH - $countones(
      disc_empty_vec
  ));

  a_discard_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_discard_valid[0] |-> disc_first_found);

  a_discard_room_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_discard_valid[1] |-> (i_discard_valid[0] ? disc_second_found : disc_first_found));

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_valid[0] && !i_free_ready[0] |=> o_free_valid[0] && $stable(
      o_free_req[0]
  ));

  a_grp_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grp_done |=> !o_grp_done);

  a_grp_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_valid && o_grp_ready |=> gstate_r != G_IDLE);

  a_return_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_return_valid && !i_return_ready |=> o_return_valid && $stable(
      o_return_item
  ));

  // A scan return never lands on a place still waiting
  for (genvar lane = 0; lane < 2; lane++) begin : g_scan_room
    a_scan_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_probe_give[lane] |-> !scan_give_r[i_discard[lane].entry[2:0]]);
  end

  a_discard_give_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_discard_valid[0] |-> !disc_give_r[disc_alloc_index[0]]);

  // An owed sweep is paid within SWEEP_DUE_BOUND cycles of its interval's
  // start. Two owed sweeps mean the oldest has waited a full interval, and
  // from then on lane 1 pays within two cycles and lane 0 within four.
  localparam int SWEEP_DUE_BOUND = SWEEP_INTERVAL + 3;

  for (genvar lane = 0; lane < 2; lane++) begin : g_sweep_due
    a_sweep_due_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        urgent[lane] [* (SWEEP_DUE_BOUND - SWEEP_INTERVAL + 1)] |=> !urgent[lane]);

    a_sweep_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[lane] != 2'd3);
  end

  a_withdraw_with_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_withdraw_valid == o_stop_valid);
`endif

endmodule
