// =============================================================================
// tb_kin_top_stress.svh : random traffic with faults on many groups
// =============================================================================

// Root and non-root groups see the same faults: lost contributions, results
// and acknowledgements, late duplicates, retransmissions, header errors and
// late errors on any packet of a chunk. A non-root group's parent loses,
// repeats and corrupts its results. Hosts send without asking for room, so
// chunks are refused for space, and a refused child sends again a short
// random delay after its retry notice, or after its loss timeout.
//
// The engine decides a header when it leaves the credit FIFO, while the
// packet's last beat can arrive long before. Where the outcome is free or
// rests on the pool's timing, the engine's choice is read from its error log,
// which the test drains while the traffic runs. Every packet is therefore
// handed to the model, in the order the scoreboard would have taken it, only
// once the log has been read past the packet's decision.

localparam int     STRESS_MAX_GROUPS   = 64;
localparam int     STRESS_NOTICE_MIN   = 16;
localparam int     STRESS_NOTICE_MAX   = 96;
localparam int     STRESS_FAIR_NUM     = 12;
localparam int     STRESS_SPARE        = 1023;
localparam int     STRESS_DISCARD_WAIT = 256;
localparam int     STRESS_DECIDE       = 32;
localparam int     STRESS_STUCK        = 20000;
localparam int     STRESS_PAIR_WINDOW  = 8;
localparam int     STRESS_LANDING      = 2;
localparam int     STRESS_REORDER      = 2;
localparam int     STRESS_NOTICE_SPAN  = 64;
localparam int     STRESS_NOTICE_MARGIN = 2;
localparam int     STRESS_BUDGET_WAIT  = 16;
localparam int     STRESS_MIN_REUSE    = 3;
localparam int     STRESS_LOG_PRESSURE = 4;
localparam int     STRESS_RTO_FIRST    = 6000;
localparam int     STRESS_RTO_MIN      = 2000;
localparam int     STRESS_RTO_MAX      = 40000;
localparam int     STRESS_RESEND_FLIGHT = 8;
localparam int     STRESS_LATE_COMPANIONS = 4;
localparam int     STRESS_POLL_WAIT    = 5000;
localparam int     STRESS_FLIGHT_AGE   = 2000;
localparam int     STRESS_CAUSE_WAIT   = 40;
localparam longint STRESS_NEVER        = 64'h7FFF_FFFF_FFFF_FFFF;

typedef struct packed {
  int     id;
  int     chunk;
  longint armed;
} stress_retry_t;

typedef struct packed {
  int     index;
  int     seq;
  int     count;
  bit     faulty;
  longint due;
} stress_parent_t;

// One error log entry, logged after first and before last
typedef struct packed {
  int     reason;
  int     port;
  int     child;
  int     group;
  int     seq;
  longint first;
  longint last;
} stress_log_t;

