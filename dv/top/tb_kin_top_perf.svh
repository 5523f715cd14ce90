// =============================================================================
// tb_kin_top_perf.svh : latency and throughput measurements
// =============================================================================

localparam int LATENCY_TARGET      = 48;
localparam int THROUGHPUT_TARGET   = 95;
localparam int THROUGHPUT32_TARGET = 75;
localparam int CHUNK_RATE_TARGET   = 1;

// -----------------------------------------------------------------------------
// Unloaded latency, last contribution beat to first result beat
// -----------------------------------------------------------------------------
task automatic test_latency();
  int beat_sizes[$] = '{1, 2, 8, 32};
  int worst;
  int g;
  start_engine();
  worst = 0;
  g     = 0;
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
      first = -1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mon[p].first_beat_cycle >= 0 && (first < 0 || mon[p].first_beat_cycle < first)) begin
          first = mon[p].first_beat_cycle;
        end
      end
      latency = int'(first - last_packet.last_cycle);
      probe_report(children, beat_sizes[i], last_packet.last_cycle, first);
      $display("latency: %0d children, %0d beats: %0d cycles", children, beat_sizes[i], latency);
      if (latency > worst) worst = latency;
      g++;
    end
  end
  check_counters();
  $display("figure latency_cycles %0d (target %0d)", worst, LATENCY_TARGET);
  if (worst > LATENCY_TARGET) kin_fail($sformatf("latency %0d cycles above the target of %0d", worst, LATENCY_TARGET));
endtask

// -----------------------------------------------------------------------------
// Root traffic at full rate on every port
// -----------------------------------------------------------------------------
// Mode 0 sends chunks of 1 to 32 beats to 64 groups of 8 children, mode 1
// one-beat chunks, mode 2 delays each child by a fixed random 0 to 800 cycles
// after every result, mode 3 delays child 7 of every group by 800 cycles, and
// mode 4 sends to 16 groups of 32 children. Every child sends on a fixed port
// drawn at random.
//
// The chunk rate counts the first result of each chunk to child 0, from the
// first result to the end of the window, so that the fill of the pipeline at
// the start is not charged against it.
localparam int PERF_MAX_GROUPS = 64;
localparam int RETRY_CYCLES    = 30000;
localparam int DRAIN_QUIET     = 2 * RETRY_CYCLES + 1000;
localparam int WAKE_SLOTS      = 1024;

typedef struct packed {
  int     id;
  int     seq;
  longint sent;
} perf_retry_t;

