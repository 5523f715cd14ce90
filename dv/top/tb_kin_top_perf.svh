// =============================================================================
// tb_kin_top_perf.svh : latency and throughput measurements
// =============================================================================

localparam int LATENCY_TARGET      = 48;
localparam int THROUGHPUT_TARGET   = 95;
localparam int THROUGHPUT32_TARGET = 75;

// Offsets of the last beat at which the together cases are repeated, and the
// idle cycles before each
localparam int LATENCY_OFFSETS     = 16;
localparam int LATENCY_SETTLE      = 64;

// Header budget of two contributions admitted per cycle, as chunks per cycle
// of the one-beat workload's eight-child groups, times 100
localparam int HEADER_BUDGET       = 2;

// -----------------------------------------------------------------------------
// Unloaded latency, last contribution beat to first result beat
// -----------------------------------------------------------------------------
// The first cases send every child but one, wait until the engine is idle and
// then send the last. The second cases send the n children of a chunk on n
// ports in the same cycles. Each case is measured from the last beat of the
// last contribution to the first result beat on any port.
task automatic latency_first_beat(output longint first);
  first = -1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (mon[p].first_beat_cycle >= 0 && (first < 0 || mon[p].first_beat_cycle < first)) begin
      first = mon[p].first_beat_cycle;
    end
  end
  if (first < 0) kin_fail("latency: no result beat seen");
endtask

// One chunk of n children sent in the same cycles on n ports. With a step of
// zero or more, the ports are released at that offset from origin.
task automatic latency_together(input int g, input int children, input int beats, input string name,
                                input longint origin, input int step, output longint last, output int latency);
  kin_packet packets[$];
  longint    first;
  int        count;
  install(g, root_context(children, OP_SUM, DT_FP32, 1, 0, 32), CST_OK);
  count = random_count(DT_FP32, beats);
  for (int p = 0; p < NUM_PORTS; p++) mon[p].first_beat_cycle = -1;
  hold_ports(1'b1);
  for (int c = 0; c < children; c++) begin
    packets.push_back(contribution(g, 0, c, count));
    send(packets[c]);
  end
  if (step >= 0) begin
    repeat (LATENCY_SETTLE) @(posedge clk);
    while ((cycle - origin) % LATENCY_OFFSETS != step) @(posedge clk);
  end
  probe_arm(g * 8);
  release_ports();
  drain();

  latency_first_beat(first);
  last = packets[0].last_cycle;
  foreach (packets[c]) begin
    if (packets[c].first_cycle != packets[0].first_cycle || packets[c].last_cycle != last) begin
      kin_fail($sformatf("%s: contributions of %0d children did not arrive in the same cycles", name, children));
    end
  end
  latency = int'(first - last);
  probe_report(children, beats, last, first);
endtask

task automatic test_latency();
  int    beat_sizes[$]     = '{1, 2, 8, 32};
  int    together_sizes[$] = '{1, 32};
  int    worst;
  int    worst_late;
  int    worst_together;
  string worst_case;
  int    g;
  start_engine();
  worst      = 0;
  worst_late = 0;
  worst_case = "none";
  g          = 0;
  for (int children = 1; children <= 8; children++) begin
    foreach (beat_sizes[i]) begin
      kin_packet last_packet;
      longint    first;
      int        count;
      int        latency;
      int        late_child;
      install(g, root_context(children, OP_SUM, DT_FP32, 1, 0, 32), CST_OK);
      count      = random_count(DT_FP32, beat_sizes[i]);
      late_child = $urandom_range(children - 1);
      for (int c = 0; c < children; c++) if (c != late_child) send(contribution(g, 0, c, count));
      while (!drivers_idle()) @(posedge clk);
      repeat (200) @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) mon[p].first_beat_cycle = -1;
      last_packet = contribution(g, 0, late_child, count);
      probe_arm(g * 8);
      send(last_packet);
      drain();
      latency_first_beat(first);
      latency = int'(first - last_packet.last_cycle);
      probe_report(children, beat_sizes[i], last_packet.last_cycle, first);
      $display("latency: %0d children, %0d beats, one late child: %0d cycles", children, beat_sizes[i], latency);
      if (latency > worst_late) worst_late = latency;
      if (latency > worst) begin
        worst      = latency;
        worst_case = $sformatf("%0d children with one late, %0d beats", children, beat_sizes[i]);
      end
      g++;
    end
  end
  check_counters();

  // Children together. The groups above are retired first, because their
  // reservations fill bank 0.
  for (int i = 0; i < g; i++) retire_group(i);
  worst_together = 0;
  for (int children = 1; children <= 8; children++) begin
    foreach (together_sizes[i]) begin
      longint last;
      int     latency;
      latency_together(g, children, together_sizes[i], "latency", 0, -1, last, latency);
      $display("latency: %0d children, %0d beats, together: %0d cycles", children, together_sizes[i], latency);
      if (latency > worst_together) worst_together = latency;
      if (latency > worst) begin
        worst      = latency;
        worst_case = $sformatf("%0d children together, %0d beats", children, together_sizes[i]);
      end
      retire_group(g);
      g++;
    end
  end
  check_counters();
  $display("figure latency_late_child_cycles %0d (target %0d)", worst_late, LATENCY_TARGET);
  $display("figure latency_together_cycles %0d (target %0d)", worst_together, LATENCY_TARGET);
  $display("latency: worst case %0d cycles, %s (target %0d)", worst, worst_case, LATENCY_TARGET);
  $display("figure latency_cycles %0d (target %0d)", worst, LATENCY_TARGET);
  if (worst > LATENCY_TARGET) begin
    kin_fail($sformatf("latency %0d cycles above the target of %0d, %s", worst, LATENCY_TARGET, worst_case));
  end
endtask

// -----------------------------------------------------------------------------
// Unloaded latency at every offset of the engine's periodic work
// -----------------------------------------------------------------------------
// Each case of the together kind is repeated at LATENCY_OFFSETS consecutive
// offsets, taken as the cycle of the last contribution beat less the cycle at
// which the engine was enabled, modulo LATENCY_OFFSETS. The offset is read
// from the beats sent, and a case whose offsets are not all measured fails, so
// every phase of internal activity with a period of up to 16 cycles is met
// whatever its origin.

