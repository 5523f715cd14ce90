// =============================================================================
// tb_kin_egress.sv : replicator and egress port testbench
// =============================================================================

module tb_kin_egress;

  import kin_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int P = NUM_PORTS;
  localparam int K = NUM_BANKS;
  localparam int V = NUM_VCS;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int BANK_FIFO_DEPTH = 4;
  localparam int BANK_PENDING = 2;
  // A bank's read lane queues 4 requests and holds 4 more looked up
  localparam int RLANE_PENDING = 8;
  localparam int RLANE_LATENCY = 5;
  localparam int RLANE_LATENCY_SLOW = 8;
  // Beat 0 offered in the third cycle after the request, head table free
  localparam int RLANE_LATENCY_FREE = 2;
  // A stalled lane starts the reading jobs of its emit FIFO and started FIFO
  localparam int STARTED_AHEAD = kin_egress_pkg::EMIT_DEPTH + kin_egress_pkg::STARTED_DEPTH;

  int                                         random_jobs;
  bit                                         back_to_back;
  bit                                         notice_slow;
  bit                                         round_length;
  int                                         cyc;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================
  logic                                       clk;
  logic                                       rst_n;
  logic                                       enable;

  logic            [        1:0]              job_valid;
  logic            [        1:0]              job_ready;
  kin_job_t        [        1:0]              job;
  logic            [        1:0]              job_spared;
  logic            [        1:0]              done_valid;
  logic            [        1:0][ENTRY_W-1:0] done_entry;
  logic                                       cancel_valid;
  logic                                       cancel_group;
  logic            [ENTRY_W-1:0]              cancel_entry;
  logic                                       query_valid;
  logic            [GROUP_W-1:0]              query_group;
  logic                                       busy;
  logic                                       ctx_valid;
  logic            [GROUP_W-1:0]              ctx_group;
  kin_ctx_t                                   ctx;
  logic            [      K-1:0][        1:0] rread_valid;
  logic            [      K-1:0][        1:0] rread_ready;
  kin_rread_req_t  [      K-1:0][        1:0] rread_req;
  logic            [      K-1:0][        1:0] rbeat_valid;
  logic            [      K-1:0][        1:0] rbeat_ready;
  kin_rread_beat_t [      K-1:0][        1:0] rbeat;
  logic            [      K-1:0][        1:0] rbeat_soon;
  logic            [      P-1:0]              tx_tvalid;
  logic            [      P-1:0]              tx_tready;
  logic            [      P-1:0][ BEAT_W-1:0] tx_tdata;
  logic            [      P-1:0][ KEEP_W-1:0] tx_tkeep;
  logic            [      P-1:0]              tx_tlast;
  kin_tuser_t      [      P-1:0]              tx_tuser;
  logic            [      P-1:0][      V-1:0] tx_credit;
  logic            [      P-1:0]              link_ready;
  logic            [      P-1:0][      V-1:0] tx_packet;
  logic                                       prep_valid;
  kin_prep_t                                  prep;
  logic                                       arm_valid;
  logic            [ENTRY_W-1:0]              arm_entry;
  kin_served_t                                served;

  initial clk = 1'b0;
  always #1 clk = !clk;

  kin_egress u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_enable          (enable),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_job_spared      (job_spared),
      .o_job_done_valid  (done_valid),
      .o_job_done_entry  (done_entry),
      .o_served          (served),
      .i_prep_valid      (prep_valid),
      .i_prep            (prep),
      .i_arm_valid       (arm_valid),
      .i_arm_entry       (arm_entry),
      .i_cancel_valid    (cancel_valid),
      .i_cancel_group    (cancel_group),
      .i_cancel_entry    (cancel_entry),
      .i_busy_query_valid(query_valid),
      .i_busy_query_group(query_group),
      .o_busy            (busy),
      .o_ctx_valid       (ctx_valid),
      .o_ctx_group       (ctx_group),
      .i_ctx             (ctx),
      .o_rread_valid     (rread_valid),
      .i_rread_ready     (rread_ready),
      .o_rread_req       (rread_req),
      .i_rbeat_valid     (rbeat_valid),
      .o_rbeat_ready     (rbeat_ready),
      .i_rbeat           (rbeat),
      .i_rbeat_soon      (rbeat_soon),
      .o_tx_tvalid       (tx_tvalid),
      .i_tx_tready       (tx_tready),
      .o_tx_tdata        (tx_tdata),
      .o_tx_tkeep        (tx_tkeep),
      .o_tx_tlast        (tx_tlast),
      .o_tx_tuser        (tx_tuser),
      .i_tx_credit       (tx_credit),
      .i_link_ready      (link_ready),
      .o_tx_packet       (tx_packet)
  );

  // ===========================================================================
  // Failure and watchdog
  // ===========================================================================
  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cyc);
    $fatal(1, reason);
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
    end
  end

  // ===========================================================================
  // Reference data
  // ===========================================================================
  function automatic int elem_bytes(input int dtype);
    case (dtype)
      int'(DT_FP32), int'(DT_INT32): return 4;
      int'(DT_BF16), int'(DT_FP16):  return 2;
      default:                       return 1;
    endcase
  endfunction

  function automatic int beats_of(input int count, input int dtype);
    return (count * elem_bytes(dtype) + 127) / 128;
  endfunction

  // Valid bytes of payload beat b
  function automatic int beat_bytes(input int count, input int dtype, input int b);
    int total;
    total = count * elem_bytes(dtype);
    return (b < beats_of(count, dtype) - 1) ? 128 : total - 128 * b;
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] value);
    logic [31:0] h;
    h = value ^ (value >> 16);
    h = h * 32'h7feb352d;
    h = h ^ (h >> 15);
    h = h * 32'h846ca68b;
    return h ^ (h >> 16);
  endfunction

  // Bank contents, including bytes past the count, which the engine must zero
  function automatic logic [BEAT_W-1:0] bank_data(input int entry, input int seq, input int b);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      data[32*word+:32] =
          mix(32'(entry) * 32'h9E3779B1 ^ mix(32'(seq) << 8 ^ 32'(b) << 24 ^ 32'(word)));
    end
    return data;
  endfunction

  // ===========================================================================
  // Group contexts and the lookup model
  // ===========================================================================
  kin_ctx_t ctx_table   [int];
  logic     gct_valid_r;
  int       gct_group_r;

  function automatic kin_ctx_t make_ctx(input int children, input bit root);
    kin_ctx_t value;
    value = '0;
    for (int c = 0; c < MAX_CHILDREN; c++) begin
      value.child_port[c] = EXT_PORT_W'($urandom);
    end
    value.children     = NCHILD_W'(children);
    value.root         = root;
    value.parent_child = CHILD_W'($urandom);
    value.parent_port  = EXT_PORT_W'($urandom);
    value.timeout      = TIMEOUT_W'($urandom);
    value.epoch        = EPOCH_W'($urandom);
    value.state        = GS_ACTIVE;
    return value;
  endfunction

  always @(posedge clk) begin
    gct_valid_r <= ctx_valid;
    gct_group_r <= int'(ctx_group);
    if (rst_n && ctx_valid && !ctx_table.exists(int'(ctx_group))) begin
      fail($sformatf("context lookup of unknown group %0d", ctx_group));
    end
    if (gct_valid_r) begin
      ctx <= ctx_table[gct_group_r];
    end else begin
      ctx <= '1;
    end
  end

  // ===========================================================================
  // Jobs and expected packets
  // ===========================================================================
  typedef struct {
    kin_job_t job;
    int       lane;
    int       group;
    bit       optional;
    int       total;
    int       received;
    int       skipped;
    int       dones;
    int       accept_cycle;
    int       done_cycle;
    int       wire_cycle;
    int       wire_beats;
    int       per_port[P];
    int       lost_port;
    int       last_wire;
    bit       prepared;      // registered at the arm, before the tracker's job
    bit       claimed;       // the tracker's job for it was accepted
    bit       orphan;        // the tracker's job never comes, so no done
    int       orphan_cycle;
    int       arm_cycle;
    int       claim_cycle;
    int       served;        // reports that the emission ended before the claim
    int       served_cycle;  // first of those reports
  } job_rec_t;

  typedef struct {
    int id;
    int kind;
    int child;
    int ext;
  } exp_pkt_t;

  typedef struct {
    int seq;
    int beats;
    int written;
  } result_t;

  job_rec_t jobs       [int];
  int       job_count;
  exp_pkt_t expected   [P]   [V] [$];
  kin_job_t pending    [2]   [$];
  // Jobs sent with the tracker's spared mark, and the records of those that
  // no prepared job absorbed
  bit       spare_keys       [string];
  bit       spared_ids       [int];
  int       outstanding[2]   [$];
  result_t  results    [int];
  int       writing    [$];

  function automatic string spare_key(input kin_job_t j);
    return $sformatf("%0d %0d %0d", j.kind, j.entry, j.seq);
  endfunction

  task automatic add_result(input int entry, input int seq, input int beats, input int written);
    results[entry] = '{seq: seq, beats: beats, written: written};
    if (written < beats) begin
      writing.push_back(entry);
    end
  endtask

  // Result of the job in its bank, then the job itself
  task automatic queue_job(input int lane, input kin_job_e kind, input int group, input int seq,
                           input int count, input int dtype, input int child, input int bank,
                           input int written);
    kin_job_t value;
    int entry;
    entry        = group * 8 + (seq % 8);
    value.kind   = kind;
    value.entry  = ENTRY_W'(entry);
    value.seq    = SEQ_W'(seq);
    value.epoch  = EPOCH_W'($urandom);
    value.count  = COUNT_W'(count);
    value.beats  = BEATS_W'(beats_of(count, dtype));
    value.opcode = kin_op_e'($urandom_range(0, 2));
    value.dtype  = kin_dtype_e'(dtype);
    value.child  = CHILD_W'(child);
    value.bank   = BANK_W'(bank);
    if (kind != JOB_ACK_UP && kind != JOB_RETRY) begin
      add_result(entry, seq, beats_of(count, dtype), written);
    end
    pending[lane].push_back(value);
  endtask

  function automatic void expect_packets(input int id);
    kin_ctx_t c;
    kin_job_t j;
    j = jobs[id].job;
    c = ctx_table[jobs[id].group];
    case (j.kind)
      JOB_MULTICAST: begin
        for (int child = 0; child < int'(c.children); child++) begin
          expected[child%P][1].push_back('{id, int'(KIND_RESULT), child, int'(c.child_port[child])
                                         });
          jobs[id].total++;
          jobs[id].per_port[child%P]++;
        end
      end
      JOB_REPLAY, JOB_RETRY: begin
        expected[int'(j.child)%P][1].push_back('{id,
                                               (j.kind == JOB_RETRY) ? int'(KIND_RETRY) :
                                                   int'(KIND_RESULT), int'(j.child),
                                               int'(c.child_port[j.child])});
        jobs[id].total++;
        jobs[id].per_port[int'(j.child)%P]++;
      end
      default: begin
        expected[int'(j.seq)%P][0].push_back(
            '{id, (j.kind == JOB_ACK_UP) ? int'(KIND_ACK) : int'(KIND_CONTRIB),
            int'(c.parent_child), int'(c.parent_port)});
        jobs[id].total++;
        jobs[id].per_port[int'(j.seq)%P]++;
      end
    endcase
  endfunction

  // Record of a job expected on the wire, from the tracker or prepared and
  // armed here
  function automatic int record_job(input kin_job_t j, input int lane, input int group, input bit prepared);
    int id;
    id = job_count;
    jobs[id] = '{
        job: j,
        lane: lane,
        group: group,
        optional: 0,
        total: 0,
        received: 0,
        skipped: 0,
        dones: 0,
        accept_cycle: cyc,
        done_cycle: -1,
        wire_cycle: -1,
        wire_beats: 0,
        per_port: '{default: 0},
        lost_port: -1,
        last_wire: -1,
        prepared: prepared,
        claimed: 0,
        orphan: 0,
        orphan_cycle: -1,
        arm_cycle: prepared ? cyc : -1,
        claim_cycle: -1,
        served: 0,
        served_cycle: -1
    };
    expect_packets(id);
    outstanding[lane].push_back(id);
    job_count++;
    return id;
  endfunction

  function automatic int record_prepared(input kin_job_t j, input int lane, input int group);
    return record_job(j, lane, group, 1'b1);
  endfunction

  // A cancel by entry never drops a multicast, a send-up or an acknowledgement up
  function automatic bit job_matches(input kin_job_t j, input bit by_group, input int entry);
    return by_group ? (int'(j.entry) / 8 == entry / 8) :
        (int'(j.entry) == entry && !(j.kind inside {JOB_MULTICAST, JOB_UP, JOB_ACK_UP}));
  endfunction

  // Slots dropped for a tracker job that came before their context
  int prep_yields = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      prep_yields += $countones(u_dut.u_replicator.g_lane[0].u_lane.u_prep.yield_hit);
      prep_yields += $countones(u_dut.u_replicator.g_lane[1].u_lane.u_prep.yield_hit);
    end
  end

  // A tracker job for a prepared result claims the prepared record
  function automatic bit shown_served(input kin_job_t j);
    for (int slot = 0; slot < PREP_DEPTH; slot++) begin
      if (served.valid[slot] && served.entry[slot] == j.entry && served.seq[slot] == j.seq) return 1;
    end
    return 0;
  endfunction

  function automatic bit claim_prepared(input int lane, input kin_job_t j);
    foreach (outstanding[lane][index]) begin
      int id;
      id = outstanding[lane][index];
      if (jobs[id].prepared && !jobs[id].claimed && !jobs[id].orphan &&
          jobs[id].job.entry == j.entry && jobs[id].job.seq == j.seq &&
          jobs[id].job.kind == j.kind) begin
        if (jobs[id].job != j)
          fail($sformatf("tracker job for entry %0d differs from the prepared one", j.entry));
        // A send-up whose packet has left is shown served before its claim
        if (lane == 0 && jobs[id].total != 0 && jobs[id].received == jobs[id].total &&
            jobs[id].served == 0 && !shown_served(j))
          fail($sformatf("send-up of entry %0d claimed after its packet with no served report",
                         j.entry));
        jobs[id].claimed = 1;
        jobs[id].claim_cycle = cyc;
        return 1;
      end
    end
    return 0;
  endfunction

  // A slot shown served names a prepared send-up whose tracker job has not
  // come, and stays shown while that job stays away. One whose job came after
  // it was first shown, or after a cancel, stays shown until its done. A
  // send-up whose group is aborted after it ended can still be shown until the
  // cancel arrives.
  int served_reports = 0;
  int group_cancel_cycle[int];

  always @(posedge clk) begin
    if (rst_n && cancel_valid && cancel_group) group_cancel_cycle[int'(cancel_entry) / 8] = cyc;
  end

  function automatic bit served_before_cancel(input int id);
    int group;
    group = int'(jobs[id].job.entry) / 8;
    return jobs[id].orphan && (!group_cancel_cycle.exists(group) ||
                               group_cancel_cycle[group] <= jobs[id].orphan_cycle ||
                               group_cancel_cycle[group] >= cyc);
  endfunction

  always @(posedge clk) begin
    for (int slot = 0; slot < PREP_DEPTH; slot++) begin
      if (rst_n && served.valid[slot]) begin
        int found;
        found = -1;
        foreach (outstanding[0][index]) begin
          int id;
          id = outstanding[0][index];
          if (jobs[id].prepared && !jobs[id].orphan && jobs[id].job.kind == JOB_UP &&
              jobs[id].job.entry == served.entry[slot] && jobs[id].job.seq == served.seq[slot] &&
              (!jobs[id].claimed || jobs[id].claim_cycle == cyc || jobs[id].optional ||
               (jobs[id].served_cycle >= 0 && jobs[id].served_cycle <= jobs[id].claim_cycle)))
            found = id;
        end
        if (found < 0) begin
          foreach (jobs[id]) begin
            if (jobs[id].prepared && jobs[id].job.kind == JOB_UP &&
                jobs[id].job.entry == served.entry[slot] && jobs[id].job.seq == served.seq[slot] &&
                served_before_cancel(id))
              found = id;
          end
        end
        if (found < 0) begin
          fail($sformatf("served report for entry %0d seq %0d with no waiting send-up",
                         served.entry[slot], served.seq[slot]));
        end else begin
          jobs[found].served++;
          if (jobs[found].served_cycle < 0) jobs[found].served_cycle = cyc;
        end
        served_reports++;
      end
    end
  end

  // A done is never given while its own slot is still shown, because the
  // tracker skips the records of shown slots when it clears a done. Sampled
  // between edges, when the outstanding jobs still hold the one done now.
  always @(negedge clk) begin
    if (rst_n && done_valid[0]) begin
      int hidden;
      hidden = 0;
      foreach (outstanding[0][index]) begin
        int id;
        id = outstanding[0][index];
        if (int'(jobs[id].job.entry) == int'(done_entry[0]) &&
            !(jobs[id].job.kind == JOB_UP && shown_served(jobs[id].job)))
          hidden++;
      end
      if (hidden == 0)
        fail($sformatf("done for entry %0d while every job of the entry is shown served",
                       done_entry[0]));
    end
  end

  // A send-up claimed after its slot was shown stays shown until its done
  always @(negedge clk) begin
    if (rst_n) begin
      foreach (outstanding[0][index]) begin
        int id;
        id = outstanding[0][index];
        if (jobs[id].prepared && jobs[id].job.kind == JOB_UP && !jobs[id].orphan &&
            !jobs[id].optional && jobs[id].claimed && jobs[id].claim_cycle < cyc &&
            jobs[id].served_cycle >= 0 && jobs[id].served_cycle <= jobs[id].claim_cycle &&
            !shown_served(jobs[id].job) &&
            !(done_valid[0] && int'(done_entry[0]) == int'(jobs[id].job.entry)))
          fail($sformatf("send-up of entry %0d claimed after its end and not shown before its done",
                         jobs[id].job.entry));
      end
    end
  end

  // The tracker marks a send-up at the edge after its slot is shown served,
  // and a parent's answer to the partial can reach its upward query only
  // some cycles after the last beat is taken on the wire. A send-up still
  // unclaimed when its last beat leaves must therefore be shown at least a
  // cycle before. Returns the cycles from the first showing to the last
  // beat, or -1 when the rule does not apply.
  function automatic int served_margin(input int id);
    if (jobs[id].job.kind != JOB_UP || !jobs[id].prepared || jobs[id].orphan ||
        jobs[id].total == 0 || jobs[id].received != jobs[id].total ||
        jobs[id].claim_cycle < jobs[id].last_wire)
      return -1;
    if (jobs[id].served_cycle < 0 || jobs[id].served_cycle >= jobs[id].last_wire)
      fail($sformatf("send-up %0d unclaimed at its last beat (cycle %0d), first served report at %0d",
                     id, jobs[id].last_wire, jobs[id].served_cycle));
    return jobs[id].last_wire - jobs[id].served_cycle;
  endfunction

  // Notice headers formed in the result lane's emit stage, per entry. With
  // no cancels running, a notice must be reported done one cycle after its
  // header was formed and never before.
  bit notice_check = 0;
  int notice_formed[int][$];
  int notices_formed = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_replicator.g_lane[1].u_lane.u_emit.load &&
        u_dut.u_replicator.g_lane[1].u_lane.u_emit.notice) begin
      notice_formed[int'(u_dut.u_replicator.g_lane[1].u_lane.u_emit.job.entry)].push_back(cyc);
      notices_formed++;
    end
  end

  function automatic void check_notice_formed(input int entry);
    int formed;
    if (!notice_formed.exists(entry) || notice_formed[entry].size() == 0) begin
      fail($sformatf("notice for entry %0d done before its header was formed", entry));
    end
    formed = notice_formed[entry].pop_front();
    if (cyc - formed != 1) begin
      fail($sformatf("notice for entry %0d done %0d cycles after its header", entry, cyc - formed));
    end
  endfunction

  // Job drivers, cancels and done events
  int cancel_q_group[$];
  int cancel_q_entry[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid    <= '0;
      cancel_valid <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (job_valid[lane] && job_ready[lane]) begin
          if (claim_prepared(lane, job[lane])) begin
            // Absorbed by its prepared job, which already has a record
          end else begin
            int id;
            id = record_job(job[lane], lane, int'(job[lane].entry) / 8, 1'b0);
            if (job_spared[lane]) begin
              jobs[id].optional = 1;
              spared_ids[id]    = 1;
            end
          end
          void'(pending[lane].pop_front());
        end
      end

      // Jobs accepted at this edge are also cancelled by the cancel sampled here
      if (cancel_valid) begin
        for (int lane = 0; lane < 2; lane++) begin
          for (int index = 0; index < outstanding[lane].size(); index++) begin
            int id;
            id = outstanding[lane][index];
            if (job_matches(jobs[id].job, cancel_group, int'(cancel_entry))) begin
              jobs[id].optional = 1;
            end
          end
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (done_valid[lane]) begin
          int found;
          found = -1;
          for (int index = 0; index < outstanding[lane].size(); index++) begin
            if (found < 0 && int'(jobs[outstanding[lane][index]].job.entry) == int'(done_entry[lane])) begin
              found = index;
            end
          end
          if (found < 0) begin
            fail($sformatf("job done on lane %0d for entry %0d with no job", lane, done_entry[lane]
                 ));
          end
          if (jobs[outstanding[lane][found]].prepared && !jobs[outstanding[lane][found]].claimed) begin
            fail($sformatf("done for prepared entry %0d before the tracker's job", done_entry[lane]
                 ));
          end
          if (notice_check && jobs[outstanding[lane][found]].job.kind == JOB_RETRY) begin
            check_notice_formed(int'(done_entry[lane]));
          end
          jobs[outstanding[lane][found]].dones++;
          jobs[outstanding[lane][found]].done_cycle = cyc;
          outstanding[lane].delete(found);
        end
      end

      for (int lane = 0; lane < 2; lane++) begin
        job_spared[lane] <= (pending[lane].size() != 0) && spare_keys.exists(spare_key(pending[lane][0]));
        job_valid[lane] <= (pending[lane].size() != 0);
        if (pending[lane].size() != 0) begin
          job[lane] <= pending[lane][0];
        end
      end

      if (cancel_q_entry.size() != 0) begin
        cancel_valid <= 1'b1;
        cancel_group <= cancel_q_group.pop_front() != 0;
        cancel_entry <= ENTRY_W'(cancel_q_entry.pop_front());
      end else begin
        cancel_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Bank model: result reads per bank and lane
  // ===========================================================================
  typedef struct {
    int entry;
    int beats;
    int start;
    int next;
    bit whole;
  } read_t;

  typedef struct {
    int                beat;
    bit                last;
    logic [BEAT_W-1:0] data;
  } rbeat_t;

  read_t  reads          [K][2][$];
  int     rbeats_read    [2];
  rbeat_t bank_out       [K][2][$];
  rbeat_t returning      [K][2][$];
  int     whole_reads;
  int     bank_stall_pct;
  int     bank_latency;
  int     bank_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      rread_ready <= '0;
      rbeat_valid <= '0;
      rbeat_soon  <= '0;
      foreach (returning[bank, lane]) returning[bank][lane].delete();
    end else begin
      // Results being written, a beat now and then
      foreach (writing[index]) begin
        int entry;
        entry = writing[index];
        if (results[entry].written < results[entry].beats && $urandom_range(0, 2) == 0) begin
          results[entry].written++;
        end
      end
      writing = writing.find(entry) with (results[entry].written < results[entry].beats);

      for (int bank = 0; bank < K; bank++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (rread_valid[bank][lane] && rread_ready[bank][lane]) begin
            kin_rread_req_t req;
            req = rread_req[bank][lane];
            if (req.lane != 1'(lane)) begin
              fail("result read on the wrong lane port");
            end
            if (!results.exists(int'(req.entry))) begin
              fail($sformatf("result read of entry %0d with no result", req.entry));
            end
            if (int'(req.beats) != results[int'(req.entry)].beats) begin
              fail($sformatf(
                   "result read of entry %0d for %0d beats, result has %0d",
                   req.entry,
                   req.beats,
                   results[int'(req.entry)].beats
                   ));
            end
            if (ctx_table.exists(int'(req.entry) / 8) &&
                req.whole != (int'(ctx_table[int'(req.entry) / 8].children) > P)) begin
              fail($sformatf("result read of entry %0d with the whole flag %0d for %0d children",
                             req.entry, req.whole, ctx_table[int'(req.entry) / 8].children));
            end
            whole_reads += int'(req.whole);
            reads[bank][lane].push_back('{int'(req.entry), int'(req.beats), cyc + bank_latency - 1,
                                          0, req.whole});
          end

          if (rbeat_valid[bank][lane] && rbeat_ready[bank][lane]) begin
            void'(bank_out[bank][lane].pop_front());
            rbeats_read[lane]++;
          end

          // A beat read last cycle is offered now
          if (returning[bank][lane].size() != 0) begin
            bank_out[bank][lane].push_back(returning[bank][lane].pop_front());
          end

          // One beat per cycle, never past the written count, and a whole read
          // only once every beat is written
          if (reads[bank][lane].size() != 0 && bank_out[bank][lane].size() < BANK_FIFO_DEPTH &&
              cyc >= reads[bank][lane][0].start && $urandom_range(
                  0, 99
              ) >= bank_stall_pct) begin
            int entry;
            int b;
            int beats;
            entry = reads[bank][lane][0].entry;
            b     = reads[bank][lane][0].next;
            beats = reads[bank][lane][0].beats;
            if (reads[bank][lane][0].whole ? results[entry].written >= beats :
                b < results[entry].written) begin
              returning[bank][lane].push_back('{b, b == beats - 1,
                                              bank_data(entry, results[entry].seq, b)});
              reads[bank][lane][0].next++;
              if (reads[bank][lane][0].next == beats) begin
                void'(reads[bank][lane].pop_front());
              end
            end
          end

          rread_ready[bank][lane] <= (reads[bank][lane].size() < bank_pending) && ($urandom_range(
              0, 99
          ) >= bank_stall_pct);
          rbeat_valid[bank][lane] <= (bank_out[bank][lane].size() != 0);
          rbeat_soon[bank][lane] <= (bank_out[bank][lane].size() + returning[bank][lane].size() != 0);
          if (bank_out[bank][lane].size() != 0) begin
            rbeat[bank][lane].lane <= 1'(lane);
            rbeat[bank][lane].beat <= BEAT_IDX_W'(bank_out[bank][lane][0].beat);
            rbeat[bank][lane].last <= bank_out[bank][lane][0].last;
            rbeat[bank][lane].data <= bank_out[bank][lane][0].data;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Switch core model: credits, tready and packet checks per port
  // ===========================================================================
  int                             allot        [P] [V];
  bit                             hold         [P] [V];
  int                             stall_port;
  int                             credit_delay;
  int                             stretch_pct;
  int                             tready_pct;
  int                             credit_seen  [P] [V];
  int                             received     [P] [V];
  int                             initial_left [P] [V];
  int                             stretch_end  [P] [V];
  int                             returns      [P] [V] [$];
  int                             sent_beats   [P];
  int                             first_beat   [P];
  int                             last_beat    [P];
  int                             packets_seen [P] [V];
  int                             packet_count [P] [V];
  int                             measure_from;

  // Packet in progress per port and VC
  bit                             in_packet    [P] [V];
  int                             packet_id    [P] [V];
  int                             packet_beat  [P] [V];

  logic       [P-1:0]             prev_stall;
  logic       [P-1:0][BEAT_W-1:0] prev_data;
  logic       [P-1:0]             prev_last;
  kin_tuser_t [P-1:0]             prev_user;

  int                             lossy_port;
  int                             lossy_from;

  function automatic bit may_skip(input int port, input int id);
    return jobs[id].optional || (port == lossy_port && id >= lossy_from);
  endfunction

  function automatic bit header_is(input exp_pkt_t pkt, input logic [BEAT_W-1:0] data);
    kin_job_t j;
    j = jobs[pkt.id].job;
    return data[9:8] == 2'(pkt.kind) && data[25:16] == 10'(jobs[pkt.id].group) &&
        data[55:40] == j.seq && data[60:56] == 5'(pkt.child);
  endfunction

  function automatic bit header_only(input int kind);
    return kind == int'(KIND_ACK) || kind == int'(KIND_RETRY);
  endfunction

  task automatic check_header(input int port, input int vc, input exp_pkt_t pkt,
                              input logic [BEAT_W-1:0] data, input logic [KEEP_W-1:0] keep,
                              input logic last, input kin_tuser_t user);
    kin_job_t j;
    logic [127:0] known;
    j = jobs[pkt.id].job;
    known = '0;
    known[7:0] = '1;
    known[15:8] = 8'b0111_1111;
    known[25:16] = '1;
    known[39:32] = '1;
    known[60:40] = '1;
    known[76:64] = '1;
    if (data[7:0] != 8'hA1) fail($sformatf("port %0d: magic %h", port, data[7:0]));
    if (data[9:8] != 2'(pkt.kind)) fail($sformatf("port %0d: kind %0d", port, data[9:8]));
    if (data[11:10] != 2'(j.opcode)) fail($sformatf("port %0d: opcode", port));
    if (data[14:12] != 3'(j.dtype)) fail($sformatf("port %0d: dtype", port));
    if (int'(data[25:16]) != jobs[pkt.id].group) fail($sformatf("port %0d: group", port));
    if (data[39:32] != j.epoch) fail($sformatf("port %0d: epoch", port));
    if (data[55:40] != j.seq) fail($sformatf("port %0d: seq", port));
    if (int'(data[60:56]) != pkt.child) begin
      fail($sformatf("port %0d: child %0d, expected %0d", port, data[60:56], pkt.child));
    end
    // An acknowledgement or notice carries a count of zero and ends on its header
    if (data[76:64] != (header_only(pkt.kind) ? '0 : j.count))
      fail($sformatf("port %0d: count", port));
    if ((data[127:0] & ~known) != '0) fail($sformatf("port %0d: reserved header bits set", port));
    if (data[BEAT_W-1:128] != '0) fail($sformatf("port %0d: header bits above 127 set", port));
    if (keep != '1) fail($sformatf("port %0d: header tkeep not all ones", port));
    if (last != header_only(pkt.kind))
      fail($sformatf("port %0d: header tlast %0b", port, last));
    if (int'(user.ext_port) != pkt.ext) fail($sformatf("port %0d: ext port", port));
    if (int'(user.vc) != vc || user.poison) fail($sformatf("port %0d: tuser", port));
  endtask

  task automatic check_payload(input int port, input int vc, input exp_pkt_t pkt, input int b,
                               input logic [BEAT_W-1:0] data, input logic [KEEP_W-1:0] keep,
                               input logic last, input kin_tuser_t user);
    kin_job_t j;
    int bytes;
    logic [BEAT_W-1:0] want;
    logic [KEEP_W-1:0] want_keep;
    j = jobs[pkt.id].job;
    bytes = beat_bytes(int'(j.count), int'(j.dtype), b);
    want = bank_data(int'(j.entry), int'(j.seq), b);
    want_keep = '0;
    for (int lane_byte = 0; lane_byte < KEEP_W; lane_byte++) begin
      if (lane_byte < bytes) begin
        want_keep[lane_byte] = 1'b1;
      end else begin
        want[8*lane_byte+:8] = '0;
      end
    end
    if (data != want) fail($sformatf("port %0d vc %0d: payload beat %0d data", port, vc, b));
    if (keep != want_keep) fail($sformatf("port %0d vc %0d: payload beat %0d tkeep", port, vc, b));
    if (last != (b == int'(j.beats) - 1)) fail($sformatf("port %0d: tlast on beat %0d", port, b));
    if (int'(user.ext_port) != pkt.ext) fail($sformatf("port %0d: payload ext port", port));
    if (int'(user.vc) != vc || user.poison) fail($sformatf("port %0d: payload tuser", port));
  endtask

  always @(posedge clk) begin
    for (int port = 0; port < P; port++) begin
      // Bus held while not taken
      if (rst_n && prev_stall[port] && link_ready[port] && enable) begin
        if (!tx_tvalid[port] || tx_tdata[port] != prev_data[port] || tx_tlast[port] != prev_last[port] ||
            tx_tuser[port] != prev_user[port]) begin
          fail($sformatf("port %0d: beat changed while tready was low", port));
        end
      end
      prev_stall[port] <= tx_tvalid[port] && !tx_tready[port];
      prev_data[port]  <= tx_tdata[port];
      prev_last[port]  <= tx_tlast[port];
      prev_user[port]  <= tx_tuser[port];

      if (tx_tvalid[port] && !(link_ready[port] && enable)) begin
        fail($sformatf("port %0d: tvalid while link-ready or enable is low", port));
      end

      // The core abandons an unfinished packet when the link goes down
      if (!link_ready[port]) begin
        for (int vc = 0; vc < V; vc++) begin
          if (in_packet[port][vc]) begin
            void'(expected[port][vc].pop_front());
            in_packet[port][vc] = 0;
          end
        end
      end

      if (tx_tvalid[port] && tx_tready[port]) begin
        int vc;
        vc = int'(tx_tuser[port].vc);
        // Credits pulsed before this cycle are all the port may use
        received[port][vc]++;
        if (received[port][vc] > credit_seen[port][vc]) begin
          fail($sformatf(
               "port %0d vc %0d: beat %0d sent with %0d credits",
               port,
               vc,
               received[port][vc],
               credit_seen[port][vc]
               ));
        end
        returns[port][vc].push_back(cyc + $urandom_range(1, credit_delay));

        if (!in_packet[port][vc]) begin
          // Skip packets of cancelled jobs that never ran
          while (expected[port][vc].size() != 0 && may_skip(
              port, expected[port][vc][0].id
          ) && !header_is(
              expected[port][vc][0], tx_tdata[port]
          )) begin
            jobs[expected[port][vc][0].id].skipped++;
            void'(expected[port][vc].pop_front());
          end
          if (expected[port][vc].size() == 0) begin
            fail($sformatf("port %0d vc %0d: packet with no expectation", port, vc));
          end
          check_header(port, vc, expected[port][vc][0], tx_tdata[port], tx_tkeep[port],
                       tx_tlast[port], tx_tuser[port]);
          packet_id[port][vc] = expected[port][vc][0].id;
          if (packet_id[port][vc] >= measure_from) begin
            if (first_beat[port] < 0) first_beat[port] = cyc;
            last_beat[port] = cyc;
            sent_beats[port]++;
          end
          if (jobs[packet_id[port][vc]].wire_cycle < 0) begin
            // A slot is shown served in the cycle its header is taken at the earliest
            if (jobs[packet_id[port][vc]].served_cycle >= 0 &&
                jobs[packet_id[port][vc]].served_cycle < cyc)
              fail($sformatf("send-up of entry %0d reported served before its header",
                             jobs[packet_id[port][vc]].job.entry));
            jobs[packet_id[port][vc]].wire_cycle = cyc;
          end
          jobs[packet_id[port][vc]].wire_beats++;
          jobs[packet_id[port][vc]].last_wire = cyc;
          if (tx_tlast[port]) begin
            jobs[packet_id[port][vc]].received++;
            packets_seen[port][vc]++;
            void'(expected[port][vc].pop_front());
          end else begin
            in_packet[port][vc]   = 1;
            packet_beat[port][vc] = 0;
          end
        end else begin
          check_payload(port, vc, expected[port][vc][0], packet_beat[port][vc], tx_tdata[port],
                        tx_tkeep[port], tx_tlast[port], tx_tuser[port]);
          jobs[packet_id[port][vc]].wire_beats++;
          jobs[packet_id[port][vc]].last_wire = cyc;
          if (packet_id[port][vc] >= measure_from) begin
            last_beat[port] = cyc;
            sent_beats[port]++;
          end
          packet_beat[port][vc]++;
          if (tx_tlast[port]) begin
            in_packet[port][vc] = 0;
            jobs[packet_id[port][vc]].received++;
            packets_seen[port][vc]++;
            void'(expected[port][vc].pop_front());
          end
        end
      end

      for (int vc = 0; vc < V; vc++) begin
        if (tx_packet[port][vc]) packet_count[port][vc]++;
        if (!link_ready[port]) begin
          credit_seen[port][vc] = 0;
          received[port][vc]    = 0;
        end else if (tx_credit[port][vc]) begin
          credit_seen[port][vc]++;
        end
      end
    end
  end

  // Credits: full allotment once the link is up, then one back per beat
  always @(posedge clk) begin
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        if (!link_ready[port]) begin
          initial_left[port][vc] = allot[port][vc];
          returns[port][vc].delete();
          tx_credit[port][vc] <= 1'b0;
        end else begin
          logic pulse;
          pulse = 1'b0;
          if (stretch_pct != 0 && $urandom_range(0, 999) < stretch_pct) begin
            stretch_end[port][vc] = cyc + $urandom_range(30, 300);
          end
          if (!hold[port][vc] && cyc >= stretch_end[port][vc]) begin
            if (initial_left[port][vc] != 0) begin
              pulse = 1'b1;
              initial_left[port][vc]--;
            end else if (returns[port][vc].size() != 0 && returns[port][vc][0] <= cyc) begin
              pulse = 1'b1;
              void'(returns[port][vc].pop_front());
            end
          end
          tx_credit[port][vc] <= pulse;
        end
      end
      tx_tready[port] <= (port != stall_port) && ($urandom_range(0, 99) < tready_pct);
    end
  end

  // ===========================================================================
  // Busy queries
  // ===========================================================================
  bit query_pending;
  int query_cycle;
  int query_expect;  // 1 busy, 0 idle, -1 either
  int queries_busy;
  int queries_idle;

  // Busy must be set for a job seen on the wire and not yet done, and clear
  // when no job of the group can be running.
  function automatic int busy_expectation(input int group, input int at);
    bit must;
    bit may;
    must = 0;
    may  = 0;
    foreach (jobs[id]) begin
      if (jobs[id].group == group && jobs[id].accept_cycle < at &&
          (jobs[id].done_cycle < 0 || jobs[id].done_cycle > at)) begin
        may = 1;
        if (jobs[id].wire_cycle >= 0 && jobs[id].wire_cycle <= at) must = 1;
      end
    end
    return must ? 1 : may ? -1 : 0;
  endfunction

  always @(posedge clk) begin
    if (query_pending && !query_valid) begin
      int want;
      want = busy_expectation(int'(query_group), query_cycle);
      if (want == 1 && !busy) fail($sformatf("busy clear for running group %0d", query_group));
      if (want == 0 && busy) fail($sformatf("busy set for idle group %0d", query_group));
      if (busy) queries_busy++;
      else queries_idle++;
      query_pending <= 0;
    end
    if (query_valid) begin
      query_pending <= 1;
      query_cycle   <= cyc;
      query_valid   <= 1'b0;
    end
  end

  task automatic ask_busy(input int group, input int want);
    @(negedge clk);
    query_valid = 1'b1;
    query_group = GROUP_W'(group);
    @(posedge clk);
    @(negedge clk);
    if (want >= 0 && busy != want[0]) begin
      fail($sformatf("busy for group %0d is %0b, expected %0d", group, busy, want));
    end
  endtask

  // ===========================================================================
  // Test steps
  // ===========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit all_idle();
    bit idle;
    idle = (pending[0].size() == 0) && (pending[1].size() == 0) && (outstanding[0].size() == 0) &&
        (outstanding[1].size() == 0);
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        for (int index = 0; index < expected[port][vc].size(); index++) begin
          job_rec_t rec;
          rec = jobs[expected[port][vc][index].id];
          if (port == lossy_port && expected[port][vc][index].id >= lossy_from) continue;
          if (!rec.optional || rec.received != 0) idle = 0;
        end
        if (in_packet[port][vc]) idle = 0;
      end
    end
    return idle;
  endfunction

  // Jobs done can still have beats in the port FIFOs, so the ports must also
  // stay quiet with credits flowing before leftover expectations are dropped.
  task automatic drain();
    int saved;
    int quiet;
    while (!all_idle()) @(posedge clk);
    saved = stretch_pct;
    stretch_pct = 0;
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        stretch_end[port][vc] = 0;
      end
    end
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (tx_tvalid != '0) ? 0 : quiet + 1;
    end
    stretch_pct = saved;
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        for (int index = 0; index < expected[port][vc].size(); index++) begin
          jobs[expected[port][vc][index].id].skipped++;
        end
        expected[port][vc].delete();
      end
    end
  endtask

  function automatic void check_jobs(input string step);
    foreach (jobs[id]) begin
      if (jobs[id].orphan) begin
        if (jobs[id].dones != 0) fail($sformatf("%s: orphan job %0d has a done", step, id));
      end else if (jobs[id].dones != 1) begin
        fail($sformatf("%s: job %0d has %0d done events", step, id, jobs[id].dones));
      end
      if (jobs[id].lost_port >= 0) begin
        if (jobs[id].received < jobs[id].total - jobs[id].per_port[jobs[id].lost_port]) begin
          fail($sformatf(
               "%s: job %0d sent %0d of %0d packets off the dropped link",
               step,
               id,
               jobs[id].received,
               jobs[id].total
               ));
        end
      end else if (!jobs[id].optional && jobs[id].received != jobs[id].total) begin
        fail($sformatf(
             "%s: job %0d sent %0d of %0d packets", step, id, jobs[id].received, jobs[id].total));
      end
      if (jobs[id].optional && jobs[id].received != 0 && jobs[id].received != jobs[id].total) begin
        fail($sformatf(
             "%s: cancelled job %0d sent %0d of %0d packets",
             step,
             id,
             jobs[id].received,
             jobs[id].total
             ));
      end
    end
  endfunction

  task automatic set_core(input int allotment, input int delay, input int ready, input int stretch);
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        allot[port][vc] = allotment;
      end
    end
    credit_delay = delay;
    tready_pct   = ready;
    stretch_pct  = stretch;
  endtask

  // Links drop and rise so that the new allotment is returned
  task automatic relink();
    @(negedge clk);
    link_ready = '0;
    wait_cycles(3);
    @(negedge clk);
    link_ready = '1;
    wait_cycles(3);
  endtask

  int next_seq;

  function automatic int random_count(input int dtype, input int max_beats);
    int max_count;
    max_count = max_beats * 128 / elem_bytes(dtype);
    return $urandom_range(1, max_count);
  endfunction

  // ---------------------------------------------------------------------------
  // Multicast to 1..32 children
  // ---------------------------------------------------------------------------
  task automatic step_multicast();
    int sizes[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 17, 24, 25, 31, 32};
    foreach (sizes[index]) begin
      int group;
      int dtype;
      group = 10 + index;
      ctx_table[group] = make_ctx(sizes[index], 1);
      dtype = $urandom_range(0, 5);
      queue_job(1, JOB_MULTICAST, group, next_seq, random_count(dtype, 32), dtype, 0,
                $urandom_range(0, K - 1), $urandom_range(0, 3));
      next_seq++;
    end
    drain();
    check_jobs("multicast");
    for (int index = 0; index < 16; index++) begin
      if (jobs[job_count-16+index].received != int'(ctx_table[10+index].children)) begin
        fail("multicast copies");
      end
    end
    $display("step multicast: 16 jobs to 1..32 children, %0d packets", count_received());
    begin
      int fastest;
      fastest = WATCHDOG_CYCLES;
      foreach (jobs[id]) begin
        if (jobs[id].wire_cycle - jobs[id].accept_cycle < fastest) begin
          fastest = jobs[id].wire_cycle - jobs[id].accept_cycle;
        end
      end
      $display("measured: %0d cycles at best from job accepted to its first header on the bus",
               fastest);
    end
  endtask

  function automatic int count_received();
    int total;
    total = 0;
    foreach (jobs[id]) total += jobs[id].received;
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Partial up, resend, ack up and replay at a non-root
  // ---------------------------------------------------------------------------
  task automatic step_parent_jobs();
    int group;
    int dtype;
    int count;
    group = 40;
    ctx_table[group] = make_ctx(20, 0);
    for (int round = 0; round < 8; round++) begin
      dtype = $urandom_range(0, 5);
      count = random_count(dtype, 32);
      queue_job(0, JOB_UP, group, next_seq, count, dtype, 0, round % K, 1);
      queue_job(0, JOB_RESEND, group, next_seq, count, dtype, 0, round % K, beats_of(count, dtype));
      queue_job(0, JOB_ACK_UP, group, next_seq, count, dtype, 0, 0, 0);
      queue_job(1, JOB_REPLAY, group, next_seq, count, dtype, $urandom_range(0, 19), round % K,
                beats_of(count, dtype));
      next_seq++;
    end
    drain();
    check_jobs("parent jobs");
    $display("step parent jobs: up, resend, ack up and replay on 8 sequences");
  endtask

  // ---------------------------------------------------------------------------
  // A result on VC 1 passes a partial stalled on VC 0
  // ---------------------------------------------------------------------------
  task automatic step_vc_pass();
    int group_up;
    int group_down;
    int up_id;
    int seq;
    group_up = 41;
    group_down = 42;
    ctx_table[group_up] = make_ctx(3, 0);
    ctx_table[group_down] = make_ctx(8, 1);
    seq = next_seq + (8 - next_seq % 8) + 3;
    next_seq = seq + 1;
    hold[3][0] = 1;
    relink();
    up_id = job_count;
    queue_job(0, JOB_UP, group_up, seq, 32 * 32, int'(DT_FP32), 0, 2, 32);
    wait_cycles(40);
    queue_job(1, JOB_MULTICAST, group_down, next_seq, 8 * 32, int'(DT_FP32), 0, 5, 8);
    next_seq++;
    while (jobs.size() < up_id + 2 || jobs[up_id+1].received != 8) @(posedge clk);
    if (jobs[up_id].wire_beats != 0) fail("partial sent with no credit");
    if (jobs[up_id].dones != 0) fail("stalled partial reported done");
    hold[3][0] = 0;
    drain();
    check_jobs("vc pass");
    $display("step vc pass: result sent on port 3 VC 1 while VC 0 had no credit");
  endtask

  // ---------------------------------------------------------------------------
  // Result packets against contributions on one port
  // ---------------------------------------------------------------------------
  // While a result packet is open on a port, every cycle must carry its next
  // beat. The contribution channel's eligibility is read inside the port, to
  // count the cycles in which it had a beat and a credit and lost to the result.
  bit hold_on;
  bit hold_open         [P];
  bit hold_contrib_open [P];
  bit hold_ended        [P];
  int hold_idle         [P];
  int hold_contrib      [P];
  int hold_packets      [P];
  int hold_waiting      [P];
  int hold_between      [P];
  int hold_starved      [P];
  int hold_gap          [P];
  int hold_spent        [P];
  int hold_end_cycle    [P];

  logic [P-1:0] contrib_eligible;

  for (genvar port = 0; port < P; port++) begin : g_probe
    assign contrib_eligible[port] = u_dut.g_port[port].u_port.eligible[0];
  end

  function automatic void hold_clear();
    hold_open         = '{default: 0};
    hold_contrib_open = '{default: 0};
    hold_ended        = '{default: 0};
    hold_idle         = '{default: 0};
    hold_contrib      = '{default: 0};
    hold_packets      = '{default: 0};
    hold_waiting      = '{default: 0};
    hold_between      = '{default: 0};
    hold_starved      = '{default: 0};
    hold_gap          = '{default: 0};
    hold_spent        = '{default: 0};
    hold_end_cycle    = '{default: 0};
  endfunction

  always @(posedge clk) begin
    if (hold_on) begin
      for (int port = 0; port < P; port++) begin
        bit taken;
        int vc;
        taken = tx_tvalid[port] && tx_tready[port];
        vc    = int'(tx_tuser[port].vc);
        if (hold_open[port]) begin
          if (!taken) hold_idle[port]++;
          else if (vc == 0) hold_contrib[port]++;
          if (contrib_eligible[port]) hold_waiting[port]++;
        end
        if (taken && vc == 1) begin
          if (!hold_open[port]) begin
            // A contribution left waiting across the gap between two results
            if (hold_ended[port] && hold_contrib_open[port] && hold_between[port] == 0)
              hold_starved[port]++;
            // Idle cycles and contribution beats since the last result packet
            if (hold_ended[port]) begin
              hold_gap[port]   += cyc - hold_end_cycle[port] - 1 - hold_between[port];
              hold_spent[port] += hold_between[port];
            end
            hold_open[port] = !tx_tlast[port];
          end else if (tx_tlast[port]) begin
            hold_open[port] = 0;
          end
          if (tx_tlast[port]) begin
            hold_packets[port]++;
            hold_ended[port]     = 1;
            hold_between[port]   = 0;
            hold_end_cycle[port] = cyc;
          end
        end
        if (taken && vc == 0) begin
          hold_contrib_open[port] = !tx_tlast[port];
          hold_between[port]++;
        end
      end
    end
  end

  function automatic int find_job(input int entry, input kin_job_e kind);
    foreach (jobs[id]) begin
      if (int'(jobs[id].job.entry) == entry && jobs[id].job.kind == kind) return id;
    end
    fail($sformatf("no job of kind %0d for entry %0d", kind, entry));
    return -1;
  endfunction

  // Multicasts of 4 to 16 beats reach a port that is sending a 32-beat send-up,
  // queued either in the same cycle or once the send-up's header has left.
  // With more than one round per case the multicasts are queued together, so
  // their rounds follow each other in the lane. Both channels have credit to
  // spare and tready is high. Every result packet must run from header to last
  // beat on every port with no idle cycle and no contribution beat, the gaps
  // between rounds on a port may add up to no more than the send-up's beats
  // between them, and the send-up must still end.
  task automatic step_result_hold(input int count, input int rounds);
    int waited_total;
    int waited_least;
    int gap_total;
    int spent_total;
    int up_group;
    int down_group;
    waited_total = 0;
    waited_least = WATCHDOG_CYCLES;
    gap_total    = 0;
    spent_total  = 0;
    up_group     = (rounds == 1) ? 800 : 700;
    down_group   = (rounds == 1) ? 900 : 960;
    set_core(64, 2, 100, 0);
    bank_stall_pct = 0;
    relink();
    for (int index = 0; index < count; index++) begin
      int port;
      int children;
      int beats[$];
      int up_seq;
      int down_seq;
      int up_id;
      int down_id;
      bit together;
      port     = index % P;
      children = $urandom_range((port == 0) ? 2 : port + 1, P);
      together = (index % 4 < 2);
      beats.delete();
      ctx_table[up_group+index] = make_ctx(3, 0);
      ctx_table[down_group+index] = make_ctx(children, 1);
      up_seq   = next_seq + (port - next_seq % P + P) % P;
      down_seq = up_seq + 1;
      next_seq = down_seq + rounds;
      hold_clear();
      hold_on = 1;

      queue_job(0, JOB_UP, up_group + index, up_seq, 32 * 32, int'(DT_FP32), 0,
                $urandom_range(0, K - 1), 32);
      if (!together) begin
        up_id = job_count;
        while (job_count == up_id || jobs[up_id].wire_cycle < 0) @(posedge clk);
        wait_cycles($urandom_range(0, 8));
      end
      for (int round = 0; round < rounds; round++) begin
        beats.push_back($urandom_range(4, 16));
        queue_job(1, JOB_MULTICAST, down_group + index, down_seq + round, beats[round] * 32,
                  int'(DT_FP32), 0, $urandom_range(0, K - 1), beats[round]);
      end
      drain();
      hold_on = 0;
      check_jobs("result hold");

      up_id = find_job((up_group + index) * 8 + up_seq % 8, JOB_UP);
      if (jobs[up_id].received != 1) fail($sformatf("result hold: send-up %0d not sent", up_id));
      for (int round = 0; round < rounds; round++) begin
        down_id = find_job((down_group + index) * 8 + (down_seq + round) % 8, JOB_MULTICAST);
        if (jobs[down_id].received != children) begin
          fail($sformatf("result hold: multicast %0d sent %0d of %0d packets", down_id,
                         jobs[down_id].received, children));
        end
      end
      for (int other = 0; other < P; other++) begin
        if (hold_idle[other] + hold_contrib[other] != 0) begin
          string sizes;
          sizes = "";
          foreach (beats[round]) sizes = {sizes, $sformatf(" %0d", beats[round])};
          fail($sformatf(
               "result hold: case %0d, results of%s beats on port %0d (send-up on port %0d) had %0d idle cycles and %0d contribution beats inside",
               index, sizes, other, port, hold_idle[other], hold_contrib[other]));
        end
        if (hold_packets[other] != ((other < children) ? rounds : 0)) begin
          fail($sformatf("result hold: port %0d ended %0d result packets", other, hold_packets[other]));
        end
        if (hold_gap[other] > hold_spent[port]) begin
          fail($sformatf(
               "result hold: case %0d, %0d idle cycles between rounds on port %0d for %0d send-up beats between them on port %0d",
               index, hold_gap[other], other, hold_spent[port], port));
        end
        gap_total += hold_gap[other];
      end
      if (hold_waiting[port] == 0) begin
        fail($sformatf("result hold: case %0d, the send-up on port %0d never waited for the result",
                       index, port));
      end
      if (hold_starved[port] != 0) begin
        fail($sformatf("result hold: case %0d, %0d rounds on port %0d followed another with the send-up waiting",
                       index, hold_starved[port], port));
      end
      spent_total  += hold_spent[port];
      waited_total += hold_waiting[port];
      if (hold_waiting[port] < waited_least) waited_least = hold_waiting[port];
    end
    $display("measured: result hold, %0d cases, %0d rounds per case, send-up waited %0d cycles in all, at least %0d per case",
             count, rounds, waited_total, waited_least);
    $display("measured: result hold, %0d rounds, %0d send-up beats and %0d idle port cycles between rounds",
             count * rounds, spent_total, gap_total);
    $display("step result hold: every result packet ran whole beside a waiting send-up, %0d rounds per case",
             rounds);
    set_core(4, 6, 80, 0);
    bank_stall_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Send-up between back-to-back replays on one port
  // ---------------------------------------------------------------------------
  // Four 6-beat replays to a child on port 5 follow each other while a 32-beat
  // send-up is sent on the same port. Each replay keeps the port from header
  // to last beat, and the send-up takes a beat between two replays.
  task automatic step_vc_share();
    int up_id;
    ctx_table[43] = make_ctx(3, 0);
    ctx_table[44] = make_ctx(8, 1);
    set_core(16, 2, 100, 0);
    bank_stall_pct = 0;
    relink();
    hold_clear();
    hold_on = 1;
    queue_job(0, JOB_UP, 43, 8 * 40 + 5, 32 * 32, int'(DT_FP32), 0, 1, 32);
    for (int index = 0; index < 4; index++) begin
      queue_job(1, JOB_REPLAY, 44, 8 * 41 + index, 6 * 32, int'(DT_FP32), 5, index % K, 6);
    end
    drain();
    hold_on = 0;
    check_jobs("vc share");
    up_id = find_job(43 * 8 + 5, JOB_UP);
    if (hold_packets[5] != 4) fail($sformatf("vc share: port 5 ended %0d replays", hold_packets[5]));
    if (hold_idle[5] + hold_contrib[5] != 0) begin
      fail($sformatf("vc share: replays on port 5 had %0d idle cycles and %0d contribution beats inside",
                     hold_idle[5], hold_contrib[5]));
    end
    if (hold_starved[5] != 0) begin
      fail($sformatf("vc share: %0d replays on port 5 followed another with the send-up waiting",
                     hold_starved[5]));
    end
    if (hold_waiting[5] == 0) fail("vc share: the send-up never waited for a replay");
    if (jobs[up_id].last_wire < jobs[find_job(44 * 8 + 3, JOB_REPLAY)].last_wire) begin
      fail("vc share: the send-up ended before the last replay");
    end
    $display("step vc share: 4 replays on port 5 whole, the send-up took beats between them");
    set_core(4, 6, 80, 0);
    bank_stall_pct = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Cancel of queued jobs and busy queries
  // ---------------------------------------------------------------------------
  task automatic step_cancel_busy();
    int first;
    int groups [14] = '{100, 101, 102, 103, 104, 105, 106, 107, 108, 109, 110, 111, 112, 111};
    bit removed[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0, 1, 0, 1};
    first = job_count;
    hold[0][1] = 1;
    relink();
    foreach (groups[index]) begin
      ctx_table[groups[index]] = make_ctx(1, 1);
    end
    // Job 0 is long, so it is still reading when the lane stalls. Job 9 is a
    // replay, which a cancel by entry removes.
    for (int index = 0; index < 14; index++) begin
      queue_job(1, (index == 9) ? JOB_REPLAY : JOB_MULTICAST, groups[index], 8 * index + 1,
                (index == 0) ? 4096 : 256, int'(DT_E4M3), 0, index % K, (index == 0) ? 32 : 2);
    end
    wait_cycles(80);
    if (job_count != first + 14) fail("cancel step: jobs not accepted");
    ask_busy(100, 1);
    ask_busy(100 + STARTED_AHEAD - 1, 1);
    ask_busy(100 + STARTED_AHEAD, 0);
    ask_busy(200, 0);
    // Started job 1 runs, queued jobs 9, 11 and 13 are removed, 8, 10 and 12
    // stay, and the multicast of job 12 stays under a cancel of its entry
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(101 * 8 + 1);
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(109 * 8 + 1);
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(112 * 8 + 1);
    cancel_q_group.push_back(1);
    cancel_q_entry.push_back(111 * 8);
    wait_cycles(20);
    foreach (groups[index]) begin
      if (removed[index] && jobs[first+index].dones != 1) begin
        fail($sformatf("cancelled job %0d not done", index));
      end
      if (!removed[index] && jobs[first+index].dones != 0) begin
        fail($sformatf("job %0d done while the port had no credit", index));
      end
    end
    ask_busy(100, 1);
    ask_busy(111, 0);
    hold[0][1] = 0;
    drain();
    check_jobs("cancel");
    foreach (groups[index]) begin
      if (removed[index] != (jobs[first+index].received == 0)) begin
        fail($sformatf("cancel step: job %0d sent %0d packets", index, jobs[first+index].received));
      end
    end
    ask_busy(100, 0);
    ask_busy(101, 0);
    $display("step cancel and busy: 3 queued jobs removed, started jobs finished");
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back multicast rounds with credits flowing
  // ---------------------------------------------------------------------------
  task automatic step_throughput(input int beats_low, input int beats_high);
    int group;
    int total_beats;
    int jobs_here;
    for (group = 50; group < 53; group++) begin
      ctx_table[group] = make_ctx(8, 1);
    end
    set_core(16, 2, 100, 0);
    bank_stall_pct = 0;
    relink();
    for (int port = 0; port < P; port++) begin
      sent_beats[port] = 0;
      first_beat[port] = -1;
    end
    // The first job waits for its read, the rest must follow without a gap
    total_beats = 0;
    jobs_here = 24;
    measure_from = job_count + 1;
    for (int index = 0; index < jobs_here; index++) begin
      int beats;
      beats = $urandom_range(beats_low, beats_high);
      queue_job(1, JOB_MULTICAST, 50 + index / 8, next_seq, beats * 32, int'(DT_FP32), 0, index % K,
                beats);
      next_seq++;
      if (index != 0) total_beats += beats + 1;
    end
    drain();
    check_jobs("throughput");
    for (int port = 0; port < P; port++) begin
      int span;
      span = last_beat[port] - first_beat[port] + 1;
      $display("measured: port %0d sent %0d beats of %0d jobs (%0d to %0d beats) in %0d cycles",
               port, sent_beats[port], jobs_here - 1, beats_low, beats_high, span);
      if (sent_beats[port] != total_beats) fail("throughput: beat count");
      if (span != total_beats) begin
        fail($sformatf("throughput: port %0d took %0d cycles for %0d beats", port, span, total_beats
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random jobs on both lanes with cancels and busy queries
  // ---------------------------------------------------------------------------
  // ---------------------------------------------------------------------------
  // Link of one port dropped and enable cleared in mid-traffic
  // ---------------------------------------------------------------------------
  task automatic step_link();
    int lost;
    for (int group = 60; group < 64; group++) begin
      ctx_table[group] = make_ctx($urandom_range(1, 16), group != 60);
    end
    set_core(6, 8, 80, 0);
    bank_stall_pct = 10;
    relink();
    lossy_port = 2;
    lossy_from = job_count;
    for (int index = 0; index < 60; index++) begin
      int group;
      int seq;
      int dtype;
      int kind;
      while (pending[0].size() + pending[1].size() > 6) @(posedge clk);
      do begin
        group = $urandom_range(60, 63);
        seq   = $urandom_range(0, 65535);
      end while (entry_in_use(
          group * 8 + seq % 8
      ));
      dtype = $urandom_range(0, 5);
      kind  = (group == 60) ? $urandom_range(1, 4) : int'(JOB_MULTICAST);
      if (kind == int'(JOB_REPLAY)) kind = int'(JOB_UP);
      queue_job((kind == int'(JOB_MULTICAST)) ? 1 : 0, kin_job_e'(kind), group, seq, random_count(
                dtype, $urandom_range(1, 32)), dtype, 0, $urandom_range(0, K - 1), 1);
      wait_cycles($urandom_range(0, 12));
      if (index == 20) begin
        @(negedge clk);
        link_ready[2] = 1'b0;
      end
      if (index == 26) begin
        @(negedge clk);
        link_ready[2] = 1'b1;
      end
      if (index == 40) begin
        @(negedge clk);
        enable = 1'b0;
        wait_cycles(30);
        @(negedge clk);
        enable = 1'b1;
      end
    end
    drain();
    foreach (jobs[id]) begin
      if (id >= lossy_from) jobs[id].lost_port = lossy_port;
    end
    check_jobs("link");
    lost = 0;
    foreach (jobs[id]) begin
      if (id >= lossy_from) lost += jobs[id].total - jobs[id].received;
    end
    lossy_port = -1;
    $display("step link: port 2 link dropped in mid-traffic, %0d packets lost on it", lost);
  endtask

  // ---------------------------------------------------------------------------
  // Cancels among back-to-back one-cycle jobs, so that a cancelled job leaves
  // the queue in the cycle another job ends
  // ---------------------------------------------------------------------------
  task automatic step_cancel_load();
    int first;
    int cancelled;
    first = job_count;
    for (int group = 70; group < 78; group++) begin
      ctx_table[group] = make_ctx(2, 0);
    end
    set_core(16, 2, 100, 0);
    relink();
    for (int round = 0; round < 40; round++) begin
      // Cancels by entry spare the acknowledgements up and reach the notices
      // of groups 74 and 75 in the other lane
      for (int index = 0; index < 8; index++) begin
        queue_job(0, JOB_ACK_UP, 70 + index, 8 * round + index, 16, int'(DT_FP32), 0, 0, 0);
        if (index inside {4, 5}) begin
          queue_job(1, JOB_RETRY, 70 + index, 8 * round + index, 16, int'(DT_FP32), 1, 0, 0);
        end
      end
      wait_cycles($urandom_range(2, 6));
      cancel_q_group.push_back(0);
      cancel_q_entry.push_back((70 + $urandom_range(4, 7)) * 8 + $urandom_range(4, 7));
      cancel_q_group.push_back(0);
      cancel_q_entry.push_back((70 + $urandom_range(4, 7)) * 8 + $urandom_range(4, 7));
      wait_cycles($urandom_range(0, 8));
    end
    drain();
    check_jobs("cancel under load");
    cancelled = 0;
    foreach (jobs[id]) begin
      if (id >= first && jobs[id].received == 0) cancelled++;
    end
    if (cancelled == 0) fail("cancel under load: no job was removed");
    $display("step cancel under load: %0d of %0d jobs removed", cancelled, job_count - first);
  endtask

  function automatic bit entry_in_use(input int entry);
    for (int lane = 0; lane < 2; lane++) begin
      for (int index = 0; index < pending[lane].size(); index++) begin
        if (int'(pending[lane][index].entry) == entry) return 1;
      end
      for (int index = 0; index < outstanding[lane].size(); index++) begin
        if (int'(jobs[outstanding[lane][index]].job.entry) == entry) return 1;
      end
    end
    return 0;
  endfunction

  task automatic step_random(input int count);
    int groups[$];
    for (int index = 0; index < 12; index++) begin
      int group;
      group = 300 + 7 * index;
      groups.push_back(group);
      ctx_table[group] = make_ctx($urandom_range(1, 32), index % 3 != 0);
    end
    set_core(6, 12, 70, 3);
    bank_stall_pct = 20;
    relink();
    measure_from = job_count;
    for (int index = 0; index < count; index++) begin
      int group;
      int dtype;
      int seq;
      int entry;
      int kind;
      int lane;
      while (pending[0].size() + pending[1].size() > 6) @(posedge clk);
      // Entries in use stay unique so that the bank model holds one result each
      do begin
        group = groups[$urandom_range(0, groups.size()-1)];
        seq   = $urandom_range(0, 65535);
        entry = group * 8 + seq % 8;
      end while (entry_in_use(
          entry
      ));
      dtype = $urandom_range(0, 5);
      kind  = $urandom_range(0, 5);
      lane  = (kind == int'(JOB_MULTICAST) || kind == int'(JOB_REPLAY) ||
               kind == int'(JOB_RETRY)) ? 1 : 0;
      queue_job(lane, kin_job_e'(kind), group, seq, (kind == int'(JOB_RETRY)) ? 0 : random_count(
                dtype, $urandom_range(1, 32)),
                dtype, $urandom_range(0, int'(ctx_table[group].children) - 1), $urandom_range(
                0, K - 1), $urandom_range(0, 4));
      wait_cycles($urandom_range(0, 30));
      if ($urandom_range(0, 9) == 0) begin
        cancel_q_group.push_back(int'($urandom_range(0, 3) == 0));
        cancel_q_entry.push_back(entry);
      end
      if ($urandom_range(0, 3) == 0 && !query_pending && !query_valid) begin
        @(negedge clk);
        query_valid = 1'b1;
        query_group = GROUP_W'(groups[$urandom_range(0, groups.size()-1)]);
      end
    end
    drain();
    check_jobs("random");
    $display("step random: %0d jobs, busy answers %0d set and %0d clear", count, queries_busy,
             queries_idle);
  endtask

  // ---------------------------------------------------------------------------
  // Jobs prepared at issue and armed by result beat 0
  // ---------------------------------------------------------------------------
  // Mode 0 sends the tracker's job 0 to 25 cycles after the arm, mode 1 aborts
  // before the arm, mode 2 aborts after the header left, mode 3 sends the
  // tracker's job long after the packets ended, and mode 4 arms before the
  // context lookup can have returned. Mode 6 arms at once and sends the
  // tracker's job before the lookup returns, and mode 5 has the lookup return
  // the group closing, with the tracker's job early or late. In both the
  // tracker's job must run from the queue and return exactly one done.
  task automatic step_prepared(input int count);
    int fastest;
    int modes[7];
    int yields_before;
    int late_ups;
    int reports_before;
    fastest = WATCHDOG_CYCLES;
    modes   = '{default: 0};
    yields_before = prep_yields;
    late_ups = 0;
    reports_before = served_reports;
    for (int index = 0; index < count; index++) begin
      int group;
      int seq;
      int entry;
      int dtype;
      int lane;
      int mode;
      bit early;
      int id;
      bit root;
      kin_job_t j;
      group = 100 + (index % 400);
      seq   = next_seq;
      next_seq++;
      entry = group * 8 + seq % 8;
      root  = ($urandom_range(0, 3) != 0);
      lane  = root ? 1 : 0;
      mode  = $urandom_range(0, 6);
      early = (mode == 6) || (mode == 5 && $urandom_range(0, 1) == 1);
      modes[mode]++;
      late_ups += (mode == 3 && !root && !early);
      ctx_table[group] = make_ctx($urandom_range(1, 12), root);
      dtype = $urandom_range(0, 5);
      j.kind = root ? JOB_MULTICAST : JOB_UP;
      j.entry = ENTRY_W'(entry);
      j.seq = SEQ_W'(seq);
      j.epoch = ctx_table[group].epoch;
      j.count = COUNT_W'(random_count(dtype, 32));
      j.beats = BEATS_W'(beats_of(int'(j.count), dtype));
      j.opcode = kin_op_e'($urandom_range(0, 2));
      j.dtype = kin_dtype_e'(dtype);
      j.child = root ? '0 : ctx_table[group].parent_child;
      j.bank = BANK_W'($urandom_range(0, K - 1));
      results[entry] = '{seq: seq, beats: int'(j.beats), written: 0};

      // Issue
      @(negedge clk);
      prep_valid = 1'b1;
      prep = '{
          entry: j.entry,
          seq: j.seq,
          count: j.count,
          beats: j.beats,
          opcode: j.opcode,
          dtype: j.dtype,
          root: root,
          bank: j.bank
      };
      if (mode == 5) begin
        ctx_table[group].state = GS_CLOSING;
      end
      @(negedge clk);
      prep_valid = 1'b0;
      if (mode == 4) begin
        wait_cycles($urandom_range(0, 1));
      end else if (!early) begin
        wait_cycles($urandom_range(3, 60));
      end

      // An abort before the arm: the epoch moves and the group is cancelled
      if (mode == 1) begin
        ctx_table[group].epoch++;
        cancel_q_group.push_back(1);
        cancel_q_entry.push_back(entry);
        wait_cycles($urandom_range(3, 10));
      end

      // Result beat 0 written
      @(negedge clk);
      arm_valid = 1'b1;
      arm_entry = ENTRY_W'(entry);
      results[entry].written = 1;
      writing.push_back(entry);
      id = -1;
      if (mode != 1) begin
        id = record_prepared(j, lane, group);
      end
      if (early) begin
        pending[lane].push_back(j);
      end
      @(negedge clk);
      arm_valid = 1'b0;

      case (early ? 6 : mode)
        1: wait_cycles(150);
        2: begin
          while (jobs[id].wire_cycle < 0) @(posedge clk);
          jobs[id].orphan = 1;
          jobs[id].orphan_cycle = cyc;
          ctx_table[group].epoch++;
          cancel_q_group.push_back(1);
          cancel_q_entry.push_back(entry);
          while (jobs[id].received != jobs[id].total) @(posedge clk);
          for (int index = outstanding[lane].size() - 1; index >= 0; index--) begin
            if (outstanding[lane][index] == id) outstanding[lane].delete(index);
          end
        end
        3: begin
          while (jobs[id].received != jobs[id].total) @(posedge clk);
          wait_cycles($urandom_range(5, 40));
          pending[lane].push_back(j);
        end
        6: ;
        default: begin
          wait_cycles($urandom_range(0, 25));
          pending[lane].push_back(j);
        end
      endcase
      drain();

      if (id >= 0) begin
        if (jobs[id].wire_cycle <= jobs[id].arm_cycle) begin
          fail($sformatf("prepared job %0d on the wire before its arm", id));
        end
        if (jobs[id].wire_cycle - jobs[id].arm_cycle < fastest) begin
          fastest = jobs[id].wire_cycle - jobs[id].arm_cycle;
        end
        if (!jobs[id].orphan && !jobs[id].claimed) begin
          fail($sformatf("prepared job %0d never claimed", id));
        end
        void'(served_margin(id));
      end
    end
    check_jobs("prepared");
    if (served_reports - reports_before < late_ups) begin
      fail($sformatf("%0d send-ups claimed after their packets, %0d served reports", late_ups,
                     served_reports - reports_before));
    end
    if (modes[5] + modes[6] != 0 && prep_yields == yields_before) begin
      fail("no tracker job found its prepared slot before the context");
    end
    $display("step prepared: %0d jobs, modes %0d %0d %0d %0d %0d %0d %0d, %0d slots dropped for an early tracker job",
             count, modes[0], modes[1], modes[2], modes[3], modes[4], modes[5], modes[6],
             prep_yields - yields_before);
    $display("step prepared: %0d served reports, %0d send-ups claimed after their packets",
             served_reports - reports_before, late_ups);
    $display(
        "measured: %0d cycles at best from result beat 0 written to the prepared header on the bus",
        fastest);
  endtask

  // ---------------------------------------------------------------------------
  // Result beats read while port 0 takes nothing
  // ---------------------------------------------------------------------------
  // A multicast to one child on port 0 is followed by a one-beat multicast.
  // With tready low the first job reads 3 payload beats, with no credit 2.
  // It is done only if that is its whole result, and the job behind it reads
  // nothing until the port moves.
  task automatic port_depth_case(input int beats, input bit no_credit, input int want_read);
    int first;
    int read_from;
    if (beats < want_read) want_read = beats;
    hold[0][1] = no_credit;
    relink();
    stall_port = no_credit ? -1 : 0;
    wait_cycles(4);
    first  = job_count;
    read_from = rbeats_read[1];
    queue_job(1, JOB_MULTICAST, 45, next_seq, beats * 32, int'(DT_FP32), 0, 3, beats);
    queue_job(1, JOB_MULTICAST, 45, next_seq + 1, 32, int'(DT_FP32), 0, 4, 1);
    next_seq += 2;
    wait_cycles(200);
    if (job_count != first + 2) fail("port depth: jobs not accepted");
    if (rbeats_read[1] - read_from != want_read) begin
      fail($sformatf("port depth: %0d of %0d beats read with %s, expected %0d",
                     rbeats_read[1] - read_from, beats, no_credit ? "no credit" : "tready low",
                     want_read));
    end
    if (jobs[first].dones != int'(beats <= want_read)) begin
      fail($sformatf("port depth: %0d-beat job has %0d done events while stalled", beats,
                     jobs[first].dones));
    end
    if (jobs[first+1].dones != 0) fail("port depth: job behind the stalled one done");
    stall_port = -1;
    hold[0][1] = 0;
    drain();
    check_jobs("port depth");
  endtask

  task automatic step_port_depth();
    ctx_table[45] = make_ctx(1, 1);
    set_core(4, 6, 100, 0);
    bank_stall_pct = 0;
    port_depth_case(32, 0, 3);
    port_depth_case(3, 0, 3);
    port_depth_case(1, 0, 3);
    port_depth_case(32, 1, 2);
    port_depth_case(2, 1, 2);
    port_depth_case(1, 1, 2);
    $display("step port depth: 3 payload beats read with tready low, 2 with no credit, for results of 1 to 32 beats");
  endtask

  // ---------------------------------------------------------------------------
  // Retry notices between multicasts and replays, and under a stalled port
  // ---------------------------------------------------------------------------
  task automatic notice_mix(input int count);
    int notices;
    notices = 0;
    for (int index = 0; index < count; index++) begin
      int choice;
      int dtype;
      int seq;
      while (pending[1].size() > 4) @(posedge clk);
      choice = $urandom_range(0, 2);
      dtype  = $urandom_range(0, 5);
      // Every entry of the group can be busy, so the draw waits for one to end
      do begin
        seq = $urandom_range(0, 65535);
        if (entry_in_use(47 * 8 + seq % 8)) @(posedge clk);
      end while (entry_in_use(
          47 * 8 + seq % 8
      ));
      case (choice)
        0: queue_job(1, JOB_MULTICAST, 47, seq, random_count(dtype, 8), dtype, 0, $urandom_range(
                     0, K - 1), $urandom_range(0, 2));
        1: queue_job(1, JOB_REPLAY, 47, seq, random_count(dtype, 8), dtype, $urandom_range(0, 11),
                     $urandom_range(0, K - 1), $urandom_range(0, 2));
        default: begin
          queue_job(1, JOB_RETRY, 46, seq, 0, dtype, $urandom_range(0, 31), 0, 0);
          notices++;
        end
      endcase
      wait_cycles($urandom_range(0, 6));
    end
    drain();
    check_jobs("notice mix");
    $display("step notices: %0d notices among %0d multicasts and replays", notices, count - notices);
  endtask

  // Six notices to port 3 are queued ahead of a multicast that uses port 3 and
  // a notice to port 5. With no credit on port 3 the port FIFO and the lane's
  // output register hold three headers, so three notices are done, and with
  // tready low the port's output register holds a fourth.
  task automatic notice_stall(input bit no_credit, input int want_done);
    int first;
    int done;
    hold[3][1] = no_credit;
    relink();
    stall_port = no_credit ? -1 : 3;
    wait_cycles(4);
    first = job_count;
    for (int index = 0; index < 6; index++) begin
      queue_job(1, JOB_RETRY, 46, next_seq, 0, int'(DT_FP32), 3 + 8 * (index % 4), 0, 0);
      next_seq++;
    end
    queue_job(1, JOB_MULTICAST, 47, next_seq, 64, int'(DT_FP32), 0, 2, 2);
    next_seq++;
    queue_job(1, JOB_RETRY, 46, next_seq, 0, int'(DT_FP32), 5, 0, 0);
    next_seq++;
    wait_cycles(200);
    if (job_count != first + 8) fail("notice stall: jobs not accepted");
    done = 0;
    for (int id = first; id < first + 8; id++) begin
      if (jobs[id].received != 0) fail($sformatf("notice stall: job %0d sent on a stalled lane", id));
      done += jobs[id].dones;
    end
    for (int id = first; id < first + want_done; id++) begin
      if (jobs[id].dones != 1) fail($sformatf("notice stall: notice %0d with its header formed not done", id));
    end
    if (done != want_done) begin
      fail($sformatf("notice stall: %0d jobs done with %s on port 3, expected %0d", done,
                     no_credit ? "no credit" : "tready low", want_done));
    end
    stall_port = -1;
    hold[3][1] = 0;
    drain();
    check_jobs("notice stall");
  endtask

  task automatic step_notices();
    ctx_table[46] = make_ctx(32, 1);
    ctx_table[47] = make_ctx(12, 1);
    notice_check = 1;
    set_core(4, 6, 80, 0);
    bank_stall_pct = 10;
    relink();
    notice_mix(90);
    set_core(4, 6, 100, 0);
    bank_stall_pct = 0;
    notice_stall(1, 3);
    notice_stall(0, 4);
    notice_check = 0;
    set_core(4, 6, 80, 0);
    bank_stall_pct = 10;
    $display("step notices: 3 headers held with no credit on a port, 4 with tready low");
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back multicast rounds, B of 1 to 32 with runs of one-beat chunks
  // ---------------------------------------------------------------------------
  // Every port has credit and tready high and every result is written, so
  // once the first job has ended, each port and the result lane must send a
  // beat in every cycle until the last job ends.
  bit  stream_on;
  int  stream_port_beats  [P];
  int  stream_port_between[P];
  int  stream_port_inside [P];
  bit  stream_port_open   [P];
  int  stream_port_total  [P];
  int  stream_lane_beats;
  int  stream_lane_between;
  int  stream_lane_inside;
  int  stream_lane_total;
  bit  stream_lane_open;
  bit  stream_lane_started;

  always @(posedge clk) begin
    if (stream_on) begin
      for (int port = 0; port < P; port++) begin
        if (tx_tvalid[port] && tx_tready[port]) begin
          stream_port_beats[port]++;
          if (tx_tlast[port]) stream_port_open[port] = 1;
        end else if (stream_port_open[port] && stream_port_beats[port] < stream_port_total[port]) begin
          if (in_packet[port][1]) stream_port_inside[port]++;
          else stream_port_between[port]++;
        end
      end
      if (stream_lane_started && stream_lane_beats < stream_lane_total && u_dut.lane_push[1] == '0) begin
        if (stream_lane_open) stream_lane_inside++;
        else stream_lane_between++;
      end
      if (u_dut.lane_push[1] != '0) begin
        stream_lane_beats++;
        stream_lane_open = !u_dut.lane_beat[1].last;
        if (u_dut.lane_beat[1].last) stream_lane_started = 1;
      end
    end
  end

  // One-beat runs of 2 to 12 jobs between single jobs of 1 to 32 beats
  function automatic int stream_beats(inout int run_left);
    if (run_left > 0) begin
      run_left--;
      return 1;
    end
    if ($urandom_range(0, 3) == 0) begin
      run_left = $urandom_range(1, 11);
      return 1;
    end
    return $urandom_range(1, 32);
  endfunction

  // Eight jobs per group, so that every result in the bank model has its own entry
  // A notice between two results takes one beat slot of the lane and of its
  // own port, and may leave every other port idle for that slot.
  task automatic back_to_back_phase(input string name, input int first_group, input int count,
                                    input int children_low, input int children_high,
                                    input int notice_pct = 0, input int notice_group = 0);
    int run_left;
    int bank;
    int first;
    int notices;
    int notices_to[P];
    bit failed;
    string line;
    notices    = 0;
    notices_to = '{default: 0};
    if (notice_pct != 0) ctx_table[notice_group] = make_ctx(32, 1);
    run_left = 0;
    bank = 0;
    first = job_count;
    for (int group = first_group; group < first_group + (count + 7) / 8; group++) begin
      ctx_table[group] = make_ctx($urandom_range(children_low, children_high), 1);
    end
    stream_port_beats   = '{default: 0};
    stream_port_between = '{default: 0};
    stream_port_inside  = '{default: 0};
    stream_port_total   = '{default: 0};
    stream_lane_beats   = 0;
    stream_lane_between = 0;
    stream_lane_inside  = 0;
    stream_lane_total   = 0;
    stream_lane_open    = 0;
    stream_lane_started = 0;
    stream_port_open    = '{default: 0};
    for (int index = 0; index < count; index++) begin
      int beats;
      int group;
      int children;
      beats = stream_beats(run_left);
      group = first_group + index / 8;
      children = int'(ctx_table[group].children);
      // Consecutive results share a bank in about one case in three
      if ($urandom_range(0, 2) != 0) bank = $urandom_range(0, K - 1);
      queue_job(1, JOB_MULTICAST, group, next_seq, beats * 32, int'(DT_FP32), 0, bank, beats);
      next_seq++;
      for (int child = 0; child < children; child++) stream_port_total[child%P] += beats + 1;
      stream_lane_total += (beats + 1) * ((children + P - 1) / P);
      if (index != count - 1 && $urandom_range(0, 99) < notice_pct) begin
        int child;
        child = $urandom_range(0, 31);
        // The results' sequences stay consecutive, eight entries per group
        queue_job(1, JOB_RETRY, notice_group, $urandom_range(0, 65535), 0, int'(DT_FP32), child, 0,
                  0);
        stream_port_total[child%P]++;
        stream_lane_total++;
        notices_to[child%P]++;
        notices++;
      end
    end
    stream_on = 1;
    drain();
    stream_on = 0;
    check_jobs(name);
    if (job_count != first + count + notices) begin
      fail($sformatf("%s: %0d of %0d jobs accepted", name, job_count - first, count + notices));
    end

    failed = 0;
    for (int port = 0; port < P; port++) begin
      if (stream_port_beats[port] != stream_port_total[port]) begin
        fail($sformatf("%s: port %0d sent %0d beats, expected %0d", name, port, stream_port_beats[port],
                       stream_port_total[port]));
      end
    end
    if (stream_lane_beats != stream_lane_total) begin
      fail($sformatf("%s: lane pushed %0d beats, expected %0d", name, stream_lane_beats, stream_lane_total));
    end
    $display("measured: %s, %0d jobs, %0d beats on the result lane, idle cycles after the first job %0d between rounds and %0d inside packets",
             name, count, stream_lane_total, stream_lane_between, stream_lane_inside);
    if (stream_lane_between + stream_lane_inside != 0) failed = 1;
    if (children_high <= P) begin
      line = $sformatf("measured: %s, idle slots per port between rounds", name);
      for (int port = 0; port < P; port++) line = {line, $sformatf(" %0d", stream_port_between[port])};
      line = {line, ", inside packets"};
      for (int port = 0; port < P; port++) line = {line, $sformatf(" %0d", stream_port_inside[port])};
      $display("%s", line);
      for (int port = 0; port < P; port++) begin
        if (stream_port_between[port] + stream_port_inside[port] > notices - notices_to[port]) begin
          failed = 1;
        end
      end
    end
    if (notices != 0) begin
      $display("measured: %s, %0d notices between the results", name, notices);
    end
    if (failed) fail($sformatf("%s: idle beat slots in a back-to-back stream of jobs", name));
  endtask

  // The read lane answers 2 cycles after it takes a request when the bank's
  // head table is free. The 5 and 8 cycles here stand for a busy head table.
  task automatic step_back_to_back();
    int latency[2] = '{RLANE_LATENCY, RLANE_LATENCY_SLOW};
    set_core(16, 2, 100, 0);
    bank_stall_pct = 0;
    bank_pending   = RLANE_PENDING;
    relink();
    // Notices among one-beat results at the slow read latency, alone
    if (notice_slow) begin
      bank_latency = RLANE_LATENCY_SLOW;
      notice_check = 1;
      back_to_back_phase($sformatf("eight children and notices, read latency %0d", bank_latency),
                         800, 200, 8, 8, 30, 951);
      notice_check = 0;
      return;
    end
    foreach (latency[index]) begin
      bank_latency = latency[index];
      back_to_back_phase($sformatf("eight children, read latency %0d", bank_latency), 500 + 100 * index, 400,
                         8, 8);
      back_to_back_phase($sformatf("9 to 32 children, read latency %0d", bank_latency), 560 + 100 * index,
                         120, 9, 32);
      if (index == 0) begin
        notice_check = 1;
        back_to_back_phase($sformatf("eight children and notices, read latency %0d", bank_latency),
                           700, 200, 8, 8, 30, 950);
        notice_check = 0;
      end
    end
    $display("step back to back: multicast rounds with no idle cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Result packet length, idle and back to back
  // ---------------------------------------------------------------------------
  // Every port has tready high and credit to spare, and every result is
  // written before its job starts, so a packet of B payload beats whose header
  // is taken in cycle t ends in cycle t + B on every port of its round.
  bit round_on;
  int round_packets;
  int round_accept_best;
  int round_arm_best;
  int round_slow;
  int round_worst;
  int round_wrong_beats;
  int round_want_beats;
  int round_start      [P][V];
  int round_beats      [P][V];
  bit round_open       [P][V];
  int round_group;

  always @(posedge clk) begin
    if (round_on) begin
      for (int port = 0; port < P; port++) begin
        if (tx_tvalid[port] && tx_tready[port]) begin
          int vc;
          vc = int'(tx_tuser[port].vc);
          if (!round_open[port][vc]) begin
            round_start[port][vc] = cyc;
            round_beats[port][vc] = 0;
            round_open[port][vc]  = !tx_tlast[port];
          end else begin
            round_beats[port][vc]++;
            if (tx_tlast[port]) begin
              int extra;
              round_open[port][vc] = 0;
              round_packets++;
              if (round_beats[port][vc] != round_want_beats) round_wrong_beats++;
              extra = cyc - round_start[port][vc] - round_beats[port][vc];
              if (extra != 0) round_slow++;
              if (extra > round_worst) round_worst = extra;
            end
          end
        end
      end
    end
  end

  // Multicast to 8 and to 20 children, partial, resend and replay
  task automatic round_job(input int index, input int beats);
    int kinds   [5] = '{int'(JOB_MULTICAST), int'(JOB_MULTICAST), int'(JOB_UP), int'(JOB_RESEND),
                        int'(JOB_REPLAY)};
    int children[5] = '{8, 20, 20, 20, 20};
    int kind;
    int group;
    kind  = kinds[index%5];
    group = round_group;
    round_group++;
    ctx_table[group] = make_ctx(children[index%5], kind != int'(JOB_UP) && kind != int'(JOB_RESEND));
    // A combined result is still being written when its job arrives
    queue_job((kind == int'(JOB_MULTICAST) || kind == int'(JOB_REPLAY)) ? 1 : 0, kin_job_e'(kind),
              group, next_seq, beats * 32, int'(DT_FP32), $urandom_range(0, 19), $urandom_range(
              0, K - 1), (children[index%5] > P) ? 1 : beats);
    next_seq++;
  endtask

  // Prepared at issue and armed with beat 0 written, then claimed by the
  // tracker's job. The eight-child result is written whole, the combined one
  // slowly.
  task automatic round_prepare(input int beats, input bit root, output kin_job_t j,
                               output int group);
    int entry;
    group = round_group;
    round_group++;
    ctx_table[group] = make_ctx(root ? 8 : 20, root);
    entry = group * 8 + next_seq % 8;
    j.kind = root ? JOB_MULTICAST : JOB_UP;
    j.entry = ENTRY_W'(entry);
    j.seq = SEQ_W'(next_seq);
    j.epoch = ctx_table[group].epoch;
    j.count = COUNT_W'(beats * 32);
    j.beats = BEATS_W'(beats);
    j.opcode = OP_SUM;
    j.dtype = DT_FP32;
    j.child = root ? '0 : ctx_table[group].parent_child;
    j.bank = BANK_W'($urandom_range(0, K - 1));
    next_seq++;
    add_result(entry, int'(j.seq), beats, root ? beats : 1);
    @(negedge clk);
    prep_valid = 1'b1;
    prep = '{
        entry: j.entry,
        seq: j.seq,
        count: j.count,
        beats: j.beats,
        opcode: j.opcode,
        dtype: j.dtype,
        root: root,
        bank: j.bank
    };
    @(negedge clk);
    prep_valid = 1'b0;
  endtask

  task automatic round_arm(input kin_job_t j, input int group, input bit root);
    @(negedge clk);
    arm_valid = 1'b1;
    arm_entry = j.entry;
    void'(record_prepared(j, int'(root), group));
  endtask

  // Mode 0 queues jobs one at a time, mode 1 queues six result-lane jobs at
  // once and then four partial-lane jobs, mode 2 arms prepared jobs one at a
  // time and mode 3 arms four in consecutive cycles. A contribution takes a
  // beat of its port between two results, so back-to-back jobs keep to one lane.
  task automatic round_phase(input int beats, input int mode);
    string names[4] = '{"queued jobs, idle", "queued jobs, back to back",
                        "prepared jobs, idle", "prepared jobs, back to back"};
    int first;
    int want_packets;
    first              = job_count;
    round_packets      = 0;
    round_slow         = 0;
    round_worst        = 0;
    round_wrong_beats  = 0;
    round_want_beats   = beats;
    round_on           = 1;
    case (mode)
      0: begin
        for (int index = 0; index < 5; index++) begin
          round_job(index, beats);
          drain();
        end
      end
      1: begin
        for (int index = 0; index < 10; index++) begin
          if (index % 5 < 2 || index % 5 == 4) round_job(index, beats);
        end
        drain();
        for (int index = 0; index < 10; index++) begin
          if (index % 5 == 2 || index % 5 == 3) round_job(index, beats);
        end
        drain();
      end
      default: begin
        kin_job_t j     [4];
        int       group [4];
        bit       root  [4];
        int       count;
        count = (mode == 2) ? 2 : 4;
        if (mode == 2) begin
          for (int index = 0; index < 2; index++) begin
            root[0] = (index == 0);
            round_prepare(beats, root[0], j[0], group[0]);
            wait_cycles(20);
            round_arm(j[0], group[0], root[0]);
            @(negedge clk);
            arm_valid = 1'b0;
            wait_cycles(5);
            pending[int'(root[0])].push_back(j[0]);
            drain();
          end
        end else begin
          for (int index = 0; index < count; index++) begin
            root[index] = 1'b1;
            round_prepare(beats, root[index], j[index], group[index]);
          end
          wait_cycles(20);
          for (int index = 0; index < count; index++) round_arm(j[index], group[index], root[index]);
          @(negedge clk);
          arm_valid = 1'b0;
          wait_cycles(5);
          for (int index = 0; index < count; index++) pending[1].push_back(j[index]);
          drain();
        end
      end
    endcase
    round_on = 0;
    check_jobs("round length");
    want_packets = 0;
    for (int id = first; id < job_count; id++) begin
      want_packets += jobs[id].total;
      if (mode == 0 && jobs[id].wire_cycle - jobs[id].accept_cycle < round_accept_best) begin
        round_accept_best = jobs[id].wire_cycle - jobs[id].accept_cycle;
      end
      if (mode == 2 && jobs[id].wire_cycle - jobs[id].arm_cycle < round_arm_best) begin
        round_arm_best = jobs[id].wire_cycle - jobs[id].arm_cycle;
      end
    end
    $display("measured: %0d-beat results, %s: %0d packets, %0d longer than %0d cycles, worst by %0d",
             beats, names[mode], round_packets, round_slow, beats + 1, round_worst);
    if (round_packets != want_packets) begin
      fail($sformatf("round length: %0d of %0d packets seen", round_packets, want_packets));
    end
    if (round_wrong_beats != 0) begin
      fail($sformatf("round length: %0d packets without %0d payload beats", round_wrong_beats, beats));
    end
    if (round_slow != 0) begin
      fail($sformatf("round length: %0d packets of %0d beats, %s, took up to %0d cycles", round_slow,
                     beats, names[mode], beats + 1 + round_worst));
    end
  endtask

  task automatic step_round_length();
    int sizes[4] = '{1, 2, 8, 32};
    set_core(64, 2, 100, 0);
    bank_stall_pct = 0;
    bank_pending   = RLANE_PENDING;
    bank_latency   = RLANE_LATENCY_FREE;
    round_group    = 600;
    round_open     = '{default: 0};
    relink();
    whole_reads       = 0;
    round_accept_best = WATCHDOG_CYCLES;
    round_arm_best    = WATCHDOG_CYCLES;
    foreach (sizes[index]) begin
      for (int mode = 0; mode < 4; mode++) round_phase(sizes[index], mode);
    end
    if (whole_reads == 0) fail("round length: no read of a combined result waited for its write");
    $display("measured: header on the bus %0d cycles at best after its job is accepted, %0d after the arm of a prepared job",
             round_accept_best, round_arm_best);
    $display("step round length: every packet of B beats took B + 1 cycles, %0d whole reads",
             whole_reads);
  endtask

  // ---------------------------------------------------------------------------
  // Transmit valid in the first cycle of a reset
  // ---------------------------------------------------------------------------
  // A result beat is held on the bus with tready low and the link up. Reset
  // falls at a falling edge, and tvalid must be low on every port before the
  // next rising edge, as link-ready is.
  task automatic step_reset_tvalid();
    int group;
    int waited;
    group = 70;
    ctx_table[group] = make_ctx(8, 1);
    set_core(4, 6, 0, 0);
    relink();
    queue_job(1, JOB_MULTICAST, group, next_seq, random_count(0, 4), 0, 0, 0, 0);
    next_seq++;
    waited = 0;
    while (tx_tvalid == '0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) fail("reset tvalid: no beat reached the bus");
    end
    wait_cycles(3);
    if (tx_tvalid == '0) fail("reset tvalid: beat not held with tready low");
    @(negedge clk);
    #0.2;
    rst_n = 1'b0;
    #0.2;
    if (tx_tvalid != '0) begin
      fail($sformatf("reset tvalid: tvalid %b in the first cycle of reset", tx_tvalid));
    end
    repeat (3) begin
      @(negedge clk);
      if (tx_tvalid != '0) fail($sformatf("reset tvalid: tvalid %b in reset", tx_tvalid));
    end
    $display("step reset tvalid: tvalid low from the first cycle of reset on %0d held ports",
             int'(ctx_table[group].children));
  endtask

  // ---------------------------------------------------------------------------
  // Acknowledgements up under cancels of their entries
  // ---------------------------------------------------------------------------
  // Port 2 takes nothing on VC 0 while twelve send-ups queue for it. An
  // acknowledgement up arrives in the cycle of a cancel of its entry, a second
  // one is cancelled while it waits in the lane's queue, and a send-up and a
  // resend are cancelled in the queue by entry. Only the resend may be dropped.
  task automatic step_ack_up_cancel();
    int first;
    first = job_count;
    for (int group = 50; group < 65; group++) begin
      ctx_table[group] = make_ctx(2, 0);
    end
    hold[2][0] = 1;
    relink();
    for (int index = 0; index < 12; index++) begin
      queue_job(0, JOB_UP, 50 + index, 8 * index + 2, 256, int'(DT_FP32), 0, index % K, 2);
    end
    wait_cycles(60);
    queue_job(0, JOB_ACK_UP, 62, 8 * 20 + 2, 64, int'(DT_FP32), 0, 0, 0);
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(62 * 8 + 2);
    wait_cycles(20);
    queue_job(0, JOB_ACK_UP, 63, 8 * 21 + 2, 64, int'(DT_FP32), 0, 0, 0);
    queue_job(0, JOB_RESEND, 64, 8 * 22 + 2, 64, int'(DT_FP32), 0, 1, 1);
    wait_cycles(30);
    if (pending[0].size() != 0) fail("ack up step: jobs not accepted");
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(63 * 8 + 2);
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(64 * 8 + 2);
    cancel_q_group.push_back(0);
    cancel_q_entry.push_back(61 * 8 + 2);
    wait_cycles(20);
    hold[2][0] = 0;
    drain();
    check_jobs("ack up cancel");
    for (int id = first; id < job_count; id++) begin
      if (jobs[id].job.kind != JOB_RESEND && jobs[id].received != 1) begin
        fail($sformatf("ack up step: job %0d of kind %0d sent %0d packets", id, jobs[id].job.kind,
                       jobs[id].received));
      end
    end
    $display("step ack up cancel: %0d jobs, acknowledgements up and send-ups kept", job_count - first);
  endtask

  // ---------------------------------------------------------------------------
  // Tracker job later than its entry's cancel
  // ---------------------------------------------------------------------------
  // A prepared multicast to four children is armed, and its entry is cancelled
  // (every child acknowledged) before the tracker's job arrives, either after
  // the last packet or while port 0 holds the first one back. The late job
  // must be absorbed, so that each child receives the result once.
  task automatic step_prepared_late(input int count, input bit spared = 1'b0);
    for (int index = 0; index < count; index++) begin
      int group;
      int seq;
      int entry;
      int dtype;
      int id;
      bit running;
      kin_job_t j;
      group   = 300 + index;
      seq     = next_seq;
      next_seq++;
      entry   = group * 8 + seq % 8;
      running = (index % 2 == 1);
      ctx_table[group] = make_ctx(4, 1);
      dtype = $urandom_range(0, 5);
      j.kind = JOB_MULTICAST;
      j.entry = ENTRY_W'(entry);
      j.seq = SEQ_W'(seq);
      j.epoch = ctx_table[group].epoch;
      j.count = COUNT_W'(random_count(dtype, 32));
      j.beats = BEATS_W'(beats_of(int'(j.count), dtype));
      j.opcode = kin_op_e'($urandom_range(0, 2));
      j.dtype = kin_dtype_e'(dtype);
      j.child = '0;
      j.bank = BANK_W'($urandom_range(0, K - 1));
      results[entry] = '{seq: seq, beats: int'(j.beats), written: 0};

      @(negedge clk);
      prep_valid = 1'b1;
      prep = '{
          entry: j.entry,
          seq: j.seq,
          count: j.count,
          beats: j.beats,
          opcode: j.opcode,
          dtype: j.dtype,
          root: 1'b1,
          bank: j.bank
      };
      @(negedge clk);
      prep_valid = 1'b0;
      wait_cycles(12);
      if (running) hold[0][1] = 1;

      @(negedge clk);
      arm_valid = 1'b1;
      arm_entry = ENTRY_W'(entry);
      results[entry].written = 1;
      writing.push_back(entry);
      id = record_prepared(j, 1, group);
      @(negedge clk);
      arm_valid = 1'b0;

      if (running) begin
        while (jobs[id].wire_cycle < 0) @(posedge clk);
      end else begin
        while (jobs[id].received != jobs[id].total) @(posedge clk);
      end
      wait_cycles(10);
      cancel_q_group.push_back(0);
      cancel_q_entry.push_back(entry);
      wait_cycles(15);
      if (spared) spare_keys[spare_key(j)] = 1;
      pending[1].push_back(j);
      wait_cycles(15);
      hold[0][1] = 0;
      drain();
      if (!jobs[id].claimed || jobs[id].dones != 1 || jobs[id].received != jobs[id].total) begin
        fail($sformatf("late tracker job %0d: claimed %0b, %0d dones, %0d of %0d packets", id,
                       jobs[id].claimed, jobs[id].dones, jobs[id].received, jobs[id].total));
      end
    end
    check_jobs("prepared late");
    $display("step prepared late: %0d tracker jobs absorbed after their entry's cancel", count);
  endtask

  // ---------------------------------------------------------------------------
  // Served report against the last beat of a short send-up
  // ---------------------------------------------------------------------------
  // One-beat send-ups on idle ports with tready high end their emission as
  // early as the lane allows, and the tracker's job comes 1 to 12 cycles
  // after the last beat. Each slot must be shown served a cycle before the
  // last beat at the latest, and the closest exactly a cycle before, so that
  // one more cycle of delay would fail.
  task automatic step_served_timing(input int count);
    int tightest;
    int checked;
    tightest = WATCHDOG_CYCLES;
    checked  = 0;
    for (int index = 0; index < count; index++) begin
      int group;
      int seq;
      int entry;
      int dtype;
      int id;
      int margin;
      kin_job_t j;
      group = 600 + index;
      seq   = next_seq;
      next_seq++;
      entry = group * 8 + seq % 8;
      ctx_table[group] = make_ctx(1, 0);
      dtype = $urandom_range(0, 5);
      j.kind = JOB_UP;
      j.entry = ENTRY_W'(entry);
      j.seq = SEQ_W'(seq);
      j.epoch = ctx_table[group].epoch;
      j.count = COUNT_W'(random_count(dtype, 1));
      j.beats = BEATS_W'(beats_of(int'(j.count), dtype));
      j.opcode = kin_op_e'($urandom_range(0, 2));
      j.dtype = kin_dtype_e'(dtype);
      j.child = ctx_table[group].parent_child;
      j.bank = BANK_W'($urandom_range(0, K - 1));
      results[entry] = '{seq: seq, beats: int'(j.beats), written: 0};

      @(negedge clk);
      prep_valid = 1'b1;
      prep = '{
          entry: j.entry,
          seq: j.seq,
          count: j.count,
          beats: j.beats,
          opcode: j.opcode,
          dtype: j.dtype,
          root: 1'b0,
          bank: j.bank
      };
      @(negedge clk);
      prep_valid = 1'b0;
      wait_cycles(8);

      @(negedge clk);
      arm_valid = 1'b1;
      arm_entry = ENTRY_W'(entry);
      results[entry].written = 1;
      writing.push_back(entry);
      id = record_prepared(j, 0, group);
      @(negedge clk);
      arm_valid = 1'b0;

      while (jobs[id].received != jobs[id].total) @(posedge clk);
      wait_cycles($urandom_range(1, 12));
      pending[0].push_back(j);
      drain();
      margin = served_margin(id);
      if (margin < 0) fail($sformatf("served timing: send-up %0d claimed before its last beat", id));
      if (margin < tightest) tightest = margin;
      checked++;
    end
    check_jobs("served timing");
    if (tightest != 1)
      fail($sformatf("served timing: reports at best %0d cycles before the last beat", tightest));
    $display("step served timing: %0d send-ups, report at best %0d cycles before the last beat", checked,
             tightest);
  endtask

  // ---------------------------------------------------------------------------
  // Tracker job handed over in the cycle of its group's cancel
  // ---------------------------------------------------------------------------
  // The tracker's queue marks its jobs at the edge after a cancel, so a head
  // job loaded into its output register in the cancel cycle reaches the lane
  // one cycle after the cancel. Here a prepared send-up or multicast has sent
  // its header (port held without credit) or its whole packet when its group
  // is cancelled, and the tracker's job follows one cycle later. The job must
  // be absorbed, so that the packet leaves once and the job has one done.
  task automatic step_cancel_handover(input int count);
    for (int index = 0; index < count; index++) begin
      int group;
      int seq;
      int entry;
      int dtype;
      int id;
      int lane;
      int port;
      bit root;
      bit running;
      kin_job_t j;
      group   = 700 + index;
      seq     = next_seq;
      next_seq++;
      entry   = group * 8 + seq % 8;
      root    = (index % 4 >= 2);
      running = (index % 2 == 1);
      lane    = root ? 1 : 0;
      port    = root ? 0 : seq % P;
      ctx_table[group] = make_ctx(root ? 4 : 1, root);
      dtype = $urandom_range(0, 5);
      j.kind = root ? JOB_MULTICAST : JOB_UP;
      j.entry = ENTRY_W'(entry);
      j.seq = SEQ_W'(seq);
      j.epoch = ctx_table[group].epoch;
      j.count = running ? COUNT_W'(8 * 128 / elem_bytes(dtype)) : COUNT_W'(random_count(dtype, 4));
      j.beats = BEATS_W'(beats_of(int'(j.count), dtype));
      j.opcode = kin_op_e'($urandom_range(0, 2));
      j.dtype = kin_dtype_e'(dtype);
      j.child = root ? '0 : ctx_table[group].parent_child;
      j.bank = BANK_W'($urandom_range(0, K - 1));
      results[entry] = '{seq: seq, beats: int'(j.beats), written: 0};

      @(negedge clk);
      prep_valid = 1'b1;
      prep = '{
          entry: j.entry,
          seq: j.seq,
          count: j.count,
          beats: j.beats,
          opcode: j.opcode,
          dtype: j.dtype,
          root: root,
          bank: j.bank
      };
      @(negedge clk);
      prep_valid = 1'b0;
      wait_cycles(12);
      if (running) hold[port][lane] = 1;

      @(negedge clk);
      arm_valid = 1'b1;
      arm_entry = ENTRY_W'(entry);
      results[entry].written = int'(j.beats);
      id = record_prepared(j, lane, group);
      @(negedge clk);
      arm_valid = 1'b0;

      if (running) begin
        while (jobs[id].wire_cycle < 0) @(posedge clk);
        wait_cycles(4);
      end else begin
        while (jobs[id].received != jobs[id].total) @(posedge clk);
        wait_cycles($urandom_range(0, 3));
      end

      // Cancel sampled at the next edge, the tracker's job one edge later
      @(negedge clk);
      ctx_table[group].epoch++;
      cancel_q_group.push_back(1);
      cancel_q_entry.push_back(entry);
      @(negedge clk);
      pending[lane].push_back(j);
      wait_cycles(20);
      hold[port][lane] = 0;
      drain();
      if (!jobs[id].claimed || jobs[id].dones != 1 || jobs[id].received != jobs[id].total) begin
        fail($sformatf("handover job %0d: claimed %0b, %0d dones, %0d of %0d packets", id,
                       jobs[id].claimed, jobs[id].dones, jobs[id].received, jobs[id].total));
      end
    end
    check_jobs("cancel handover");
    $display("step cancel handover: %0d tracker jobs absorbed one cycle after their group's cancel",
             count);
  endtask

  // ---------------------------------------------------------------------------
  // Spared jobs with no prepared job
  // ---------------------------------------------------------------------------
  // The tracker marks a multicast that a cancel of its entry found queued,
  // whose result slots may be freed by then. Without a prepared job to absorb
  // it, the job must send nothing and still give its done.
  task automatic step_spared_drop(input int count);
    int first;
    first = job_count;
    for (int index = 0; index < count; index++) begin
      int group;
      int dtype;
      group = 330 + index;
      ctx_table[group] = make_ctx(1 + index, 1);
      dtype = $urandom_range(0, 5);
      queue_job(1, JOB_MULTICAST, group, next_seq, random_count(dtype, 32), dtype, 0,
                $urandom_range(0, K - 1), 4096);
      spare_keys[spare_key(pending[1][pending[1].size()-1])] = 1;
      next_seq++;
      wait_cycles($urandom_range(0, 8));
    end
    drain();
    check_jobs("spared drop");
    for (int id = first; id < job_count; id++) begin
      if (!spared_ids.exists(id)) fail($sformatf("spared step: job %0d taken without its mark", id));
      if (jobs[id].received != 0) begin
        fail($sformatf("spared step: job %0d with no prepared job sent %0d packets", id, jobs[id].received));
      end
    end
    if (job_count - first != count) fail("spared step: jobs not accepted");
    $display("step spared drop: %0d spared multicasts dropped unread", count);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("random_jobs=%d", random_jobs)) random_jobs = 400;
    back_to_back   = $test$plusargs("back_to_back");
    notice_slow    = $test$plusargs("notice_slow");
    round_length   = $test$plusargs("round_length");
    cyc            = 0;
    job_count      = 0;
    next_seq       = 8;
    rst_n          = 1'b0;
    enable         = 1'b0;
    link_ready     = '0;
    query_valid    = 1'b0;
    query_group    = '0;
    query_pending  = 0;
    prep_valid     = 1'b0;
    prep           = '0;
    arm_valid      = 1'b0;
    arm_entry      = '0;
    bank_stall_pct = 10;
    bank_latency   = 4;
    bank_pending   = BANK_PENDING;
    prev_stall     = '0;
    lossy_port     = -1;
    lossy_from     = 0;
    measure_from   = 0;
    stream_on      = 0;
    hold_on        = 0;
    round_on       = 0;
    stall_port     = -1;
    rbeats_read    = '{0, 0};
    set_core(4, 6, 80, 0);
    for (int port = 0; port < P; port++) begin
      first_beat[port] = -1;
      for (int vc = 0; vc < V; vc++) begin
        hold[port][vc]         = 0;
        stretch_end[port][vc]  = 0;
        in_packet[port][vc]    = 0;
        packets_seen[port][vc] = 0;
        packet_count[port][vc] = 0;
      end
    end
    wait_cycles(10);
    rst_n = 1'b1;
    wait_cycles(5);
    enable = 1'b1;
    link_ready = '1;

    if (round_length) begin
      step_round_length();
      $display("jobs %0d, packets %0d, cycles %0d", job_count, count_received(), cyc);
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("result_hold")) begin
      step_result_hold(48, 1);
      step_result_hold(48, 4);
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("reset_tvalid")) begin
      step_reset_tvalid();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("ack_up_cancel")) begin
      step_ack_up_cancel();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("cancel_handover")) begin
      set_core(4, 6, 100, 0);
      step_cancel_handover(16);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("served_timing")) begin
      set_core(4, 6, 100, 0);
      step_served_timing(40);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("spared")) begin
      set_core(4, 6, 100, 0);
      step_prepared_late(6, 1'b1);
      step_spared_drop(6);
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("prepared_late")) begin
      set_core(4, 6, 100, 0);
      step_prepared_late(12);
      $display("TEST PASSED");
      $finish;
    end

    if (back_to_back) begin
      step_back_to_back();
      $display("jobs %0d, packets %0d, cycles %0d", job_count, count_received(), cyc);
      $display("TEST PASSED");
      $finish;
    end

    step_multicast();
    step_parent_jobs();
    step_notices();
    step_vc_pass();
    step_vc_share();
    step_cancel_busy();
    step_throughput(2, 32);
    step_throughput(1, 1);
    step_link();
    step_cancel_load();
    set_core(4, 6, 100, 0);
    step_prepared(105);
    step_served_timing(16);
    set_core(4, 6, 80, 0);
    step_random(random_jobs);
    step_port_depth();

    wait_cycles(10);
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        if (packet_count[port][vc] != packets_seen[port][vc]) begin
          fail($sformatf(
               "port %0d vc %0d: %0d packet pulses for %0d packets",
               port,
               vc,
               packet_count[port][vc],
               packets_seen[port][vc]
               ));
        end
      end
    end
    $display("jobs %0d, packets %0d, cycles %0d", job_count, count_received(), cyc);
    $display("TEST PASSED");
    $finish;
  end

endmodule
