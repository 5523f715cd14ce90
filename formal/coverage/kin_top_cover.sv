// =============================================================================
// kin_top_cover.sv : test plan cover points of the top-level testbench
// =============================================================================

module kin_top_cover;

  import kin_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int V = NUM_VCS;

  // ===========================================================================
  // Engine signals
  // ===========================================================================
  // The module is bound into tb_kin_top and reads the engine by name
  wire                                          clk = tb_kin_top.dut.i_clk;
  wire                                          rst_n = tb_kin_top.dut.i_rst_n;
  wire             [P-1:0][V-1:0]               adm_valid = tb_kin_top.dut.adm_valid;
  wire             [P-1:0][V-1:0]               adm_ready = tb_kin_top.dut.adm_ready;
  kin_adm_req_t    [P-1:0][V-1:0]               adm_req;
  wire             [P-1:0][V-1:0]               rsp_valid = tb_kin_top.dut.rsp_valid;
  kin_adm_rsp_t    [P-1:0][V-1:0]               rsp;
  kin_landing_t    [P-1:0][V-1:0][LAND_SLOTS-1:0] landing;
  wire                                          stop_valid = tb_kin_top.dut.stop_valid;
  wire                                          stop_group = tb_kin_top.dut.stop_group;
  wire             [ENTRY_W-1:0]                stop_entry = tb_kin_top.dut.stop_entry;
  wire             [P-1:0]                      late_valid = tb_kin_top.dut.late_valid;
  wire             [P-1:0][ENTRY_W-1:0]         late_entry = tb_kin_top.dut.late_entry;
  wire                                          grp_valid = tb_kin_top.dut.grp_valid;
  wire                                          grp_ready = tb_kin_top.dut.grp_ready;
  kin_grp_op_t                                  grp_op;
  wire                                          grp_done = tb_kin_top.dut.grp_done;
  kin_cmd_status_e                              grp_status;
  wire             [1:0]                        cand_valid = tb_kin_top.dut.cand_valid;
  kin_chunk_t      [1:0]                        cand;
  wire                                          res_start_valid = tb_kin_top.dut.res_start_valid;
  wire             [ENTRY_W-1:0]                res_start_entry = tb_kin_top.dut.res_start_entry;
  wire                                          res_done_valid = tb_kin_top.dut.res_done_valid;
  wire             [ENTRY_W-1:0]                res_done_entry = tb_kin_top.dut.res_done_entry;
  wire             [1:0]                        job_valid = tb_kin_top.dut.job_valid;
  wire             [1:0]                        job_ready = tb_kin_top.dut.job_ready;
  kin_job_t        [1:0]                        job;
  wire             [1:0]                        job_done_valid = tb_kin_top.dut.job_done_valid;
  wire             [1:0][ENTRY_W-1:0]           job_done_entry = tb_kin_top.dut.job_done_entry;
  wire                                          timeout = tb_kin_top.dut.timeout;
  kin_drop_event_t [P-1:0][1:0]                 port_drop;
  wire             [1:0]                        cand_release = tb_kin_top.dut.u_chunk_control.u_tracker.cand_release;
  wire                                          log_overflow = tb_kin_top.dut.u_csr.log_overflow;
  wire             [P-1:0]                      tx_valid = tb_kin_top.dut.o_tx_tvalid;
  wire             [P-1:0]                      tx_ready = tb_kin_top.dut.i_tx_tready;

  assign adm_req    = tb_kin_top.dut.adm_req;
  assign rsp        = tb_kin_top.dut.rsp;
  assign landing    = tb_kin_top.dut.landing;
  assign grp_op     = tb_kin_top.dut.grp_op;
  assign grp_status = tb_kin_top.dut.grp_status;
  assign cand       = tb_kin_top.dut.cand;
  assign job        = tb_kin_top.dut.job;
  assign port_drop  = tb_kin_top.dut.port_drop;

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  typedef struct {
    logic [1:0]         kind;
    logic [GROUP_W-1:0] group;
    logic [SEQ_W-1:0]   seq;
    logic [CHILD_W-1:0] child;
  } request_t;

  typedef struct {
    kin_job_e           kind;
    logic [ENTRY_W-1:0] entry;
  } job_t;

  request_t pending      [P][V][$];
  job_t     running      [2][$];
  bit       result_open  [int];
  longint   result_end   [int];
  longint   cycle = 0;
  bit       reducing     [int];
  int       children_of  [int];
  int       late_port    [int];
  int       last_kind    [P][int];
  int       recent_seqs  [int][$];
  int       arrival      [int][$];
  bit       orders       [string];
  int       replayed     [int][int];
  bit       count_dropped = 1'b0;
  kin_grp_op_e last_grp_op;

  function automatic int entry_of(input logic [GROUP_W-1:0] group, input logic [SEQ_W-1:0] seq);
    return int'(group) * ENTRIES_PER_GROUP + int'(seq) % ENTRIES_PER_GROUP;
  endfunction

  // Entry of the chunk four behind, which chunk s releases
  function automatic int behind(input int entry);
    return entry ^ (ENTRIES_PER_GROUP / 2);
  endfunction

  function automatic bit job_running(input kin_job_e kind, input int entry);
    for (int lane = 0; lane < 2; lane++) begin
      for (int index = 0; index < running[lane].size(); index++) begin
        if (running[lane][index].kind == kind && int'(running[lane][index].entry) == entry) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit landing_names(input int entry, input int skip_port);
    for (int p = 0; p < P; p++) begin
      if (p == skip_port) continue;
      for (int v = 0; v < V; v++) begin
        for (int s = 0; s < LAND_SLOTS; s++) begin
          if (landing[p][v][s].valid && int'(landing[p][v][s].entry) == entry) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit group_landing(input logic [GROUP_W-1:0] group);
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < V; v++) begin
        for (int s = 0; s < LAND_SLOTS; s++) begin
          if (landing[p][v][s].valid && landing[p][v][s].entry[ENTRY_W-1-:GROUP_W] == group) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit group_result_open(input logic [GROUP_W-1:0] group);
    foreach (result_open[entry]) begin
      if (result_open[entry] && entry / ENTRIES_PER_GROUP == int'(group)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Counts
  // ===========================================================================
  int unsigned ack_during_replay = 0;
  int unsigned replay_drop_tx_held = 0;
  int unsigned result_dup_during_resend = 0;
  int unsigned timeout_after_count_drop = 0;
  int unsigned discard_after_seen = 0;
  int unsigned same_entry_same_cycle = 0;
  int unsigned next_chunk_after_result = 0;
  int unsigned ack_with_release = 0;
  int unsigned abort_while_landing = 0;
  int unsigned install_out_of_order = 0;
  int unsigned ack_duplicate = 0;
  int unsigned discard_beside_landing = 0;
  int unsigned replay_four_entries = 0;
  int unsigned late_error_result = 0;
  int unsigned retire_busy = 0;
  int unsigned log_overflow_set = 0;
  int unsigned wide_send_up = 0;
  int unsigned all_orders = 0;
  int unsigned result_beside_contrib = 0;
  int unsigned dup_while_landing = 0;
  int unsigned retransmit_in_tree = 0;
  int unsigned abort_result_open = 0;
  int unsigned header_every_port = 0;
  int unsigned no_space = 0;
  int unsigned replay_over_half = 0;
  int unsigned release_wait = 0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int p = 0; p < P; p++) begin
        for (int v = 0; v < V; v++) pending[p][v].delete();
      end
      running[0].delete();
      running[1].delete();
      result_open.delete();
      reducing.delete();
    end else begin
      automatic int ports_with_header = 0;
      automatic bit result_taken = 1'b0;
      automatic bit contrib_taken = 1'b0;
      automatic int contrib_entry [$];
      automatic int ack_entry [$];

      // -----------------------------------------------------------------------
      // Requests and decisions
      // -----------------------------------------------------------------------
      for (int p = 0; p < P; p++) begin
        ports_with_header += (adm_valid[p] != '0);
        for (int v = 0; v < V; v++) begin
          if (adm_valid[p][v] && adm_ready[p][v]) begin
            automatic kin_adm_req_t req = adm_req[p][v];
            automatic int entry = entry_of(req.group, req.seq);
            pending[p][v].push_back('{kind: req.kind, group: req.group, seq: req.seq, child: req.child});
            last_kind[p][entry] = int'(req.kind);
            if (req.kind == 2'(KIND_RESULT)) result_taken = 1'b1;
            if (req.kind == 2'(KIND_CONTRIB)) begin
              contrib_taken = 1'b1;
              foreach (contrib_entry[index]) begin
                if (contrib_entry[index] == entry) same_entry_same_cycle++;
              end
              contrib_entry.push_back(entry);
            end
            if (req.kind == 2'(KIND_ACK)) ack_entry.push_back(entry);
          end
        end
      end
      if (ports_with_header == P) header_every_port++;
      if (result_taken && contrib_taken) result_beside_contrib++;
      foreach (ack_entry[a]) begin
        foreach (contrib_entry[c]) begin
          if (contrib_entry[c] == behind(ack_entry[a])) ack_with_release++;
        end
      end

      for (int p = 0; p < P; p++) begin
        for (int v = 0; v < V; v++) begin
          if (rsp_valid[p][v] && pending[p][v].size() != 0) begin
            automatic request_t req = pending[p][v].pop_front();
            automatic int entry = entry_of(req.group, req.seq);
            automatic kin_drop_e reason = rsp[p][v].reason;
            case (req.kind)
              2'(KIND_ACK): begin
                if (reason == DROP_NONE && job_running(JOB_REPLAY, entry)) ack_during_replay++;
                if (reason == DROP_DUPLICATE) ack_duplicate++;
              end
              2'(KIND_RESULT): begin
                if (reason == DROP_DUPLICATE && job_running(JOB_RESEND, entry)) result_dup_during_resend++;
              end
              default: begin
                if (reason == DROP_REPLAY && (tx_valid & ~tx_ready) != '0) replay_drop_tx_held++;
                if (reason == DROP_REPLAY &&
                    tb_kin_top.dut.u_chunk_control.job_places[1] > kin_track_pkg::JOB_QUEUE_DEPTH / 2)
                  replay_over_half++;
                if (reason == DROP_DUPLICATE && landing_names(entry, -1)) dup_while_landing++;
                if ((reason == DROP_DUPLICATE || reason == DROP_REPLAY) && reducing.exists(entry))
                  retransmit_in_tree++;
                if (reason == DROP_NONE) begin
                  if (result_end.exists(behind(entry)) && cycle - result_end[behind(entry)] <= 100)
                    next_chunk_after_result++;
                  if (!arrival.exists(entry)) arrival[entry] = {};
                  arrival[entry].push_back(int'(req.child));
                  if (recent_seqs.exists(int'(req.group))) begin
                    automatic int group = int'(req.group);
                    for (int index = 0; index < recent_seqs[group].size(); index++) begin
                      automatic int ahead = (recent_seqs[group][index] - int'(req.seq)) & 16'hFFFF;
                      if (ahead >= 1 && ahead <= 3) install_out_of_order++;
                    end
                    if (recent_seqs[group].size() < 8) recent_seqs[group].push_back(int'(req.seq));
                  end
                end
                if (reason == DROP_COUNT) count_dropped = 1'b1;
                if (reason == DROP_NO_SPACE) no_space++;
              end
            endcase
          end
        end
      end

      // -----------------------------------------------------------------------
      // Chunks, results and jobs
      // -----------------------------------------------------------------------
      for (int lane = 0; lane < 2; lane++) begin
        if (cand_valid[lane]) begin
          automatic int entry = int'(cand[lane].entry);
          reducing[entry] = 1'b1;
          children_of[entry] = int'(cand[lane].children);
          if (int'(cand[lane].children) == 4 && arrival.exists(entry) && arrival[entry].size() == 4) begin
            automatic string order = $sformatf("%0d%0d%0d%0d", arrival[entry][0], arrival[entry][1],
                                               arrival[entry][2], arrival[entry][3]);
            if (!orders.exists(order)) begin
              orders[order] = 1'b1;
              if (orders.size() == 24) all_orders++;
            end
          end
          arrival.delete(entry);
        end
      end
      if (res_start_valid) result_open[int'(res_start_entry)] = 1'b1;
      if (res_done_valid) reducing.delete(int'(res_done_entry));
      for (int lane = 0; lane < 2; lane++) begin
        if (job_valid[lane] && job_ready[lane]) begin
          automatic int entry = int'(job[lane].entry);
          running[lane].push_back('{kind: job[lane].kind, entry: job[lane].entry});
          if (job[lane].kind == JOB_UP && children_of.exists(entry) && children_of[entry] > 8) wide_send_up++;
          if (job[lane].kind == JOB_REPLAY) begin
            automatic int group = entry / ENTRIES_PER_GROUP;
            replayed[group][entry] = 1;
            if (replayed[group].size() == 4) begin
              replay_four_entries++;
              replayed[group].delete();
            end
          end
        end
        if (job_done_valid[lane]) begin
          automatic int entry = int'(job_done_entry[lane]);
          if (result_open.exists(entry)) result_end[entry] = cycle;
          result_open.delete(entry);
          for (int index = 0; index < running[lane].size(); index++) begin
            if (int'(running[lane][index].entry) == entry) begin
              running[lane].delete(index);
              break;
            end
          end
        end
      end
      if (timeout && count_dropped) timeout_after_count_drop++;

      // -----------------------------------------------------------------------
      // Errors and discards
      // -----------------------------------------------------------------------
      for (int p = 0; p < P; p++) begin
        if (late_valid[p]) begin
          automatic int entry = int'(late_entry[p]);
          late_port[entry] = p;
          if (last_kind[p].exists(entry) && last_kind[p][entry] == int'(KIND_RESULT)) late_error_result++;
        end
      end
      if (stop_valid && !stop_group) begin
        automatic int entry = int'(stop_entry);
        if (reducing.exists(entry)) discard_after_seen++;
        if (landing_names(entry, late_port.exists(entry) ? late_port[entry] : -1)) discard_beside_landing++;
        reducing.delete(entry);
      end
      if (stop_valid && stop_group) begin
        for (int index = 0; index < ENTRIES_PER_GROUP; index++) begin
          reducing.delete(int'(stop_entry) / ENTRIES_PER_GROUP * ENTRIES_PER_GROUP + index);
        end
      end

      // -----------------------------------------------------------------------
      // Group operations and registers
      // -----------------------------------------------------------------------
      if (grp_valid && grp_ready) begin
        last_grp_op = grp_op.op;
        if (grp_op.op == GOP_ABORT && group_landing(grp_op.group)) abort_while_landing++;
        if (grp_op.op == GOP_ABORT && group_result_open(grp_op.group)) abort_result_open++;
        if (grp_op.op == GOP_INSTALL) recent_seqs[int'(grp_op.group)] = {};
      end
      if (grp_done && last_grp_op == GOP_RETIRE && grp_status == CST_BUSY) retire_busy++;
      if (log_overflow) log_overflow_set++;
      release_wait += cand_release[0] + cand_release[1];
    end
  end

  final begin
    $display("COVER ack_during_replay %0d", ack_during_replay);
    $display("COVER replay_drop_tx_held %0d", replay_drop_tx_held);
    $display("COVER result_dup_during_resend %0d", result_dup_during_resend);
    $display("COVER timeout_after_count_drop %0d", timeout_after_count_drop);
    $display("COVER discard_after_seen %0d", discard_after_seen);
    $display("COVER same_entry_same_cycle %0d", same_entry_same_cycle);
    $display("COVER next_chunk_after_result %0d", next_chunk_after_result);
    $display("COVER ack_with_release %0d", ack_with_release);
    $display("COVER abort_while_landing %0d", abort_while_landing);
    $display("COVER install_out_of_order %0d", install_out_of_order);
    $display("COVER ack_duplicate %0d", ack_duplicate);
    $display("COVER discard_beside_landing %0d", discard_beside_landing);
    $display("COVER replay_four_entries %0d", replay_four_entries);
    $display("COVER late_error_result %0d", late_error_result);
    $display("COVER retire_busy %0d", retire_busy);
    $display("COVER log_overflow_set %0d", log_overflow_set);
    $display("COVER wide_send_up %0d", wide_send_up);
    $display("COVER all_orders %0d", all_orders);
    $display("COVER result_beside_contrib %0d", result_beside_contrib);
    $display("COVER dup_while_landing %0d", dup_while_landing);
    $display("COVER retransmit_in_tree %0d", retransmit_in_tree);
    $display("COVER abort_result_open %0d", abort_result_open);
    $display("COVER header_every_port %0d", header_every_port);
    $display("COVER no_space %0d", no_space);
    $display("COVER replay_over_half %0d", replay_over_half);
    $display("COVER release_wait %0d", release_wait);
  end

endmodule

bind tb_kin_top kin_top_cover u_cover ();