typedef struct packed {
  int     port;
  int     group;
  int     seq;
  int     child;
  bit     required;
} stress_notice_t;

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
longint         st_last_send[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
longint         st_notice_due[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
longint         st_refused_exit[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
kin_packet      st_duplicate[STRESS_MAX_GROUPS][MAX_CHILDREN];

// Loss timers of the children's hosts
int             st_srtt[STRESS_MAX_GROUPS][MAX_CHILDREN];
int             st_rttvar[STRESS_MAX_GROUPS][MAX_CHILDREN];
int             st_timeout[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
longint         st_first_send[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
bit             st_resent[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
bit             st_queued[STRESS_MAX_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];

// Chunks, by chunk number modulo 8
int             st_chunk[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_count[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_beats[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
longint         st_hold[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
kin_packet      st_faulty[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
bit             st_discarded[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
longint         st_result_failed[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
longint         st_chunk_refused[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
kin_packet      st_straddle[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP][MAX_CHILDREN];
kin_packet      st_discard_taker[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP][MAX_CHILDREN];
kin_packet      st_entry_taker[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP][MAX_CHILDREN];

// Open chunks and their bank 0 charge, which the budget bounds until every
// child's result has left, and the chunks that each tracker entry served
bit             st_open[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_open_cost[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_open_slots;
bit             st_result_sent[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP][MAX_CHILDREN];
int             st_results_sent[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_budget;
int             st_rto_first;
int             st_rto_min;
int             st_max_beats;
int             st_long_percent;
int             st_served[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];
int             st_last_served[STRESS_MAX_GROUPS][ENTRIES_PER_GROUP];

int             st_ready_q[NUM_PORTS][$];
int             st_wake[WAKE_SLOTS][$];
int             st_resend_wake[WAKE_SLOTS][$];
int             st_resend_q[NUM_PORTS][$];
bit             st_resend_turn[NUM_PORTS];
kin_packet      st_resend_flight[$];
longint         st_resend_sent_at[$];
stress_retry_t  st_retry[longint][$];
kin_packet      st_copy_wait[$];
kin_packet      st_faulty_wait[$];
stress_parent_t st_parent_wake[WAKE_SLOTS][$];

// Scoreboard events in arrival order, and what the error log has shown
kin_packet      st_events[$];
bit             st_event_out[$];
int             st_event_delay[$];
kin_packet      st_event_cause[$];
kin_packet      st_reply[$];
kin_packet      st_reply_cause[$];
stress_log_t    st_log[$];
longint         st_log_cycle;
longint         st_log_read[NUM_PORTS][NUM_DROP_REASONS];
bit             st_polling;
bit             st_poll_busy;
longint         st_poll_at;
string          st_poll_step;
stress_notice_t st_notice_want[$];
longint         st_recent_refusals[$];
kin_packet      st_notice_got[$];
longint         st_maybe_discard[NUM_PORTS];
int             st_mismatches;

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
longint         st_acks_lost;
longint         st_late_count;
longint         st_duplicate_count;
longint         st_header_count;
longint         st_retransmit_count;
longint         st_notice_resends;
longint         st_loss_timeouts;
longint         st_backoffs;
longint         st_rtt_samples;
longint         st_paced_cycles;
longint         st_late_skipped;
longint         st_flight_aged;
int             st_resend_peak;
int             st_timeout_peak;
longint         st_parent_count;
longint         st_parent_lost;
longint         st_parent_repeats;
longint         st_parent_late;
longint         st_replays_seen;
longint         st_results_total;
longint         st_refusals;
longint         st_min_refusals;
longint         st_pair_duplicates;
longint         st_caught_count;
longint         st_straddles;
longint         st_caught_duplicates;
longint         st_straddles_stored;
longint         st_copies_swapped;
longint         st_result_choices;
longint         st_notices_seen;
longint         st_notices_owed;
longint         st_notices_missing;
longint         st_log_entries;
longint         st_poll_rounds;
int             st_log_peak;
longint         st_budget_waits;
longint         st_reacks;
int             st_trace_port;
bit             st_trace_log;
bit             st_log_pressure;
bit             st_pop_single;

function automatic int st_real_seq(input int index, input int chunk);
  return (st_start[index] + chunk) & 16'hFFFF;
endfunction

function automatic int st_chunk_of(input int index, input int seq);
  return (seq - st_start[index]) & 16'hFFFF;
endfunction

function automatic int st_banks(input int index);
  return (st_children[index] < NUM_BANKS) ? st_children[index] : NUM_BANKS;
endfunction

function automatic bit st_holds(input int index, input int child, input int chunk);
  return st_held[index][child][chunk % 8] == chunk;
endfunction

function automatic void st_wake_at(input int id, input longint at);
  if (at <= cycle) st_ready_q[st_port[id/MAX_CHILDREN][id%MAX_CHILDREN]].push_back(id);
  else st_wake[at % WAKE_SLOTS].push_back(id);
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
// Children
// -----------------------------------------------------------------------------
// A host sets its loss timeout from the result times of its earlier chunks,
// as smoothed time plus four deviations, and adds up to half again so that
// the children of one chunk do not time out together. Karn's rule applies: a
// chunk sent more than once gives no sample.
function automatic int st_base_timeout(input int index, input int child);
  int rto;
  rto = (st_srtt[index][child] == 0) ? st_rto_first : st_srtt[index][child] + 4 * st_rttvar[index][child];
  if (rto < st_rto_min) rto = st_rto_min;
  if (rto > STRESS_RTO_MAX) rto = STRESS_RTO_MAX;
  return rto + $urandom_range(rto / 2);
endfunction

function automatic void st_sample_rtt(input int index, input int child, input int slot);
  int sample;
  int error;
  if (st_resent[index][child][slot] || st_first_send[index][child][slot] < 0) return;
  sample = cycle - st_first_send[index][child][slot];
  st_rtt_samples++;
  if (st_srtt[index][child] == 0) begin
    st_srtt[index][child]   = sample;
    st_rttvar[index][child] = sample / 2;
  end else begin
    error = (sample > st_srtt[index][child]) ? sample - st_srtt[index][child] : st_srtt[index][child] - sample;
    st_rttvar[index][child] = (3 * st_rttvar[index][child] + error) / 4;
    st_srtt[index][child]   = (7 * st_srtt[index][child] + sample) / 8;
  end
endfunction

function automatic void st_arm_retry(input int index, input int child, input int chunk);
  st_last_send[index][child][chunk % 8] = cycle;
  st_retry[cycle + st_timeout[index][child][chunk % 8]].push_back('{index * MAX_CHILDREN + child, chunk, cycle});
endfunction

// A lost copy still arms the loss timeout
function automatic bit st_transmit(kin_packet packet, input int index, input int child, input int chunk);
  st_arm_retry(index, child, chunk);
  if ($urandom_range(99) < st_loss_rate) begin
    st_lost_count++;
    return 1'b0;
  end
  send(packet);
  if (st_duplicate[index][child] == null && $urandom_range(99) < st_duplicate_rate) begin
    st_duplicate[index][child] = packet;
    st_copy_wait.push_back(packet);
  end
  return 1'b1;
endfunction

// A retransmission waits in its port's queue, and the loss timers of the
// earlier sends end. The timer starts again when the copy leaves.
function automatic void st_queue_resend(input int index, input int child, input int chunk);
  int slot;
  int port;
  slot = chunk % 8;
  if (st_holds(index, child, chunk) || st_chunk[index][slot] != chunk || st_queued[index][child][slot]) return;
  port = st_port[index][child];
  st_queued[index][child][slot]    = 1'b1;
  st_last_send[index][child][slot] = -1;
  st_resend_q[port].push_back((index * MAX_CHILDREN + child) * 65536 + chunk);
  if (st_resend_q[port].size() > st_resend_peak) st_resend_peak = st_resend_q[port].size();
endfunction

// Retransmission of a chunk the child has no result for. New packets of a
// chunk with a late error wait until its discard has ended.
function automatic bit st_retransmit(input int index, input int child, input int chunk);
  kin_packet again;
  int        slot;
  slot = chunk % 8;
  if (st_holds(index, child, chunk) || st_chunk[index][slot] != chunk) return 1'b0;
  if (st_hold[index][slot] > cycle) begin
    longint at;
    at = (st_hold[index][slot] == STRESS_NEVER) ? cycle + 32 : st_hold[index][slot];
    if (at - cycle >= WAKE_SLOTS) at = cycle + WAKE_SLOTS - 1;
    st_notice_due[index][child][slot] = at;
    st_resend_wake[at % WAKE_SLOTS].push_back((index * MAX_CHILDREN + child) * 65536 + chunk);
    return 1'b0;
  end
  again = st_sent[index][child][slot].copy();
  again.retransmission = 1'b1;
  st_resent[index][child][slot] = 1'b1;
  st_retransmit_count++;
  if (st_transmit(again, index, child, chunk)) begin
    st_resend_flight.push_back(again);
    st_resend_sent_at.push_back(cycle);
  end
  return 1'b1;
endfunction

// Retransmissions are paced by what the error log can take. Each one can
// be logged (a copy of a stored child is a duplicate), and the test reads
// about one entry every nine cycles, so no more than a few leave before the
// log has been read past their decisions. A copy whose header was never seen
// to leave its FIFO (a header beat dropped for want of credit) stops counting
// after a while, so that it cannot hold the others back for good.
function automatic bit st_resend_open();
  for (int i = 0; i < st_resend_flight.size(); i++) begin
    kin_packet copy;
    bit        aged;
    copy = st_resend_flight[i];
    aged = copy.header_exit < 0 && cycle - st_resend_sent_at[i] > STRESS_FLIGHT_AGE;
    if (aged || (copy.header_exit >= 0 && copy.header_exit + STRESS_DECIDE <= st_log_cycle)) begin
      if (aged) st_flight_aged++;
      st_resend_flight.delete(i);
      st_resend_sent_at.delete(i);
      i--;
    end
  end
  return !st_log_pressure && st_resend_flight.size() < STRESS_RESEND_FLIGHT;
endfunction

function automatic void st_send_resend(input int port);
  int code;
  int index;
  int child;
  int chunk;
  code  = st_resend_q[port].pop_front();
  index = code / 65536 / MAX_CHILDREN;
  child = code / 65536 % MAX_CHILDREN;
  chunk = code % 65536;
  st_queued[index][child][chunk % 8] = 1'b0;
  void'(st_retransmit(index, child, chunk));
endfunction

// Packets of a chunk whose headers have not yet been decided
function automatic int st_companions(input int g, input int seq);
  int count;
  count = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    foreach (drv[p].pending[0][i]) begin
      if (int'(drv[p].pending[0][i].hdr.group) == g && int'(drv[p].pending[0][i].hdr.seq) == seq) count++;
    end
    if (drv[p].active[0] != null && drv[p].active[0].header_exit < 0 && int'(drv[p].active[0].hdr.group) == g &&
        int'(drv[p].active[0].hdr.seq) == seq) begin
      count++;
    end
  end
  foreach (st_events[i]) begin
    if (!st_event_out[i] && st_events[i].header_exit < 0 && int'(st_events[i].hdr.group) == g &&
        int'(st_events[i].hdr.seq) == seq) begin
      count++;
    end
  end
  return count;
endfunction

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

  // The first child to reach a chunk draws its size. The chunk opens only
  // while the open chunks' bank 0 charges stay within the budget. This keeps
  // the pool and the result channels from saturating, because both then hold
  // results back past the hosts' loss timeout, and the retransmissions that
  // follow flood the error log.
  if (st_chunk[index][slot] != chunk) begin
    int beats;
    int cost;
    beats = ($urandom_range(99) < st_long_percent) ? $urandom_range(MAX_BEATS, 1) : $urandom_range(st_max_beats, 1);
    cost  = ((st_children[index] + NUM_BANKS - 1) / NUM_BANKS) * beats;
    if (st_open_slots != 0 && st_open_slots + cost > st_budget) begin
      st_budget_waits++;
      st_wake_at(id, cycle + STRESS_BUDGET_WAIT);
      return;
    end
    st_open[index][slot]      = 1'b1;
    st_open_cost[index][slot] = cost;
    st_results_sent[index][slot] = 0;
    for (int c = 0; c < MAX_CHILDREN; c++) st_result_sent[index][slot][c] = 1'b0;
    st_open_slots            += cost;
    st_chunk[index][slot]     = chunk;
    st_beats[index][slot]     = beats;
    st_count[index][slot]     = random_count(model.group[g].ctx.dtype, st_beats[index][slot]);
    st_faulty[index][slot]    = null;
    st_discarded[index][slot] = 1'b0;
    st_hold[index][slot]      = 0;
    st_result_failed[index][slot] = -1;
    st_chunk_refused[index][slot] = -1;
    for (int c = 0; c < MAX_CHILDREN; c++) begin
      st_straddle[index][slot][c]      = null;
      st_discard_taker[index][slot][c] = null;
      st_entry_taker[index][slot][c]   = null;
    end
    if (model.verbose) begin
      $display("stress: cycle %0d group %0d chunk %0d seq %0d: %0d beats from child %0d on port %0d", cycle, g,
               chunk, st_real_seq(index, chunk), st_beats[index][slot], child, st_port[index][child]);
    end
  end else if (st_hold[index][slot] > cycle) begin
    st_wake_at(id, (st_hold[index][slot] == STRESS_NEVER) ? cycle + 32 : st_hold[index][slot]);
    return;
  end

  packet = contribution(g, st_real_seq(index, chunk), child, st_count[index][slot]);
  packet.port = st_port[index][child];
  st_sent[index][child][slot]         = packet;
  st_notice_due[index][child][slot]   = 0;
  st_refused_exit[index][child][slot] = -1;
  st_timeout[index][child][slot]      = st_base_timeout(index, child);
  st_first_send[index][child][slot]   = cycle;
  st_resent[index][child][slot]       = 1'b0;
  st_queued[index][child][slot]       = 1'b0;
  st_next[index][child]++;
  st_sent_count++;

  // A late error may hit any child's packet, while the others land. Each
  // packet of the chunk decided during the discard is logged, so the fault is
  // left out while more than a few are on their way.
  late = st_faulty[index][slot] == null && $urandom_range(99) < st_late_rate;
  if (late && st_companions(g, st_real_seq(index, chunk)) > STRESS_LATE_COMPANIONS) begin
    st_late_skipped++;
    late = 1'b0;
  end
  if (late) begin
    kin_packet bad;
    bad = st_late_fault(packet);
    st_faulty[index][slot] = bad;
    st_hold[index][slot]   = STRESS_NEVER;
    st_faulty_wait.push_back(bad);
    st_late_count++;
    st_arm_retry(index, child, chunk);
    send(bad);
  end else begin
    void'(st_transmit(packet, index, child, chunk));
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

// An acknowledgement is decided after the packet that caused it (Events)
function automatic void st_acknowledge(input int index, input int child, input int seq, kin_packet cause);
  kin_packet ack;
  if ($urandom_range(99) < st_result_loss_rate) begin
    st_acks_lost++;
    return;
  end
  ack = acknowledgement(st_gid[index], seq, child);
  ack.port = st_port[index][child];
  send(ack);
  st_reply.push_back(ack);
  st_reply_cause.push_back(cause);
endfunction

// First payload word for the traces, which tells copies of one chunk apart
function automatic string st_first_word(kin_packet packet);
  if (packet.payload.size() == 0) return "";
  return $sformatf(", word %h", packet.payload[0][31:0]);
endfunction

// -----------------------------------------------------------------------------
// Hosts and parents, as each packet of the engine arrives
// -----------------------------------------------------------------------------
function automatic void st_host_out(kin_packet packet);
  int index;
  int chunk;
  int child;
  int slot;
  index = st_index[packet.hdr.group];
  if (int'(packet.hdr.group) == trace_group || packet.port == st_trace_port) begin
    $display("stress: cycle %0d out %s (beats %0d to %0d%s)", cycle, packet.describe(), packet.first_cycle,
             packet.last_cycle, st_first_word(packet));
  end
  if (index < 0) return;
  chunk = st_chunk_of(index, packet.hdr.seq);
  child = packet.hdr.child;
  slot  = chunk % 8;
  if (chunk >= st_chunks) return;

  case (packet.hdr.kind)
    KIND_RESULT: begin
      if (child >= st_children[index]) return;
      if (st_chunk[index][slot] == chunk && st_open[index][slot] && !st_result_sent[index][slot][child]) begin
        st_result_sent[index][slot][child] = 1'b1;
        if (++st_results_sent[index][slot] == st_children[index]) begin
          st_open[index][slot] = 1'b0;
          st_open_slots       -= st_open_cost[index][slot];
        end
      end
      if (st_last_served[index][packet.hdr.seq % ENTRIES_PER_GROUP] != chunk) begin
        st_last_served[index][packet.hdr.seq % ENTRIES_PER_GROUP] = chunk;
        st_served[index][packet.hdr.seq % ENTRIES_PER_GROUP]++;
      end
      if (st_holds(index, child, chunk)) begin
        st_replays_seen++;
      end else if (!st_lost[index][child][slot] && $urandom_range(99) < st_result_loss_rate) begin
        st_lost[index][child][slot] = 1'b1;
        st_results_lost++;
      end else begin
        if (st_lost[index][child][slot]) st_replays_seen++;
        st_sample_rtt(index, child, slot);
        st_held[index][child][slot] = chunk;
        st_lost[index][child][slot] = 1'b0;
        st_results[index][child]++;
        st_results_total++;
        if (model.verbose) begin
          $display("stress: cycle %0d group %0d chunk %0d result to child %0d", cycle, packet.hdr.group, chunk,
                   child);
        end
        st_acknowledge(index, child, packet.hdr.seq, packet);
        if (st_blocked[index][child] && st_next[index][child] - CHUNK_WINDOW == chunk) begin
          st_blocked[index][child] = 1'b0;
          st_ready_q[st_port[index][child]].push_back(index * MAX_CHILDREN + child);
        end
      end
    end

    // A refused child acknowledges again the later results it holds, and
    // sends again after a short delay, once per notice
    KIND_RETRY: begin
      longint due;
      if (child >= st_children[index] || st_holds(index, child, chunk)) return;
      for (int later = chunk + 1; later < chunk + CHUNK_WINDOW && later < st_chunks; later++) begin
        if (!st_holds(index, child, later)) continue;
        st_reacks++;
        st_acknowledge(index, child, st_real_seq(index, later), packet);
      end
      if (st_chunk[index][slot] != chunk || st_notice_due[index][child][slot] > cycle) return;
      due = cycle + $urandom_range(STRESS_NOTICE_MAX, STRESS_NOTICE_MIN);
      st_notice_due[index][child][slot] = due;
      st_resend_wake[due % WAKE_SLOTS].push_back((index * MAX_CHILDREN + child) * 65536 + chunk);
    end

    // The parent answers every partial it receives, and can lose, repeat or
    // corrupt its answer
    KIND_CONTRIB: begin
      stress_parent_t answer;
      if (st_root[index]) return;
      st_parent_count++;
      if ($urandom_range(99) < st_result_loss_rate) begin
        st_parent_lost++;
        return;
      end
      answer = '{index, int'(packet.hdr.seq), int'(packet.hdr.count), 1'b0, cycle + $urandom_range(300, 64)};
      answer.faulty = ($urandom_range(99) < st_late_rate);
      st_parent_wake[answer.due % WAKE_SLOTS].push_back(answer);
      if ($urandom_range(99) < st_duplicate_rate) begin
        answer.faulty = 1'b0;
        answer.due += $urandom_range(40);
        st_parent_wake[answer.due % WAKE_SLOTS].push_back(answer);
        st_parent_repeats++;
      end
    end
    default: ;
  endcase
endfunction

// -----------------------------------------------------------------------------
// Error log
// -----------------------------------------------------------------------------
// One pass over the log: every entry held when ERRLOG_STATUS was read is
// taken and popped. Entries logged during the pass stay for the next one.
task automatic stress_poll_round();
  logic [31:0] status;
  logic [31:0] interrupts;
  logic [15:0] addresses[$];
  logic [31:0] values[$];
  logic [3:0]  strobes[$];
  int          responses[$];
  longint      at;
  longint      read_at;
  int          held;
  at           = cycle;
  st_poll_at   = cycle;
  st_poll_step = "ERRLOG_STATUS read";
  host.read(host.REG_ERRLOG_STATUS, status);
  read_at = cycle;
  if (status[8]) begin
    kin_fail($sformatf("stress: the error log overflowed (status %h after %0d passes and %0d entries), so the engine's choices can no longer be followed",
                       status, st_poll_rounds, st_log_entries));
  end

  // The log's own overflow bit clears at the next pop, so the sticky
  // interrupt status is read as well
  st_poll_step = "IRQ_STATUS read";
  host.read(host.REG_IRQ_STATUS, interrupts);
  if (interrupts[2]) begin
    kin_fail($sformatf("stress: IRQ_STATUS shows an error lost to a full log (status %h after %0d passes and %0d entries), so the engine's choices can no longer be followed",
                       status, st_poll_rounds, st_log_entries));
  end
  held = status[4:0];
  st_log_pressure = held >= STRESS_LOG_PRESSURE;
  st_poll_rounds++;
  if (held > st_log_peak) st_log_peak = held;
  if (held != 0) begin
    addresses.delete();
    for (int i = 0; i < held; i++) begin
      addresses.push_back(host.REG_ERRLOG_ENTRY + 16'(8 * i));
      addresses.push_back(host.REG_ERRLOG_ENTRY + 16'(8 * i + 4));
    end
    st_poll_step = "ERRLOG_ENTRY reads";
    host.read_burst(addresses, values, responses);
    foreach (responses[i]) if (responses[i] != host.RESP_OKAY) kin_fail("stress: error log read refused");
    for (int i = 0; i < held; i++) begin
      stress_log_t entry;
      entry.reason = values[2*i][3:0];
      entry.port   = values[2*i][6:4];
      entry.child  = values[2*i][12:8];
      entry.group  = values[2*i][25:16];
      entry.seq    = values[2*i+1][15:0];
      entry.first  = st_log_cycle;
      entry.last   = read_at;
      st_log.push_back(entry);
      st_log_read[entry.port][entry.reason]++;
      st_log_entries++;
    end
    if (st_trace_log) begin
      for (int i = 0; i < held; i++) begin
        $display("stress: cycle %0d log %0d of %0d: %s port %0d child %0d group %0d seq %0d", cycle, i, held,
                 drop_name(values[2*i][3:0]), values[2*i][6:4], values[2*i][12:8], values[2*i][25:16],
                 values[2*i+1][15:0]);
      end
    end
    addresses.delete();
    values.delete();
    strobes.delete();
    st_poll_step = "ERRLOG_POP writes";
    if (st_pop_single) begin
      for (int i = 0; i < held; i++) host.write(host.REG_ERRLOG_POP, 32'd1);
    end else begin
      for (int i = 0; i < held; i++) begin
        addresses.push_back(host.REG_ERRLOG_POP);
        values.push_back(32'd1);
        strobes.push_back(4'hF);
      end
      host.write_burst(addresses, values, strobes, responses);
      foreach (responses[i]) if (responses[i] != host.RESP_OKAY) kin_fail("stress: ERRLOG_POP refused");
    end
    if (st_trace_log) begin
      logic [31:0] after;
      host.read(host.REG_ERRLOG_STATUS, after);
      $display("stress: cycle %0d log status %h before the pass at cycle %0d, %h after %0d pops", cycle, status,
               read_at, after, held);
    end
  end
  st_log_cycle = at;
  st_poll_step = "";
endtask

task automatic stress_poll_log();
  st_poll_busy = 1'b1;
  while (st_polling) stress_poll_round();
  st_poll_busy = 1'b0;
endtask

// Oldest entry of the reason that the packet can have caused
function automatic int st_find_log(kin_packet packet, input int reason);
  foreach (st_log[i]) begin
    if (st_log[i].reason == reason && st_log[i].port == packet.port && st_log[i].child == int'(packet.hdr.child) &&
        st_log[i].group == int'(packet.hdr.group) && st_log[i].seq == int'(packet.hdr.seq) &&
        st_log[i].last >= packet.first_cycle && st_log[i].first <= packet.header_exit + STRESS_DECIDE) begin
      return i;
    end
  end
  return -1;
endfunction

function automatic bit st_claim_log(kin_packet packet, input int reason);
  int at;
  at = st_find_log(packet, reason);
  if (at < 0) return 1'b0;
  st_log.delete(at);
  return 1'b1;
endfunction

// -----------------------------------------------------------------------------
// Outcomes the model cannot decide
// -----------------------------------------------------------------------------
// A contribution the model would admit
function automatic bit st_would_admit(kin_packet packet);
  kin_entry entry;
  int       g;
  g = packet.hdr.group;
  if (packet.hdr.kind != KIND_CONTRIB || st_index[g] < 0 || !model.group[g].valid) return 1'b0;
  if (model.format_check(packet) == DROP_MALFORMED) return 1'b0;
  if (model.group_check(packet.port, packet) != DROP_NONE) return 1'b0;
  entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  if (entry.seq != int'(packet.hdr.seq) || entry.state != ENTRY_COLLECT || entry.stored[packet.hdr.child]) return 1'b0;
  return entry.count == 0 || entry.count == int'(packet.hdr.count);
endfunction

// Every contribution of the entry's own sequence marks its child seen, and the
// seen bitmap filling releases the chunk four behind
function automatic void st_mark_seen(kin_packet packet);
  kin_entry entry;
  int       g;
  g     = packet.hdr.group;
  entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  if (entry.seq != int'(packet.hdr.seq) || entry.seen[packet.hdr.child]) return;
  entry.seen[packet.hdr.child] = 1'b1;
  if (model.all_set(entry.seen, model.group[g].ctx.children)) begin
    model.release_entry(g, (int'(packet.hdr.seq) - CHUNK_WINDOW) & 16'hFFFF);
  end
endfunction

function automatic kin_drop_e st_force(kin_packet packet, input kin_drop_e reason, input bit seen);
  model.packets_in[packet.port]++;
  model.count(packet.port, reason);
  if (seen) st_mark_seen(packet);
  return reason;
endfunction

// The engine's answer to a chunk charge must be one that the accounts allow.
// The model reads them with and without the frees and charges that may still
// be on their way, and a refusal where every reading fits, or an admission
// where none does, is reported.
function automatic void st_check_charge(kin_packet packet, input bit refused);
  int verdict;
  int g;
  g       = packet.hdr.group;
  verdict = model.decide_charge(g, packet.beats(), packet.first_cycle);
  if (refused && verdict == 1) st_mismatch(packet, "refused for space where every reading of the pool fits");
  if (!refused && verdict == 0) st_mismatch(packet, "charged where no reading of the pool fits");
endfunction

// A contribution stored by the engine, charging its chunk when it is the
// first. The charge and its claims follow the model's slot accounts.
function automatic void st_store(kin_packet packet, input kin_drop_e format);
  kin_entry entry;
  int       g;
  g     = packet.hdr.group;
  entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  if (entry.count == 0) begin
    st_check_charge(packet, 1'b0);
    model.charge_chunk(g, packet.beats(), 1, packet.first_cycle);
    foreach (model.claim_group[k]) if (model.claim_group[k] == g) model.claim_group[k] = -1;
    entry.count = packet.hdr.count;
  end
  if (format != DROP_NONE) model.discard(g, packet.hdr.seq);
  else model.admit(g, entry, packet);
endfunction

function automatic kin_drop_e st_admit(kin_packet packet);
  kin_drop_e format;
  format    = model.format_check(packet);
  model.now = packet.last_cycle;
  st_mark_seen(packet);
  st_store(packet, format);
  return st_force(packet, format, 1'b0);
endfunction

// A refusal for space, which owes the child a notice unless the half-free
// rule of the result channel could have stopped it. Notices of refusals
// shortly before take places that the model does not count as jobs.
function automatic kin_drop_e st_refuse(kin_packet packet);
  kin_entry entry;
  int       index;
  int       slot;
  bit       required;
  index = st_index[packet.hdr.group];
  slot  = st_chunk_of(index, packet.hdr.seq) % 8;
  entry = model.group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  st_refusals++;
  st_refused_exit[index][packet.hdr.child][slot] = packet.header_exit;
  if (entry.count == 0 && !(st_chunk_refused[index][slot] >= 0 &&
                            packet.header_exit <= st_chunk_refused[index][slot] + STRESS_PAIR_WINDOW)) begin
    st_check_charge(packet, 1'b1);
    model.now = packet.last_cycle;
    model.take_claims(packet.hdr.group, packet.beats(), packet.first_cycle);
  end
  st_chunk_refused[index][slot] = packet.header_exit;
  while (st_recent_refusals.size() != 0 && st_recent_refusals[0] + STRESS_NOTICE_SPAN < packet.first_cycle) begin
    void'(st_recent_refusals.pop_front());
  end
  required = model.jobs_at(VC_RESULT, packet.first_cycle) + st_recent_refusals.size() + STRESS_NOTICE_MARGIN <= 8;
  st_recent_refusals.push_back(packet.first_cycle);
  if (required) st_notices_owed++;
  st_notice_want.push_back('{int'(packet.hdr.child) % NUM_PORTS, int'(packet.hdr.group), int'(packet.hdr.seq),
                             int'(packet.hdr.child), required});
  st_match_notices();
  return st_force(packet, DROP_NO_SPACE, 1'b1);
endfunction

// A second copy of one child within three cycles of a refused first is a
// duplicate, which the model takes for an admission once the first is undone
function automatic bit st_pair_refused(kin_packet packet);
  int     index;
  longint refused;
  index   = st_index[packet.hdr.group];
  refused = st_refused_exit[index][packet.hdr.child][st_chunk_of(index, packet.hdr.seq) % 8];
  return refused >= 0 && packet.first_cycle <= refused + STRESS_PAIR_WINDOW;
endfunction

// A contribution decided before its chunk's late error was found is not
// stored once the discard ends, whether its last beat landed or it was stopped.
// The engine decides a header between its arrival and its exit from the FIFO,
// so a header that arrived before the faulty tail left the FIFO is taken as
// caught even when it left the FIFO later.
function automatic bit st_caught(kin_packet packet);
  int index;
  index = st_index[packet.hdr.group];
  if (!st_after_fault(packet)) return 1'b0;
  return packet.first_cycle <= st_faulty[index][st_chunk_of(index, packet.hdr.seq) % 8].tail_exit + STRESS_LANDING;
endfunction

// Another copy of a chunk whose late error the model has decided
function automatic bit st_after_fault(kin_packet packet);
  int        index;
  int        slot;
  kin_packet faulty;
  index  = st_index[packet.hdr.group];
  slot   = st_chunk_of(index, packet.hdr.seq) % 8;
  faulty = st_faulty[index][slot];
  if (faulty == null || !st_discarded[index][slot] || faulty == packet) return 1'b0;
  return st_chunk[index][slot] == st_chunk_of(index, packet.hdr.seq);
endfunction

// A caught copy whose header left its FIFO after the faulty tail may still
// have been decided after the discard and stored anew, which a later copy of
// its child logged as a duplicate shows. Until then the model holds it as
// doubtful, so that a result of the engine's that needs it stored admits it.
function automatic void st_doubt_caught(kin_packet packet);
  kin_entry entry;
  int       index;
  int       slot;
  index = st_index[packet.hdr.group];
  slot  = st_chunk_of(index, packet.hdr.seq) % 8;
  if (packet.header_exit <= st_faulty[index][slot].tail_exit + STRESS_LANDING) return;
  entry          = model.group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  packet.outcome = int'(DROP_NONE);
  entry.doubtful[packet.hdr.child].push_back(packet);
  st_straddle[index][slot][packet.hdr.child] = packet;
  st_straddles++;
endfunction

function automatic void st_forget_doubt(kin_packet packet);
  kin_entry entry;
  int       child;
  entry = model.group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  child = packet.hdr.child;
  for (int i = 0; i < entry.doubtful[child].size(); i++) begin
    if (entry.doubtful[child][i] == packet) begin
      entry.doubtful[child].delete(i);
      return;
    end
  end
endfunction

// A later copy of a child whose copy was taken as caught while it may have
// been stored anew. A duplicate in the log shows that it was stored, unless
// another copy of the same key, still undecided, may have logged it. That
// copy is then the duplicate, and this one is decided on the entry as the
// model holds it.
function automatic bit st_straddle_stored(kin_packet packet);
  kin_packet earlier;
  int        index;
  int        slot;
  index   = st_index[packet.hdr.group];
  slot    = st_chunk_of(index, packet.hdr.seq) % 8;
  earlier = st_straddle[index][slot][packet.hdr.child];
  if (earlier == null || earlier == packet) return 1'b0;
  st_straddle[index][slot][packet.hdr.child] = null;
  st_forget_doubt(earlier);
  if (earlier.hdr.seq != packet.hdr.seq || st_log_rival(packet)) return 1'b0;
  if (!st_claim_log(packet, DROP_DUPLICATE)) return 1'b0;
  st_store(earlier, DROP_NONE);
  st_entry_taker[index][slot][packet.hdr.child] = packet;
  st_straddles_stored++;
  return 1'b1;
endfunction

// The model decided the late error of a chunk. The children it had stored
// may still have been landing, and then were stopped and counted as
// discarded, or were decided during the discard, or after it and stored anew.
function automatic void st_late_error(kin_packet packet, kin_packet stored[$]);
  kin_entry entry;
  int       index;
  int       slot;
  int       g;
  g     = packet.hdr.group;
  index = st_index[g];
  slot  = st_chunk_of(index, packet.hdr.seq) % 8;
  if (st_faulty[index][slot] != packet) return;
  st_discarded[index][slot] = 1'b1;
  entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  foreach (stored[i]) begin
    if (st_claim_log(stored[i], DROP_DISCARD)) begin
      model.predicted[stored[i].port][DROP_NONE]--;
      model.predicted[stored[i].port][DROP_DISCARD]++;
    end else if (stored[i].header_exit > packet.tail_exit + STRESS_LANDING) begin
      if (entry.seq == int'(packet.hdr.seq) && entry.state == ENTRY_COLLECT && !entry.stored[stored[i].hdr.child]) begin
        st_store(stored[i], DROP_NONE);
      end
    end else if (stored[i].tail_exit + STRESS_LANDING >= packet.tail_exit) begin
      st_maybe_discard[stored[i].port]++;
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Log entries shared by two copies of one child
// -----------------------------------------------------------------------------
function automatic bit st_same_key(kin_packet first, kin_packet second);
  return first != null && second != null && first != second && first.port == second.port &&
         first.hdr.group == second.hdr.group && first.hdr.seq == second.hdr.seq && first.hdr.child == second.hdr.child;
endfunction

function automatic bit st_same_payload(kin_packet first, kin_packet second);
  if (first.payload.size() != second.payload.size()) return 1'b0;
  foreach (first.payload[b]) if (first.payload[b] != second.payload[b]) return 1'b0;
  return 1'b1;
endfunction

function automatic void st_move(kin_packet packet, input kin_drop_e from, input kin_drop_e to);
  model.predicted[packet.port][from]--;
  model.predicted[packet.port][to]++;
  packet.outcome = int'(to);
endfunction

// A repeat that the model counts as a duplicate of its stored child finds no
// entry in the log. The engine may have given the entry to another copy of
// the child, decided in another order than the model's.
//   Same port: the log holds one DISCARD or DUPLICATE for the key, and the
//   model gave it to the earlier copy. The engine gave it to the later one,
//   so the child was stored only from the copy after them, and this repeat
//   was admitted. The child stays stored with the same payload.
//   Other port: headers of two ports are decided in the order they reach the
//   lane, so the stored copy may have been decided second. Its own DUPLICATE
//   in the log shows it, and this repeat was admitted in its place.
function automatic bit st_swap_copies(kin_packet packet);
  kin_entry  entry;
  kin_packet stored;
  kin_packet taker;
  int        index;
  int        slot;
  int        child;
  int        g;
  g     = packet.hdr.group;
  index = st_index[g];
  if (index < 0 || !model.group[g].valid) return 1'b0;
  slot  = st_chunk_of(index, packet.hdr.seq) % 8;
  child = packet.hdr.child;
  entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  if (entry.seq != int'(packet.hdr.seq) || entry.state != ENTRY_COLLECT || !entry.stored[child]) return 1'b0;
  stored = entry.operand[child];
  if (stored == null || !st_same_payload(stored, packet)) return 1'b0;

  taker = st_entry_taker[index][slot][child];
  if (st_same_key(taker, packet)) begin
    st_entry_taker[index][slot][child] = null;
    st_move(packet, DROP_DUPLICATE, DROP_NONE);
  end else if (stored.port != packet.port && stored.header_exit >= 0 && packet.header_exit >= 0 &&
               packet.header_exit - stored.header_exit <= STRESS_DECIDE && st_claim_log(stored, DROP_DUPLICATE)) begin
    st_move(stored, DROP_NONE, DROP_DUPLICATE);
    st_move(packet, DROP_DUPLICATE, DROP_NONE);
    entry.operand[child] = packet;
  end else begin
    return 1'b0;
  end

  for (int i = 0; i < entry.repeats.size(); i++) begin
    if (entry.repeats[i] == packet) begin
      entry.repeats.delete(i);
      break;
    end
  end
  st_copies_swapped++;
  if (model.verbose) begin
    $display("stress: cycle %0d the log entry of %s went to another copy, so the engine admitted it", cycle,
             packet.describe());
  end
  return 1'b1;
endfunction

// A parent's result that the engine took while the model still counts a
// send-up or resend as reading the partial
function automatic kin_drop_e st_take_result(kin_packet packet);
  kin_entry  entry;
  kin_drop_e format;
  int        g;
  int        last;
  g      = packet.hdr.group;
  entry  = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  format = model.format_check(packet);
  st_result_choices++;
  if (format != DROP_NONE) begin
    model.free_entry(g, entry);
    entry.restart();
    st_result_failed[st_index[g]][st_chunk_of(st_index[g], packet.hdr.seq) % 8] = packet.tail_exit;
    return st_force(packet, format, 1'b0);
  end
  entry.result = packet.payload;
  last         = entry.result.size() - 1;
  entry.result[last] &= byte_mask(last_bytes(entry.count, model.group[g].ctx.dtype));
  entry.epoch  = model.group[g].ctx.epoch;
  entry.state  = ENTRY_FINAL;
  model.results_final++;
  model.multicast(g, entry);
  model.send_ack(g, entry);
  return st_force(packet, DROP_NONE, 1'b0);
endfunction

// Received packets not yet decided, whether handed over or still being sent
function automatic void st_in_flight(output kin_packet packets[$]);
  packets.delete();
  foreach (st_events[i]) if (!st_event_out[i]) packets.push_back(st_events[i]);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (drv[p].active[v] != null && drv[p].beat_index[v] != 0) packets.push_back(drv[p].active[v]);
    end
  end
endfunction

// Two headers whose decisions may have come in either order, because the
// engine decides a header between its arrival and its exit from the FIFO
function automatic bit st_header_near(kin_packet one, kin_packet other);
  longint one_exit;
  longint other_exit;
  one_exit   = (one.header_exit >= 0) ? one.header_exit : cycle;
  other_exit = (other.header_exit >= 0) ? other.header_exit : cycle;
  return other.first_cycle <= one_exit + STRESS_REORDER && one.first_cycle <= other_exit + STRESS_REORDER;
endfunction

function automatic bit st_chunk_rival(kin_packet other, kin_packet packet);
  return other != packet && (other.port != packet.port || other.vc != packet.vc) &&
         other.hdr.group == packet.hdr.group && other.hdr.seq == packet.hdr.seq &&
         (other.hdr.kind == KIND_CONTRIB || other.hdr.kind == KIND_RESULT) && st_header_near(other, packet);
endfunction

// The engine may find a partial busy that the model finds idle. A resend
// that the model holds as optional may have been queued, which only its
// packet shows later, and a retransmission or result from another stream
// decided first may have queued a resend or landed.
function automatic bit st_partial_contested(kin_packet packet, kin_entry entry);
  kin_packet flight[$];
  foreach (entry.jobs[j]) begin
    if ((entry.jobs[j].kind == JOB_SEND_UP || entry.jobs[j].kind == JOB_RESEND) && entry.jobs[j].pending != 0) begin
      return 1'b1;
    end
  end
  st_in_flight(flight);
  foreach (flight[i]) if (st_chunk_rival(flight[i], packet)) return 1'b1;
  return 1'b0;
endfunction

function automatic bit st_same_log_key(kin_packet one, kin_packet other);
  return one.port == other.port && one.hdr.group == other.hdr.group && one.hdr.seq == other.hdr.seq &&
         one.hdr.child == other.hdr.child;
endfunction

// A packet of the same port, group, sequence and child index, which the
// error log cannot tell apart, that arrived before the log entry the result
// would claim was read and is not yet decided
function automatic bit st_log_rival(kin_packet packet);
  kin_packet flight[$];
  int        at;
  longint    read;
  at = st_find_log(packet, DROP_DUPLICATE);
  if (at < 0) return 1'b0;
  read = st_log[at].last;
  st_in_flight(flight);
  foreach (flight[i]) begin
    if (flight[i] != packet && st_same_log_key(flight[i], packet) && flight[i].first_cycle <= read) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void st_mismatch(kin_packet packet, input string what);
  st_mismatches++;
  $display("stress: cycle %0d %s: %s (beats %0d to %0d, header out %0d)", cycle, what, packet.describe(),
           packet.first_cycle, packet.last_cycle, packet.header_exit);
endfunction

// -----------------------------------------------------------------------------
// Scoreboard
// -----------------------------------------------------------------------------
function automatic kin_drop_e st_decide(kin_packet packet);
  kin_drop_e outcome;
  kin_entry  entry;
  kin_packet stored[$];
  int        index;
  int        slot;
  int        g;
  g     = packet.hdr.group;
  index = st_index[g];

  // Contributions the engine may refuse, pair with a refused copy, or find
  // caught by a discard
  if (st_would_admit(packet)) begin
    slot  = st_chunk_of(index, packet.hdr.seq) % 8;
    entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
    if (st_claim_log(packet, DROP_NO_SPACE)) return st_refuse(packet);
    if (st_pair_refused(packet) && st_claim_log(packet, DROP_DUPLICATE)) begin
      st_pair_duplicates++;
      return st_force(packet, DROP_DUPLICATE, 1'b1);
    end
    if (st_claim_log(packet, DROP_DISCARD)) begin
      if (st_caught(packet)) st_discard_taker[index][slot][packet.hdr.child] = packet;
      st_caught_count++;
      return st_force(packet, DROP_DISCARD, 1'b1);
    end

    // At a non-root engine, a repeat decided while the parent's result landed
    // is a duplicate, and one decided before it is a replay
    if (st_result_failed[index][slot] >= 0) begin
      if (st_claim_log(packet, DROP_DUPLICATE)) return st_force(packet, DROP_DUPLICATE, 1'b1);
      if (packet.header_exit <= st_result_failed[index][slot] + STRESS_LANDING) begin
        return st_force(packet, DROP_REPLAY, 1'b1);
      end
    end

    // After a late error, a copy logged as a duplicate was decided before the
    // error was found, while its child was stored in the old chunk
    if (st_straddle_stored(packet)) return st_force(packet, DROP_DUPLICATE, 1'b1);
    if (st_after_fault(packet) && st_claim_log(packet, DROP_DUPLICATE)) begin
      st_caught_duplicates++;
      return st_force(packet, DROP_DUPLICATE, 1'b1);
    end
    if (st_caught(packet)) begin
      st_doubt_caught(packet);
      st_caught_count++;
      st_maybe_discard[packet.port]++;
      return st_force(packet, DROP_NONE, 1'b1);
    end
    for (int c = 0; c < model.group[g].ctx.children; c++) if (entry.stored[c]) stored.push_back(entry.operand[c]);
    outcome = st_admit(packet);
    if (outcome == DROP_NONE && st_after_fault(packet) && st_same_key(st_discard_taker[index][slot][packet.hdr.child],
                                                                       packet)) begin
      st_entry_taker[index][slot][packet.hdr.child] = st_discard_taker[index][slot][packet.hdr.child];
    end
    if (stored.size() != 0 || outcome != DROP_NONE) st_late_error(packet, stored);
    return outcome;
  end

  // A parent's result meeting a send-up or resend, or a second result while
  // the first lands. A logged duplicate of the result's key may belong to a
  // later result of the chunk, whose payload may differ, so the result takes
  // it only where the model's partial is busy, or where the engine's may
  // have been busy and no other packet of the key waits for its decision.
  if (packet.hdr.kind == KIND_RESULT && index >= 0 && model.group[g].valid && !st_root[index] &&
      model.group_check(packet.port, packet) == DROP_NONE) begin
    entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
    slot  = st_chunk_of(index, packet.hdr.seq) % 8;
    if (entry.seq == int'(packet.hdr.seq) &&
        ((entry.count == int'(packet.hdr.count) && (entry.state == ENTRY_PARTIAL || entry.state == ENTRY_FINAL)) ||
         st_result_failed[index][slot] >= 0)) begin
      if ((entry.state != ENTRY_PARTIAL || st_result_failed[index][slot] >= 0 ||
           model.partial_busy(entry, packet.first_cycle) ||
           (st_partial_contested(packet, entry) && !st_log_rival(packet))) &&
          st_claim_log(packet, DROP_DUPLICATE)) begin
        st_result_choices++;
        return st_force(packet, DROP_DUPLICATE, 1'b0);
      end
      if (entry.state == ENTRY_PARTIAL && entry.count == int'(packet.hdr.count) &&
          model.partial_busy(entry, packet.first_cycle)) begin
        return st_take_result(packet);
      end
    end
  end

  outcome = model.receive(packet.port, packet);
  if (packet.hdr.kind == KIND_RESULT && index >= 0 && (outcome == DROP_LENGTH || outcome == DROP_POISON)) begin
    st_result_failed[index][st_chunk_of(index, packet.hdr.seq) % 8] = packet.tail_exit;
  end

  // A copy of a chunk whose release may still have waited for its lane takes
  // the old entry's outcome when the log holds no STALE for it
  if (outcome == DROP_STALE && model.alt_reason(packet) >= 0) begin
    if (st_claim_log(packet, DROP_STALE)) begin
      model.close_alt(packet.alt, 1'b0);
      if (packet.answer != null && packet.answer.job != null) model.forget_job(packet.answer.job);
      return outcome;
    end
    model.close_alt(packet.alt, 1'b1);
    outcome = kin_drop_e'(packet.outcome);
    $display("stress: cycle %0d no STALE in the log, decided ahead of its release as %s: %s (beats %0d to %0d, header out %0d)",
             cycle, outcome.name(), packet.describe(), packet.first_cycle, packet.last_cycle, packet.header_exit);
  end

  // Every lookup drop the model predicts must be in the log. A repeat the
  // model counts as a duplicate may have been answered as a replay, and one
  // it replays may have been a duplicate while its chunk was in the tree.
  if (outcome >= DROP_UNKNOWN_GROUP && outcome <= DROP_UNEXPECTED) begin
    if (!st_claim_log(packet, outcome)) begin
      if (outcome == DROP_DUPLICATE && packet.hdr.kind == KIND_CONTRIB && st_swap_copies(packet)) begin
        return DROP_NONE;
      end
      if (outcome == DROP_DUPLICATE && packet.hdr.kind == KIND_CONTRIB) begin
        entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
        $display("stress: cycle %0d model DROP_DUPLICATE not in the error log, taken as a replay: %s (beats %0d to %0d, header out %0d)",
                 cycle, packet.describe(), packet.first_cycle, packet.last_cycle, packet.header_exit);
        if (entry.state == ENTRY_COLLECT && entry.seq == int'(packet.hdr.seq)) packet.header_exit = -1;
      end else begin
        st_mismatch(packet, $sformatf("model %s, not in the error log", outcome.name()));
      end
    end
  end else if (outcome == DROP_REPLAY) begin
    void'(st_claim_log(packet, DROP_DUPLICATE));
  end
  return outcome;
endfunction

// Notices are matched to refusals in either order, because a notice can leave
// before the refused packet's last beat has arrived
function automatic void st_match_notices();
  for (int i = 0; i < st_notice_got.size(); i++) begin
    kin_packet notice;
    notice = st_notice_got[i];
    foreach (st_notice_want[j]) begin
      if (st_notice_want[j].port == notice.port && st_notice_want[j].group == int'(notice.hdr.group) &&
          st_notice_want[j].seq == int'(notice.hdr.seq) && st_notice_want[j].child == int'(notice.hdr.child)) begin
        st_notice_want.delete(j);
        st_notice_got.delete(i);
        i--;
        break;
      end
    end
  end
endfunction

function automatic void st_check_notice(kin_packet notice);
  kin_context ctx;
  int         g;
  g   = notice.hdr.group;
  ctx = model.group[g].ctx;
  if (st_index[g] < 0 || !model.group[g].valid) kin_fail($sformatf("notice for a group not in use: %s", notice.describe()));
  if (notice.data.size() != 1 || notice.vc != VC_RESULT || notice.hdr.count != 0 ||
      notice.hdr.opcode != ctx.opcode || notice.hdr.dtype != ctx.dtype || notice.hdr.epoch != ctx.epoch ||
      notice.hdr.child >= ctx.children || notice.ext_port != ctx.child_port[notice.hdr.child] ||
      notice.port != int'(notice.hdr.child) % NUM_PORTS) begin
    kin_fail($sformatf("notice fields: %s", notice.describe()));
  end
  st_notices_seen++;
  st_notice_got.push_back(notice);
  st_match_notices();
endfunction

function automatic void stress_collect();
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (drv[p].done.size() != 0) begin
      kin_packet packet;
      kin_packet cause;
      packet = drv[p].done.pop_front();
      cause  = null;
      foreach (st_reply[i]) begin
        if (st_reply[i] == packet) begin
          cause = st_reply_cause[i];
          st_reply.delete(i);
          st_reply_cause.delete(i);
          break;
        end
      end
      st_events.push_back(packet);
      st_event_out.push_back(1'b0);
      st_event_delay.push_back(0);
      st_event_cause.push_back(cause);
    end
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    while (mon[p].received.size() != 0) begin
      kin_packet packet;
      packet = mon[p].received.pop_front();
      st_events.push_back(packet);
      st_event_out.push_back(1'b1);
      st_event_delay.push_back(0);
      st_event_cause.push_back(null);
      st_host_out(packet);
    end
  end
endfunction

// Events are taken in the order the engine met them: a received packet at its
// header's exit from the credit FIFO, where it is decided, and a transmitted
// packet at its first beat. The order of last beats, which the other tests
// use, lets a retransmission whose header came after a parent's result be
// decided before that result, and the engine then answers it differently.
// A received packet also waits until the log has been read past its decision,
// and every later event waits for it and for headers of packets still being
// sent.
//
// A sent packet that nothing expects is held for a few cycles (below). An
// acknowledgement that a child sent for such a packet can reach its decision
// within the hold, so it goes after the packet that caused it, which the
// model must see first to expect it.
//
// The hold ends as soon as a header decided meanwhile makes the model expect
// the packet. Kept to its full length, it would also hold back the replies,
// and a later packet from the same FIFO could then be decided ahead of them.
function automatic longint st_event_key(input int i);
  longint key;
  if (st_event_out[i]) begin
    if (st_event_delay[i] != 0 && model.is_expected(st_events[i])) return st_events[i].first_cycle;
    return st_events[i].first_cycle + st_event_delay[i];
  end
  key = (st_events[i].header_exit < 0) ? cycle : st_events[i].header_exit;
  if (st_event_cause[i] != null) begin
    foreach (st_events[j]) begin
      if (st_events[j] == st_event_cause[i]) return (st_event_key(j) < key) ? key : st_event_key(j) + 1;
    end
    st_event_cause[i] = null;
  end
  return key;
endfunction

// The replies to a packet that leaves the queue follow the usual order
function automatic void st_release_replies(kin_packet cause);
  foreach (st_event_cause[i]) if (st_event_cause[i] == cause) st_event_cause[i] = null;
  for (int i = 0; i < st_reply.size(); i++) begin
    if (st_reply_cause[i] == cause) begin
      st_reply.delete(i);
      st_reply_cause.delete(i);
      i--;
    end
  end
endfunction

function automatic void st_remove_event(input int i);
  st_events.delete(i);
  st_event_out.delete(i);
  st_event_delay.delete(i);
  st_event_cause.delete(i);
endfunction

// A retransmission to a partial entry is decided only once every upward
// packet of its chunk that began within JOB_TAIL cycles of its header has been
// checked, because the model takes an upward job not yet seen by then as
// queued at the header. Those packets are handed over ahead of it, up to the
// first one that nothing expects yet, which may be the resend it causes.
function automatic bit st_partial_copy(kin_packet packet);
  kin_entry entry;
  int       g;
  g = packet.hdr.group;
  if (packet.hdr.kind != KIND_CONTRIB || !model.group[g].valid) return 1'b0;
  entry = model.group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
  return entry.seq == int'(packet.hdr.seq) && entry.state == ENTRY_PARTIAL;
endfunction

function automatic bit st_is_upward(kin_packet out, kin_packet packet);
  return out.port == int'(packet.hdr.seq) % NUM_PORTS && out.vc == VC_CONTRIB && out.hdr.kind == KIND_CONTRIB &&
         out.hdr.group == packet.hdr.group && out.hdr.seq == packet.hdr.seq;
endfunction

function automatic bit st_upward_known(kin_packet packet);
  kin_packet part;
  longint    limit;
  limit = packet.header_exit + kin_model::JOB_TAIL;
  part  = mon[int'(packet.hdr.seq) % NUM_PORTS].assembling[VC_CONTRIB];
  if (cycle <= limit) return 1'b0;
  return part == null || part.first_cycle > limit || !st_is_upward(part, packet);
endfunction

function automatic bit st_hand_upward(kin_packet packet);
  foreach (st_events[i]) begin
    kin_packet out;
    out = st_events[i];
    if (!st_event_out[i] || !st_is_upward(out, packet)) continue;
    if (out.first_cycle > packet.header_exit + kin_model::JOB_TAIL || !model.is_expected(out)) return 1'b0;
    st_remove_event(i);
    st_release_replies(out);
    model.check_out(out);
    return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void stress_dispatch();
  longint sending;
  sending = STRESS_NEVER;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (drv[p].active[v] != null && drv[p].active[v].header_exit >= 0 && drv[p].active[v].header_exit < sending) begin
        sending = drv[p].active[v].header_exit;
      end
    end
  end
  while (st_events.size() != 0) begin
    kin_packet packet;
    kin_drop_e outcome;
    int        next;
    longint    key;
    bit        out;
    next = 0;
    key  = st_event_key(0);
    for (int i = 1; i < st_events.size(); i++) begin
      longint other;
      other = st_event_key(i);
      if (other < key || (other == key && !st_event_out[i] && st_event_out[next])) begin
        next = i;
        key  = other;
      end
    end
    packet = st_events[next];
    if (key > sending) break;
    if (!st_event_out[next] && (packet.tail_exit < 0 || packet.header_exit + STRESS_DECIDE > st_log_cycle)) begin
      if (cycle - packet.last_cycle > STRESS_STUCK) begin
        kin_fail($sformatf("stress: no decision for %0d cycles on %s", STRESS_STUCK, packet.describe()));
      end
      break;
    end
    if (!st_event_out[next] && st_partial_copy(packet)) begin
      if (!st_upward_known(packet)) break;
      if (st_hand_upward(packet)) continue;

      // An admission earlier in this pass leaves now at its own last beat
      model.now = cycle;
    end

    // A header can be decided before it leaves its FIFO, so a packet sent
    // that nothing expects yet waits once for the headers of the next cycles
    if (st_event_out[next] && packet.hdr.kind != KIND_RETRY && st_event_delay[next] == 0 &&
        !model.expected.exists(model.key_of(packet.port, packet.hdr.kind, packet.hdr.group, packet.hdr.seq,
                                            packet.hdr.child))) begin
      st_event_delay[next] = STRESS_CAUSE_WAIT;
      continue;
    end
    out = st_event_out[next];
    st_remove_event(next);
    if (out) begin
      st_release_replies(packet);
      if (packet.hdr.kind == KIND_RETRY) st_check_notice(packet);
      else model.check_out(packet);
      continue;
    end
    outcome = st_decide(packet);
    outcome_count[outcome]++;
    if (int'(packet.hdr.group) == trace_group || packet.port == st_trace_port) begin
      $display("stress: cycle %0d in  %s%s: %s (beats %0d to %0d, header out %0d%s)", cycle, packet.describe(),
               packet.retransmission ? " again" : "", outcome.name(), packet.first_cycle, packet.last_cycle,
               packet.header_exit, st_first_word(packet));
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Switch core and hosts, once per cycle
// -----------------------------------------------------------------------------
function automatic void stress_feed(input bit stop);
  stress_collect();
  stress_dispatch();

  // A late duplicate goes on a random port only once the original's header
  // has left its FIFO, so that the copy cannot be decided first. The other
  // children of a chunk with a late error send nothing new until the faulty
  // packet's last beat has left its FIFO and the discard has had time to end.
  // The specification gives no bound for a discard, and one had not ended 64
  // cycles after that beat, so the wait is 256 cycles.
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
    int        index;
    if (st_copy_wait[i].header_exit < 0) continue;
    index = st_index[st_copy_wait[i].hdr.group];
    copy = st_copy_wait[i].copy();
    copy.port = $urandom_range(NUM_PORTS - 1);
    copy.retransmission = 1'b1;
    st_duplicate[index][st_copy_wait[i].hdr.child] = null;
    st_duplicate_count++;
    send(copy);
    st_copy_wait.delete(i);
    i--;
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
    if (answer.faulty) begin
      result = st_late_fault(result);
      st_parent_late++;
    end
    result.port = $urandom_range(NUM_PORTS - 1);
    send(result);
  end

  // Retransmissions after a notice, and after the loss timeout
  while (st_resend_wake[cycle % WAKE_SLOTS].size() != 0) begin
    int code;
    int index;
    int child;
    int chunk;
    code  = st_resend_wake[cycle % WAKE_SLOTS].pop_front();
    index = code / 65536 / MAX_CHILDREN;
    child = code / 65536 % MAX_CHILDREN;
    chunk = code % 65536;
    if (st_notice_due[index][child][chunk % 8] != cycle) continue;
    st_notice_resends++;
    st_queue_resend(index, child, chunk);
  end

  // Loss timeouts, each of the child's last send of its chunk, doubling the
  // timeout of that chunk up to the bound
  begin
    longint due;
    while (st_retry.first(due) && due <= cycle) begin
      stress_retry_t timers[$];
      timers = st_retry[due];
      st_retry.delete(due);
      foreach (timers[i]) begin
        int index;
        int child;
        int slot;
        index = timers[i].id / MAX_CHILDREN;
        child = timers[i].id % MAX_CHILDREN;
        slot  = timers[i].chunk % 8;
        if (st_last_send[index][child][slot] != timers[i].armed) continue;
        if (st_holds(index, child, timers[i].chunk) || st_chunk[index][slot] != timers[i].chunk) continue;
        st_loss_timeouts++;
        if (st_timeout[index][child][slot] < STRESS_RTO_MAX) st_backoffs++;
        st_timeout[index][child][slot] = (2 * st_timeout[index][child][slot] > STRESS_RTO_MAX) ?
            STRESS_RTO_MAX : 2 * st_timeout[index][child][slot];
        if (st_timeout[index][child][slot] > st_timeout_peak) st_timeout_peak = st_timeout[index][child][slot];
        st_queue_resend(index, child, timers[i].chunk);
      end
    end
  end
  if (stop) return;

  // Each port takes first transmissions and retransmissions in turn, under
  // one limit of waiting packets, so that neither starves the other. No host
  // sends while the error log held several entries at its last pass.
  if (st_log_pressure) begin
    st_paced_cycles++;
    return;
  end
  for (int k = 0; k < NUM_PORTS; k++) begin
    int  p;
    int  tries;
    bit  resend;
    p     = (k + cycle) % NUM_PORTS;
    tries = st_ready_q[p].size();
    while (drv[p].pending[0].size() < 2) begin
      resend = st_resend_q[p].size() != 0 && (st_resend_turn[p] || tries == 0) && st_resend_open();
      if (resend) begin
        st_resend_turn[p] = 1'b0;
        st_send_resend(p);
      end else if (tries != 0) begin
        st_resend_turn[p] = 1'b1;
        tries--;
        st_try_send(st_ready_q[p].pop_front());
      end else begin
        break;
      end
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Checks at the end
// -----------------------------------------------------------------------------
// Replays of late retransmissions can still leave after the drain, so the
// transmit counters are read once the monitors have seen nothing for a while
localparam int TX_QUIET_CYCLES = 1000;

task automatic stress_drain(input int limit);
  longint start;
  longint total;
  longint last_total;
  int     quiet;
  start      = cycle;
  quiet      = 0;
  last_total = -1;
  while (!drivers_idle() || st_events.size() != 0 || model.expected_required != 0 || quiet < TX_QUIET_CYCLES) begin
    stress_feed(1'b1);
    @(negedge clk);
    total = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) total += mon[p].packets[v];
    end
    quiet      = (total == last_total) ? quiet + 1 : 0;
    last_total = total;
    if (cycle - start > limit) begin
      kin_fail($sformatf("stress: no drain in %0d cycles, %0d events waiting, missing:%s", limit, st_events.size(),
                         model.missing()));
    end
  end
endtask

// Problems at the end are all reported before the test fails
int st_problems;

function automatic void st_problem(input string what);
  st_problems++;
  $display("stress: check failed: %s", what);
endfunction

task automatic st_read_pool(input int bank, input int word, output logic [31:0] value);
  int response;
  host.read_response(host.REG_POOL + 16'(16 * bank + 4 * word), value, response);
  if (response != host.RESP_OKAY) begin
    st_problem($sformatf("pool register %0d of bank %0d answered %0d", word, bank, response));
    value = '0;
  end
endtask

// Every tracker entry of every group must serve several chunks, so that
// release and reuse are exercised throughout
task automatic stress_check_reuse();
  int     lowest;
  longint total;
  int     used;
  lowest = st_chunks;
  total  = 0;
  used   = 0;
  for (int i = 0; i < st_groups; i++) begin
    for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
      used++;
      total += st_served[i][e] - 1;
      if (st_served[i][e] - 1 < lowest) lowest = st_served[i][e] - 1;
    end
  end
  $display("stress: %0d tracker entries, each reused %0d times at least, %0.2f on average", used, lowest,
           real'(total) / used);
  if (lowest < STRESS_MIN_REUSE) begin
    st_problem($sformatf("stress: a tracker entry was reused %0d times, fewer than %0d", lowest, STRESS_MIN_REUSE));
  end
endtask

// Counters per port against the model and the error log. Duplicates and
// replays are compared as a sum, and so are accepted and discarded packets
// that were landing when their chunk was discarded.
task automatic stress_check_counters();
  logic [31:0] value;
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint total;
    logic [31:0] seen[NUM_DROP_REASONS];
    total = 0;
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      host.port_count(p, r, seen[r]);
      if (r != DROP_NO_CREDIT) total += seen[r];
    end
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      bit bad;
      case (r)
        DROP_NO_CREDIT: bad = seen[r] < drv[p].no_credit_beats ||
                              seen[r] > drv[p].no_credit_beats + drv[p].maybe_no_credit_beats;
        DROP_DUPLICATE: bad = seen[r] + seen[DROP_REPLAY] !=
                              model.predicted[p][DROP_DUPLICATE] + model.predicted[p][DROP_REPLAY];
        DROP_REPLAY:    bad = seen[r] > model.predicted[p][r] + model.maybe_replay[p];
        DROP_NONE:      bad = seen[r] + seen[DROP_DISCARD] !=
                              model.predicted[p][DROP_NONE] + model.predicted[p][DROP_DISCARD];
        DROP_DISCARD:   bad = seen[r] < model.predicted[p][r] || seen[r] > model.predicted[p][r] + st_maybe_discard[p];
        default:        bad = seen[r] != model.predicted[p][r];
      endcase
      if (r >= DROP_UNKNOWN_GROUP && r <= DROP_UNEXPECTED && r != DROP_DISCARD && seen[r] != st_log_read[p][r]) begin
        st_problem($sformatf("port %0d: PORT_COUNT[%s] = %0d, error log showed %0d", p, drop_name(r), seen[r],
                           st_log_read[p][r]));
      end
      if (bad) begin
        for (int q = 0; q < NUM_DROP_REASONS; q++) begin
          $display("port %0d %-14s engine %0d model %0d log %0d", p, drop_name(q), seen[q], model.predicted[p][q],
                   st_log_read[p][q]);
        end
        st_problem($sformatf("port %0d: PORT_COUNT[%s] = %0d, model %0d", p, drop_name(r), seen[r],
                           model.predicted[p][r]));
      end
    end
    if (total != model.packets_in[p]) begin
      st_problem($sformatf("port %0d: counters hold %0d packets, %0d were received", p, total, model.packets_in[p]));
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      host.read(host.REG_TX_PACKETS + 16'(8 * p + 4 * v), value);
      if (value != mon[p].packets[v]) begin
        st_problem($sformatf("TX_PACKETS[%0d][%0d] = %0d, monitor saw %0d", p, v, value, mon[p].packets[v]));
      end
    end
  end
  host.read(host.REG_RESULTS_FINAL, value);
  if (value != model.results_final) st_problem($sformatf("RESULTS_FINAL = %0d, model %0d", value, model.results_final));
endtask

// Every entry the log showed belongs to a packet, and every notice to a
// refusal. A notice the half-free rule could have stopped may be missing.
task automatic stress_check_log();
  foreach (st_log[i]) begin
    $display("stress: log entry %s port %0d child %0d group %0d seq %0d (read by cycle %0d) has no packet",
             drop_name(st_log[i].reason), st_log[i].port, st_log[i].child, st_log[i].group, st_log[i].seq,
             st_log[i].last);
  end
  if (st_log.size() != 0) st_problem($sformatf("stress: %0d error log entries the model did not predict", st_log.size()));
  if (st_mismatches != 0) st_problem($sformatf("stress: %0d predicted drops missing from the error log", st_mismatches));
  foreach (st_notice_got[i]) $display("stress: notice without a refusal: %s", st_notice_got[i].describe());
  if (st_notice_got.size() != 0) st_problem($sformatf("stress: %0d notices without a refusal", st_notice_got.size()));
  st_notices_missing = 0;
  foreach (st_notice_want[i]) begin
    if (!st_notice_want[i].required) continue;
    $display("stress: no notice to child %0d of group %0d seq %0d on port %0d", st_notice_want[i].child,
             st_notice_want[i].group, st_notice_want[i].seq, st_notice_want[i].port);
    st_notices_missing++;
  end
  if (st_notices_missing != 0) st_problem($sformatf("stress: %0d refusals got no notice", st_notices_missing));
endtask

// With traffic drained and no chunk holding a charge, the bank's charged and
// free slots make up the bank, and the charges are the model's
task automatic stress_check_pools();
  logic [31:0] avail;
  logic [31:0] unfilled;
  logic [31:0] free;
  logic [31:0] charged;
  bit          collecting;
  collecting = 1'b0;
  for (int i = 0; i < st_groups; i++) begin
    foreach (model.group[st_gid[i]].entry[e]) begin
      kin_entry entry;
      entry = model.group[st_gid[i]].entry[e];
      if (entry.state == ENTRY_COLLECT && entry.count != 0) collecting = 1'b1;
    end
  end
  if (collecting) st_problem("stress: a chunk still collects with a charge after every result was held");
  for (int k = 0; k < NUM_BANKS; k++) begin
    int want_charged;
    int want_unfilled;
    want_charged  = 0;
    want_unfilled = 0;
    for (int i = 0; i < st_groups; i++) begin
      if (k >= st_banks(i)) continue;
      want_charged += model.group[st_gid[i]].charged[k];
      if (st_reserve[i] > model.group[st_gid[i]].charged[k]) begin
        want_unfilled += st_reserve[i] - model.group[st_gid[i]].charged[k];
      end
    end
    st_read_pool(k, 0, avail);
    st_read_pool(k, 1, unfilled);
    st_read_pool(k, 2, free);
    st_read_pool(k, 3, charged);
    $display("stress: bank %0d available %0d unfilled %0d free %0d charged %0d, model charges %0d", k, avail, unfilled,
             free, charged, want_charged);
    if (avail + charged != BANK_SLOTS) begin
      st_problem($sformatf("bank %0d: POOL_AVAIL %0d plus POOL_CHARGED %0d is not %0d", k, avail, charged, BANK_SLOTS));
    end
    if (unfilled > avail) st_problem($sformatf("bank %0d: POOL_UNFILLED %0d above POOL_AVAIL %0d", k, unfilled, avail));
    if (free + charged != BANK_SLOTS) begin
      st_problem($sformatf("bank %0d: POOL_FREE %0d plus POOL_CHARGED %0d is not %0d at rest", k, free, charged,
                         BANK_SLOTS));
    end
    if (charged != want_charged) st_problem($sformatf("bank %0d: POOL_CHARGED %0d, model %0d", k, charged, want_charged));
    if (unfilled != want_unfilled) begin
      st_problem($sformatf("bank %0d: POOL_UNFILLED %0d, reservations leave %0d unfilled", k, unfilled, want_unfilled));
    end
  end
endtask

// Host and pool state when the traffic stops making progress
task automatic stress_report_stall();
  logic [31:0] value[4];
  int          shown;
  st_polling = 1'b0;
  repeat (2000) if (st_poll_busy) @(negedge clk);
  $display("stress: stalled at cycle %0d, log pressure %0d, %0d retransmissions unread, open budget %0d of %0d",
           cycle, st_log_pressure, st_resend_flight.size(), st_open_slots, st_budget);
  $display("stress: last pass over the error log started at cycle %0d, log read to cycle %0d%s", st_poll_at,
           st_log_cycle, st_poll_busy ? {", still waiting on its ", st_poll_step} : "");
  foreach (st_resend_flight[i]) begin
    $display("stress: unread retransmission sent at cycle %0d, header out %0d: %s", st_resend_sent_at[i],
             st_resend_flight[i].header_exit, st_resend_flight[i].describe());
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("stress: port %0d: %0d first and %0d retransmissions ready, %0d and %0d packets queued at the driver",
             p, st_ready_q[p].size(), st_resend_q[p].size(), drv[p].pending[0].size(), drv[p].pending[1].size());
    $display("stress: port %0d: credits %0d and %0d, beats in the credit FIFO %0d and %0d, last beat at cycle %0d%s",
             p, drv[p].credits[0], drv[p].credits[1], drv[p].fifo_in[0] - drv[p].fifo_out[0],
             drv[p].fifo_in[1] - drv[p].fifo_out[1], drv[p].last_beat_cycle,
             (drv[p].active[0] == null) ? "" : {", sending ", drv[p].active[0].describe()});
  end
  for (int k = 0; k < NUM_BANKS && !st_poll_busy; k++) begin
    for (int w = 0; w < 4; w++) st_read_pool(k, w, value[w]);
    $display("stress: bank %0d available %0d unfilled %0d free %0d charged %0d", k, value[0], value[1], value[2],
             value[3]);
  end
  shown = 0;
  for (int i = 0; i < st_groups && shown < 16; i++) begin
    for (int e = 0; e < ENTRIES_PER_GROUP && shown < 16; e++) begin
      string waiting;
      if (!st_open[i][e]) continue;
      waiting = "";
      for (int c = 0; c < st_children[i]; c++) begin
        if (st_holds(i, c, st_chunk[i][e])) continue;
        waiting = {waiting, $sformatf(" %0d(next %0d queued %0d timeout %0d)", c, st_next[i][c], st_queued[i][c][e],
                                      st_timeout[i][c][e])};
      end
      $display("stress: group %0d chunk %0d open, children without its result:%s", st_gid[i], st_chunk[i][e],
               waiting);
      shown++;
    end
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
  int     ready_min;
  int     credit_period_max;
  st_groups           = 48;
  st_chunks           = 40;
  st_loss_rate        = 1;
  st_result_loss_rate = 2;
  st_late_rate        = 2;
  st_duplicate_rate   = 2;
  st_header_rate      = 1;
  limit               = 60000;
  st_budget           = 256;
  st_min_refusals     = 0;
  st_rto_first        = STRESS_RTO_FIRST;
  st_rto_min          = STRESS_RTO_MIN;
  void'($value$plusargs("rto_first=%d", st_rto_first));
  void'($value$plusargs("rto_min=%d", st_rto_min));
  st_max_beats        = 8;
  st_long_percent     = 10;
  ready_min           = 70;
  credit_period_max   = 2;
  void'($value$plusargs("ready_min=%d", ready_min));
  void'($value$plusargs("credit_period_max=%d", credit_period_max));
  void'($value$plusargs("budget=%d", st_budget));
  void'($value$plusargs("min_refusals=%d", st_min_refusals));
  void'($value$plusargs("max_beats=%d", st_max_beats));
  void'($value$plusargs("long=%d", st_long_percent));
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
  st_trace_log  = $test$plusargs("trace_log");
  st_pop_single = $test$plusargs("pop_single");
  void'($value$plusargs("children=%d", forced_children));
  nonroot_every = 4;
  wide_percent  = 0;
  void'($value$plusargs("nonroot_every=%d", nonroot_every));
  void'($value$plusargs("wide=%d", wide_percent));
  if (nonroot_every < 1) kin_fail($sformatf("+nonroot_every=%0d out of range", nonroot_every));
  if (st_groups < 1 || st_groups > STRESS_MAX_GROUPS) kin_fail($sformatf("+groups=%0d out of range", st_groups));
  if (st_chunks < 1 || st_chunks > 65536 / 2) kin_fail($sformatf("+chunks=%0d out of range", st_chunks));
  if (forced_children > MAX_CHILDREN) kin_fail($sformatf("+children=%0d out of range", forced_children));
  if (st_max_beats < 1 || st_max_beats > MAX_BEATS) kin_fail($sformatf("+max_beats=%0d out of range", st_max_beats));

  reset_engine(8);
  enable_engine(STRESS_FAIR_NUM);
  model.replay_optional = 1'b1;

  // Random traffic conditions on every port
  for (int p = 0; p < NUM_PORTS; p++) begin
    drv[p].round_trip    = $urandom_range(30, 6);
    drv[p].idle_percent  = $urandom_range(10);
    mon[p].ready_mode    = 1;
    mon[p].ready_percent = $urandom_range(100, ready_min);
    mon[p].credit_period = $urandom_range(credit_period_max, 1);
    mon[p].round_trip    = $urandom_range(24, 4);
  end

  // Groups: every opcode and type, 1 to 32 children, one in nonroot_every not
  // root. The share of 32-child groups is drawn only when +wide is given, so
  // that the seeds without it keep their groups.
  for (int g = 0; g < NUM_GROUPS; g++) st_index[g] = -1;
  for (int g = 0; g < STRESS_SPARE; g++) pick.push_back(g);
  pick.shuffle();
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
    for (int c = 0; c < children; c++) begin
      st_port[i][c]      = $urandom_range(NUM_PORTS - 1);
      st_next[i][c]      = 0;
      st_blocked[i][c]   = 1'b0;
      st_results[i][c]   = 0;
      st_duplicate[i][c] = null;
      st_srtt[i][c]      = 0;
      st_rttvar[i][c]    = 0;
      for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
        st_held[i][c][e]         = -1;
        st_lost[i][c][e]         = 1'b0;
        st_last_send[i][c][e]    = 0;
        st_notice_due[i][c][e]   = 0;
        st_refused_exit[i][c][e] = -1;
        st_timeout[i][c][e]      = 0;
        st_first_send[i][c][e]   = -1;
        st_resent[i][c][e]       = 1'b0;
        st_queued[i][c][e]       = 1'b0;
      end
    end
    for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
      st_open[i][e]        = 1'b0;
      st_open_cost[i][e]   = 0;
      st_served[i][e]      = 0;
      st_last_served[i][e] = -1;
      st_chunk[i][e]     = -1;
      st_faulty[i][e]    = null;
      st_discarded[i][e] = 1'b0;
      for (int c = 0; c < MAX_CHILDREN; c++) begin
        st_straddle[i][e][c]      = null;
        st_discard_taker[i][e][c] = null;
        st_entry_taker[i][e][c]   = null;
      end
      st_hold[i][e]      = 0;
      st_result_failed[i][e] = -1;
      st_chunk_refused[i][e] = -1;
    end
  end
  foreach (st_ready_q[p]) st_ready_q[p].delete();
  foreach (st_wake[w]) st_wake[w].delete();
  foreach (st_resend_wake[w]) st_resend_wake[w].delete();
  foreach (st_resend_q[p]) st_resend_q[p].delete();
  foreach (st_resend_turn[p]) st_resend_turn[p] = 1'b0;
  st_resend_flight.delete();
  st_resend_sent_at.delete();
  st_flight_aged      = 0;
  foreach (st_parent_wake[w]) st_parent_wake[w].delete();
  st_retry.delete();
  st_copy_wait.delete();
  st_faulty_wait.delete();
  st_events.delete();
  st_event_out.delete();
  st_event_delay.delete();
  st_event_cause.delete();
  st_reply.delete();
  st_reply_cause.delete();
  st_log.delete();
  st_notice_want.delete();
  st_notice_got.delete();
  st_recent_refusals.delete();
  foreach (st_log_read[p, r]) st_log_read[p][r] = 0;
  foreach (st_maybe_discard[p]) st_maybe_discard[p] = 0;
  st_mismatches       = 0;
  st_sent_count       = 0;
  st_lost_count       = 0;
  st_results_lost     = 0;
  st_acks_lost        = 0;
  st_late_count       = 0;
  st_duplicate_count  = 0;
  st_header_count     = 0;
  st_retransmit_count = 0;
  st_notice_resends   = 0;
  st_loss_timeouts    = 0;
  st_backoffs         = 0;
  st_rtt_samples      = 0;
  st_paced_cycles     = 0;
  st_late_skipped     = 0;
  st_resend_peak      = 0;
  st_timeout_peak     = 0;
  st_parent_count     = 0;
  st_parent_lost      = 0;
  st_parent_repeats   = 0;
  st_parent_late      = 0;
  st_replays_seen     = 0;
  st_results_total    = 0;
  st_refusals         = 0;
  st_pair_duplicates  = 0;
  st_caught_count     = 0;
  st_straddles        = 0;
  st_caught_duplicates = 0;
  st_straddles_stored = 0;
  st_copies_swapped   = 0;
  st_result_choices   = 0;
  st_notices_seen     = 0;
  st_notices_owed     = 0;
  st_log_entries      = 0;
  st_poll_rounds      = 0;
  st_log_peak         = 0;
  st_budget_waits     = 0;
  st_log_pressure     = 1'b0;
  st_reacks           = 0;
  st_open_slots       = 0;

  // The scoreboard's own pass is replaced by the stress dispatch, which holds
  // each packet until the error log shows the engine's choice
  @(negedge clk);
  scoreboard_on = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (drv[p].done.size() != 0 || mon[p].received.size() != 0) kin_fail("stress: packets before the traffic");
  end
  st_log_cycle = cycle;
  st_poll_at   = cycle;
  st_poll_step = "";
  st_polling   = 1'b1;
  fork
    stress_poll_log();
  join_none

  // Traffic until every child holds every result. The run fails when no
  // child receives a new result for the progress limit.
  start = cycle;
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
    if (st_poll_busy && st_poll_step != "" && cycle - st_poll_at > STRESS_POLL_WAIT) begin
      stress_report_stall();
      kin_fail($sformatf("stress: the pass over the error log begun at cycle %0d has waited %0d cycles on its %s",
                         st_poll_at, cycle - st_poll_at, st_poll_step));
    end
    if (st_results_total != last_results) begin
      last_results  = st_results_total;
      last_progress = cycle;
    end else if (cycle - last_progress > limit) begin
      stress_report_stall();
      kin_fail($sformatf("stress: no result for %0d cycles, %0d of %0d held, %0d packets expected:%s", limit,
                         st_results_total, want_total, model.expected_required, model.missing()));
    end
  end
  stress_drain(200000);

  // Last pass over the log with the traffic stopped
  st_polling = 1'b0;
  while (st_poll_busy) @(negedge clk);
  stress_poll_round();
  st_log_cycle = cycle;
  stress_feed(1'b1);
  if (st_events.size() != 0) kin_fail($sformatf("stress: %0d packets undecided after the drain", st_events.size()));
  scoreboard_on = 1'b1;

  $display("stress: %0d groups, %0d chunks each, every tracker entry served %0d chunks, %0d cycles", st_groups,
           st_chunks, (st_chunks + ENTRIES_PER_GROUP - 1) / ENTRIES_PER_GROUP, cycle - start);
  $display("stress: %0d contributions, %0d lost, %0d late errors, %0d late duplicates, %0d header faults",
           st_sent_count, st_lost_count, st_late_count, st_duplicate_count, st_header_count);
  $display("stress: %0d retransmissions, %0d notices acted on, %0d loss timeouts, %0d of them doubling the timeout",
           st_retransmit_count, st_notice_resends, st_loss_timeouts, st_backoffs);
  begin
    longint srtt_total;
    int     srtt_count;
    srtt_total = 0;
    srtt_count = 0;
    for (int i = 0; i < st_groups; i++) begin
      for (int c = 0; c < st_children[i]; c++) begin
        if (st_srtt[i][c] == 0) continue;
        srtt_total += st_srtt[i][c];
        srtt_count++;
      end
    end
    $display("stress: %0d result time samples, mean smoothed result time %0d cycles, longest timeout %0d cycles",
             st_rtt_samples, (srtt_count == 0) ? 0 : srtt_total / srtt_count, st_timeout_peak);
  end
  $display("stress: %0d cycles with every host paced by the error log, at most %0d retransmissions waiting at a port",
           st_paced_cycles, st_resend_peak);
  $display("stress: %0d late errors left out while more than %0d packets of the chunk were on their way",
           st_late_skipped, STRESS_LATE_COMPANIONS);
  $display("stress: %0d retransmissions stopped counting against the pace with no header seen to leave its FIFO",
           st_flight_aged);
  $display("stress: %0d refusals for space, %0d notices owed, %0d notices seen", st_refusals, st_notices_owed,
           st_notices_seen);
  $display("stress: %0d duplicates of a refused copy, %0d contributions caught by a discard", st_pair_duplicates,
           st_caught_count);
  $display("stress: %0d copies arrived before a late error was found and left their FIFO after it, %0d of them stored anew",
           st_straddles, st_straddles_stored);
  $display("stress: %0d copies caught by a discard were duplicates in the old chunk", st_caught_duplicates);
  $display("stress: %0d log entries moved to the other copy of their child", st_copies_swapped);
  $display("stress: %0d results lost at a child, %0d acknowledgements lost, %0d repeated results received",
           st_results_lost, st_acks_lost, st_replays_seen);
  $display("stress: %0d acknowledgements sent again with a notice", st_reacks);
  $display("stress: %0d partials at the parent, %0d answers lost, %0d repeated, %0d corrupt, %0d taken as the engine chose",
           st_parent_count, st_parent_lost, st_parent_repeats, st_parent_late, st_result_choices);
  $display("stress: %0d error log entries read in %0d passes, at most %0d held at a pass, %0.1f per 1,000 cycles",
           st_log_entries, st_poll_rounds, st_log_peak, 1000.0 * st_log_entries / (cycle - start));
  $display("stress: chunk budget %0d slots of bank 0, %0d waits for it", st_budget, st_budget_waits);
  for (int r = 0; r < NUM_DROP_REASONS; r++) begin
    if (outcome_count[r] != 0) $display("stress: model outcome %-14s %0d", drop_name(r), outcome_count[r]);
  end
  st_problems = 0;
  if (st_refusals < st_min_refusals) begin
    st_problem($sformatf("stress: %0d chunk charges refused, fewer than %0d", st_refusals, st_min_refusals));
  end
  stress_check_reuse();
  stress_check_counters();
  stress_check_log();
  stress_check_pools();
  if (st_problems != 0) kin_fail($sformatf("stress: %0d checks failed at the end", st_problems));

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
