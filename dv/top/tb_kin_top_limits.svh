// =============================================================================
// tb_kin_top_limits.svh : result length, streaming, reset and install limits
// =============================================================================

// -----------------------------------------------------------------------------
// Window-rule traffic
// -----------------------------------------------------------------------------
// Each child sends chunk s as soon as it holds the result of s - 4, through a
// queue per port that keeps lim_depth first copies with the driver. The
// chunk count is drawn once per chunk, so every child of it sends the same.
localparam int LIMIT_GROUPS      = 64;
localparam int LIMIT_SETTLE      = 400000;
localparam int LIMIT_RETRY_DELAY = 48;
localparam int LIMIT_LOSS_CYCLES = 20000;

int     lim_group    [LIMIT_GROUPS];
int     lim_port     [LIMIT_GROUPS][MAX_CHILDREN];
int     lim_next     [LIMIT_GROUPS][MAX_CHILDREN];
bit     lim_queued   [LIMIT_GROUPS][MAX_CHILDREN];
int     lim_count    [LIMIT_GROUPS][ENTRIES_PER_GROUP];
int     lim_count_seq[LIMIT_GROUPS][ENTRIES_PER_GROUP];
int     lim_plan     [LIMIT_GROUPS][$];
int     lim_last     [LIMIT_GROUPS];
int     lim_queue    [NUM_PORTS][$];
int     lim_used;
int     lim_beats_min;
int     lim_beats_max;
int     lim_depth;
bit     lim_on;
bit     lim_stopping;
longint lim_sent;

function automatic void lim_clear(input int beats_min, input int beats_max, input int depth);
  lim_used      = 0;
  lim_beats_min = beats_min;
  lim_beats_max = beats_max;
  lim_depth     = depth;
  lim_on        = 1'b0;
  lim_stopping  = 1'b0;
  lim_sent      = 0;
  foreach (lim_queue[p]) lim_queue[p].delete();
  foreach (lim_plan[i]) lim_plan[i].delete();
endfunction

// Children of group g on ports first + c, or all on port first
function automatic void lim_add(input int g, input int first, input bit one_port);
  int i;
  i = lim_used;
  lim_used++;
  lim_group[i] = g;
  lim_last[i]  = -1;
  for (int c = 0; c < MAX_CHILDREN; c++) begin
    lim_port[i][c]   = one_port ? first : (first + c) % NUM_PORTS;
    lim_next[i][c]   = 0;
    lim_queued[i][c] = 1'b0;
  end
  for (int e = 0; e < ENTRIES_PER_GROUP; e++) lim_count_seq[i][e] = -1;
endfunction

function automatic int lim_children(input int i);
  return model.group[lim_group[i]].ctx.children;
endfunction

function automatic bit lim_open(input int i, input int c);
  int s;
  s = lim_next[i][c];
  if (lim_stopping && s > lim_last[i]) return 1'b0;
  if (s < CHUNK_WINDOW) return 1'b1;
  return held_seq[lim_group[i]][c][(s - CHUNK_WINDOW) % ENTRIES_PER_GROUP] == s - CHUNK_WINDOW;
endfunction

// A count planned for chunk s is taken before any drawn one
function automatic int lim_chunk_count(input int i, input int s);
  if (s < lim_plan[i].size()) return lim_plan[i][s];
  if (lim_count_seq[i][s % ENTRIES_PER_GROUP] != s) begin
    lim_count_seq[i][s % ENTRIES_PER_GROUP] = s;
    lim_count[i][s % ENTRIES_PER_GROUP] = random_count(model.group[lim_group[i]].ctx.dtype,
                                                       $urandom_range(lim_beats_max, lim_beats_min));
  end
  return lim_count[i][s % ENTRIES_PER_GROUP];
endfunction

// Retransmissions are not counted, so that refused copies retried without
// pause cannot hold back the first copies that would complete the chunks
// holding the pool
function automatic int lim_pending(input int p);
  int count;
  count = 0;
  for (int k = 0; k < drv[p].pending[VC_CONTRIB].size(); k++) begin
    if (!drv[p].pending[VC_CONTRIB][k].retransmission) count++;
  end
  return count;
endfunction

