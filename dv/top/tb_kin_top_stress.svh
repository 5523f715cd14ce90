// =============================================================================
// tb_kin_top_stress.svh : random traffic with faults on many groups
// =============================================================================

// Root groups see every fault: lost contributions and results, retransmission,
// late duplicates, poisoned and truncated packets and header errors. Non-root
// groups see header errors only, because the engine drops a parent's result
// that meets a resend of its partial, and that race depends on timing the
// model does not follow.
//
// A chunk claims room for all its children before its first packet is sent,
// so that the engine never has to refuse a packet for space. The model cannot
// tell which of two copies the engine kept when one is refused, and the
// directed pool tests cover refusals. A packet with a late error is sent only
// as the first packet of its chunk, and the other children wait until it has
// landed, so that no other packet of the chunk is landing when the chunk is
// discarded.

localparam int STRESS_MAX_GROUPS   = 64;
localparam int STRESS_RETRY        = 2500;
localparam int STRESS_FAIR_NUM     = 12;
localparam int STRESS_MARGIN       = 160;
localparam int STRESS_SPARE        = 1023;
localparam int STRESS_DISCARD_WAIT = 256;
localparam longint STRESS_NEVER    = 64'h7FFF_FFFF_FFFF_FFFF;

typedef struct packed {
  int     id;
  int     chunk;
  longint sent;
} stress_retry_t;

typedef struct packed {
  int     index;
  int     seq;
  int     count;
  longint due;
} stress_parent_t;

int             st_groups;
int             st_chunks;
int             st_gid[STRESS_MAX_GROUPS];
int             st_index[NUM_GROUPS];
int             st_children[STRESS_MAX_GROUPS];
bit             st_root[STRESS_MAX_GROUPS];
int             st_reserve[STRESS_MAX_GROUPS];
int             st_start[STRESS_MAX_GROUPS];
int             st_port[STRESS_MAX_GROUPS][MAX_CHILDREN];

