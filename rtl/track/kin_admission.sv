// =============================================================================
// kin_admission.sv : request selection for the two tracker lanes
// =============================================================================

module kin_admission
  import kin_pkg::*;
  import kin_track_pkg::*;
#(
    parameter int P = NUM_PORTS,
    parameter int V = NUM_VCS
) (
    input logic i_clk,
    input logic i_rst_n,
    // header requests and decisions
    input logic [P-1:0][V-1:0] i_adm_valid,
    output logic [P-1:0][V-1:0] o_adm_ready,
    input kin_adm_req_t [P-1:0][V-1:0] i_adm_req,
    output logic [P-1:0][V-1:0] o_rsp_valid,
    output kin_adm_rsp_t [P-1:0][V-1:0] o_rsp,
    output kin_drop_event_t [1:0] o_adm_event,
    // internal events
    input logic i_issue_valid,
    input logic i_res_start_valid,
    input logic [ENTRY_W-1:0] i_res_start_entry,
    input logic [P-1:0] i_late_valid,
    input logic [P-1:0][ENTRY_W-1:0] i_late_entry,
    input logic [P-1:0] i_final_valid,
    input logic [P-1:0][ENTRY_W-1:0] i_final_entry,
    input logic [1:0] i_release_valid,
    input kin_int_op_t [1:0] i_release,
    input logic [1:0][1:0][ENTRY_W-1:0] i_release_query_entry,
    output logic [1:0][1:0] o_release_query_hit,
    // recovery sources
    input logic [1:0] i_sweep_valid,
    input logic [1:0] i_sweep_due,
    input logic [1:0] i_sweep_urgent,
    input kin_int_op_t [1:0] i_sweep_op,
    output logic [1:0] o_sweep_take,
    input logic [1:0] i_rec_valid,
    input kin_int_op_t [1:0] i_rec_op,
    output logic [1:0] o_rec_take,
    // resources: occupancy, and reservations returned by the lanes
    input logic [1:0][$clog2(JOB_QUEUE_DEPTH+1)-1:0] i_job_count,
    input logic [1:0][JOB_PLACES_W-1:0] i_job_places,
    input logic [$clog2(FREE_DEPTH+1)-1:0] i_free_count,
    input logic [DISCARD_DEPTH:0] i_discard_count,
    input logic [1:0][1:0] i_extra_take,
    output logic [1:0][1:0] o_extra_ok,
    input logic [1:0][NUM_RES-1:0] i_resv_return,
    output logic o_event_hold,
    // lanes
    output logic [1:0] o_op_valid,
    output kin_lane_op_t [1:0] o_op,
    input logic [1:0] i_lane_rsp_valid,
    input logic [1:0][PORT_W-1:0] i_lane_rsp_port,
    input logic [1:0] i_lane_rsp_vc,
    input kin_adm_rsp_t [1:0] i_lane_rsp,
    input kin_drop_event_t [1:0] i_lane_event
);

  localparam int S = P * V;
  localparam int INTERNAL = 3 + 2 * P;
  localparam int INT_RECOVERY = 0;
  localparam int INT_RES_START = 1;
  localparam int INT_RELEASE = 2;
  localparam int INT_FINAL = 3;
  localparam int INT_LATE = 3 + P;
  localparam int AVAIL_W = 8;
  localparam int RES_START_W = $clog2(RES_START_DEPTH + 1);
  localparam int RELEASE_W = $clog2(RELEASE_DEPTH + 1);
  localparam int EVENT_W = $clog2(EVENT_FIFO_DEPTH + 1);

  // ===========================================================================
  // Event queues
  // ===========================================================================
  logic        [  1:0]                  res_start_ready;
  logic        [  1:0]                  res_start_valid;
  logic        [  1:0][    ENTRY_W-1:0] res_start_entry;
  logic        [  1:0]                  res_start_pop;
  logic        [  1:0][RES_START_W-1:0] res_start_count;
  logic        [  1:0][  RELEASE_W-1:0] release_count;
  logic        [P-1:0][    EVENT_W-1:0] final_count;
  logic        [P-1:0][    EVENT_W-1:0] late_count;
  logic        [  1:0]                  release_ready;
  logic        [  1:0]                  release_valid;
  kin_int_op_t [  1:0]                  release_op;
  logic        [  1:0]                  release_pop;
  logic        [P-1:0]                  final_ready;
  logic        [P-1:0]                  final_valid;
  logic        [P-1:0][    ENTRY_W-1:0] final_entry;
  logic        [P-1:0]                  final_pop;
  logic        [P-1:0]                  late_ready;
  logic        [P-1:0]                  late_valid;
  logic        [P-1:0][    ENTRY_W-1:0] late_entry;
  logic        [P-1:0]                  late_pop;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_queues
    kin_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(RES_START_DEPTH)
    ) u_res_start (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_res_start_valid && i_res_start_entry[0] == 1'(lane)),
        .o_ready(res_start_ready[lane]),
        .i_data (i_res_start_entry),
        .o_valid(res_start_valid[lane]),
        .i_ready(res_start_pop[lane]),
        .o_data (res_start_entry[lane]),
        .o_count(res_start_count[lane])
    );

    kin_release_queue u_release (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_valid      (i_release_valid[lane]),
        .o_ready      (release_ready[lane]),
        .i_data       (i_release[lane]),
        .o_valid      (release_valid[lane]),
        .i_ready      (release_pop[lane]),
        .o_data       (release_op[lane]),
        .o_count      (release_count[lane]),
        .i_query_entry(i_release_query_entry[lane]),
        .o_query_hit  (o_release_query_hit[lane])
    );
  end

  for (genvar port = 0; port < P; port++) begin : g_port_queues
    kin_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(EVENT_FIFO_DEPTH)
    ) u_final (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_final_valid[port]),
        .o_ready(final_ready[port]),
        .i_data (i_final_entry[port]),
        .o_valid(final_valid[port]),
        .i_ready(final_pop[port]),
        .o_data (final_entry[port]),
        .o_count(final_count[port])
    );

    kin_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(EVENT_FIFO_DEPTH)
    ) u_late (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_late_valid[port]),
        .o_ready(late_ready[port]),
        .i_data (i_late_entry[port]),
        .o_valid(late_valid[port]),
        .i_ready(late_pop[port]),
        .o_data (late_entry[port]),
        .o_count(late_count[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Event queue backpressure
  // ---------------------------------------------------------------------------
  // A release comes only from a header, at most one per header, and leaves the
  // lane in the cycle of its decision. Headers are taken only while the queue
  // has room for every header still in the lane, so the release queue never
  // fills. The room is registered, which costs one place.
  logic [  1:0][RELEASE_W-1:0] lane_headers_r;
  logic [  1:0]                release_room_r;

  // A port raises at most one late or final event per packet it was granted,
  // and a packet keeps its landing register until its event is raised. Headers
  // of a port wait while either of its queues holds EVENT_HOLD events. The
  // last header is taken with at most one event queued and one more on its
  // way, so a queue holds at most EVENT_HOLD plus the port's landing registers
  // (FINAL_BOUND). A stop can free the landing registers of up to LATE_PATH
  // late packets whose events are still in the port's event path, and new
  // headers can take them, so LATE_BOUND adds LATE_PATH.
  logic [P-1:0]                port_open_r;

  // The sequencer gets a hold while a start queue is filling, and the queue
  // keeps room for the chunks that the reduction holds past issue. The
  // reduction sends at most RES_START_AFTER_HOLD result starts once the hold
  // is up, so a queue that held RES_START_HOLD is then exactly full.
  logic                        res_start_hold_r;


  // ===========================================================================
  // Resource credits
  // ===========================================================================
  // A lane takes a reservation at selection, or a job slot at its decision
  // stage, only when enough is left for everything else that may take one in
  // the same cycle: lane 0 one and lane 1 two. A replay or resend also needs
  // half the queue free. The lanes give a used reservation back one cycle
  // after their write, and an unused one a cycle earlier.
  localparam int EXTRA_FREE = (JOB_QUEUE_DEPTH / 2 > 3) ? JOB_QUEUE_DEPTH / 2 : 3;
  localparam int IDLE_SWEEP_FREE = 2;

  logic [   NUM_RES-1:0][AVAIL_W-1:0] resv_r;
  logic [   NUM_RES-1:0][AVAIL_W-1:0] room;
  logic [   NUM_RES-1:0][AVAIL_W-1:0] avail;
  logic [   NUM_RES-1:0][AVAIL_W-1:0] depth;
  logic [   NUM_RES-1:0][AVAIL_W-1:0] used;
  logic [           1:0][AVAIL_W-1:0] extra_avail;
  logic [           1:0][NUM_RES-1:0] res_ok;
  logic [           1:0][NUM_RES-1:0] take_resv;
  logic [           1:0]              idle_sweep_ok;
  logic [           1:0]              late_wait;
  logic                               lane0_disc_want;

  // ---------------------------------------------------------------------------
  // Job room of issued chunks
  // ---------------------------------------------------------------------------
  // A chunk takes its result start's room in both job queues when it issues,
  // and the result start carries it into its lane, so that it never waits for
  // the job queues. Up to ISSUE_LEAD chunks picked by the scheduler can still
  // issue after the hold reaches it, so the other takes leave that many places
  // while the hold has been open in the last ISSUE_LEAD + 1 cycles. The hold
  // opens only with room for the other takes of the cycle before, two at
  // selection and two at the decision stage, and for the two chunks that can
  // be picked in its first open cycle.

  logic [   AVAIL_W-1:0]              issue_resv_r;
  logic [   AVAIL_W-1:0]              issue_resv_nxt;
  logic                               issue_hold_r;
  logic                               issue_hold_nxt;
  logic [ISSUE_LEAD-2:0]              issue_open_r;
  logic [ISSUE_LEAD-1:0]              issue_open_nxt;
  logic [   AVAIL_W-1:0]              issue_depth_r;

  always_comb begin
    depth[RES_JOB0] = issue_depth_r;
    depth[RES_JOB1] = issue_depth_r;
    depth[RES_FREE] = AVAIL_W'(FREE_DEPTH);
    depth[RES_DISC] = AVAIL_W'(DISCARD_DEPTH);
    used[RES_JOB0]  = AVAIL_W'(i_job_count[0]);
    used[RES_JOB1]  = AVAIL_W'(i_job_count[1]);
    used[RES_FREE]  = AVAIL_W'(i_free_count);
    used[RES_DISC]  = AVAIL_W'(i_discard_count);
    for (int res = 0; res < NUM_RES; res++) begin
      avail[res]     = depth[res] - used[res] - resv_r[res];
      room[res]      = avail[res];
      res_ok[0][res] = (avail[res] >= AVAIL_W'(1)) && !avail[res][AVAIL_W-1];
      res_ok[1][res] = (avail[res] >= AVAIL_W'(2)) && !avail[res][AVAIL_W-1];
    end
    for (int job = 0; job < 2; job++) begin
      room[job] = AVAIL_W'(JOB_QUEUE_DEPTH) - used[job] - resv_r[job] - issue_resv_r;
    end
    for (int lane = 0; lane < 2; lane++) begin
      idle_sweep_ok[lane] = (avail[RES_DISC] >= AVAIL_W'(IDLE_SWEEP_FREE + lane)) &&
          !avail[RES_DISC][AVAIL_W-1];
    end

    // Late errors before due sweeps on the discard slots
    late_wait = '0;
    for (int port = 0; port < P; port++) begin
      late_wait[late_entry[port][0]] |= late_valid[port];
    end

    // Lane 1 may take the last discard slot when lane 0 cannot take one
    lane0_disc_want = late_wait[0] || (i_sweep_due[0] && late_wait == '0) || idle_sweep_ok[0];
    if (!lane0_disc_want) begin
      res_ok[1][RES_DISC] = res_ok[0][RES_DISC];
    end

    // Replays and resends only while half the places are free, counting the
    // jobs that the replicator still holds. They also leave room in the queue
    // for both lanes' takes at selection, because issued chunks hold part of it.
    for (int job = 0; job < 2; job++) begin
      extra_avail[job] = AVAIL_W'(JOB_QUEUE_DEPTH) - AVAIL_W'(i_job_places[job]) - resv_r[job];
      o_extra_ok[0][job] = (extra_avail[job] >= AVAIL_W'(EXTRA_FREE)) && !extra_avail[job][AVAIL_W-1];
      o_extra_ok[1][job] = (extra_avail[job] >= AVAIL_W'(EXTRA_FREE + 1)) &&
          !extra_avail[job][AVAIL_W-1];
      o_extra_ok[0][job] = o_extra_ok[0][job] && (avail[job] >= AVAIL_W'(3)) &&
          !avail[job][AVAIL_W-1];
      o_extra_ok[1][job] = o_extra_ok[1][job] && (avail[job] >= AVAIL_W'(4)) &&
          !avail[job][AVAIL_W-1];
    end
  end

  // The depth seen by the other takes is registered, so that the room of
  // issued chunks adds no stage to selection. The hold compares the queue
  // counts, which arrive late, with a limit formed from registers alone. The
  // depth leaves out the result starts popped in the cycle, which come late
  // from the lane arbiters, so the room they return is seen a cycle later.
  logic [1:0][AVAIL_W-1:0] hold_limit;

  always_comb begin
    issue_resv_nxt = issue_resv_r + AVAIL_W'(i_issue_valid) - AVAIL_W'(res_start_pop[0]) -
        AVAIL_W'(res_start_pop[1]);
    for (int job = 0; job < 2; job++) begin
      hold_limit[job] = AVAIL_W'(JOB_QUEUE_DEPTH - ISSUE_FREE) - resv_r[job] - issue_resv_r;
    end
    issue_hold_nxt = ($signed(used[RES_JOB0]) > $signed(hold_limit[0])) ||
        ($signed(used[RES_JOB1]) > $signed(hold_limit[1]));
    issue_open_nxt = {issue_open_r, !issue_hold_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_resv_r  <= '0;
      issue_hold_r  <= 1'b0;
      issue_open_r  <= '0;
      issue_depth_r <= AVAIL_W'(JOB_QUEUE_DEPTH - ISSUE_LEAD);
    end else begin
      issue_resv_r <= issue_resv_nxt;
      issue_hold_r <= issue_hold_nxt;
      issue_open_r <= issue_open_nxt[ISSUE_LEAD-2:0];
      issue_depth_r <= AVAIL_W'(JOB_QUEUE_DEPTH) - issue_resv_r - AVAIL_W'(i_issue_valid) -
          ((!issue_hold_nxt || issue_open_nxt != '0) ? AVAIL_W'(ISSUE_LEAD) : '0);
    end
  end

  // The takes at selection come last in the cycle, so the sums for none, one
  // and two takes are formed first and the takes only select one of them.
  // The selection is written as gates, because a multiplexer of sums with a
  // shared input is merged back into one adder behind the select.
  logic [NUM_RES-1:0][AVAIL_W-1:0] resv_base;
  logic [NUM_RES-1:0][AVAIL_W-1:0] resv_one;
  logic [NUM_RES-1:0][AVAIL_W-1:0] resv_two;
  logic [NUM_RES-1:0][AVAIL_W-1:0] resv_next;

  always_comb begin
    for (int res = 0; res < NUM_RES; res++) begin
      logic none;
      logic both;
      resv_base[res] = resv_r[res] +
          ((res < 2) ? AVAIL_W'(i_extra_take[0][res%2]) + AVAIL_W'(i_extra_take[1][res%2]) : '0) -
          AVAIL_W'(i_resv_return[0][res]) - AVAIL_W'(i_resv_return[1][res]);
      resv_one[res] = resv_base[res] + AVAIL_W'(1);
      resv_two[res] = resv_base[res] + AVAIL_W'(2);
      none = !take_resv[0][res] && !take_resv[1][res];
      both = take_resv[0][res] && take_resv[1][res];
      resv_next[res] = ({AVAIL_W{none}} & resv_base[res]) |
          ({AVAIL_W{!none && !both}} & resv_one[res]) | ({AVAIL_W{both}} & resv_two[res]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else begin
      resv_r <= resv_next;
    end
  end

  // ===========================================================================
  // Selection, one operation per lane
  // ===========================================================================
  logic         [  1:0][        INTERNAL-1:0] int_req;
  logic         [  1:0][        INTERNAL-1:0] int_grant;
  logic         [  1:0]                       int_found;
  logic         [  1:0][$clog2(INTERNAL)-1:0] int_index;
  logic         [  1:0][               S-1:0] port_req;
  logic         [  1:0][               S-1:0] port_grant;
  logic         [  1:0]                       port_found;
  logic         [  1:0][       $clog2(S)-1:0] port_index;
  logic         [  1:0]                       pick_sweep;
  logic         [  1:0]                       pick_int;
  logic         [  1:0]                       pick_port;
  kin_int_op_t  [  1:0][        INTERNAL-1:0] int_ops;
  kin_adm_req_t [S-1:0]                       stream_req;

  function automatic logic needs_met(input logic [NUM_RES-1:0] needs, input logic [NUM_RES-1:0] ok);
    return (needs & ~ok) == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Header places, one per stream
  // ---------------------------------------------------------------------------
  // The ready to a stream is registered: it is high while the stream's place
  // is empty, whatever selection does in that cycle. A header taken under it
  // goes straight to its lane when selected at once and waits in the place
  // otherwise, so one place per stream absorbs it.
  logic         [S-1:0] place_valid_r;
  kin_adm_req_t [S-1:0] place_req_r;
  logic         [S-1:0] stream_valid;
  logic         [S-1:0] stream_taken;

  always_comb begin
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        stream_valid[port*V+vc] = place_valid_r[port*V+vc] || i_adm_valid[port][vc];
        stream_req[port*V+vc]   = place_valid_r[port*V+vc] ? place_req_r[port*V+vc] :
                                                             i_adm_req[port][vc];
        o_adm_ready[port][vc] = !place_valid_r[port*V+vc];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= '0;
    end else begin
      place_valid_r <= stream_valid & ~stream_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int stream = 0; stream < S; stream++) begin
      if (!place_valid_r[stream]) begin
        place_req_r[stream] <= i_adm_req[stream/V][stream%V];
      end
    end
  end

  always_comb begin

    for (int lane = 0; lane < 2; lane++) begin
      int_ops[lane][INT_RECOVERY] = i_rec_op[lane];
      int_ops[lane][INT_RES_START] = '{
          op: LOP_RES_START,
          entry: res_start_entry[lane],
          seq: '0,
          epoch: '0
      };
      int_ops[lane][INT_RELEASE] = release_op[lane];
      int_req[lane][INT_RECOVERY] = i_rec_valid[lane];
      // The result start's job room was taken at issue
      int_req[lane][INT_RES_START] = res_start_valid[lane];
      int_req[lane][INT_RELEASE] = release_valid[lane] &&
          needs_met(int_op_needs(LOP_RELEASE), res_ok[lane]);
      for (int port = 0; port < P; port++) begin
        int_ops[lane][INT_FINAL+port] = '{
            op: LOP_FINAL,
            entry: final_entry[port],
            seq: '0,
            epoch: '0
        };
        int_ops[lane][INT_LATE+port] = '{
            op: LOP_LATE,
            entry: late_entry[port],
            seq: '0,
            epoch: '0
        };
        int_req[lane][INT_FINAL+port] = final_valid[port] && final_entry[port][0] == 1'(lane) &&
            needs_met(int_op_needs(LOP_FINAL), res_ok[lane]);
        int_req[lane][INT_LATE+port]  = late_valid[port] && late_entry[port][0] == 1'(lane) &&
            needs_met(int_op_needs(LOP_LATE), res_ok[lane]);
      end

      // Acks may leave a result free behind, so they wait for a free slot
      for (int stream = 0; stream < S; stream++) begin
        port_req[lane][stream] = stream_valid[stream] &&
            (stream_req[stream].seq[0] == 1'(lane)) && release_room_r[lane] &&
            port_open_r[stream/V] &&
            (stream_req[stream].kind != 2'(KIND_ACK) || res_ok[lane][RES_FREE]);
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_arb
    kin_rr_arb #(
        .N(INTERNAL)
    ) u_int_arb (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (int_req[lane]),
        .i_take (pick_int[lane]),
        .o_valid(int_found[lane]),
        .o_grant(int_grant[lane]),
        .o_index(int_index[lane])
    );

    kin_rr_arb #(
        .N(S)
    ) u_port_arb (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_req  (port_req[lane]),
        .i_take (pick_port[lane]),
        .o_valid(port_found[lane]),
        .o_grant(port_grant[lane]),
        .o_index(port_index[lane])
    );
  end

  // Urgent sweeps first, then due sweeps while no header waits, then
  // internal operations, then headers, then idle sweeps
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic sweep_ok;
      kin_int_op_t chosen;
      // An idle sweep runs only with a discard slot, and leaves one for a due sweep
      sweep_ok = i_sweep_valid[lane] && (i_sweep_due[lane] || idle_sweep_ok[lane]);
      // The header request arrives late, so it gates the sweep last
      pick_sweep[lane] = (sweep_ok && i_sweep_urgent[lane]) ||
          (!port_found[lane] && sweep_ok && (i_sweep_due[lane] || !int_found[lane]));
      pick_int[lane] = !pick_sweep[lane] && int_found[lane];
      pick_port[lane] = !pick_sweep[lane] && !int_found[lane] && port_found[lane];
      chosen = pick_sweep[lane] ? i_sweep_op[lane] : int_ops[lane][int_index[lane]];

      o_op_valid[lane] = pick_sweep[lane] || pick_int[lane] || pick_port[lane];
      o_op[lane].op = chosen.op;
      o_op[lane].entry = chosen.entry;
      o_op[lane].seq = chosen.seq;
      o_op[lane].epoch = chosen.epoch;
      o_op[lane].req = stream_req[port_index[lane]];
      o_op[lane].resv = int_op_needs(chosen.op);
      o_op[lane].due = pick_sweep[lane] && i_sweep_due[lane];
      // A due sweep takes a discard slot when one is free and no late error
      // waits for it, and otherwise times out without one. Due sweeps come
      // every eight cycles and hold their slot for eight, so two of them
      // could keep the last free slots from a late error for ever.
      if (pick_sweep[lane] && (i_sweep_due[lane] ? res_ok[lane][RES_DISC] && late_wait == '0 :
                                                   idle_sweep_ok[lane])) begin
        o_op[lane].resv = NUM_RES'(1 << RES_DISC);
      end
      if (pick_port[lane]) begin
        o_op[lane].op = LOP_PORT;
        o_op[lane].entry =
            entry_of(stream_req[port_index[lane]].group, stream_req[port_index[lane]].seq);
        o_op[lane].seq = stream_req[port_index[lane]].seq;
        o_op[lane].resv  = (stream_req[port_index[lane]].kind == 2'(KIND_ACK)) ?
            NUM_RES'(1 << RES_FREE) : '0;
      end
      take_resv[lane] = o_op_valid[lane] ? o_op[lane].resv : '0;

      o_sweep_take[lane]  = pick_sweep[lane];
      o_rec_take[lane]    = pick_int[lane] && int_grant[lane][INT_RECOVERY];
      res_start_pop[lane] = pick_int[lane] && int_grant[lane][INT_RES_START];
      release_pop[lane]   = pick_int[lane] && int_grant[lane][INT_RELEASE];
    end
    for (int port = 0; port < P; port++) begin
      final_pop[port] = (pick_int[0] && int_grant[0][INT_FINAL+port]) ||
          (pick_int[1] && int_grant[1][INT_FINAL+port]);
      late_pop[port]  = (pick_int[0] && int_grant[0][INT_LATE+port]) ||
          (pick_int[1] && int_grant[1][INT_LATE+port]);
    end
    for (int stream = 0; stream < S; stream++) begin
      stream_taken[stream] = (pick_port[0] && port_grant[0][stream]) ||
          (pick_port[1] && port_grant[1][stream]);
    end
  end

  // Event queue levels, after selection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_headers_r   <= '0;
      release_room_r   <= '1;
      port_open_r      <= '1;
      res_start_hold_r <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        lane_headers_r[lane] <= lane_headers_r[lane] + RELEASE_W'(pick_port[lane]) -
            RELEASE_W'(i_lane_rsp_valid[lane]);
        release_room_r[lane] <= (int'(lane_headers_r[lane]) + int'(release_count[lane]) + 2 <=
                                 RELEASE_DEPTH);
      end
      for (int port = 0; port < P; port++) begin
        port_open_r[port] <= (int'(final_count[port]) < EVENT_HOLD) &&
            (int'(late_count[port]) < EVENT_HOLD);
      end
      res_start_hold_r <= (int'(res_start_count[0]) >= RES_START_HOLD) ||
          (int'(res_start_count[1]) >= RES_START_HOLD);
    end
  end

  assign o_event_hold = res_start_hold_r || issue_hold_r;

  // ===========================================================================
  // Decisions back to the streams
  // ===========================================================================
  always_comb begin
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < V; vc++) begin
        o_rsp_valid[port][vc] = 1'b0;
        o_rsp[port][vc]       = i_lane_rsp[0];
        for (int lane = 0; lane < 2; lane++) begin
          if (i_lane_rsp_valid[lane] && i_lane_rsp_port[lane] == PORT_W'(port) &&
              i_lane_rsp_vc[lane] == 1'(vc)) begin
            o_rsp_valid[port][vc] = 1'b1;
            o_rsp[port][vc]       = i_lane_rsp[lane];
          end
        end
      end
    end
  end

  assign o_adm_event = i_lane_event;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Selection figures, printed every STATS cycles under +admission_stats=STATS
  int unsigned stats_every;
  longint      stats_cycles;
  longint      stats_pick_port     [2];
  longint      stats_pick_int      [2];
  longint      stats_pick_sweep    [2];
  longint      stats_int_over_hdr  [2];
  longint      stats_sweep_over_hdr[2];
  longint      stats_no_header     [2];
  longint      stats_release_room  [2];
  longint      stats_port_closed   [2];
  longint      stats_ack_wait      [2];
  longint      stats_offered       [S];
  longint      stats_place_full    [S];
  longint      stats_taken         [S];
  longint      stats_start_wait    [2];
  longint      stats_start_worst   [2];

  initial begin
    if (!$value$plusargs("admission_stats=%d", stats_every)) stats_every = 0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_cycles <= 0;
      for (int lane = 0; lane < 2; lane++) begin
        stats_pick_port[lane]      <= 0;
        stats_pick_int[lane]       <= 0;
        stats_pick_sweep[lane]     <= 0;
        stats_int_over_hdr[lane]   <= 0;
        stats_sweep_over_hdr[lane] <= 0;
        stats_no_header[lane]      <= 0;
        stats_release_room[lane]   <= 0;
        stats_port_closed[lane]    <= 0;
        stats_ack_wait[lane]       <= 0;
        stats_start_wait[lane]     <= 0;
        stats_start_worst[lane]    <= 0;
      end
      for (int stream = 0; stream < S; stream++) begin
        stats_offered[stream]    <= 0;
        stats_place_full[stream] <= 0;
        stats_taken[stream]      <= 0;
      end
    end else if (stats_every != 0) begin
      stats_cycles <= stats_cycles + 1;
      for (int lane = 0; lane < 2; lane++) begin
        logic headers;
        logic any_header;
        logic room_only;
        logic open_only;
        headers    = (port_req[lane] != '0);
        any_header = 1'b0;
        room_only  = 1'b0;
        open_only  = 1'b0;
        for (int stream = 0; stream < S; stream++) begin
          if (stream_valid[stream] && stream_req[stream].seq[0] == 1'(lane)) begin
            any_header = 1'b1;
            if (!release_room_r[lane]) room_only = 1'b1;
            else if (!port_open_r[stream/V]) open_only = 1'b1;
          end
        end
        stats_pick_port[lane] <= stats_pick_port[lane] + longint'(pick_port[lane]);
        stats_pick_int[lane] <= stats_pick_int[lane] + longint'(pick_int[lane]);
        stats_pick_sweep[lane] <= stats_pick_sweep[lane] + longint'(pick_sweep[lane]);
        stats_int_over_hdr[lane] <= stats_int_over_hdr[lane] + longint'(pick_int[lane] && headers);
        stats_sweep_over_hdr[lane] <= stats_sweep_over_hdr[lane] + longint'(pick_sweep[lane] && headers);
        stats_no_header[lane] <= stats_no_header[lane] + longint'(!any_header);
        stats_release_room[lane] <= stats_release_room[lane] + longint'(any_header && !headers && room_only);
        stats_port_closed[lane] <= stats_port_closed[lane] + longint'(any_header && !headers && open_only);
        stats_ack_wait[lane] <= stats_ack_wait[lane] +
            longint'(any_header && !headers && !room_only && !open_only);
        // Cycles the oldest result start has waited for selection
        stats_start_wait[lane] <= (res_start_valid[lane] && !res_start_pop[lane]) ?
            stats_start_wait[lane] + 1 : 0;
        if (stats_start_wait[lane] > stats_start_worst[lane]) begin
          stats_start_worst[lane] <= stats_start_wait[lane];
        end
      end
      for (int stream = 0; stream < S; stream++) begin
        stats_offered[stream] <= stats_offered[stream] + longint'(i_adm_valid[stream/V][stream%V]);
        stats_place_full[stream] <= stats_place_full[stream] + longint'(place_valid_r[stream]);
        stats_taken[stream] <= stats_taken[stream] + longint'(stream_taken[stream]);
      end
      if (stats_cycles % longint'(stats_every) == 0 && stats_cycles != 0) begin
        for (int lane = 0; lane < 2; lane++) begin
          $display(
              "admission stats cycles %0d lane %0d: headers %0d internal %0d sweeps %0d internal over headers %0d sweep over headers %0d no header %0d release room %0d port closed %0d ack free wait %0d longest result start wait %0d",
              stats_cycles, lane, stats_pick_port[lane], stats_pick_int[lane],
              stats_pick_sweep[lane], stats_int_over_hdr[lane], stats_sweep_over_hdr[lane],
              stats_no_header[lane], stats_release_room[lane], stats_port_closed[lane],
              stats_ack_wait[lane], stats_start_worst[lane]);
        end
        for (int stream = 0; stream < S; stream++) begin
          $display("admission stats cycles %0d stream %0d: offered %0d place full %0d taken %0d",
                   stats_cycles, stream, stats_offered[stream], stats_place_full[stream],
                   stats_taken[stream]);
        end
      end
    end
  end

  for (genvar port = 0; port < P; port++) begin : g_event_room
    a_final_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_final_valid[port] |-> final_ready[port]);

    a_late_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_late_valid[port] |-> late_ready[port]);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_room
    a_res_start_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_res_start_valid && i_res_start_entry[0] == 1'(lane) |-> res_start_ready[lane]);

    a_release_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release_valid[lane] |-> release_ready[lane]);

    // A release is raised by a header of its own lane and keeps the entry parity
    a_release_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release_valid[lane] |-> i_release[lane].entry[0] == 1'(lane));
  end

  for (genvar port = 0; port < P; port++) begin : g_event_bound
    a_late_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(late_count[port]) <= LATE_BOUND);

    a_final_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(final_count[port]) <= FINAL_BOUND);
  end

  // Result starts since the hold rose
  logic [6:0] starts_in_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !res_start_hold_r) begin
      starts_in_hold_r <= '0;
    end else if (i_res_start_valid && starts_in_hold_r != '1) begin
      starts_in_hold_r <= starts_in_hold_r + 7'd1;
    end
  end

  a_res_start_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(starts_in_hold_r) <= RES_START_AFTER_HOLD);

  if (LATE_BOUND > EVENT_FIFO_DEPTH || FINAL_BOUND > EVENT_FIFO_DEPTH ||
      RES_START_AFTER_HOLD + RES_START_HOLD > RES_START_DEPTH) begin : g_bound_check
    $error("kin_admission: an event queue bound exceeds its depth");
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_release_bound
    a_release_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(lane_headers_r[lane]) + int'(release_count[lane]) <= RELEASE_DEPTH);
  end

  for (genvar res = 0; res < NUM_RES; res++) begin : g_credit
    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !room[res][AVAIL_W-1]);
  end

  a_issue_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(res_start_pop[0]) + int'(res_start_pop[1]) <= int'(issue_resv_r));

  // A header taken and not selected at once waits in its place, and stays
  // there unchanged until selected
  for (genvar stream = 0; stream < S; stream++) begin : g_place
    a_place_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_adm_valid[stream/V][stream%V] && o_adm_ready[stream/V][stream%V] &&
        !stream_taken[stream] |=>
        place_valid_r[stream] && place_req_r[stream] == $past(
        i_adm_req[stream/V][stream%V]
    ));

    a_place_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        place_valid_r[stream] && !stream_taken[stream] |=>
        place_valid_r[stream] && $stable(
        place_req_r[stream]
    ));
  end

  // Both lanes never answer one stream in the same cycle
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_lane_rsp_valid[0] && i_lane_rsp_valid[1] && i_lane_rsp_port[0] == i_lane_rsp_port[1] &&
        i_lane_rsp_vc[0] == i_lane_rsp_vc[1]));
`endif

endmodule