function automatic void lim_feed();
  for (int i = 0; i < lim_used; i++) begin
    for (int c = 0; c < lim_children(i); c++) begin
      if (lim_queued[i][c] || !lim_open(i, c)) continue;
      lim_queued[i][c] = 1'b1;
      lim_queue[lim_port[i][c]].push_back(i * MAX_CHILDREN + c);
    end
  end

  for (int p = 0; p < NUM_PORTS; p++) begin
    while (lim_pending(p) < lim_depth && lim_queue[p].size() != 0) begin
      int        id;
      int        i;
      int        c;
      int        s;
      kin_packet packet;
      id               = lim_queue[p].pop_front();
      i                = id / MAX_CHILDREN;
      c                = id % MAX_CHILDREN;
      s                = lim_next[i][c];
      lim_queued[i][c] = 1'b0;
      if (lim_stopping && s > lim_last[i]) continue;
      packet      = contribution(lim_group[i], s & 16'hFFFF, c, lim_chunk_count(i, s));
      packet.port = p;
      if (hosts_on) host_contribute(packet);
      else send(packet);
      lim_next[i][c]++;
      lim_sent++;
    end
  end
endfunction

task automatic lim_run();
  while (lim_on) begin
    lim_feed();
    @(negedge clk);
  end
endtask

function automatic bit lim_all_sent();
  for (int i = 0; i < lim_used; i++) begin
    for (int c = 0; c < lim_children(i); c++) if (lim_next[i][c] <= lim_last[i]) return 1'b0;
  end
  return 1'b1;
endfunction

// No group starts a chunk after this, every child still sends the chunks its
// group started, and every result is waited for
task automatic lim_finish();
  longint start;
  for (int i = 0; i < lim_used; i++) begin
    lim_last[i] = -1;
    for (int c = 0; c < lim_children(i); c++) if (lim_next[i][c] - 1 > lim_last[i]) lim_last[i] = lim_next[i][c] - 1;
  end
  lim_stopping = 1'b1;
  start        = cycle;
  while (!lim_all_sent()) begin
    @(negedge clk);
    if (cycle - start > LIMIT_SETTLE) kin_fail("window-rule traffic: started chunks not sent by every child");
  end
  lim_on = 1'b0;
  drain(LIMIT_SETTLE);
endtask

// -----------------------------------------------------------------------------
// Result packet length
// -----------------------------------------------------------------------------
// An idle engine, every transmit port ready with 64 credits per channel, one
// chunk at a time. A result packet of B payload beats must leave in B + 1
// cycles from its header to its last beat. The same is then measured for
// results among eight-child groups at full rate. That part is reported only
// unless +check_load makes a long packet fail as in the idle part.
localparam int LENGTH_LOAD_GROUPS = 16;
localparam int LENGTH_LOAD_CYCLES = 6000;

task automatic test_result_length();
  int     children_list[$] = '{1, 3, 8, 9, 16, 32};
  int     beats_list[$]    = '{1, 2, 8, 32};
  int     g;
  int     worst;
  string  worst_case;
  longint load_results;
  longint load_gap_sum;
  int     load_worst;
  int     load_full_worst;
  string  load_worst_packet;
  int     gap_x100;
  bit     check_load;
  check_load = $test$plusargs("check_load");
  for (int p = 0; p < NUM_PORTS; p++) begin
    mon[p].allotment  = '{64, 64};
    mon[p].ready_mode = 0;
  end
  start_engine();

  // One chunk at a time
  worst      = 0;
  worst_case = "none";
  g          = 0;
  foreach (children_list[n]) begin
    foreach (beats_list[b]) begin
      int children;
      int beats;
      int results;
      int longest;
      int case_gap;
      children = children_list[n];
      beats    = beats_list[b];
      install(g, root_context(children, OP_SUM, DT_FP32, 1, 0, 0), CST_OK);
      engine_in.delete();
      engine_out.delete();
      traffic_hooks = 1'b1;
      send_chunk(g, 0, random_count(DT_FP32, beats));
      drain();
      traffic_hooks = 1'b0;
      engine_in.delete();
      results  = 0;
      longest  = 0;
      case_gap = 0;
      while (engine_out.size() != 0) begin
        kin_packet packet;
        int        span;
        packet = engine_out.pop_front();
        if (packet.hdr.kind != KIND_RESULT) continue;
        results++;
        span = int'(packet.last_cycle - packet.first_cycle) + 1;
        if (packet.data.size() != beats + 1) kin_fail($sformatf("result of %0d beats for %0d payload beats: %s",
                                                                packet.data.size(), beats, packet.describe()));
        if (span > longest) longest = span;
        if (span - (beats + 1) > case_gap) case_gap = span - (beats + 1);
      end
      if (results != children) kin_fail($sformatf("%0d results for %0d children", results, children));
      $display("result length: %0d children, %0d payload beats: longest of %0d results %0d cycles, limit %0d",
               children, beats, results, longest, beats + 1);
      if (case_gap > worst) begin
        worst      = case_gap;
        worst_case = $sformatf("%0d children, %0d payload beats, %0d cycles", children, beats, longest);
      end
      retire_group(g);
      g++;
    end
  end

  // Eight-child groups at full rate, with acknowledging hosts
  lim_clear(1, MAX_BEATS, 2);
  hosts_start(LIMIT_RETRY_DELAY, LIMIT_LOSS_CYCLES);
  model.pool_margin = BANK_SLOTS;
  for (int i = 0; i < LENGTH_LOAD_GROUPS; i++) begin
    install(100 + i, root_context(8, $urandom_range(2), $urandom_range(5), 1, 0, 32), CST_OK);
    lim_add(100 + i, i, 1'b0);
  end
  engine_in.delete();
  engine_out.delete();
  traffic_hooks     = 1'b1;
  lim_on            = 1'b1;
  load_results      = 0;
  load_gap_sum      = 0;
  load_worst        = 0;
  load_full_worst   = 0;
  load_worst_packet = "none";
  tx_sample(1'b1);
  fork
    lim_run();
  join_none
  repeat (LENGTH_LOAD_CYCLES) begin
    @(negedge clk);
    engine_in.delete();
    while (engine_out.size() != 0) begin
      kin_packet packet;
      int        gap;
      packet = engine_out.pop_front();
      if (packet.hdr.kind != KIND_RESULT) continue;
      gap = int'(packet.last_cycle - packet.first_cycle) + 1 - packet.data.size();
      load_results++;
      load_gap_sum += gap;
      if (gap > load_worst) begin
        load_worst        = gap;
        load_worst_packet = length_packet_detail(packet);
      end
      if (packet.data.size() == MAX_BEATS + 1 && gap > load_full_worst) load_full_worst = gap;
    end
  end
  traffic_hooks = 1'b0;
  tx_sample(1'b0);
  engine_in.delete();
  engine_out.delete();
  lim_finish();
  check_counters(1'b1);

  gap_x100 = (load_results == 0) ? 0 : int'((load_gap_sum * 100) / load_results);
  $display("result length under load: %0d results in %0d cycles, %0d.%02d cycles above B + 1 on average, %0d at most, %0d at most for 33 beats",
           load_results, LENGTH_LOAD_CYCLES, gap_x100 / 100, gap_x100 % 100, load_worst, load_full_worst);
  if (check_load) $display("figure result_length_load_gap_cycles %0d (target 0 cycles above B + 1)", load_worst);
  else $display("figure result_length_load_gap_cycles %0d (reported only)", load_worst);
  $display("result length under load: worst packet %s", load_worst_packet);
  $display("result length: worst case %s", worst_case);
  $display("figure result_length_gap_cycles %0d (target 0 cycles above B + 1)", worst);
  if (load_results == 0) kin_fail("no result under load");
  if (worst > 0) kin_fail($sformatf("a result packet took %0d cycles above B + 1 (%s)", worst, worst_case));
  if (check_load && load_worst > 0) begin
    kin_fail($sformatf("a result packet under load took %0d cycles above B + 1: %s", load_worst, load_worst_packet));
  end
endtask

// -----------------------------------------------------------------------------
// Result packet length under load
// -----------------------------------------------------------------------------
// Four root groups of 8, 3, 16 and 32 children with random types, opcodes
// and ports run six chunks each through the window-rule traffic, with
// acknowledging hosts. Chunks 0 and 3 carry 32 payload beats. Every transmit
// port is ready in every cycle and returns each credit in the cycle after its
// beat, so no result round can wait on the switch. Every result packet must
// leave in B + 1 cycles from its header to its last beat.
localparam int LOAD_CHUNKS      = 6;
localparam int LOAD_GROUP_COUNT = 4;
localparam int LENGTH_GROUPS    = 8;
localparam int LENGTH_CHUNKS    = 16;
localparam int TX_HISTORY       = 4096;

int          load_children[LOAD_GROUP_COUNT] = '{8, 3, 16, 32};
int          load_index   [NUM_GROUPS];
int          load_groups;
int          load_chunks;
int          load_beats   [LENGTH_GROUPS][LENGTH_CHUNKS];
bit          load_collect_on;
longint      load_packets;
longint      load_long;
longint      load_shared;
int          load_shared_worst;
longint      load_long_inside;
int          load_gap_worst;
string       load_worst_case;
longint      load_chunk_packets[LENGTH_GROUPS][LENGTH_CHUNKS];
longint      load_chunk_long   [LENGTH_GROUPS][LENGTH_CHUNKS];
int          load_chunk_worst  [LENGTH_GROUPS][LENGTH_CHUNKS];
bit          load_first_copy   [string];

// Packets to the parent and the parent's answers
longint      up_packets;
longint      up_long;
longint      up_shared;
int          up_gap_worst;
string       up_worst_case;
int          up_copies[string];
int          up_acks  [string];
kin_packet   parent_answer[string];
int          parent_delay_max;
longint      parent_answers;
host_timer_t parent_q[$];

// Result rounds, gathered until every port of the round has sent its packet
typedef struct {
  int     group;
  int     seq;
  int     part;
  int     size;
  longint first;
  longint last;
  int     ports;
} load_round_t;

bit          round_on;
int          round_next;
load_round_t round_info   [int];
kin_packet   round_members[int][$];
int          round_open   [string];

// Beats taken from each transmit port by channel, at the cycle of the edge
// that takes them as the port monitors count it
bit          tx_sampling;
longint      tx_beat_cycle[NUM_PORTS][NUM_VCS][$];

always @(negedge clk) begin
  if (tx_sampling) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        while (tx_beat_cycle[p][v].size() != 0 && tx_beat_cycle[p][v][0] < cycle - TX_HISTORY) begin
          void'(tx_beat_cycle[p][v].pop_front());
        end
      end
      if (rst_n && link_ready[p] && tx_tvalid[p] && tx_tready[p]) tx_beat_cycle[p][tx_tuser[p].vc].push_back(cycle + 1);
    end
  end
end

function automatic void tx_sample(input bit on);
  foreach (tx_beat_cycle[p, v]) tx_beat_cycle[p][v].delete();
  tx_sampling = on;
endfunction

// Cycles of a result packet, from its header, with no beat of its own
// channel on its port, and the other channel's beats there
function automatic string length_packet_detail(kin_packet packet);
  int    beats;
  int    span;
  int    own;
  string idle;
  string other;
  beats = packet.data.size() - 1;
  span  = int'(packet.last_cycle - packet.first_cycle) + 1;
  idle  = "";
  other = "";
  own   = 0;
  for (longint at = packet.first_cycle; at <= packet.last_cycle; at++) begin
    bit taken;
    taken = 1'b0;
    foreach (tx_beat_cycle[packet.port][packet.vc][k]) if (tx_beat_cycle[packet.port][packet.vc][k] == at) taken = 1'b1;
    if (taken) own++;
    else idle = {idle, $sformatf(" %0d (after beat %0d)", at - packet.first_cycle, own - 1)};
    foreach (tx_beat_cycle[packet.port][1 - packet.vc][k]) begin
      if (tx_beat_cycle[packet.port][1 - packet.vc][k] == at) other = {other, $sformatf(" %0d", at - packet.first_cycle)};
    end
  end
  if (own != packet.data.size()) begin
    kin_fail($sformatf("%0d beats on vc %0d of port %0d from cycle %0d to %0d for a packet of %0d: %s", own, packet.vc,
                       packet.port, packet.first_cycle, packet.last_cycle, packet.data.size(), packet.describe()));
  end
  if (idle == "") idle = " none";
  if (other == "") other = " none";
  return $sformatf("group %0d chunk %0d child %0d port %0d vc %0d, B %0d, header at cycle %0d, %0d cycles, idle at%s, vc %0d beats at%s",
                   packet.hdr.group, packet.hdr.seq, packet.hdr.child, packet.port, packet.vc, beats,
                   packet.first_cycle, span, idle, 1 - packet.vc, other);
endfunction

function automatic void load_clear(input int groups, input int chunks);
  load_groups       = groups;
  load_chunks       = chunks;
  load_packets      = 0;
  load_long         = 0;
  load_shared       = 0;
  load_shared_worst = 0;
  load_long_inside  = 0;
  load_gap_worst    = 0;
  load_worst_case   = "none";
  load_first_copy.delete();
  foreach (load_chunk_packets[i, s]) begin
    load_chunk_packets[i][s] = 0;
    load_chunk_long[i][s]    = 0;
    load_chunk_worst[i][s]   = 0;
  end
  up_packets    = 0;
  up_long       = 0;
  up_shared     = 0;
  up_gap_worst  = 0;
  up_worst_case = "none";
  up_copies.delete();
  up_acks.delete();
  parent_answer.delete();
  parent_answers = 0;
  parent_q.delete();
  foreach (tx_beat_cycle[p, v]) tx_beat_cycle[p][v].delete();
  round_on   = 1'b0;
  round_next = 0;
  round_info.delete();
  round_members.delete();
  round_open.delete();
endfunction

// Beats of the other channel on the packet's port between its header and its
// last beat. The packet's own channel must carry exactly its beats there.
// Zero while the ports are not sampled.
function automatic int load_between(kin_packet packet);
  int own;
  int other;
  bit ends;
  if (!tx_sampling) return 0;
  if (packet.first_cycle < cycle - TX_HISTORY) kin_fail($sformatf("packet older than the beat history: %s",
                                                                  packet.describe()));
  own   = 0;
  other = 0;
  ends  = 1'b0;
  foreach (tx_beat_cycle[packet.port][packet.vc][k]) begin
    longint at;
    at = tx_beat_cycle[packet.port][packet.vc][k];
    if (at < packet.first_cycle || at > packet.last_cycle) continue;
    own++;
    if (at == packet.first_cycle || at == packet.last_cycle) ends = 1'b1;
  end
  foreach (tx_beat_cycle[packet.port][1 - packet.vc][k]) begin
    longint at;
    at = tx_beat_cycle[packet.port][1 - packet.vc][k];
    if (at >= packet.first_cycle && at <= packet.last_cycle) other++;
  end
  if (own != packet.data.size() || !ends) begin
    kin_fail($sformatf("%0d beats on vc %0d of port %0d from cycle %0d to %0d for a packet of %0d: %s", own, packet.vc,
                       packet.port, packet.first_cycle, packet.last_cycle, packet.data.size(), packet.describe()));
  end
  return other;
endfunction

// A result packet must take B + 1 cycles. The contribution-channel beats on
// its round are only counted and printed.
function automatic void load_take(kin_packet packet, input int round_beats);
  int i;
  int s;
  int beats;
  int span;
  int gap;
  int other;
  i = load_index[packet.hdr.group];
  s = packet.hdr.seq;
  if (i < 0 || s >= load_chunks) begin
    kin_fail($sformatf("result of no chunk the test started: %s", packet.describe()));
  end
  beats = load_beats[i][s];
  if (packet.data.size() != beats + 1) begin
    kin_fail($sformatf("result of %0d payload beats for %0d: %s", packet.data.size() - 1, beats, packet.describe()));
  end

  span = int'(packet.last_cycle - packet.first_cycle) + 1;
  other = load_between(packet);
  gap   = span - (beats + 1);
  load_packets++;
  load_chunk_packets[i][s]++;
  load_first_copy[host_key(packet.hdr.group, s, packet.hdr.child)] = 1'b1;
  if (round_beats > 0) load_shared++;
  if (round_beats > load_shared_worst) load_shared_worst = round_beats;
  if (gap <= 0) return;

  load_long++;
  if (other > 0) load_long_inside++;
  load_chunk_long[i][s]++;
  if (span > load_chunk_worst[i][s]) load_chunk_worst[i][s] = span;
  if (gap > load_gap_worst) begin
    load_gap_worst  = gap;
    load_worst_case = $sformatf("group %0d (%0d children) chunk %0d child %0d port %0d: %0d beats (%0d payload) in %0d cycles from cycle %0d",
                                packet.hdr.group, lim_children(i), s, packet.hdr.child, packet.port,
                                packet.data.size(), beats, span, packet.first_cycle);
    if (round_on) begin
      load_worst_case = {load_worst_case, $sformatf(", %0d beats of vc 0 and %0d idle cycles inside it on its port, %0d beats of vc 0 on its round",
                                                    other, span - packet.data.size() - other, round_beats)};
    end
  end
endfunction

// -----------------------------------------------------------------------------
// Result rounds
// -----------------------------------------------------------------------------
// The packets of one round carry the same chunk to children 8r to 8r + 7 and
// start within ROUND_SKEW cycles of each other, each on a port of its own. A
// round is judged when all its children have their packet, or ROUND_CLOSE
// cycles after its first header for a round that stays short (a resend).
localparam int ROUND_SKEW  = 32;
localparam int ROUND_CLOSE = 1024;

function automatic int round_children(input int g, input int part);
  int left;
  left = model.group[g].ctx.children - 8 * part;
  return left < 8 ? left : 8;
endfunction

// Contribution-channel beats on the round's ports from its first header to
// its last beat on its last port, each beat once
function automatic int round_between(input int id);
  int n;
  if (round_info[id].first < cycle - TX_HISTORY) begin
    kin_fail($sformatf("round of group %0d chunk %0d older than the beat history", round_info[id].group,
                       round_info[id].seq));
  end
  n = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (!round_info[id].ports[p]) continue;
    foreach (tx_beat_cycle[p][0][k]) begin
      if (tx_beat_cycle[p][0][k] >= round_info[id].first && tx_beat_cycle[p][0][k] <= round_info[id].last) n++;
    end
  end
  return n;
endfunction

function automatic void round_close(input int id);
  int    between;
  string key;
  between = round_between(id);
  foreach (round_members[id][k]) load_take(round_members[id][k], between);
  key = $sformatf("%0d/%0d/%0d", round_info[id].group, round_info[id].seq, round_info[id].part);
  if (round_open.exists(key) && round_open[key] == id) round_open.delete(key);
  round_info.delete(id);
  round_members.delete(id);
endfunction

function automatic void round_take(kin_packet packet);
  int    part;
  int    id;
  string key;
  part = packet.hdr.child / 8;
  key  = $sformatf("%0d/%0d/%0d", packet.hdr.group, packet.hdr.seq, part);

  // Join the open round, or start one
  if (round_open.exists(key)) begin
    id = round_open[key];
    if (packet.first_cycle > round_info[id].first + ROUND_SKEW || round_info[id].ports[packet.port]) begin
      round_close(id);
    end
  end
  if (!round_open.exists(key)) begin
    id = round_next++;
    round_open[key] = id;
    round_info[id]  = '{packet.hdr.group, packet.hdr.seq, part, round_children(packet.hdr.group, part),
                        packet.first_cycle, packet.last_cycle, 0};
  end
  round_members[id].push_back(packet);
  if (packet.first_cycle < round_info[id].first) round_info[id].first = packet.first_cycle;
  if (packet.last_cycle > round_info[id].last) round_info[id].last = packet.last_cycle;
  round_info[id].ports[packet.port] = 1'b1;
  if (round_members[id].size() == round_info[id].size) round_close(id);
endfunction

function automatic void round_close_due(input bit all);
  int due[$];
  foreach (round_info[id]) if (all || cycle > round_info[id].first + ROUND_CLOSE) due.push_back(id);
  foreach (due[k]) round_close(due[k]);
endfunction

// A partial is measured as a result is. The parent answers every copy with
// the same result, so the engine may take any of them.
function automatic void load_up(kin_packet packet);
  int    i;
  int    s;
  int    beats;
  int    span;
  int    other;
  int    gap;
  string key;
  i = load_index[packet.hdr.group];
  s = packet.hdr.seq;
  if (i < 0 || s >= load_chunks || model.group[packet.hdr.group].ctx.root) begin
    kin_fail($sformatf("packet to the parent of no chunk the test started: %s", packet.describe()));
  end
  key = $sformatf("%0d/%0d", packet.hdr.group, s);
  if (packet.hdr.kind == KIND_ACK) begin
    up_acks[key]++;
    return;
  end

  beats = load_beats[i][s];
  if (packet.data.size() != beats + 1) begin
    kin_fail($sformatf("partial of %0d payload beats for %0d: %s", packet.data.size() - 1, beats, packet.describe()));
  end
  span  = int'(packet.last_cycle - packet.first_cycle) + 1;
  other = load_between(packet);
  gap   = span - (beats + 1) - other;
  up_packets++;
  up_copies[key]++;
  if (other > 0) up_shared++;
  if (gap > 0) up_long++;
  if (gap > up_gap_worst) begin
    up_gap_worst  = gap;
    up_worst_case = $sformatf("group %0d (%0d children) chunk %0d port %0d: %0d beats (%0d payload) in %0d cycles from cycle %0d, %0d beats of vc 1 between",
                              packet.hdr.group, lim_children(i), s, packet.port, packet.data.size(), beats, span,
                              packet.first_cycle, other);
  end
  if (!parent_answer.exists(key)) parent_answer[key] = parent_result(packet.hdr.group, s, lim_chunk_count(i, s));
  parent_q.push_back('{parent_answer[key].copy(), packet.last_cycle + $urandom_range(parent_delay_max)});
endfunction

function automatic void load_sort(kin_packet packet);
  if (packet.hdr.kind == KIND_RESULT && round_on) round_take(packet);
  else if (packet.hdr.kind == KIND_RESULT) load_take(packet, 0);
  else if (packet.hdr.kind == KIND_CONTRIB || packet.hdr.kind == KIND_ACK) load_up(packet);
endfunction

function automatic void load_answer();
  for (int k = 0; k < parent_q.size(); k++) begin
    if (parent_q[k].due > cycle) continue;
    send(parent_q[k].packet);
    parent_answers++;
    parent_q.delete(k);
    k--;
  end
endfunction

task automatic load_collect();
  while (load_collect_on) begin
    @(negedge clk);
    engine_in.delete();
    engine_in_outcome.delete();
    while (engine_out.size() != 0) load_sort(engine_out.pop_front());
    if (round_on) round_close_due(1'b0);
    load_answer();
  end
endtask

function automatic void load_chunk_lines(input string label, input bit long_only);
  for (int i = 0; i < load_groups; i++) begin
    for (int s = 0; s < load_chunks; s++) begin
      if (long_only && load_chunk_long[i][s] == 0) continue;
      $display("%s: group %0d (%0d children) chunk %0d, %0d payload beats: %0d of %0d packets above B + 1, longest %0d cycles",
               label, lim_group[i], lim_children(i), s, load_beats[i][s], load_chunk_long[i][s],
               load_chunk_packets[i][s], load_chunk_long[i][s] == 0 ? load_beats[i][s] + 1 : load_chunk_worst[i][s]);
    end
  end
endfunction

task automatic load_ports();
  for (int p = 0; p < NUM_PORTS; p++) begin
    mon[p].allotment     = '{64, 64};
    mon[p].round_trip    = 0;
    mon[p].credit_period = 1;
    mon[p].ready_mode    = 0;
  end
endtask

task automatic test_result_length_load();
  int     groups[$];
  int     expected;
  longint start;
  load_ports();
  start_engine();

  // Groups, children on random ports
  for (int g = 0; g < NUM_GROUPS; g++) load_index[g] = -1;
  while (groups.size() < LOAD_GROUP_COUNT) begin
    int g;
    g = $urandom_range(NUM_GROUPS - 1);
    if (load_index[g] >= 0) continue;
    load_index[g] = groups.size();
    groups.push_back(g);
  end
  lim_clear(1, MAX_BEATS, 2);
  hosts_start(LIMIT_RETRY_DELAY, LIMIT_LOSS_CYCLES);
  model.pool_margin = BANK_SLOTS;
  load_clear(LOAD_GROUP_COUNT, LOAD_CHUNKS);
  expected          = 0;
  foreach (groups[i]) begin
    kin_context ctx;
    ctx = root_context(load_children[i], $urandom_range(2), $urandom_range(5), 1, 0, 32);
    for (int c = 0; c < MAX_CHILDREN; c++) ctx.child_port[c] = $urandom_range(63);
    install(groups[i], ctx, CST_OK);
    lim_add(groups[i], 0, 1'b0);
    for (int c = 0; c < MAX_CHILDREN; c++) lim_port[i][c] = $urandom_range(NUM_PORTS - 1);
    for (int s = 0; s < LOAD_CHUNKS; s++) begin
      int beats;
      beats                = (s == 0 || s == 3) ? MAX_BEATS : $urandom_range(MAX_BEATS, 1);
      lim_count_seq[i][s]  = s;
      lim_count[i][s]      = random_count(ctx.dtype, beats);
      load_beats[i][s]     = beats_of(lim_count[i][s], ctx.dtype);
    end
    lim_last[i] = LOAD_CHUNKS - 1;
    expected += load_children[i] * LOAD_CHUNKS;
    $display("result length under load: group %0d, %0d children, opcode %0d, dtype %0d", groups[i],
             load_children[i], ctx.opcode, ctx.dtype);
  end

  // Traffic
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  traffic_hooks   = 1'b1;
  load_collect_on = 1'b1;
  lim_stopping    = 1'b1;
  lim_on          = 1'b1;
  fork
    lim_run();
    load_collect();
  join_none
  start = cycle;
  while (!lim_all_sent()) begin
    @(negedge clk);
    if (cycle - start > LIMIT_SETTLE) kin_fail("result length under load: chunks not sent by every child");
  end
  lim_on = 1'b0;
  drain(LIMIT_SETTLE);
  load_collect_on = 1'b0;
  @(negedge clk);
  traffic_hooks = 1'b0;
  while (engine_out.size() != 0) load_sort(engine_out.pop_front());
  engine_in.delete();
  engine_in_outcome.delete();
  check_counters(1'b1);

  // Figures
  load_chunk_lines("result length under load", 1'b0);
  $display("result length under load: %0d result packets for %0d results in %0d cycles, worst %s", load_packets,
           expected, cycle - start, load_worst_case);
  $display("figure loaded_result_gap_cycles %0d (target 0 cycles above B + 1)", load_gap_worst);
  $display("figure loaded_result_long_packets %0d (target 0)", load_long);
  if (load_first_copy.num() != expected) begin
    kin_fail($sformatf("result length under load: %0d of %0d results seen", load_first_copy.num(), expected));
  end
  if (load_long != 0) begin
    kin_fail($sformatf("result length under load: %0d of %0d result packets above B + 1, worst %s", load_long,
                       load_packets, load_worst_case));
  end
endtask

// -----------------------------------------------------------------------------
// Result packet length among root and non-root groups
// -----------------------------------------------------------------------------
// Root and non-root groups of 1, 2, 9 and 32 children run 16 chunks each
// under the window rule with acknowledging hosts, on random ports. Chunk 0
// carries 32 payload beats and chunk 1 one beat, and the others are mostly one
// of the two. The testbench plays the parent of every non-root group and
// answers each copy of a partial up to 24 cycles after its last beat. Every
// transmit port is ready in every cycle with 64 credits per channel, each
// returned in the cycle after its beat.
//
// Every result packet must leave in B + 1 cycles from its own header to its
// last beat. The contribution-channel beats sent on the ports of its round
// while the round is open are counted and printed with a long packet, but
// they add nothing to the target. Partials are measured against their own
// port's result-channel beats and reported only, because the specification
// gives their length nowhere (+check_partials fails on them too).
// Acknowledgements up are counted, one for each chunk.
localparam int MIX_CHUNKS       = 16;
localparam int MIX_SIZES        = 4;
localparam int MIX_PARENT_DELAY = 24;

int mix_children[MIX_SIZES] = '{1, 2, 9, 32};

function automatic int mix_chunk_beats(input int s);
  int pick;
  if (s == 0) return MAX_BEATS;
  if (s == 1) return 1;
  pick = $urandom_range(9);
  if (pick < 4) return 1;
  if (pick < 8) return MAX_BEATS;
  return $urandom_range(MAX_BEATS - 1, 2);
endfunction

function automatic bit mix_all_held();
  for (int i = 0; i < load_groups; i++) begin
    for (int c = 0; c < lim_children(i); c++) begin
      for (int s = 0; s < load_chunks; s++) if (!host_received(lim_group[i], s, c)) return 1'b0;
    end
  end
  return 1'b1;
endfunction

task automatic test_result_length_mix();
  int     groups[$];
  int     expected;
  int     expected_up;
  int     acks_wrong;
  string  acks_case;
  longint start;
  bit     check_partials;
  check_partials = $test$plusargs("check_partials");
  load_ports();
  start_engine();

  // Root groups first, then non-root groups of the same sizes
  for (int g = 0; g < NUM_GROUPS; g++) load_index[g] = -1;
  while (groups.size() < 2 * MIX_SIZES) begin
    int g;
    g = $urandom_range(NUM_GROUPS - 1);
    if (load_index[g] >= 0) continue;
    load_index[g] = groups.size();
    groups.push_back(g);
  end
  lim_clear(1, MAX_BEATS, 4);
  hosts_start(LIMIT_RETRY_DELAY, LIMIT_LOSS_CYCLES);
  model.pool_margin = BANK_SLOTS;
  load_clear(2 * MIX_SIZES, MIX_CHUNKS);
  parent_delay_max = MIX_PARENT_DELAY;
  expected         = 0;
  expected_up      = 0;
  foreach (groups[i]) begin
    kin_context ctx;
    ctx = root_context(mix_children[i % MIX_SIZES], $urandom_range(2), $urandom_range(5), 1 + i, 0, 32);
    if (i >= MIX_SIZES) begin
      ctx.root         = 1'b0;
      ctx.parent_port  = $urandom_range(63);
      ctx.parent_child = $urandom_range(MAX_CHILDREN - 1);
      expected_up += MIX_CHUNKS;
    end
    for (int c = 0; c < MAX_CHILDREN; c++) ctx.child_port[c] = $urandom_range(63);
    install(groups[i], ctx, CST_OK);
    lim_add(groups[i], 0, 1'b0);
    for (int c = 0; c < MAX_CHILDREN; c++) lim_port[i][c] = $urandom_range(NUM_PORTS - 1);
    for (int s = 0; s < MIX_CHUNKS; s++) begin
      lim_plan[i].push_back(random_count(ctx.dtype, mix_chunk_beats(s)));
      load_beats[i][s] = beats_of(lim_plan[i][s], ctx.dtype);
    end
    lim_last[i] = MIX_CHUNKS - 1;
    expected += ctx.children * MIX_CHUNKS;
    $display("result length in a mix: group %0d, %0d children, root %0d, opcode %0d, dtype %0d", groups[i], ctx.children,
             ctx.root, ctx.opcode, ctx.dtype);
  end

  // Traffic, then every result at every child
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  tx_sampling     = 1'b1;
  round_on        = 1'b1;
  traffic_hooks   = 1'b1;
  load_collect_on = 1'b1;
  lim_stopping    = 1'b1;
  lim_on          = 1'b1;
  fork
    lim_run();
    load_collect();
  join_none
  start = cycle;
  while (!lim_all_sent() || !mix_all_held() || parent_q.size() != 0) begin
    @(negedge clk);
    if (cycle - start > LIMIT_SETTLE) kin_fail("result length in a mix: chunks not sent or results not received");
  end
  lim_on = 1'b0;
  drain(LIMIT_SETTLE);
  load_collect_on = 1'b0;
  @(negedge clk);
  traffic_hooks = 1'b0;
  while (engine_out.size() != 0) load_sort(engine_out.pop_front());
  round_close_due(1'b1);
  tx_sampling = 1'b0;
  engine_in.delete();
  engine_in_outcome.delete();
  check_counters(1'b1);

  // One acknowledgement up and at least one partial for every chunk
  acks_wrong = 0;
  acks_case  = "none";
  for (int i = MIX_SIZES; i < 2 * MIX_SIZES; i++) begin
    for (int s = 0; s < MIX_CHUNKS; s++) begin
      string key;
      int    acks;
      key  = $sformatf("%0d/%0d", groups[i], s);
      acks = up_acks.exists(key) ? up_acks[key] : 0;
      if (acks == 1 && up_copies.exists(key)) continue;
      if (acks_wrong == 0) begin
        acks_case = $sformatf("group %0d chunk %0d: %0d partials, %0d acknowledgements", groups[i], s,
                              up_copies.exists(key) ? up_copies[key] : 0, acks);
      end
      acks_wrong++;
    end
  end

  // Figures
  load_chunk_lines("result length in a mix", 1'b1);
  $display("result length in a mix: %0d result packets for %0d results in %0d cycles, %0d of them with vc 0 beats on their round, worst %s",
           load_packets, expected, cycle - start, load_shared, load_worst_case);
  $display("result length in a mix: %0d of %0d packets above B + 1 with vc 0 beats inside them on their port", load_long_inside,
           load_long);
  $display("result length in a mix: %0d partials for %0d chunks, %0d with vc 1 beats between, %0d answers from the parent, worst partial %s",
           up_packets, expected_up, up_shared, parent_answers, up_worst_case);
  $display("figure mixed_result_gap_cycles %0d (target 0 cycles above B + 1)", load_gap_worst);
  $display("figure mixed_result_long_packets %0d (target 0)", load_long);
  $display("figure mixed_round_vc0_beats %0d (reported only)", load_shared_worst);
  if (check_partials) $display("figure mixed_partial_gap_cycles %0d (target 0 cycles above B + 1 and the vc 1 beats between)", up_gap_worst);
  else $display("figure mixed_partial_gap_cycles %0d (reported only)", up_gap_worst);
  if (load_first_copy.num() != expected) begin
    kin_fail($sformatf("result length in a mix: %0d of %0d results seen", load_first_copy.num(), expected));
  end
  if (acks_wrong != 0) begin
    kin_fail($sformatf("result length in a mix: %0d chunks without one acknowledgement up and a partial, first %s",
                       acks_wrong, acks_case));
  end
  if (load_long != 0) begin
    kin_fail($sformatf("result length in a mix: %0d of %0d result packets above B + 1, worst %s", load_long,
                       load_packets, load_worst_case));
  end
  if (check_partials && up_long != 0) begin
    kin_fail($sformatf("result length in a mix: %0d of %0d partials above B + 1, worst %s", up_long, up_packets,
                       up_worst_case));
  end
endtask

// -----------------------------------------------------------------------------
// Three-beat streaming
// -----------------------------------------------------------------------------
// Every child of 24 eight-child groups sends on receive port 0, each
// contribution a header and two payload beats, back to back. Results leave on
// port c mod 8 with 32 credits. Port 0 must take one beat per cycle with no
// cycle in which the switch holds a beat without a credit. The reservation
// covers every chunk a group can hold, so nothing is refused for space.
localparam int STREAM_GROUPS = 24;
localparam int STREAM_WARMUP = 1000;
localparam int STREAM_CYCLES = 4000;

task automatic test_three_beat();
  int     window;
  longint beats;
  longint stalls;
  longint starved;
  int     rate_x100;
  window = STREAM_CYCLES;
  void'($value$plusargs("cycles=%d", window));
  if (window < 3000) kin_fail($sformatf("window of %0d cycles, at least 3,000 needed", window));
  start_engine();
  lim_clear(2, 2, 4);
  for (int i = 0; i < STREAM_GROUPS; i++) begin
    install(200 + i, root_context(8, $urandom_range(2), DT_FP32, 1, 0, 16), CST_OK);
    lim_add(200 + i, 0, 1'b1);
  end
  lim_on = 1'b1;
  fork
    lim_run();
  join_none
  repeat (STREAM_WARMUP) @(negedge clk);

  // Measured window
  beats   = drv[0].beats_sent[VC_CONTRIB];
  stalls  = drv[0].credit_stall_cycles;
  starved = 0;
  repeat (window) begin
    @(negedge clk);
    if (drv[0].idle()) starved++;
  end
  beats  = drv[0].beats_sent[VC_CONTRIB] - beats;
  stalls = drv[0].credit_stall_cycles - stalls;
  lim_finish();
  check_counters();

  rate_x100 = int'((beats * 100) / window);
  $display("three-beat stream: %0d beats taken on port 0 in %0d cycles, %0d credit-stall cycles, %0d cycles with nothing to send",
           beats, window, stalls, starved);
  $display("figure three_beat_beats_per_cycle %0d.%02d (target 1.00)", rate_x100 / 100, rate_x100 % 100);
  $display("figure three_beat_credit_stall_cycles %0d (target 0)", stalls);
  if (starved != 0 && stalls == 0) begin
    kin_fail($sformatf("port 0 had nothing to send in %0d cycles, waiting for results", starved));
  end
  if (beats < window || stalls != 0) begin
    kin_fail($sformatf("port 0 took %0d.%02d beats per cycle with %0d credit-stall cycles, target 1.00 and none",
                       rate_x100 / 100, rate_x100 % 100, stalls));
  end
endtask

// -----------------------------------------------------------------------------
// Three-beat streaming from the start of traffic
// -----------------------------------------------------------------------------
// The traffic of test_three_beat, measured over 3,000 cycles after only 500
// cycles of traffic. Children keep the window and send no acknowledgements.
// Credit-stall cycles are also reported for each 500-cycle part of the window.
// +reserve, +order and +round_trip set the groups' reservation, the order of
// the children on the port and the switch core's credit round trip.
localparam int STREAM_START_WARMUP = 500;
localparam int STREAM_START_CYCLES = 3000;
localparam int STREAM_PART_CYCLES  = 500;

task automatic test_three_beat_stream();
  int     warmup;
  int     window;
  longint beats;
  longint stalls;
  longint starved;
  longint part_start;
  longint first_stall;
  int     rate_x1000;
  int     reserve;
  int     order;
  int     round_trip;
  longint fifo_most;
  string  parts;
  warmup  = STREAM_START_WARMUP;
  window  = STREAM_START_CYCLES;
  reserve = 16;
  order   = 0;
  void'($value$plusargs("warmup=%d", warmup));
  void'($value$plusargs("cycles=%d", window));
  void'($value$plusargs("reserve=%d", reserve));
  void'($value$plusargs("order=%d", order));
  if (window < 3000) kin_fail($sformatf("window of %0d cycles, at least 3,000 needed", window));
  start_engine();
  if ($value$plusargs("round_trip=%d", round_trip)) drv[0].round_trip = round_trip;
  lim_clear(2, 2, 0);
  for (int i = 0; i < STREAM_GROUPS; i++) begin
    install(200 + i, root_context(8, $urandom_range(2), DT_FP32, 1, 0, reserve), CST_OK);
    lim_add(200 + i, 0, 1'b1);
  end

  // Order of the first chunks on the port, which later chunks keep. Order 0
  // sends the children of one group in a row, 1 one child of every group in
  // a row, and 2 a random order.
  lim_feed();
  if (order == 1) begin
    lim_queue[0].delete();
    for (int c = 0; c < MAX_CHILDREN; c++) begin
      for (int i = 0; i < STREAM_GROUPS; i++) lim_queue[0].push_back(i * MAX_CHILDREN + c);
    end
  end
  if (order == 2) lim_queue[0].shuffle();
  lim_depth = 4;
  $display("three-beat stream: reserve %0d, order %0d, credit round trip %0d cycles", reserve, order,
           drv[0].round_trip);
  lim_on = 1'b1;
  fork
    lim_run();
  join_none
  repeat (warmup) @(negedge clk);

  // Measured window
  beats       = drv[0].beats_sent[VC_CONTRIB];
  stalls      = drv[0].credit_stall_cycles;
  starved     = 0;
  part_start  = stalls;
  first_stall = -1;
  fifo_most   = 0;
  parts       = "";
  for (int k = 1; k <= window; k++) begin
    @(negedge clk);
    if (drv[0].idle()) starved++;
    if (drv[0].fifo_in[VC_CONTRIB] - drv[0].fifo_out[VC_CONTRIB] > fifo_most) begin
      fifo_most = drv[0].fifo_in[VC_CONTRIB] - drv[0].fifo_out[VC_CONTRIB];
    end
    if (first_stall < 0 && drv[0].credit_stall_cycles != stalls) first_stall = warmup + k;
    if (k % STREAM_PART_CYCLES == 0 || k == window) begin
      parts      = {parts, $sformatf(" %0d", drv[0].credit_stall_cycles - part_start)};
      part_start = drv[0].credit_stall_cycles;
    end
  end
  beats  = drv[0].beats_sent[VC_CONTRIB] - beats;
  stalls = drv[0].credit_stall_cycles - stalls;
  lim_finish();
  check_counters();

  rate_x1000 = int'((beats * 1000) / window);
  $display("three-beat stream: %0d beats taken on port 0 in %0d cycles after %0d cycles of traffic, %0d credit-stall cycles, %0d cycles with nothing to send",
           beats, window, warmup, stalls, starved);
  $display("three-beat stream: credit-stall cycles per %0d cycles of the window:%s, first at traffic cycle %0d",
           STREAM_PART_CYCLES, parts, first_stall);
  $display("three-beat stream: %0d.%03d beats per cycle, at most %0d beats in the contribution FIFO of port 0",
           rate_x1000 / 1000, rate_x1000 % 1000, fifo_most);
  $display("figure three_beat_stream_beats_per_cycle %0d.%02d (target 1.00)", rate_x1000 / 1000,
           (rate_x1000 % 1000) / 10);
  $display("figure three_beat_stream_credit_stall_cycles %0d (target 0)", stalls);
  if (starved != 0 && stalls == 0) begin
    kin_fail($sformatf("three-beat stream: port 0 had nothing to send in %0d cycles, waiting for results", starved));
  end
  if (beats < window || stalls != 0) begin
    kin_fail($sformatf("three-beat stream: port 0 took %0d.%02d beats per cycle with %0d credit-stall cycles, target 1.00 and none",
                       rate_x1000 / 1000, (rate_x1000 % 1000) / 10, stalls));
  end
endtask

// -----------------------------------------------------------------------------
// Ready outputs in reset
// -----------------------------------------------------------------------------
// With the links up, i_rst_n falls at the edge at which every port's driver
// starts a header, and stays low for four cycles. In every one of them, the
// first included, every ready output, link-ready and o_tx_tvalid must be low.
// The first round has the transmit side idle, the later ones fall at a
// growing delay into a 32-beat multicast.
localparam int RESET_LOW_CYCLES = 4;

task automatic reset_watch(input int round, inout int faults);
  for (int i = 0; i < RESET_LOW_CYCLES; i++) begin
    @(negedge clk);
    if (rst_n !== 1'b0) kin_fail($sformatf("reset round %0d: i_rst_n high in reset cycle %0d", round, i));
    if (i == 0 && rx_tvalid !== '1) begin
      kin_fail($sformatf("reset round %0d: no beat offered on ports %b in the first reset cycle", round, ~rx_tvalid));
    end
    if (rx_tready !== '0 || link_ready !== '0 || tx_tvalid !== '0 || awready !== 1'b0 || wready !== 1'b0 ||
        arready !== 1'b0) begin
      faults++;
      $display("reset round %0d, reset cycle %0d: o_rx_tready %b o_link_ready %b o_tx_tvalid %b awready %b wready %b arready %b, beats taken %b",
               round, i, rx_tready, link_ready, tx_tvalid, awready, wready, arready, rx_tvalid & rx_tready);
    end
  end
endtask

task automatic test_reset_readies();
  int delays[$] = '{-1, 0, 3, 8, 16};
  int g;
  int faults;
  g      = 12;
  faults = 0;
  start_engine();
  foreach (delays[round]) begin
    install(g, root_context(8, OP_SUM, DT_FP32, 1 + round, 0, 32), CST_OK);
    if (delays[round] >= 0) begin
      longint start;
      send_chunk(g, 0, random_count(DT_FP32, MAX_BEATS));
      start = cycle;
      do begin
        @(negedge clk);
        if (cycle - start > 2000) kin_fail($sformatf("reset round %0d: no result beat within 2,000 cycles", round));
      end while (tx_tvalid == '0);
      repeat (delays[round]) @(negedge clk);
    end else begin
      @(negedge clk);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!drv[p].idle()) kin_fail($sformatf("reset round %0d: receive port %0d still busy", round, p));
    end

    // A header on every port, driven at the edge at which reset falls
    for (int p = 0; p < NUM_PORTS; p++) send(contribution(g, 1, p, random_count(DT_FP32, 4)));
    @(posedge clk);
    scoreboard_on = 1'b0;
    fork
      reset_engine(RESET_LOW_CYCLES);
      reset_watch(round, faults);
    join
    scoreboard_on = 1'b1;

    // The engine works after the reset
    for (int p = 0; p < NUM_PORTS; p++) begin
      drv[p].clear_counts();
      mon[p].clear_counts();
    end
    enable_engine(8);
    install(g, root_context(8, OP_MAX, DT_BF16, 1 + round, 0, 32), CST_OK);
    send_chunk(g, 0, random_count(DT_BF16, $urandom_range(MAX_BEATS, 1)));
    drain();
    check_counters();
    retire_group(g);
  end
  $display("figure reset_ready_faults %0d (target 0)", faults);
  if (faults != 0) kin_fail($sformatf("ready, link-ready or o_tx_tvalid high in %0d reset cycles", faults));
endtask

// -----------------------------------------------------------------------------
// One-cycle reset
// -----------------------------------------------------------------------------
// i_rst_n low for exactly one rising edge, with every assertion of the design
// on: from links up and idle, after a drained run, and with traffic in flight
// both ways. Each is followed by ENABLE, installs and a full traffic run.
localparam int ONE_CYCLE_GROUPS = 8;
localparam int ONE_CYCLE_CHUNKS = 8;

task automatic one_cycle_traffic(input int epoch, input bit settle);
  for (int i = 0; i < ONE_CYCLE_GROUPS; i++) begin
    install(300 + i, root_context(8, $urandom_range(2), $urandom_range(5), epoch, 0, 32), CST_OK);
  end
  for (int s = 0; s < ONE_CYCLE_CHUNKS; s++) begin
    if (s >= CHUNK_WINDOW) for (int i = 0; i < ONE_CYCLE_GROUPS; i++) wait_held(300 + i, s - CHUNK_WINDOW);
    for (int i = 0; i < ONE_CYCLE_GROUPS; i++) begin
      send_chunk(300 + i, s, random_count(model.group[300 + i].ctx.dtype, $urandom_range(MAX_BEATS, 1)));
    end
  end
  if (!settle) return;
  drain();
  check_counters();
  check_pools_model();
  for (int i = 0; i < ONE_CYCLE_GROUPS; i++) retire_group(300 + i);
endtask

task automatic test_reset_one_cycle();
  start_engine();
  for (int round = 0; round < 3; round++) begin
    case (round)
      0: @(posedge clk);
      1: begin
        one_cycle_traffic(1, 1'b1);
        @(posedge clk);
      end
      default: begin
        one_cycle_traffic(2, 1'b0);
        repeat (60) @(posedge clk);
        if (rx_tvalid == '0 && tx_tvalid == '0) $display("one-cycle reset: no beat on the wire at the reset");
      end
    endcase
    scoreboard_on = 1'b0;
    reset_engine(1);
    scoreboard_on = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      drv[p].clear_counts();
      mon[p].clear_counts();
    end
    enable_engine(8);
    one_cycle_traffic(3 + round, 1'b1);
    $display("one-cycle reset: round %0d, traffic after the reset drained and checked", round);
  end
endtask

// -----------------------------------------------------------------------------
// Install under traffic
// -----------------------------------------------------------------------------
// 64 eight-child groups with reserve 0, installed one after another while the
// groups installed before them run chunks of 1 to 32 beats at full rate on
// every port with acknowledging hosts. A reserve of 0 always fits, so no
// install may end with NO_SPACE. A refused install is repeated, so that the
// traffic goes on and every refusal is counted. The second run first installs
// an eight-child group that never sends, whose reservation leaves 128 slots of
// every bank to the traffic, so that charges keep the pool close to full.
localparam int INSTALL_GROUPS  = 64;
localparam int INSTALL_GAP     = 200;
localparam int INSTALL_TRIES   = 16;
localparam int INSTALL_BLOCKER = 1000;
localparam int INSTALL_SHARED  = 128;

task automatic install_run(input string name, input int shared, output int refusals);
  int          refused_groups[$];
  string       groups;
  longint      packets_refused;
  logic [31:0] value;
  hosts_start(LIMIT_RETRY_DELAY, LIMIT_LOSS_CYCLES);
  model.pool_margin = BANK_SLOTS;
  if (shared < BANK_SLOTS) begin
    install(INSTALL_BLOCKER, root_context(8, OP_SUM, DT_FP32, 1, 0, BANK_SLOTS - shared), CST_OK);
  end
  lim_clear(1, MAX_BEATS, 2);
  lim_on = 1'b1;
  fork
    lim_run();
  join_none
  refusals = 0;
  for (int k = 0; k < INSTALL_GROUPS; k++) begin
    int         g;
    int         status;
    int         tries;
    int         expected;
    kin_context ctx;
    g     = 400 + k;
    ctx   = root_context(8, $urandom_range(2), $urandom_range(5), 1, 0, 0);
    tries = 0;
    do begin
      model_flight();
      expected = model.install_start(g, ctx);
      host.install(g, ctx, status);
      model_flight();
      expected = model.install_end(g, ctx, expected, status);
      if (expected != int'(CST_OK)) kin_fail($sformatf("model refused the install of group %0d with %0d", g, expected));
      tries++;
      if (status == CST_NO_SPACE) begin
        refusals++;
        $display("%s: group %0d (install %0d) refused with NO_SPACE at cycle %0d, try %0d, %0d contributions sent",
                 name, g, k, cycle, tries, lim_sent);
        for (int b = 0; b < NUM_BANKS; b++) begin
          int avail;
          int unfilled;
          int free_slots;
          int charged;
          host.pool(b, avail, unfilled, free_slots, charged);
          $display("%s: bank %0d POOL_AVAIL %0d POOL_UNFILLED %0d POOL_FREE %0d POOL_CHARGED %0d", name, b, avail,
                   unfilled, free_slots, charged);
        end
      end
    end while (status == CST_NO_SPACE && tries < INSTALL_TRIES);
    if (status != CST_OK) kin_fail($sformatf("install of group %0d ended with status %0d after %0d tries", g, status,
                                             tries));
    if (tries > 1) refused_groups.push_back(g);
    lim_add(g, k, 1'b0);
    repeat (INSTALL_GAP) @(negedge clk);
  end
  repeat (2000) @(negedge clk);
  lim_finish();
  check_counters(1'b1);

  packets_refused = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    host.port_count(p, DROP_NO_SPACE, value);
    packets_refused += value;
  end
  groups = "";
  foreach (refused_groups[i]) groups = {groups, $sformatf(" %0d", refused_groups[i])};
  if (groups == "") groups = " none";
  $display("%s: %0d installs, %0d contributions sent, %0d packets refused for space, %0d installs refused with NO_SPACE, groups refused:%s",
           name, INSTALL_GROUPS, lim_sent, packets_refused, refusals, groups);
endtask

task automatic test_install_traffic();
  int open_refusals;
  int full_refusals;
  start_engine();
  install_run("install traffic", BANK_SLOTS, open_refusals);
  restart_engine();
  install_run("install traffic, pool near full", INSTALL_SHARED, full_refusals);
  $display("figure install_no_space %0d (target 0)", open_refusals + full_refusals);
  if (open_refusals + full_refusals != 0) begin
    kin_fail($sformatf("installs with reserve 0 ended with NO_SPACE %0d times, %0d with the pool near full",
                       open_refusals + full_refusals, full_refusals));
  end
endtask