int          perf_groups;
int          perf_children;
int          perf_port[PERF_MAX_GROUPS][MAX_CHILDREN];
int          perf_next[PERF_MAX_GROUPS][MAX_CHILDREN];
int          perf_delay[PERF_MAX_GROUPS][MAX_CHILDREN];
bit          perf_blocked[PERF_MAX_GROUPS][MAX_CHILDREN];
kin_packet   perf_sent[PERF_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
bit          perf_counted[PERF_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
int          perf_count[PERF_MAX_GROUPS][ENTRIES_PER_GROUP];
int          perf_count_seq[PERF_MAX_GROUPS][ENTRIES_PER_GROUP];
int          perf_ready_q[NUM_PORTS][$];
int          perf_wake[WAKE_SLOTS][$];
perf_retry_t perf_retry[$];
int          perf_result_seq[PERF_MAX_GROUPS][ENTRIES_PER_GROUP];
longint      perf_window_beats;
longint      perf_lost_beats;
longint      perf_retransmits;
longint      perf_headers;
longint      perf_chunks;
longint      perf_first_result;

// Results of chunk seq held by child
function automatic bit perf_held(input int g, input int child, input int seq);
  return held_seq[g][child][seq % 8] == seq;
endfunction

function automatic int perf_chunk_count(input int g, input int seq, input int mode);
  if (perf_count_seq[g][seq % 8] != seq) begin
    perf_count_seq[g][seq % 8] = seq;
    perf_count[g][seq % 8]     = random_count(model.group[g].ctx.dtype, (mode == 1) ? 1 : $urandom_range(32, 1));
  end
  return perf_count[g][seq % 8];
endfunction

// Child id ready at cycle at, or at once when that has passed
function automatic void perf_wake_at(input int id, input longint at);
  if (at <= cycle) perf_ready_q[perf_port[id/MAX_CHILDREN][id%MAX_CHILDREN]].push_back(id);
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
// result has not come back in RETRY_CYCLES. The work per cycle follows the
// packets that moved, never the number of groups.
function automatic void perf_feed(input int mode, input bit stop);
  // Results open the window
  while (engine_out.size() != 0) begin
    kin_packet packet;
    int        g;
    int        child;
    packet = engine_out.pop_front();
    g      = packet.hdr.group;
    child  = packet.hdr.child;
    if (packet.hdr.kind == KIND_RESULT && g < perf_groups && child == 0 && cycle <= perf_window_end &&
        perf_result_seq[g][packet.hdr.seq % 8] != int'(packet.hdr.seq)) begin
      perf_result_seq[g][packet.hdr.seq % 8] = packet.hdr.seq;
      if (perf_first_result < 0) perf_first_result = cycle;
      else perf_chunks++;
    end
    if (packet.hdr.kind == KIND_RESULT && g < perf_groups && perf_blocked[g][child] &&
        perf_next[g][child] - CHUNK_WINDOW == int'(packet.hdr.seq)) begin
      perf_blocked[g][child] = 1'b0;
      perf_wake_at(g * MAX_CHILDREN + child, cycle + perf_delay[g][child]);
    end
  end

  // Goodput: first transmissions that end inside the window
  while (engine_in.size() != 0) begin
    kin_packet packet;
    kin_drop_e outcome;
    packet  = engine_in.pop_front();
    outcome = engine_in_outcome.pop_front();
    if (packet.hdr.kind == KIND_CONTRIB && !packet.retransmission && packet.first_cycle > perf_start &&
        packet.last_cycle <= perf_window_end) begin
      perf_window_beats += packet.data.size();
      perf_headers++;
      perf_counted[packet.hdr.group][packet.hdr.child][packet.hdr.seq % 8] = 1'b1;
    end
  end

  while (perf_wake[cycle % WAKE_SLOTS].size() != 0) begin
    int id;
    id = perf_wake[cycle % WAKE_SLOTS].pop_front();
    perf_ready_q[perf_port[id/MAX_CHILDREN][id%MAX_CHILDREN]].push_back(id);
  end

  // Retransmissions, oldest first
  while (perf_retry.size() != 0 && perf_retry[0].sent + RETRY_CYCLES <= cycle) begin
    perf_retry_t entry;
    int          g;
    int          child;
    entry = perf_retry.pop_front();
    g     = entry.id / MAX_CHILDREN;
    child = entry.id % MAX_CHILDREN;
    if (!perf_held(g, child, entry.seq)) begin
      kin_packet again;
      again = perf_sent[g][child][entry.seq % 8].copy();
      again.retransmission = 1'b1;
      // The first copy was refused or lost its way, so it is not counted
      if (perf_counted[g][child][entry.seq % 8]) begin
        perf_lost_beats += again.data.size();
        perf_counted[g][child][entry.seq % 8] = 1'b0;
      end
      perf_retransmits++;
      send(again);
      perf_retry.push_back('{entry.id, entry.seq, cycle});
    end
  end
  if (stop) return;

  for (int p = 0; p < NUM_PORTS; p++) begin
    while (drv[p].pending[0].size() < 2 && perf_ready_q[p].size() != 0) begin
      int        id;
      int        g;
      int        child;
      int        seq;
      kin_packet packet;
      id     = perf_ready_q[p].pop_front();
      g      = id / MAX_CHILDREN;
      child  = id % MAX_CHILDREN;
      seq    = perf_next[g][child];
      packet = contribution(g, seq & 16'hFFFF, child, perf_chunk_count(g, seq, mode));
      packet.port = p;
      perf_sent[g][child][seq % 8]    = packet;
      perf_counted[g][child][seq % 8] = 1'b0;
      perf_next[g][child]++;
      send(packet);
      perf_retry.push_back('{id, seq, cycle});
      perf_schedule(g, child);
    end
  end
endfunction

task automatic test_throughput(input int mode);
  longint window;
  longint offered;
  longint accepted;
  longint beats_in;
  longint stalls;
  longint refused;
  longint window_end;
  longint steady;
  bit     drained;
  int     percent_x100;
  int     chunks_x100;
  int     headers_x100;
  int     target;
  logic [31:0] value;
  string  name;
  case (mode)
    0:       name = "throughput";
    1:       name = "one_beat_rate";
    2:       name = "skew";
    3:       name = "skew_lag";
    default: name = "throughput32";
  endcase
  target        = (mode == 4) ? THROUGHPUT32_TARGET : THROUGHPUT_TARGET;
  perf_groups   = (mode == 4) ? 16 : 64;
  perf_children = (mode == 4) ? 32 : 8;
  window        = 200000;
  void'($value$plusargs("cycles=%d", window));
  start_engine();
  for (int g = 0; g < perf_groups; g++) begin
    install(g, root_context(perf_children, $urandom_range(2), $urandom_range(5), 1, 0, 8), CST_OK);
    for (int c = 0; c < perf_children; c++) begin
      perf_port[g][c]    = $urandom_range(NUM_PORTS - 1);
      perf_next[g][c]    = 0;
      perf_blocked[g][c] = 1'b0;
      perf_delay[g][c]   = (mode == 2) ? $urandom_range(800) : (mode == 3 && c == 7) ? 800 : 0;
      for (int e = 0; e < ENTRIES_PER_GROUP; e++) perf_counted[g][c][e] = 1'b0;
    end
    for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
      perf_count_seq[g][e]  = -1;
      perf_result_seq[g][e] = -1;
    end
  end
  foreach (perf_ready_q[p]) perf_ready_q[p].delete();
  foreach (perf_wake[w]) perf_wake[w].delete();
  perf_retry.delete();
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  perf_window_beats = 0;
  perf_lost_beats   = 0;
  perf_retransmits  = 0;
  perf_headers      = 0;
  perf_chunks       = 0;
  perf_first_result = -1;

  // Measured window
  @(negedge clk);
  for (int p = 0; p < NUM_PORTS; p++) drv[p].clear_counts();
  perf_start      = cycle;
  window_end      = cycle + window;
  perf_window_end = window_end;
  traffic_hooks   = 1'b1;
  for (int g = 0; g < perf_groups; g++) begin
    for (int c = 0; c < perf_children; c++) perf_schedule(g, c);
  end
  while (cycle < window_end) begin
    perf_feed(mode, 1'b0);
    @(negedge clk);
  end
  beats_in = 0;
  stalls   = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    beats_in += drv[p].beats_sent[0];
    stalls   += drv[p].credit_stall_cycles;
  end
  offered = NUM_PORTS * window;

  // Drain, retransmitting what was refused. Two retransmission rounds with
  // no result end the run, because nothing else can free a slot.
  drained = 1'b1;
  while (!drivers_idle() || model.expected_required != 0) begin
    @(negedge clk);
    perf_feed(mode, 1'b1);
    if (cycle - ((last_result_cycle > window_end) ? last_result_cycle : window_end) > DRAIN_QUIET) begin
      drained = 1'b0;
      break;
    end
  end
  if (drained) drain();
  perf_feed(mode, 1'b1);
  traffic_hooks = 1'b0;
  accepted      = perf_window_beats - perf_lost_beats;
  refused       = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    host.port_count(p, DROP_NO_SPACE, value);
    refused += value;
  end

  percent_x100 = int'((accepted * 10000) / offered);
  steady       = (perf_first_result < 0) ? 0 : window_end - perf_first_result;
  chunks_x100  = (steady <= 0) ? 0 : int'((perf_chunks * 100) / steady);
  headers_x100 = int'((perf_headers * 100) / window);
  $display("%s: %0d groups of %0d children, %0d cycles, %0d beats offered, %0d beats in, %0d accepted once, %0d refused for space, %0d retransmissions, %0d credit stall cycles",
           name, perf_groups, perf_children, window, offered, beats_in, accepted, refused, perf_retransmits,
           stalls);
  $display("%s: %0d contributions in %0d cycles (%0d.%02d per cycle), %0d chunks in the %0d cycles after the first result",
           name, perf_headers, window, headers_x100 / 100, headers_x100 % 100, perf_chunks, steady);
  $display("figure %s_percent %0d.%02d", name, percent_x100 / 100, percent_x100 % 100);
  $display("figure %s_chunks_per_cycle %0d.%02d", name, chunks_x100 / 100, chunks_x100 % 100);
  for (int k = 0; k < NUM_BANKS; k++) begin
    logic [31:0] free;
    logic [31:0] unfilled;
    host.read(host.REG_POOL + 16'(16 * k + 4), unfilled);
    host.read(host.REG_POOL + 16'(16 * k + 8), free);
    $display("%s: bank %0d free %0d unfilled %0d at the end, model charges %0d", name, k, free, unfilled,
             model.bank_charged(k));
  end
  if (!drained) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        host.port_count(p, r, value);
        if (value != 0 || model.predicted[p][r] != 0) begin
          $display("%s: port %0d %-14s engine %0d model %0d", name, p, drop_name(r), value, model.predicted[p][r]);
        end
      end
    end
    kin_fail($sformatf("%s: traffic did not drain, %0d packets still expected and no result for %0d cycles", name,
                       model.expected_required, DRAIN_QUIET));
  end
  check_counters(model.uncertain.sum() != 0);
  case (mode)
    0, 4: if (percent_x100 < target * 100) begin
      kin_fail($sformatf("%s %0d.%02d%% below the target of %0d%%", name, percent_x100 / 100, percent_x100 % 100,
                         target));
    end
    1: if (chunks_x100 < CHUNK_RATE_TARGET * 100) begin
      kin_fail($sformatf("one_beat_rate: %0d.%02d chunks per cycle, below the target of %0d", chunks_x100 / 100,
                         chunks_x100 % 100, CHUNK_RATE_TARGET));
    end
    2: if (refused != 0 || stalls != 0) begin
      kin_fail($sformatf("skew: %0d packets refused for space and %0d credit stall cycles, target none of either",
                         refused, stalls));
    end
    default: ;
  endcase
endtask