task automatic test_latency_phases();
  int     sizes[$] = '{1, 32};
  int     seen[8][2][LATENCY_OFFSETS];
  int     worst;
  int     worst_children;
  int     worst_beats;
  int     worst_offset;
  int     above;
  int     g;
  longint origin;
  string  row;

  start_engine();
  origin = cycle;
  foreach (seen[c, s, o]) seen[c][s][o] = -1;
  worst        = 0;
  worst_offset = -1;
  above        = 0;
  g            = 0;

  // Cases
  for (int children = 1; children <= 8; children++) begin
    foreach (sizes[s]) begin
      for (int step = 0; step < LATENCY_OFFSETS; step++) begin
        longint last;
        int     latency;
        int     offset;

        latency_together(g, children, sizes[s], "latency_phases", origin, step, last, latency);
        offset = int'((last - origin) % LATENCY_OFFSETS);
        if (seen[children-1][s][offset] >= 0) begin
          kin_fail($sformatf("latency_phases: offset %0d met twice for %0d children, %0d beats", offset, children,
                             sizes[s]));
        end
        seen[children-1][s][offset] = latency;
        $display("latency_phases: %0d children, %0d beats, offset %0d: %0d cycles", children, sizes[s], offset,
                 latency);
        if (latency > LATENCY_TARGET) above++;
        if (latency > worst) begin
          worst          = latency;
          worst_children = children;
          worst_beats    = sizes[s];
          worst_offset   = offset;
        end
        retire_group(g);
        g++;
      end
    end
  end
  check_counters();

  // Table by offset
  row = "latency_phases: children beats |";
  for (int o = 0; o < LATENCY_OFFSETS; o++) row = {row, $sformatf(" %3d", o)};
  $display("%s", row);
  for (int children = 1; children <= 8; children++) begin
    foreach (sizes[s]) begin
      row = $sformatf("latency_phases: %8d %5d |", children, sizes[s]);
      for (int o = 0; o < LATENCY_OFFSETS; o++) begin
        if (seen[children-1][s][o] < 0) begin
          kin_fail($sformatf("latency_phases: offset %0d not measured for %0d children, %0d beats", o, children,
                             sizes[s]));
        end
        row = {row, $sformatf(" %3d", seen[children-1][s][o])};
      end
      $display("%s", row);
    end
  end

  $display("latency_phases: %0d of %0d cases above %0d cycles", above, g, LATENCY_TARGET);
  $display("latency_phases: worst case %0d cycles, %0d children together, %0d beats, offset %0d (target %0d)", worst,
           worst_children, worst_beats, worst_offset, LATENCY_TARGET);
  $display("figure latency_phase_cycles %0d (target %0d)", worst, LATENCY_TARGET);
  if (worst > LATENCY_TARGET) begin
    kin_fail($sformatf("latency_phases: %0d cycles above the target of %0d, %0d children together, %0d beats, offset %0d",
                       worst, LATENCY_TARGET, worst_children, worst_beats, worst_offset));
  end
endtask

// -----------------------------------------------------------------------------
// Root traffic at full rate on every port
// -----------------------------------------------------------------------------
// Mode 0 sends chunks of 1 to 32 beats to 64 groups of 8 children, mode 1
// one-beat chunks, mode 2 delays each child by a fixed random 0 to 800 cycles
// after every result, mode 3 delays child 7 of every group by 800 cycles, and
// mode 4 sends to 16 groups of 32 children. A seeded shuffle gives every port
// the same number of children. +chunk_timeout installs every group with that
// timeout, +group_on_one_port puts every child of a group on one port, and
// +ack makes every child acknowledge each result on receipt. +drain_only
// reports the window's figures and fails only when the drain does, and
// +perf_trace_group=G prints each packet of group G as it becomes ready in its
// host queue, reaches the driver and leaves.
//
// Every beat slot of the window on every port counts as offered, because a
// port falls idle only while its children wait for results. The accepted
// beats are every beat, header and payload, of the first transmissions whose
// header leaves in the window and which were not dropped. Drops are read from
// the error log while the traffic runs, so that each one is matched to its
// packet.
//
// The chunk rate counts the first result of each chunk to child 0, from the
// first result to the end of the window, so that the fill of the pipeline at
// the start is not charged against it.
localparam int PERF_MAX_GROUPS = 64;
localparam int RETRY_CYCLES    = 30000;
localparam int DRAIN_ROUNDS    = 4;
localparam int WAKE_SLOTS      = 1024;
localparam int SAMPLE_CYCLES   = 2000;
localparam int STUCK_LISTED    = 16;
localparam int NOTICE_DELAY_MIN = 16;
localparam int NOTICE_DELAY_MAX = 64;

typedef struct packed {
  int     id;
  int     seq;
  longint sent;
} perf_retry_t;

typedef struct packed {
  longint key;
  int     port;
  int     beats;
} perf_offer_t;

// Host queue entry of a port. A first transmission has seq -1 and takes the
// child's next chunk when it leaves; a retransmission names its chunk.
typedef struct packed {
  int     id;
  int     seq;
  int     cause;
  longint ready;
} perf_ready_t;

localparam int CAUSE_FIRST  = 0;
localparam int CAUSE_NOTICE = 1;
localparam int CAUSE_LOSS   = 2;
localparam int CAUSES       = 3;

string cause_names[CAUSES] = '{"first", "notice", "loss"};

// A string chosen by ?: is padded to the longer operand in simulation, so the
// copy kind of a trace line is taken from a table
string copy_names[2] = '{"first", "retransmission"};