// Children
int             st_next[STRESS_MAX_GROUPS][MAX_CHILDREN];
bit             st_blocked[STRESS_MAX_GROUPS][MAX_CHILDREN];
int             st_held[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
bit             st_lost[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
int             st_results[STRESS_MAX_GROUPS][MAX_CHILDREN];
kin_packet      st_sent[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
kin_packet      st_duplicate[STRESS_MAX_GROUPS][MAX_CHILDREN];

// Chunks, by chunk number modulo 8
int             st_chunk[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_count[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_beats[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_want[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_want_chunk[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
longint         st_hold[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
kin_packet      st_faulty[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
logic [31:0]    st_admitted[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_answered[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_claim[STRESS_MAX_GROUPS][NUM_BANKS];
int             st_reserved_in_bank[NUM_BANKS];

int             st_ready_q[NUM_PORTS][$];
int             st_wake[WAKE_SLOTS][$];
stress_retry_t  st_retry[$];
kin_packet      st_copy_wait[$];
kin_packet      st_faulty_wait[$];
stress_parent_t st_parent_wake[WAKE_SLOTS][$];

// Fault rates in percent
int             st_loss_rate;
int             st_result_loss_rate;
int             st_late_rate;
int             st_duplicate_rate;
int             st_header_rate;

// Event counts for the summary
longint         st_sent_count;
longint         st_lost_count;
longint         st_results_lost;
longint         st_late_count;
longint         st_duplicate_count;
longint         st_header_count;
longint         st_retransmit_count;
longint         st_parent_count;
longint         st_replays_seen;
longint         st_chunks_done;
longint         st_results_total;
int             st_trace_port;

function automatic int st_real_seq(input int index, input int chunk);
  return (st_start[index] + chunk) & 16'hFFFF;
endfunction

function automatic int st_chunk_of(input int index, input int seq);
  return (seq - st_start[index]) & 16'hFFFF;
endfunction

function automatic int st_banks(input int index);
  return (st_children[index] < NUM_BANKS) ? st_children[index] : NUM_BANKS;
endfunction

function automatic int st_in_bank(input int index, input int bank);
  return (bank < st_children[index]) ? (st_children[index] - bank + NUM_BANKS - 1) / NUM_BANKS : 0;
endfunction

function automatic bit st_holds(input int index, input int child, input int chunk);
  return st_held[index][child][chunk % 8] == chunk;
endfunction

function automatic void st_wake_at(input int id, input longint at);
  if (at <= cycle) st_ready_q[st_port[id/MAX_CHILDREN][id%MAX_CHILDREN]].push_back(id);
  else st_wake[at % WAKE_SLOTS].push_back(id);
endfunction

// -----------------------------------------------------------------------------
// Room check
// -----------------------------------------------------------------------------
// Slots a group may hold in the engine: what the model charges plus what the
// testbench has claimed and the model has not yet admitted. A chunk is sent
// only if the engine would admit it under the rule for shared slots read
// strictly, with a margin for slots the engine frees later than the model.
function automatic int st_used(input int index, input int bank);
  return model.group[st_gid[index]].charged[bank] + st_claim[index][bank];
endfunction

function automatic bit st_room(input int index, input int beats);
  for (int k = 0; k < st_banks(index); k++) begin
    int need;
    int used;
    int shared_use;
    int shared_free;
    int old_use;
    int new_use;
    need = st_in_bank(index, k) * beats;
    used = st_used(index, k);
    if (used + need <= st_reserve[index]) continue;
    shared_use = 0;
    for (int j = 0; j < st_groups; j++) begin
      int over;
      if (k >= st_banks(j)) continue;
      over = st_used(j, k) - st_reserve[j];
      if (over > 0) shared_use += over;
    end
    shared_free = BANK_SLOTS - st_reserved_in_bank[k] - shared_use - STRESS_MARGIN;
    old_use     = (used > st_reserve[index]) ? used - st_reserve[index] : 0;
    new_use     = used + need - st_reserve[index];
    if (new_use * 16 > STRESS_FAIR_NUM * (shared_free - (new_use - old_use))) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void st_claim_chunk(input int index, input int chunk);
  int slot;
  slot = chunk % 8;
  st_chunk[index][slot]    = chunk;
  st_admitted[index][slot] = '0;
  st_hold[index][slot]     = 0;
  st_faulty[index][slot]   = null;
  for (int k = 0; k < st_banks(index); k++) st_claim[index][k] += st_in_bank(index, k) * st_beats[index][slot];
endfunction

// -----------------------------------------------------------------------------
// Packet faults
// -----------------------------------------------------------------------------
// A copy with a header fault found by the port or the group checks
function automatic kin_packet st_header_fault(kin_packet clean);
  kin_packet bad;
  bad = clean.copy();
  case ($urandom_range(3))
    0: bad.hdr.magic = 8'h5E;
    1: bad.hdr.epoch = bad.hdr.epoch + 8'd1;
    2: bad.ext_port = (bad.ext_port + 1) % 64;
    default: bad.hdr.group = STRESS_SPARE;
  endcase
  bad.finish();
  return bad;
endfunction

// A copy that fails on its last beat: poisoned, or cut short where it has more
// than one payload beat
function automatic kin_packet st_late_fault(kin_packet clean);
  kin_packet bad;
  int        keep_beats;
  bad = clean.copy();
  if (bad.data.size() > 2 && $urandom_range(1) == 1) begin
    keep_beats = $urandom_range(bad.data.size() - 2, 1);
    while (bad.data.size() > keep_beats + 1) begin
      void'(bad.data.pop_back());
      void'(bad.keep.pop_back());
      void'(bad.last.pop_back());
    end
    bad.last[keep_beats] = 1'b1;
  end else begin
    bad.poison = 1'b1;
  end
  return bad;
endfunction

// -----------------------------------------------------------------------------
// One child's next chunk
// -----------------------------------------------------------------------------
function automatic void st_try_send(input int id);
  int        index;
  int        child;
  int        chunk;
  int        slot;
  int        g;
  bit        late;
  kin_packet packet;
  index = id / MAX_CHILDREN;
  child = id % MAX_CHILDREN;
  chunk = st_next[index][child];
  slot  = chunk % 8;
  g     = st_gid[index];
  if (chunk >= st_chunks) return;
  if (chunk >= CHUNK_WINDOW && !st_holds(index, child, chunk - CHUNK_WINDOW)) begin
    st_blocked[index][child] = 1'b1;
    return;
  end

  // The first child of a chunk claims its room
  late = 1'b0;
  if (st_chunk[index][slot] != chunk) begin
    if (st_want_chunk[index][slot] != chunk) begin
      st_want_chunk[index][slot] = chunk;
      st_want[index][slot]       = $urandom_range(32, 1);
    end
    // A chunk without room draws its size again. The results that finished
    // groups keep can hold a large chunk of a large group out for good.
    if (!st_room(index, st_want[index][slot])) begin
      st_want_chunk[index][slot] = -1;
      st_wake_at(id, cycle + 16);
      return;
    end
    st_beats[index][slot] = st_want[index][slot];
    st_count[index][slot] = random_count(model.group[g].ctx.dtype, st_beats[index][slot]);
    st_claim_chunk(index, chunk);
    if (model.verbose) begin
      $display("stress: cycle %0d group %0d chunk %0d seq %0d: %0d beats from child %0d on port %0d", cycle, g,
               chunk, st_real_seq(index, chunk), st_beats[index][slot], child, st_port[index][child]);
    end
    if (st_root[index] && $urandom_range(99) < st_late_rate) begin
      late                 = 1'b1;
      st_hold[index][slot] = STRESS_NEVER;
    end
  end else if (st_hold[index][slot] > cycle) begin
    st_wake_at(id, (st_hold[index][slot] == STRESS_NEVER) ? cycle + 32 : st_hold[index][slot]);
    return;
  end

  packet = contribution(g, st_real_seq(index, chunk), child, st_count[index][slot]);
  packet.port = st_port[index][child];
  st_sent[index][child][slot] = packet;
  st_next[index][child]++;
  st_sent_count++;
  if (st_root[index]) st_retry.push_back('{id, chunk, cycle});

  if (late) begin
    kin_packet bad;
    bad = st_late_fault(packet);
    st_faulty[index][slot] = bad;
    st_late_count++;
    send(bad);
  end else if (st_root[index] && $urandom_range(99) < st_loss_rate) begin
    st_lost_count++;
  end else begin
    send(packet);
    if (st_root[index] && st_duplicate[index][child] == null && $urandom_range(99) < st_duplicate_rate) begin
      st_duplicate[index][child] = packet;
    end
  end
  if ($urandom_range(99) < st_header_rate) begin
    st_header_count++;
    send(st_header_fault(packet));
  end

  // Next chunk of the same child
  if (st_next[index][child] < st_chunks) begin
    int next_chunk;
    next_chunk = st_next[index][child];
    if (next_chunk < CHUNK_WINDOW || st_holds(index, child, next_chunk - CHUNK_WINDOW)) begin
      st_ready_q[st_port[index][child]].push_back(id);
    end else begin
      st_blocked[index][child] = 1'b1;
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Switch core and hosts, once per cycle
// -----------------------------------------------------------------------------
function automatic void st_acknowledge(input int index, input int child, input int seq);
  kin_packet ack;
  ack = acknowledgement(st_gid[index], seq, child);
  ack.port = st_port[index][child];
  send(ack);
endfunction

function automatic void stress_feed(input bit stop);
  // Packets the engine received in full
  while (engine_in.size() != 0) begin
    kin_packet packet;
    kin_drop_e outcome;
    int        index;
    int        chunk;
    int        slot;
    int        child;
    packet  = engine_in.pop_front();
    outcome = engine_in_outcome.pop_front();
    index   = st_index[packet.hdr.group];
    if (int'(packet.hdr.group) == trace_group || packet.port == st_trace_port) begin
      $display("stress: cycle %0d in  %s%s: %s (beats %0d to %0d, header out %0d)", cycle, packet.describe(),
               packet.retransmission ? " again" : "", outcome.name(), packet.first_cycle, packet.last_cycle,
               packet.header_exit);
    end
    if (packet.hdr.kind != KIND_CONTRIB || index < 0) continue;
    child = packet.hdr.child;
    chunk = st_chunk_of(index, packet.hdr.seq);
    slot  = chunk % 8;
    if (st_chunk[index][slot] != chunk || child >= st_children[index]) continue;
    if (outcome == DROP_NONE && !st_admitted[index][slot][child]) begin
      st_admitted[index][slot][child] = 1'b1;
      st_claim[index][child % NUM_BANKS] -= st_beats[index][slot];
    end
    if (packet == st_faulty[index][slot]) st_faulty_wait.push_back(packet);
    if (packet == st_duplicate[index][child]) begin
      st_duplicate[index][child] = null;
      st_copy_wait.push_back(packet);
    end
  end

  // The engine decides a header only when it takes it from the credit FIFO,
  // which can be long after its last beat arrived. A late duplicate goes on a
  // random port only once the original's header has left its FIFO, so that the
  // copy cannot be decided first. The other children of a chunk with a late
  // error wait until its last beat has left, and then for the discard to end.
  // The specification gives no bound for a discard, and one on port 3 of seed
  // 131 had not ended 64 cycles after that beat, so the wait is 256 cycles.
  for (int i = 0; i < st_faulty_wait.size(); i++) begin
    kin_packet bad;
    int        index;
    int        slot;
    bad = st_faulty_wait[i];
    if (bad.tail_exit < 0) continue;
    index = st_index[bad.hdr.group];
    slot  = st_chunk_of(index, bad.hdr.seq) % 8;
    if (st_faulty[index][slot] == bad) st_hold[index][slot] = cycle + STRESS_DISCARD_WAIT;
    st_faulty_wait.delete(i);
    i--;
  end
  for (int i = 0; i < st_copy_wait.size(); i++) begin
    kin_packet copy;
    if (st_copy_wait[i].header_exit < 0) continue;
    copy = st_copy_wait[i].copy();
    copy.port = $urandom_range(NUM_PORTS - 1);
    copy.retransmission = 1'b1;
    st_duplicate_count++;
    send(copy);
    st_copy_wait.delete(i);
    i--;
  end

  // Packets the engine sent
  while (engine_out.size() != 0) begin
    kin_packet packet;
    int        index;
    int        chunk;
    int        child;
    longint    due;
    packet = engine_out.pop_front();
    index  = st_index[packet.hdr.group];
    if (int'(packet.hdr.group) == trace_group) begin
      $display("stress: cycle %0d out %s (beats %0d to %0d)", cycle, packet.describe(), packet.first_cycle,
               packet.last_cycle);
    end
    if (index < 0) continue;
    chunk = st_chunk_of(index, packet.hdr.seq);
    child = packet.hdr.child;
    if (packet.hdr.kind == KIND_RESULT) begin
      if (st_holds(index, child, chunk)) begin
        st_replays_seen++;
      end else if (st_root[index] && !st_lost[index][child][chunk % 8] &&
                   $urandom_range(99) < st_result_loss_rate) begin
        st_lost[index][child][chunk % 8] = 1'b1;
        st_results_lost++;
      end else begin
        if (st_lost[index][child][chunk % 8]) st_replays_seen++;
        st_held[index][child][chunk % 8] = chunk;
        st_lost[index][child][chunk % 8] = 1'b0;
        st_results[index][child]++;
        st_results_total++;
        if (model.verbose) begin
          $display("stress: cycle %0d group %0d chunk %0d result to child %0d", cycle, packet.hdr.group, chunk,
                   child);
        end
        // Odd groups keep their last results unacknowledged, so that the
        // pool check at the end finds retained slots
        if (index % 2 == 0 || chunk < st_chunks - CHUNK_WINDOW) st_acknowledge(index, child, packet.hdr.seq);
        if (st_blocked[index][child] && st_next[index][child] - CHUNK_WINDOW == chunk) begin
          st_blocked[index][child] = 1'b0;
          st_ready_q[st_port[index][child]].push_back(index * MAX_CHILDREN + child);
        end
      end
    end else if (packet.hdr.kind == KIND_CONTRIB && !st_root[index] &&
                 st_answered[index][chunk % 8] != chunk) begin
      // The parent answers a partial once, after a while
      st_answered[index][chunk % 8] = chunk;
      due = cycle + $urandom_range(300, 64);
      st_parent_wake[due % WAKE_SLOTS].push_back('{index, int'(packet.hdr.seq), int'(packet.hdr.count), due});
    end
  end

  while (st_wake[cycle % WAKE_SLOTS].size() != 0) begin
    int id;
    id = st_wake[cycle % WAKE_SLOTS].pop_front();
    st_ready_q[st_port[id/MAX_CHILDREN][id%MAX_CHILDREN]].push_back(id);
  end

  // The parent's results that fall due
  while (st_parent_wake[cycle % WAKE_SLOTS].size() != 0) begin
    stress_parent_t answer;
    kin_packet      result;
    answer = st_parent_wake[cycle % WAKE_SLOTS].pop_front();
    result = parent_result(st_gid[answer.index], answer.seq, answer.count);
    fill_payload(result, 1'b1);
    result.finish();
    result.port = $urandom_range(NUM_PORTS - 1);
    st_parent_count++;
    send(result);
  end

  // Children's retransmissions
  while (st_retry.size() != 0 && st_retry[0].sent + STRESS_RETRY <= cycle) begin
    stress_retry_t entry;
    int            index;
    int            child;
    entry = st_retry.pop_front();
    index = entry.id / MAX_CHILDREN;
    child = entry.id % MAX_CHILDREN;
    if (!st_holds(index, child, entry.chunk)) begin
      kin_packet again;
      again = st_sent[index][child][entry.chunk % 8].copy();
      again.retransmission = 1'b1;
      st_retransmit_count++;
      send(again);
      st_retry.push_back('{entry.id, entry.chunk, cycle});
    end
  end
  if (stop) return;

  for (int p = 0; p < NUM_PORTS; p++) begin
    int tries;
    tries = st_ready_q[p].size();
    while (drv[p].pending[0].size() < 2 && tries != 0) begin
      tries--;
      st_try_send(st_ready_q[p].pop_front());
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Checks at the end
// -----------------------------------------------------------------------------
// Counters per port against the model. The engine may answer a retransmission
// as a duplicate where the model replays it (the chunk was still in the tree,
// or the job queue was busy), or replay one that it decided after the chunk
// completed, so those two reasons are compared as a sum.
// Replays of late retransmissions can still leave after the drain, so the
// transmit counters are read once the monitors have seen nothing for a while
localparam int TX_QUIET_CYCLES = 1000;

task automatic stress_wait_tx_quiet();
  longint total;
  longint last_total;
  int     quiet;
  quiet      = 0;
  last_total = -1;
  for (int waited = 0; waited < 200000 && quiet < TX_QUIET_CYCLES; waited++) begin
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) total += mon[p].packets[v];
    end
    quiet      = (total == last_total) ? quiet + 1 : 0;
    last_total = total;
    @(posedge clk);
  end
  if (quiet < TX_QUIET_CYCLES) kin_fail("transmit did not go quiet after the drain");
endtask

task automatic stress_check_counters();
  logic [31:0] value;
  stress_wait_tx_quiet();
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint total;
    longint seen_repeat;
    longint want_repeat;
    logic [31:0] seen[NUM_DROP_REASONS];
    total = 0;
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      host.port_count(p, r, seen[r]);
      if (r != DROP_NO_CREDIT) total += seen[r];
    end
    seen_repeat = seen[DROP_DUPLICATE] + seen[DROP_REPLAY];
    want_repeat = model.predicted[p][DROP_DUPLICATE] + model.predicted[p][DROP_REPLAY];
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      bit bad;
      case (r)
        DROP_NO_CREDIT: bad = seen[r] < drv[p].no_credit_beats ||
                              seen[r] > drv[p].no_credit_beats + drv[p].maybe_no_credit_beats;
        DROP_DUPLICATE: bad = seen_repeat != want_repeat;
        DROP_REPLAY:    bad = seen[r] > model.predicted[p][r] + model.maybe_replay[p];
        default:        bad = seen[r] != model.predicted[p][r];
      endcase
      if (bad) begin
        for (int q = 0; q < NUM_DROP_REASONS; q++) begin
          $display("port %0d %-14s engine %0d model %0d", p, drop_name(q), seen[q], model.predicted[p][q]);
        end
        kin_fail($sformatf("port %0d: PORT_COUNT[%s] = %0d, model %0d", p, drop_name(r), seen[r],
                           model.predicted[p][r]));
      end
    end
    if (total != model.packets_in[p]) begin
      kin_fail($sformatf("port %0d: counters hold %0d packets, %0d were received", p, total, model.packets_in[p]));
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      host.read(host.REG_TX_PACKETS + 16'(8 * p + 4 * v), value);
      if (value != mon[p].packets[v]) begin
        kin_fail($sformatf("TX_PACKETS[%0d][%0d] = %0d, monitor saw %0d", p, v, value, mon[p].packets[v]));
      end
    end
  end
  host.read(host.REG_RESULTS_FINAL, value);
  if (value != model.results_final) kin_fail($sformatf("RESULTS_FINAL = %0d, model %0d", value, model.results_final));
endtask

// With traffic drained, every bank's free slots plus the slots the model
// still charges make up the bank, and every unfilled reservation is available
task automatic stress_check_pools();
  logic [31:0] avail;
  logic [31:0] unfilled;
  logic [31:0] free;
  for (int k = 0; k < NUM_BANKS; k++) begin
    int charged;
    int want_unfilled;
    charged       = 0;
    want_unfilled = 0;
    for (int i = 0; i < st_groups; i++) begin
      if (k >= st_banks(i)) continue;
      charged += model.group[st_gid[i]].charged[k];
      if (st_reserve[i] > model.group[st_gid[i]].charged[k]) begin
        want_unfilled += st_reserve[i] - model.group[st_gid[i]].charged[k];
      end
    end
    host.read(host.REG_POOL + 16'(16 * k), avail);
    host.read(host.REG_POOL + 16'(16 * k + 4), unfilled);
    host.read(host.REG_POOL + 16'(16 * k + 8), free);
    $display("stress: bank %0d free %0d allocated %0d unfilled %0d available %0d", k, free, charged, unfilled, avail);
    if (free + charged != BANK_SLOTS) begin
      kin_fail($sformatf("bank %0d: POOL_FREE %0d plus %0d slots held by groups is not %0d", k, free, charged,
                         BANK_SLOTS));
    end
    if (avail != free) kin_fail($sformatf("bank %0d: POOL_AVAIL %0d differs from POOL_FREE %0d at rest", k, avail, free));
    if (unfilled != want_unfilled) begin
      kin_fail($sformatf("bank %0d: POOL_UNFILLED %0d, reservations leave %0d unfilled", k, unfilled, want_unfilled));
    end
    if (avail < unfilled) kin_fail($sformatf("bank %0d: %0d slots available for %0d unfilled", k, avail, unfilled));
  end
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
task automatic test_stress();
  longint start;
  longint limit;
  longint last_progress;
  longint last_results;
  longint want_total;
  int     status;
  int     pick[$];
  int     forced_children;
  int     nonroot_every;
  int     wide_percent;
  st_groups           = 48;
  st_chunks           = 32;
  st_loss_rate        = 2;
  st_result_loss_rate = 2;
  st_late_rate        = 2;
  st_duplicate_rate   = 3;
  st_header_rate      = 2;
  limit               = 20000;
  void'($value$plusargs("loss=%d", st_loss_rate));
  void'($value$plusargs("result_loss=%d", st_result_loss_rate));
  void'($value$plusargs("late=%d", st_late_rate));
  void'($value$plusargs("duplicate=%d", st_duplicate_rate));
  void'($value$plusargs("header=%d", st_header_rate));
  void'($value$plusargs("groups=%d", st_groups));
  void'($value$plusargs("chunks=%d", st_chunks));
  void'($value$plusargs("progress=%d", limit));
  forced_children = 0;
  trace_group     = -1;
  st_trace_port   = -1;
  void'($value$plusargs("trace_group=%d", trace_group));
  void'($value$plusargs("trace_port=%d", st_trace_port));
  void'($value$plusargs("children=%d", forced_children));
  nonroot_every = 4;
  wide_percent  = 0;
  void'($value$plusargs("nonroot_every=%d", nonroot_every));
  void'($value$plusargs("wide=%d", wide_percent));
  if (nonroot_every < 1) kin_fail($sformatf("+nonroot_every=%0d out of range", nonroot_every));
  if (st_groups < 1 || st_groups > STRESS_MAX_GROUPS) kin_fail($sformatf("+groups=%0d out of range", st_groups));
  if (forced_children > MAX_CHILDREN) kin_fail($sformatf("+children=%0d out of range", forced_children));

  reset_engine(8);
  enable_engine(STRESS_FAIR_NUM);
  model.replay_optional = 1'b1;

  // Random traffic conditions on every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    drv[p].round_trip    = $urandom_range(30, 6);
    drv[p].idle_percent  = $urandom_range(10);
    mon[p].ready_mode    = 1;
    mon[p].ready_percent = $urandom_range(100, 60);
    mon[p].credit_period = $urandom_range(2, 1);
    mon[p].round_trip    = $urandom_range(24, 4);
  end

  // Groups: every opcode and type, 1 to 32 children, one in nonroot_every not
  // root. The share of 32-child groups is drawn only when +wide is given, so
  // that the seeds without it keep their groups.
  for (int g = 0; g < NUM_GROUPS; g++) st_index[g] = -1;
  for (int g = 0; g < STRESS_SPARE; g++) pick.push_back(g);
  pick.shuffle();
  foreach (st_reserved_in_bank[k]) st_reserved_in_bank[k] = 0;
  for (int i = 0; i < st_groups; i++) begin
    kin_context ctx;
    int         children;
    case (i)
      0:       children = 1;
      1:       children = 32;
      2:       children = 8;
      3:       children = 9;
      default: children = (wide_percent > 0 && $urandom_range(99) < wide_percent) ? 32 : $urandom_range(32, 1);
    endcase
    if (forced_children > 0) children = forced_children;
    st_gid[i]             = pick[i];
    st_index[pick[i]]     = i;
    st_children[i]        = children;
    st_root[i]            = (i % nonroot_every != nonroot_every - 1) || $test$plusargs("all_root");
    st_reserve[i]         = $urandom_range(12, 4);
    st_start[i]           = (i % 5 == 0) ? 16'hFFFF - $urandom_range(12) : $urandom_range(16'hFFFF);
    ctx                   = root_context(children, i % 3, (i / 3) % 6, $urandom_range(255), st_start[i],
                                         st_reserve[i]);
    ctx.root              = st_root[i];
    ctx.parent_port       = $urandom_range(63);
    ctx.parent_child      = $urandom_range(31);
    for (int c = 0; c < MAX_CHILDREN; c++) ctx.child_port[c] = $urandom_range(63);
    install(st_gid[i], ctx, CST_OK);
    for (int k = 0; k < st_banks(i); k++) st_reserved_in_bank[k] += st_reserve[i];
    for (int c = 0; c < children; c++) begin
      st_port[i][c]      = $urandom_range(NUM_PORTS - 1);
      st_next[i][c]      = 0;
      st_blocked[i][c]   = 1'b0;
      st_results[i][c]   = 0;
      st_duplicate[i][c] = null;
      for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
        st_held[i][c][e] = -1;
        st_lost[i][c][e] = 1'b0;
      end
    end
    for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
      st_chunk[i][e]      = -1;
      st_want_chunk[i][e] = -1;
      st_answered[i][e] = -1;
      st_faulty[i][e]   = null;
      st_hold[i][e]     = 0;
    end
    foreach (st_claim[i][k]) st_claim[i][k] = 0;
  end
  foreach (st_ready_q[p]) st_ready_q[p].delete();
  foreach (st_wake[w]) st_wake[w].delete();
  st_retry.delete();
  st_copy_wait.delete();
  st_faulty_wait.delete();
  foreach (st_parent_wake[w]) st_parent_wake[w].delete();
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  st_sent_count       = 0;
  st_lost_count       = 0;
  st_results_lost     = 0;
  st_late_count       = 0;
  st_duplicate_count  = 0;
  st_header_count     = 0;
  st_retransmit_count = 0;
  st_parent_count     = 0;
  st_replays_seen     = 0;
  st_results_total    = 0;

  // Traffic until every child holds every result. The run fails when no
  // child receives a new result for the progress limit.
  @(negedge clk);
  start         = cycle;
  traffic_hooks = 1'b1;
  for (int i = 0; i < st_groups; i++) begin
    for (int c = 0; c < st_children[i]; c++) st_ready_q[st_port[i][c]].push_back(i * MAX_CHILDREN + c);
  end
  last_progress = cycle;
  last_results  = 0;
  want_total    = 0;
  for (int i = 0; i < st_groups; i++) want_total += st_children[i] * st_chunks;
  forever begin
    stress_feed(1'b0);
    @(negedge clk);
    if (st_results_total == want_total) break;
    if (st_results_total != last_results) begin
      last_results  = st_results_total;
      last_progress = cycle;
    end else if (cycle - last_progress > limit) begin
      kin_fail($sformatf("stress: no result for %0d cycles, %0d of %0d held, %0d packets expected:%s", limit,
                         st_results_total, want_total, model.expected_required, model.missing()));
    end
  end
  while (!drivers_idle()) begin
    stress_feed(1'b1);
    @(negedge clk);
  end
  drain(limit);
  stress_feed(1'b1);
  traffic_hooks = 1'b0;

  $display("stress: %0d groups, %0d chunks each, %0d cycles", st_groups, st_chunks, cycle - start);
  $display("stress: %0d contributions, %0d lost, %0d late errors, %0d late duplicates, %0d header faults, %0d retransmissions",
           st_sent_count, st_lost_count, st_late_count, st_duplicate_count, st_header_count, st_retransmit_count);
  $display("stress: %0d results lost at a child, %0d repeated results received, %0d parent results sent",
           st_results_lost, st_replays_seen, st_parent_count);
  for (int r = 0; r < NUM_DROP_REASONS; r++) begin
    if (outcome_count[r] != 0) $display("stress: model outcome %-14s %0d", drop_name(r), outcome_count[r]);
  end
  stress_check_counters();
  stress_check_pools();

  // Half the groups retire and half abort, after which the pool is whole
  for (int i = 0; i < st_groups; i++) begin
    if (i % 2 == 0) begin
      kin_cmd_status_e want;
      want = model.retire(st_gid[i], model.group[st_gid[i]].ctx.epoch);
      host.retire(st_gid[i], model.group[st_gid[i]].ctx.epoch, status);
      if (status != int'(want)) kin_fail($sformatf("retire of group %0d returned %0d, model %0d", st_gid[i],
                                                   status, want));
    end else begin
      host.abort(st_gid[i], status);
      if (status != CST_OK) kin_fail($sformatf("abort of group %0d returned %0d", st_gid[i], status));
      void'(model.abort(st_gid[i]));
    end
  end
  check_pools_free();
  model.replay_optional = 1'b0;
endtask