string       perf_name;
int          perf_groups;
int          perf_children;
int          perf_port[PERF_MAX_GROUPS][MAX_CHILDREN];
int          perf_next[PERF_MAX_GROUPS][MAX_CHILDREN];
int          perf_delay[PERF_MAX_GROUPS][MAX_CHILDREN];
bit          perf_blocked[PERF_MAX_GROUPS][MAX_CHILDREN];
kin_packet   perf_sent[PERF_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
int          perf_count[PERF_MAX_GROUPS][ENTRIES_PER_GROUP];
int          perf_count_seq[PERF_MAX_GROUPS][ENTRIES_PER_GROUP];
perf_ready_t perf_ready_q[NUM_PORTS][$];
int          perf_wake[WAKE_SLOTS][$];
perf_retry_t perf_retry[$];
perf_retry_t perf_notice_wake[WAKE_SLOTS][$];
longint      perf_notices;
int          perf_result_seq[PERF_MAX_GROUPS][ENTRIES_PER_GROUP];
perf_offer_t perf_offers[$];
longint      perf_dropped_at[longint];
int          perf_dropped_reason[longint];
longint      perf_resent_at[longint];
longint      perf_logged[NUM_DROP_REASONS];
bit          perf_watching;
bit          perf_watch_done;
longint      perf_retransmits;
longint      perf_headers;
longint      perf_chunks;
longint      perf_completed;
longint      perf_first_result;
longint      perf_window_refused;
longint      perf_window_refused_at;
int          perf_last[PERF_MAX_GROUPS];
bit          perf_draining;
int          perf_placement;
bit          perf_ack;
bit          perf_drain_only;
int          perf_acked_seq[PERF_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
int          perf_latest_reason[longint];
string       perf_log_tail[$];
longint      perf_queue_wait_max[CAUSES];
longint      perf_queue_wait_sum[CAUSES];
longint      perf_queue_left[CAUSES];
int          perf_queue_max;
int          perf_trace_group;

function automatic longint perf_key(input int g, input int child, input int seq);
  return (longint'(g) << 24) | (longint'(child) << 16) | longint'(seq & 16'hFFFF);
endfunction

// Result of chunk seq held by child. A later sequence in the same entry
// counts too, because the window let the child send it only after this one.
function automatic bit perf_held(input int g, input int child, input int seq);
  return held_seq[g][child][seq % 8] >= seq;
endfunction

function automatic int perf_chunk_count(input int g, input int seq, input int mode);
  if (perf_count_seq[g][seq % 8] != seq) begin
    perf_count_seq[g][seq % 8] = seq;
    perf_count[g][seq % 8]     = random_count(model.group[g].ctx.dtype, (mode == 1) ? 1 : $urandom_range(32, 1));
  end
  return perf_count[g][seq % 8];
endfunction

// Port of every child, shuffled so that each port carries the same number.
// Placement 1 puts every child of group g on port g mod 8.
function automatic void perf_draw_ports();
  int ports[$];
  if (perf_placement == 1) begin
    for (int g = 0; g < perf_groups; g++) begin
      for (int c = 0; c < perf_children; c++) perf_port[g][c] = g % NUM_PORTS;
    end
    return;
  end
  for (int i = 0; i < perf_groups * perf_children; i++) ports.push_back(i % NUM_PORTS);
  for (int i = ports.size() - 1; i > 0; i--) begin
    int j;
    int other;
    j        = $urandom_range(i);
    other    = ports[i];
    ports[i] = ports[j];
    ports[j] = other;
  end
  for (int g = 0; g < perf_groups; g++) begin
    for (int c = 0; c < perf_children; c++) begin
      perf_port[g][c] = ports[g * perf_children + c];
    end
  end
endfunction

// Packet of child id ready to leave its port, behind every packet of the
// port that became ready before it
function automatic void perf_enqueue(input int id, input int seq, input int cause);
  int port;
  port = perf_port[id / MAX_CHILDREN][id % MAX_CHILDREN];
  if (id / MAX_CHILDREN == perf_trace_group) begin
    $display("%s host: %0d group %0d child %0d %s%s ready, %0d packets ahead, %0d with the driver", perf_name,
             cycle - perf_start, id / MAX_CHILDREN, id % MAX_CHILDREN, cause_names[cause],
             (seq < 0) ? "" : $sformatf(" chunk %0d", seq), perf_ready_q[port].size(), drv[port].pending[0].size());
  end
  perf_ready_q[port].push_back('{id, seq, cause, cycle});
  if (perf_ready_q[port].size() > perf_queue_max) perf_queue_max = perf_ready_q[port].size();
endfunction

// Child id ready at cycle at, or at once when that has passed
function automatic void perf_wake_at(input int id, input longint at);
  if (at <= cycle) perf_enqueue(id, -1, CAUSE_FIRST);
  else perf_wake[at % WAKE_SLOTS].push_back(id);
endfunction

// Window rule, then the child's delay after the result that opened the window
function automatic void perf_schedule(input int g, input int child);
  int seq;
  seq = perf_next[g][child];
  if (seq < CHUNK_WINDOW) begin
    perf_wake_at(g * MAX_CHILDREN + child, perf_start + perf_delay[g][child]);
  end else if (perf_held(g, child, seq - CHUNK_WINDOW)) begin
    perf_wake_at(g * MAX_CHILDREN + child, held_cycle[g][child][(seq - CHUNK_WINDOW) % 8] + perf_delay[g][child]);
  end else begin
    perf_blocked[g][child] = 1'b1;
  end
endfunction

// Keeps two packets queued on every port and retransmits a contribution whose
// result has not come back in RETRY_CYCLES. Retransmissions wait in the same
// host queue as first transmissions, because a retransmission that skipped it
// could hold a port for ever while a first transmission waited. The work per
// cycle follows the packets that moved, never the number of groups.
function automatic void perf_feed(input int mode, input bit stop);
  // Results open the window
  while (engine_out.size() != 0) begin
    kin_packet packet;
    int        g;
    int        child;
    packet = engine_out.pop_front();
    g      = packet.hdr.group;
    child  = packet.hdr.child;
    if (g == perf_trace_group) begin
      $display("%s host: %0d group %0d child %0d %s chunk %0d from the engine", perf_name, cycle - perf_start, g,
               child, (packet.hdr.kind == KIND_RESULT) ? "result" : "notice", packet.hdr.seq);
    end
    if (packet.hdr.kind == KIND_RESULT && g < perf_groups && child == 0 &&
        perf_result_seq[g][packet.hdr.seq % 8] != int'(packet.hdr.seq)) begin
      perf_result_seq[g][packet.hdr.seq % 8] = packet.hdr.seq;
      perf_completed++;
      if (cycle <= perf_window_end) begin
        if (perf_first_result < 0) perf_first_result = cycle;
        else perf_chunks++;
      end
    end
    if (perf_ack && packet.hdr.kind == KIND_RESULT && g < perf_groups &&
        perf_acked_seq[g][child][packet.hdr.seq % 8] != int'(packet.hdr.seq)) begin
      kin_packet ack;
      perf_acked_seq[g][child][packet.hdr.seq % 8] = packet.hdr.seq;
      ack      = acknowledgement(g, packet.hdr.seq, child);
      ack.port = perf_port[g][child];
      send(ack);
    end
    if (packet.hdr.kind == KIND_RETRY && g < perf_groups) begin
      int seq;
      seq = -1;
      for (int s = perf_next[g][child] - 1; s >= 0 && s >= perf_next[g][child] - ENTRIES_PER_GROUP; s--) begin
        if ((s & 16'hFFFF) == int'(packet.hdr.seq)) seq = s;
      end
      perf_notices++;
      if (seq >= 0) begin
        perf_notice_wake[(cycle + $urandom_range(NOTICE_DELAY_MAX, NOTICE_DELAY_MIN)) % WAKE_SLOTS].push_back(
            '{g * MAX_CHILDREN + child, seq, cycle});
      end
    end
    if (packet.hdr.kind == KIND_RESULT && g < perf_groups && perf_blocked[g][child] &&
        perf_next[g][child] - CHUNK_WINDOW == int'(packet.hdr.seq)) begin
      perf_blocked[g][child] = 1'b0;
      perf_wake_at(g * MAX_CHILDREN + child, cycle + perf_delay[g][child]);
    end
  end

  // First transmissions with their header in the window
  while (engine_in.size() != 0) begin
    kin_packet packet;
    kin_drop_e outcome;
    packet  = engine_in.pop_front();
    outcome = engine_in_outcome.pop_front();
    if (int'(packet.hdr.group) == perf_trace_group && packet.hdr.kind == KIND_CONTRIB) begin
      $display("%s host: %0d group %0d child %0d %s chunk %0d header left at %0d, %s", perf_name,
               cycle - perf_start, packet.hdr.group, packet.hdr.child,
               copy_names[packet.retransmission], packet.hdr.seq, packet.first_cycle - perf_start,
               outcome.name());
    end
    if (packet.hdr.kind == KIND_CONTRIB && !packet.retransmission && packet.first_cycle >= perf_start &&
        packet.first_cycle < perf_window_end) begin
      perf_offers.push_back('{perf_key(packet.hdr.group, packet.hdr.child, packet.hdr.seq), packet.port,
                              packet.data.size()});
      perf_headers++;
    end
  end

  while (perf_wake[cycle % WAKE_SLOTS].size() != 0) begin
    perf_enqueue(perf_wake[cycle % WAKE_SLOTS].pop_front(), -1, CAUSE_FIRST);
  end

  // Retransmissions after a retry notice
  while (perf_notice_wake[cycle % WAKE_SLOTS].size() != 0) begin
    perf_retry_t entry;
    entry = perf_notice_wake[cycle % WAKE_SLOTS].pop_front();
    perf_enqueue(entry.id, entry.seq, CAUSE_NOTICE);
  end

  // Retransmissions after the loss timeout, oldest first. The timer starts
  // again when the copy leaves the host queue.
  while (perf_retry.size() != 0 && perf_retry[0].sent + RETRY_CYCLES <= cycle) begin
    perf_retry_t entry;
    entry = perf_retry.pop_front();
    if (!perf_held(entry.id / MAX_CHILDREN, entry.id % MAX_CHILDREN, entry.seq)) begin
      perf_enqueue(entry.id, entry.seq, CAUSE_LOSS);
    end
  end
  if (stop) return;

  // Every packet of a port, first transmission or retransmission, leaves in
  // the order it became ready while the driver holds fewer than two. A
  // retransmission whose result came meanwhile is dropped from the queue.
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (drv[p].pending[0].size() < 2 && perf_ready_q[p].size() != 0) begin
      perf_ready_t entry;
      int          g;
      int          child;
      int          seq;
      kin_packet   packet;
      longint      key;
      longint      waited;
      entry = perf_ready_q[p].pop_front();
      g     = entry.id / MAX_CHILDREN;
      child = entry.id % MAX_CHILDREN;

      if (entry.cause == CAUSE_FIRST) begin
        seq = perf_next[g][child];
        if (perf_draining && seq > perf_last[g]) continue;
        packet = contribution(g, seq & 16'hFFFF, child, perf_chunk_count(g, seq, mode));
        packet.port = p;
        perf_sent[g][child][seq % 8] = packet;
        perf_next[g][child]++;
        perf_schedule(g, child);
      end else begin
        seq = entry.seq;
        if (perf_held(g, child, seq) || perf_sent[g][child][seq % 8] == null ||
            int'(perf_sent[g][child][seq % 8].hdr.seq) != (seq & 16'hFFFF)) begin
          continue;
        end
        packet = perf_sent[g][child][seq % 8].copy();
        packet.retransmission = 1'b1;
        key = perf_key(g, child, seq);
        if (!perf_resent_at.exists(key)) perf_resent_at[key] = cycle;
        perf_retransmits++;
      end

      waited = cycle - entry.ready;
      perf_queue_left[entry.cause]++;
      perf_queue_wait_sum[entry.cause] += waited;
      if (waited > perf_queue_wait_max[entry.cause]) perf_queue_wait_max[entry.cause] = waited;
      if (g == perf_trace_group) begin
        $display("%s host: %0d group %0d child %0d %s chunk %0d to the driver after %0d cycles in the queue",
                 perf_name, cycle - perf_start, g, child, cause_names[entry.cause], seq, waited);
      end
      send(packet);
      if (entry.cause != CAUSE_NOTICE) perf_retry.push_back('{entry.id, seq, cycle});
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Error log and pool, read while the traffic runs
// -----------------------------------------------------------------------------
// Each drop is kept under its packet with the cycle it was read. A drop read
// before the packet's first retransmission left belongs to the first copy.
task automatic perf_read_log();
  logic [31:0] status;
  logic [15:0] address[$];
  logic [31:0] value[$];
  logic [3:0]  strobe[$];
  int          response[$];
  int          held;
  host.read(host.REG_ERRLOG_STATUS, status);
  held = status[4:0];
  if (held == 0) return;

  for (int i = 0; i < held; i++) begin
    address.push_back(host.REG_ERRLOG_ENTRY + 16'(8 * i));
    address.push_back(host.REG_ERRLOG_ENTRY + 16'(8 * i + 4));
  end
  host.read_burst(address, value, response);
  foreach (response[i]) if (response[i] != host.RESP_OKAY) kin_fail($sformatf("error log read %0d", response[i]));

  for (int i = 0; i < held; i++) begin
    longint key;
    int     reason;
    reason = value[2 * i][3:0];
    key    = perf_key(value[2 * i][25:16], value[2 * i][12:8], value[2 * i + 1][15:0]);
    perf_logged[reason]++;
    perf_latest_reason[key] = reason;
    perf_log_tail.push_back($sformatf("cycle %0d port %0d group %0d child %0d chunk %0d %s", cycle,
                                      value[2 * i][6:4], value[2 * i][25:16], value[2 * i][12:8],
                                      value[2 * i + 1][15:0], drop_name(reason)));
    if (perf_log_tail.size() > 16) void'(perf_log_tail.pop_front());
    if (!perf_dropped_at.exists(key)) begin
      perf_dropped_at[key]     = cycle;
      perf_dropped_reason[key] = reason;
    end
  end

  address.delete();
  value.delete();
  for (int i = 0; i < held; i++) begin
    address.push_back(host.REG_ERRLOG_POP);
    value.push_back(32'd1);
    strobe.push_back(4'hF);
  end
  host.write_burst(address, value, strobe, response);
  foreach (response[i]) if (response[i] != host.RESP_OKAY) kin_fail($sformatf("error log pop %0d", response[i]));
endtask

function automatic string perf_columns(input logic [31:0] value[$], input int first);
  string text;
  text = "";
  for (int i = 0; i < 8; i++) text = {text, $sformatf(" %5d", value[first + i])};
  return text;
endfunction

// Free and unfilled slots per bank, NO_SPACE per port, and the result beats
// each port sent since the line before
task automatic perf_sample(input longint chunks, inout longint result_beats[NUM_PORTS]);
  logic [15:0] address[$];
  logic [31:0] value[$];
  int          response[$];
  string       sent;
  for (int k = 0; k < NUM_BANKS; k++) address.push_back(host.REG_POOL + 16'(16 * k + 8));
  for (int k = 0; k < NUM_BANKS; k++) address.push_back(host.REG_POOL + 16'(16 * k + 4));
  for (int p = 0; p < NUM_PORTS; p++) address.push_back(host.REG_PORT_COUNT + 16'(64 * p + 4 * DROP_NO_SPACE));
  host.read_burst(address, value, response);
  if (perf_window_refused < 0 && cycle >= perf_window_end) begin
    perf_window_refused    = 0;
    perf_window_refused_at = cycle;
    for (int p = 0; p < NUM_PORTS; p++) perf_window_refused += value[2 * NUM_BANKS + p];
  end
  sent = "";
  for (int p = 0; p < NUM_PORTS; p++) begin
    sent            = {sent, $sformatf(" %5d", mon[p].beats[VC_RESULT] - result_beats[p])};
    result_beats[p] = mon[p].beats[VC_RESULT];
  end
  $display("%s pool: %7d %5d |%s |%s |%s |%s", perf_name, cycle - perf_start, chunks, perf_columns(value, 0),
           perf_columns(value, 8), perf_columns(value, 16), sent);
endtask

task automatic perf_watch();
  longint next_sample;
  longint chunks;
  longint result_beats[NUM_PORTS];
  $display("%s pool: cycle, chunks done since the line before | free slots, banks 0 to 7 | unfilled slots, banks 0 to 7 | NO_SPACE drops, ports 0 to 7 | result beats since the line before, ports 0 to 7",
           perf_name);
  next_sample = perf_start;
  chunks      = 0;
  for (int p = 0; p < NUM_PORTS; p++) result_beats[p] = mon[p].beats[VC_RESULT];
  while (perf_watching) begin
    perf_read_log();
    if (cycle >= next_sample) begin
      perf_sample(perf_completed - chunks, result_beats);
      chunks      = perf_completed;
      next_sample = next_sample + SAMPLE_CYCLES;
    end
    @(posedge clk);
  end
  perf_sample(perf_completed - chunks, result_beats);
  perf_read_log();
  perf_watch_done = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Tracker and charge trace of one group
// -----------------------------------------------------------------------------
// +perf_trace_group=G also prints every write of a tracker lane to an entry of
// group G, each chunk charge of G with its part in every bank, and the
// never-written slots that recovery returns to G.
function automatic string perf_bits(input logic [MAX_CHILDREN-1:0] value, input int children);
  string text;
  text = "";
  for (int c = children - 1; c >= 0; c--) text = {text, value[c] ? "1" : "0"};
  return text;
endfunction

for (genvar lane = 0; lane < 2; lane++) begin : g_perf_trace
  always @(posedge clk) begin
    if (perf_watching && perf_trace_group >= 0 &&
        dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.valid_r[7] &&
        int'(dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.op6.entry[ENTRY_W-1:3]) == perf_trace_group) begin
      kin_track_pkg::kin_lane_op_t op;
      kin_track_pkg::kin_entry_t   old_word;
      kin_track_pkg::kin_entry_t   new_word;
      op       = dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.op6;
      old_word = dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.follow_word;
      new_word = dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.wr_word;
      $display("%s track: %0d lane %0d entry %0d %s seq %0d%s %s, %s to %s seq %0d, seen %s stored %s count %0d%s%s%s%s%s%s%s",
               perf_name, cycle - perf_start, lane, op.entry[2:0], op.op.name(), op.seq,
               (op.op == kin_track_pkg::LOP_PORT) ? $sformatf(" kind %0d child %0d port %0d", op.req.kind, op.req.child,
                                               op.req.port) : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.reason6.name(), old_word.state.name(),
               new_word.state.name(), new_word.seq, perf_bits(new_word.seen, perf_children),
               perf_bits(new_word.stored, perf_children), new_word.count_valid ? int'(new_word.count) : -1,
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.charge_r[7] ?
                   (dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.granted ? ", charge granted" :
                                                                                 ", charge refused") : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.follow_r[7] ?
                   (dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.follow_fail_r[7] ? ", follower refused" :
                                                                                          ", follower") : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.notice_take ? ", notice" : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.timeout_hit_r[7] ? ", timed out" : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.expire_wait_r[7] ? ", waits for a discard slot" : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.discard_r[7] ? ", discard" : "",
               dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.give_r[7] ?
                   $sformatf(", gives back children %s of %0d beats",
                             perf_bits(dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.item_r[7].missing,
                                       perf_children),
                             dut.u_chunk_control.u_tracker.g_lane[lane].u_lane.item_r[7].beats) : "");
    end
    if (perf_watching && perf_trace_group >= 0 && dut.u_slot_alloc.ch2_valid_r[lane] &&
        int'(dut.u_slot_alloc.ch2_r[lane].group) == perf_trace_group) begin
      string banks;
      banks = "";
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic ok;
        ok = (lane == 0) ? dut.u_slot_alloc.lane0_ok_v[dut.u_slot_alloc.select_r[0]][b] :
             dut.u_slot_alloc.lane_ok[0] ? dut.u_slot_alloc.taken_ok_v[dut.u_slot_alloc.select_r[1]][b] :
             dut.u_slot_alloc.refused_ok_v[dut.u_slot_alloc.select_r[1]][b];
        banks = {banks, $sformatf(" | bank %0d part %0d shared %0d free %0d use %0d limit %0d claim %0s%0d %s", b,
                                  dut.u_slot_alloc.ch2_part_r[lane][b], dut.u_slot_alloc.shared[lane][b],
                                  dut.u_slot_alloc.free_now[b],
                                  dut.u_slot_alloc.below_r[lane][b][dut.u_slot_alloc.select_r[lane]],
                                  dut.u_slot_alloc.limit_base_r[b] + dut.u_slot_alloc.limit_step_r[b],
                                  dut.u_slot_alloc.claim_valid_r[b] ?
                                      $sformatf("g%0d:", dut.u_slot_alloc.claim_group_r[b]) : "-",
                                  dut.u_slot_alloc.claim_valid_r[b] ? int'(dut.u_slot_alloc.claim_amount_r[b]) : 0,
                                  ok ? "ok" : "no")};
      end
      $display("%s charge: %0d lane %0d group %0d %0d beats %s, accounts %p%s", perf_name,
               cycle - perf_start, lane, dut.u_slot_alloc.ch2_r[lane].group, dut.u_slot_alloc.ch2_r[lane].beats,
               dut.u_slot_alloc.lane_ok[lane] ? "granted" : "refused", perf_trace_account, banks);
    end
  end
end

// Account of the traced group in every bank, from its charges, bank credits
// and returns
int perf_trace_account[NUM_BANKS];

always @(posedge clk) begin
  if (!perf_watching) perf_trace_account = '{default: 0};
  for (int lane = 0; lane < 2; lane++) begin
    if (perf_watching && perf_trace_group >= 0 && dut.u_slot_alloc.ch2_valid_r[lane] &&
        dut.u_slot_alloc.lane_ok[lane] && int'(dut.u_slot_alloc.ch2_r[lane].group) == perf_trace_group) begin
      for (int b = 0; b < NUM_BANKS; b++) perf_trace_account[b] += dut.u_slot_alloc.ch2_part_r[lane][b];
    end
  end
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (perf_watching && perf_trace_group >= 0 && dut.u_slot_alloc.i_credit[b].valid &&
        int'(dut.u_slot_alloc.i_credit[b].group) == perf_trace_group) begin
      perf_trace_account[b] -= dut.u_slot_alloc.i_credit[b].count;
      $display("%s credit: %0d bank %0d %0d slots, account %0d", perf_name, cycle - perf_start, b,
               dut.u_slot_alloc.i_credit[b].count, perf_trace_account[b]);
    end
  end
  if (perf_watching && perf_trace_group >= 0 && dut.u_chunk_control.u_recovery.o_return_valid &&
      dut.u_chunk_control.u_recovery.i_return_ready &&
      int'(dut.u_chunk_control.u_recovery.o_return_item.group) == perf_trace_group) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = b; c < perf_children; c += NUM_BANKS) begin
        if (dut.u_chunk_control.u_recovery.o_return_item.missing[c]) begin
          perf_trace_account[b] -= dut.u_chunk_control.u_recovery.o_return_item.beats;
        end
      end
    end
    $display("%s return: %0d children %s of %0d beats, accounts %p", perf_name, cycle - perf_start,
             perf_bits(dut.u_chunk_control.u_recovery.o_return_item.missing, perf_children),
             dut.u_chunk_control.u_recovery.o_return_item.beats, perf_trace_account);
  end
end

// -----------------------------------------------------------------------------
// Drain after the window
// -----------------------------------------------------------------------------
// Every child holds the result of every chunk its group started. Results of
// the last eight sequences are enough, because a child sends chunk s only
// while it holds the result of s - 4.
function automatic bit perf_all_held();
  for (int g = 0; g < perf_groups; g++) begin
    for (int s = perf_last[g] - ENTRIES_PER_GROUP + 1; s <= perf_last[g]; s++) begin
      if (s < 0) continue;
      for (int c = 0; c < perf_children; c++) if (!perf_held(g, c, s)) return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Chunks still without every result, with the latest logged drop of each
// child's contribution (a dash where none was logged)
task automatic perf_report_stuck(output longint stuck);
  logic [31:0] value;
  stuck = 0;
  for (int g = 0; g < perf_groups; g++) begin
    for (int s = 0; s <= perf_last[g]; s++) begin
      int    missing;
      int    beats;
      string drops;
      missing = 0;
      beats   = 0;
      drops   = "";
      for (int c = 0; c < perf_children; c++) begin
        longint key;
        if (perf_sent[g][c][s % 8] != null && int'(perf_sent[g][c][s % 8].hdr.seq) == (s & 16'hFFFF)) begin
          beats = perf_sent[g][c][s % 8].beats();
        end
        if (!perf_held(g, c, s)) missing++;
        key   = perf_key(g, c, s);
        drops = {drops, " ", perf_latest_reason.exists(key) ? drop_name(perf_latest_reason[key]) : "-"};
      end
      if (missing == 0) continue;
      if (stuck < STUCK_LISTED) begin
        $display("%s stuck: group %0d chunk %0d of %0d payload beats, %0d of %0d children without the result, latest drops:%s",
                 perf_name, g, s, beats, missing, perf_children, drops);
      end
      stuck++;
    end
  end

  for (int k = 0; k < NUM_BANKS; k++) begin
    logic [31:0] avail;
    logic [31:0] unfilled;
    logic [31:0] free;
    host.read(host.REG_POOL + 16'(16 * k), avail);
    host.read(host.REG_POOL + 16'(16 * k + 4), unfilled);
    host.read(host.REG_POOL + 16'(16 * k + 8), free);
    $display("%s stuck: bank %0d avail %0d unfilled %0d free %0d", perf_name, k, avail, unfilled, free);
  end
  for (int r = 0; r < NUM_DROP_REASONS; r++) begin
    longint total;
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      host.port_count(p, r, value);
      total += value;
    end
    if (total != 0) $display("%s stuck: %-14s %0d on all ports", perf_name, drop_name(r), total);
  end
  host.read(host.REG_RESULTS_FINAL, value);
  $display("%s stuck: RESULTS_FINAL %0d", perf_name, value);
  host.read(host.REG_TIMEOUTS, value);
  $display("%s stuck: TIMEOUTS %0d", perf_name, value);
  host.read(host.REG_IRQ_STATUS, value);
  $display("%s stuck: IRQ_STATUS %h", perf_name, value);
  foreach (perf_log_tail[i]) $display("%s stuck: error log %s", perf_name, perf_log_tail[i]);
endtask

// -----------------------------------------------------------------------------
// Hold of hosts that never acknowledge
// -----------------------------------------------------------------------------
// Without acknowledgements a result stays retained until its entry is
// released, and the release of chunk s waits for every child's chunk s + 4.
// Once every other chunk has drained, nothing frees a slot any more, and a
// chunk whose charge the slot rules refuse in some bank is refused for good.
// The check below prints that arithmetic for every unanswered chunk and,
// when every one is refused, aborts every group and prints any bank whose
// slots are not all uncharged and free. It is a report only, and the drain
// still fails, because a chunk that holds a charge at the end is counted in
// the pool registers it is judged against.

// Slots of group g's retained results in bank b
function automatic int perf_retained(input int g, input int b);
  int slots;
  int lagging;
  int children;
  children = perf_children;
  lagging  = 0;
  for (int c = 1; c < children; c++) if (perf_next[g][c] < perf_next[g][lagging]) lagging = c;
  slots = 0;
  for (int s = perf_next[g][lagging] - CHUNK_WINDOW; s <= perf_last[g]; s++) begin
    bit final_result;
    bit released;
    if (s < 0) continue;
    final_result = 1'b0;
    released     = 1'b1;
    for (int c = 0; c < children; c++) begin
      if (perf_held(g, c, s)) final_result = 1'b1;
      if (perf_next[g][c] <= s + CHUNK_WINDOW) released = 1'b0;
    end
    if (!final_result || released || ((s + g) % NUM_BANKS) % ((children < NUM_BANKS) ? children : NUM_BANKS) != b) begin
      continue;
    end
    if (perf_sent[g][lagging][s % 8] == null || int'(perf_sent[g][lagging][s % 8].hdr.seq) != (s & 16'hFFFF)) begin
      kin_fail($sformatf("%s: retained result of group %0d chunk %0d has no contribution to size it", perf_name, g, s));
    end
    slots += perf_sent[g][lagging][s % 8].beats();
  end
  return slots;
endfunction

// The charge of chunk s of group g as the slot rules decide it in every bank
// against the pool registers. Returns 1 when some bank refuses it for room
// or the fair share. A refusal by another group's claim alone is no hold,
// because the claim lapses.
task automatic perf_refused(input int g, input int s, input int beats, output bit refused);
  int fair_num;
  fair_num = (model.fair_num == 0) ? 16 : model.fair_num;
  refused  = 1'b0;
  for (int b = 0; b < NUM_BANKS && b < perf_children; b++) begin
    logic [31:0] avail;
    logic [31:0] unfilled;
    int          account;
    int          reserve;
    int          part;
    int          shared;
    int          use_shared;
    int          free_shared;
    bit          fit;
    bit          fair;
    host.read(host.REG_POOL + 16'(16 * b), avail);
    host.read(host.REG_POOL + 16'(16 * b + 4), unfilled);
    account     = perf_retained(g, b);
    reserve     = model.group[g].ctx.reserve;
    part        = ((perf_children - b + NUM_BANKS - 1) / NUM_BANKS) * beats;
    shared      = part - ((account < reserve) ? reserve - account : 0);
    use_shared  = (account > reserve) ? account - reserve : 0;
    free_shared = int'(avail) - int'(unfilled);
    fit         = (shared <= free_shared);
    fair        = (use_shared * 16 < fair_num * free_shared);
    $display("%s hold: group %0d chunk %0d bank %0d, part %0d, retained %0d, reserve %0d, shared part %0d of %0d free, shared use %0d, %s",
             perf_name, g, s, b, part, account, reserve, (shared > 0) ? shared : 0, free_shared, use_shared,
             (shared <= 0) ? "within the reservation" : !fit ? "refused for room" :
             !fair ? "refused by the fair share" : "accepted");
    if (shared > 0 && (!fit || !fair)) refused = 1'b1;
  end
endtask

// Every undrained chunk refused by the slot rules, and no slot charged once
// every group is aborted
task automatic perf_check_hold(output bit held);
  held = !perf_ack;
  for (int g = 0; g < perf_groups; g++) begin
    for (int s = 0; s <= perf_last[g]; s++) begin
      bit missing;
      bit refused;
      int beats;
      missing = 1'b0;
      beats   = 0;
      for (int c = 0; c < perf_children; c++) begin
        if (!perf_held(g, c, s)) missing = 1'b1;
        if (perf_sent[g][c][s % 8] != null && int'(perf_sent[g][c][s % 8].hdr.seq) == (s & 16'hFFFF)) begin
          beats = perf_sent[g][c][s % 8].beats();
        end
      end
      if (!missing) continue;
      perf_refused(g, s, beats, refused);
      if (!refused) begin
        $display("%s hold: group %0d chunk %0d is refused by no bank's room or fair share", perf_name, g, s);
        held = 1'b0;
      end
    end
  end
  if (!held) return;

  // Slots that the retained results account for, against the charged slots
  for (int k = 0; k < NUM_BANKS; k++) begin
    int avail;
    int unfilled;
    int free_slots;
    int charged;
    int retained;
    host.pool(k, avail, unfilled, free_slots, charged);
    retained = 0;
    for (int g = 0; g < perf_groups; g++) retained += perf_retained(g, k);
    $display("%s hold: bank %0d charged %0d, retained results %0d, free %0d, charged and free %0d", perf_name, k,
             charged, retained, free_slots, free_slots + charged - BANK_SLOTS);
  end

  for (int g = 0; g < perf_groups; g++) begin
    int status;
    host.abort(g, status);
    void'(model.abort(g));
    if (status != CST_OK) begin
      $display("%s hold: abort of group %0d returned %0d", perf_name, g, status);
      held = 1'b0;
    end
  end
  repeat (64) @(posedge clk);
  for (int k = 0; k < NUM_BANKS; k++) begin
    int avail;
    int unfilled;
    int free_slots;
    int charged;
    host.pool(k, avail, unfilled, free_slots, charged);
    if (charged != 0 || avail != BANK_SLOTS || free_slots != BANK_SLOTS || unfilled != 0) begin
      $display("%s hold: bank %0d after every group was aborted: avail %0d unfilled %0d free %0d charged %0d",
               perf_name, k, avail, unfilled, free_slots, charged);
      held = 1'b0;
    end
  end
endtask

task automatic test_throughput(input int mode);
  longint      window;
  longint      window_end;
  longint      steady;
  longint      slots;
  longint      accepted;
  longint      sent;
  longint      stalls;
  longint      refused;
  longint      logged;
  longint      counted;
  longint      lost;
  longint      port_accepted[NUM_PORTS];
  longint      port_sent[NUM_PORTS];
  longint      port_stalls[NUM_PORTS];
  longint      first_drops[NUM_DROP_REASONS];
  int          port_children[NUM_PORTS];
  bit          drained;
  bit          held;
  longint      drain_limit;
  longint      drained_at;
  longint      started;
  longint      stuck;
  longint      seen;
  int          rounds;
  int          timeout;
  longint      timeouts;
  int          percent_x100;
  int          load_x100;
  int          chunks_x100;
  int          headers_x100;
  int          target;
  longint      account_accepted;
  longint      account_stalls;
  int          goodput_x100;
  int          chunk_target_x100;
  logic [31:0] value;
  case (mode)
    0:       perf_name = "throughput";
    1:       perf_name = "one_beat_rate";
    2:       perf_name = "skew";
    3:       perf_name = "skew_lag";
    default: perf_name = "throughput32";
  endcase
  target        = (mode == 4) ? THROUGHPUT32_TARGET : THROUGHPUT_TARGET;
  perf_groups   = (mode == 4) ? 16 : 64;
  perf_children = (mode == 4) ? 32 : 8;
  window        = 200000;
  rounds        = DRAIN_ROUNDS;
  timeout       = 0;
  void'($value$plusargs("cycles=%d", window));
  void'($value$plusargs("drain_rounds=%d", rounds));
  void'($value$plusargs("chunk_timeout=%d", timeout));
  perf_placement = $test$plusargs("group_on_one_port") ? 1 : 0;
  perf_ack       = $test$plusargs("ack");
  perf_drain_only = $test$plusargs("drain_only");
  perf_trace_group = -1;
  void'($value$plusargs("perf_trace_group=%d", perf_trace_group));
  if (timeout != 0) perf_name = {perf_name, "_timeout"};
  if (perf_placement == 1) perf_name = {perf_name, "_one_port"};
  if (perf_ack) perf_name = {perf_name, "_ack"};
  start_engine();
  for (int g = 0; g < perf_groups; g++) begin
    kin_context ctx;
    ctx         = root_context(perf_children, $urandom_range(2), $urandom_range(5), 1, 0, 8);
    ctx.timeout = timeout;
    install(g, ctx, CST_OK);
    for (int c = 0; c < perf_children; c++) begin
      perf_next[g][c]    = 0;
      perf_blocked[g][c] = 1'b0;
      perf_delay[g][c]   = (mode == 2) ? $urandom_range(800) : (mode == 3 && c == 7) ? 800 : 0;
    end
    for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
      perf_count_seq[g][e]  = -1;
      perf_result_seq[g][e] = -1;
      for (int c = 0; c < MAX_CHILDREN; c++) perf_acked_seq[g][c][e] = -1;
    end
  end
  perf_draw_ports();
  port_children = '{default: 0};
  for (int g = 0; g < perf_groups; g++) for (int c = 0; c < perf_children; c++) port_children[perf_port[g][c]]++;
  foreach (perf_ready_q[p]) perf_ready_q[p].delete();
  foreach (perf_wake[w]) perf_wake[w].delete();
  perf_retry.delete();
  foreach (perf_notice_wake[w]) perf_notice_wake[w].delete();
  perf_notices = 0;
  perf_offers.delete();
  perf_latest_reason.delete();
  perf_log_tail.delete();
  perf_draining = 1'b0;
  perf_dropped_at.delete();
  perf_dropped_reason.delete();
  perf_resent_at.delete();
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  perf_logged       = '{default: 0};
  perf_retransmits  = 0;
  perf_queue_max    = 0;
  perf_queue_wait_max = '{default: 0};
  perf_queue_wait_sum = '{default: 0};
  perf_queue_left     = '{default: 0};
  perf_headers      = 0;
  perf_chunks       = 0;
  perf_completed    = 0;
  perf_first_result = -1;
  perf_window_refused    = -1;
  perf_window_refused_at = -1;
  host.write(host.REG_IRQ_STATUS, 32'h4);

  // Measured window
  acct_arm(perf_name);
  @(negedge clk);
  for (int p = 0; p < NUM_PORTS; p++) drv[p].clear_counts();
  perf_start      = cycle;
  window_end      = cycle + window;
  perf_window_end = window_end;
  acct_window(perf_start, window_end);
  traffic_hooks   = 1'b1;
  perf_watching   = 1'b1;
  perf_watch_done = 1'b0;
  fork
    perf_watch();
  join_none
  for (int g = 0; g < perf_groups; g++) begin
    for (int c = 0; c < perf_children; c++) perf_schedule(g, c);
  end
  while (cycle < window_end) begin
    perf_feed(mode, 1'b0);
    @(negedge clk);
  end
  sent   = 0;
  stalls = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    port_sent[p]   = drv[p].beats_sent[0];
    port_stalls[p] = drv[p].credit_stall_cycles;
    sent          += port_sent[p];
    stalls        += port_stalls[p];
  end
  slots = NUM_PORTS * window;

  // Drain. No group starts a chunk after the window, every child still sends
  // the chunks its group started, and unanswered contributions are sent again
  // every RETRY_CYCLES. The run is stuck when a chunk still lacks a result
  // after the given number of retransmission rounds.
  started = 0;
  for (int g = 0; g < perf_groups; g++) begin
    perf_last[g] = -1;
    for (int c = 0; c < perf_children; c++) if (perf_next[g][c] - 1 > perf_last[g]) perf_last[g] = perf_next[g][c] - 1;
    started += perf_last[g] + 1;
  end
  perf_draining = 1'b1;
  drain_limit   = window_end + longint'(rounds) * RETRY_CYCLES;
  drained_at    = -1;
  seen          = -1;
  while (cycle < drain_limit) begin
    if (results_seen != seen) begin
      seen = results_seen;
      if (perf_all_held()) begin
        drained_at = cycle;
        break;
      end
    end
    perf_feed(mode, 1'b0);
    @(negedge clk);
  end
  drained = (drained_at >= 0);
  if (drained) drain();
  perf_feed(mode, 1'b1);
  traffic_hooks = 1'b0;
  perf_watching = 1'b0;
  wait (perf_watch_done);
  acct_close(window, account_accepted);
  account_stalls = 0;
  foreach (acct_stall[p, v, c]) account_stalls += acct_stall[p][v][c];
  stuck = 0;
  if (!drained) perf_report_stuck(stuck);

  // Drops of first transmissions, matched through the error log
  port_accepted = '{default: 0};
  first_drops   = '{default: 0};
  foreach (perf_offers[i]) begin
    longint key;
    bit     dropped;
    key     = perf_offers[i].key;
    dropped = perf_dropped_at.exists(key) && (!perf_resent_at.exists(key) || perf_dropped_at[key] < perf_resent_at[key]);
    if (dropped) first_drops[perf_dropped_reason[key]]++;
    else port_accepted[perf_offers[i].port] += perf_offers[i].beats;
  end
  accepted = 0;
  for (int p = 0; p < NUM_PORTS; p++) accepted += port_accepted[p];

  // Drops the log lost to overflow
  refused = 0;
  counted = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int r = DROP_UNKNOWN_GROUP; r <= DROP_UNEXPECTED; r++) begin
      host.port_count(p, r, value);
      counted += value;
      if (r == DROP_NO_SPACE) refused += value;
    end
  end
  logged = 0;
  foreach (perf_logged[r]) logged += perf_logged[r];
  host.read(host.REG_IRQ_STATUS, value);
  lost = value[2] ? counted - logged : 0;

  goodput_x100 = int'((accepted * 10000) / slots);
  percent_x100 = int'((account_accepted * 10000) / slots);
  chunk_target_x100 = (HEADER_BUDGET * 100) / perf_children;
  load_x100    = int'(((sent + stalls) * 10000) / slots);
  steady       = (perf_first_result < 0) ? 0 : window_end - perf_first_result;
  chunks_x100  = (steady <= 0) ? 0 : int'((perf_chunks * 100) / steady);
  headers_x100 = int'((perf_headers * 100) / window);
  $display("%s: %0d groups of %0d children, %0d cycles, %0d retransmissions, %0d retry notices, %0d packets refused for space, %0d credit-stalled slots",
           perf_name, perf_groups, perf_children, window, perf_retransmits, perf_notices, refused, account_stalls);
  for (int c = 0; c < CAUSES; c++) begin
    if (perf_queue_left[c] != 0) begin
      $display("%s: host queues, %0d %s packets, mean wait %0d cycles, largest %0d", perf_name, perf_queue_left[c],
               cause_names[c], perf_queue_wait_sum[c] / perf_queue_left[c], perf_queue_wait_max[c]);
    end
  end
  $display("%s: host queues, largest %0d packets on a port", perf_name, perf_queue_max);
  if (perf_window_refused >= 0) begin
    $display("%s: %0d packets refused for space by cycle %0d of the run, the first sample after the window",
             perf_name, perf_window_refused, perf_window_refused_at - perf_start);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("%s: port %0d, %3d children, %7d beats sent, %6d stall cycles, %7d beats accepted", perf_name, p,
             port_children[p], port_sent[p], port_stalls[p], port_accepted[p]);
  end
  for (int r = 0; r < NUM_DROP_REASONS; r++) begin
    if (first_drops[r] != 0 || perf_logged[r] != 0) begin
      $display("%s: %0d first transmissions dropped as %s, %0d such drops in the log", perf_name, first_drops[r],
               drop_name(r), perf_logged[r]);
    end
  end
  $display("%s: %0d of %0d beat slots accepted, acknowledgements and retransmissions included", perf_name,
           account_accepted, slots);
  $display("%s: %0d beats of first transmissions with their header in the window accepted (%0d.%02d%%), ports sending or waiting for credit in %0d.%02d%% of the slots",
           perf_name, accepted, goodput_x100 / 100, goodput_x100 % 100, load_x100 / 100, load_x100 % 100);
  $display("%s: %0d contributions in %0d cycles (%0d.%02d per cycle), %0d chunks in the %0d cycles after the first result",
           perf_name, perf_headers, window, headers_x100 / 100, headers_x100 % 100, perf_chunks, steady);
  if (drained) begin
    $display("%s: all %0d started chunks answered %0d cycles after the window", perf_name, started,
             drained_at - window_end);
    $display("figure %s_drain_cycles %0d", perf_name, drained_at - window_end);
  end else begin
    $display("%s: %0d of %0d started chunks lack a result %0d cycles (%0d retransmission rounds) after the window",
             perf_name, stuck, started, drain_limit - window_end, rounds);
  end
  $display("figure %s_percent %0d.%02d", perf_name, percent_x100 / 100, percent_x100 % 100);
  $display("figure %s_chunks_per_cycle %0d.%02d", perf_name, chunks_x100 / 100, chunks_x100 % 100);
  if (lost != 0) begin
    $display("%s: %0d drops lost to the error log, so the first-transmission figure %0d.%02d%% is an upper bound",
             perf_name, lost, goodput_x100 / 100, goodput_x100 % 100);
  end
  for (int k = 0; k < NUM_BANKS; k++) begin
    logic [31:0] free;
    logic [31:0] unfilled;
    host.read(host.REG_POOL + 16'(16 * k + 4), unfilled);
    host.read(host.REG_POOL + 16'(16 * k + 8), free);
    $display("%s: bank %0d free %0d unfilled %0d at the end, model charges %0d", perf_name, k, free, unfilled,
             model.bank_charged(k));
  end
  if (!drained) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        host.port_count(p, r, value);
        if (value != 0 || model.predicted[p][r] != 0) begin
          $display("%s: port %0d %-14s engine %0d model %0d", perf_name, p, drop_name(r), value, model.predicted[p][r]);
        end
      end
    end
    perf_check_hold(held);
    kin_fail($sformatf("%s: %0d of %0d started chunks without every result %0d cycles after the window", perf_name,
                       stuck, started, drain_limit - window_end));
  end

  // The model cannot follow a discard by timeout, because the ports do not
  // show which chunk it took, so the counters are then left unchecked
  host.read(host.REG_TIMEOUTS, value);
  timeouts = value;
  if (timeouts == 0) begin
    check_counters(model.open_alternatives() != 0);
  end else begin
    $display("%s: %0d chunks discarded by timeout, counters not compared with the model", perf_name, timeouts);
    check_credits();
  end

  // The figure comes from the engine's decisions, so the error log is only a
  // cross-check here. Variants without acknowledgements have no target.
  if (perf_placement != 0 || !perf_ack && mode != 1 || perf_drain_only) begin
    $display("%s: the window's figure is reported only, this variant checks the drain", perf_name);
    return;
  end
  case (mode)
    0, 4: begin
      if (percent_x100 < target * 100) begin
        kin_fail($sformatf("%s %0d.%02d%% of offered beats accepted, below the target of %0d%%", perf_name,
                           percent_x100 / 100, percent_x100 % 100, target));
      end
    end
    1: if (chunks_x100 < chunk_target_x100) begin
      kin_fail($sformatf("one_beat_rate: %0d.%02d chunks per cycle, below the header budget of %0d contributions per cycle (%0d.%02d chunks per cycle)",
                         chunks_x100 / 100, chunks_x100 % 100, HEADER_BUDGET, chunk_target_x100 / 100,
                         chunk_target_x100 % 100));
    end
    2, 3: if (refused != 0 || account_stalls != 0) begin
      kin_fail($sformatf("%s: %0d packets refused for space and %0d credit-stalled slots, target none of either",
                         perf_name, refused, account_stalls));
    end
    default: ;
  endcase
endtask
