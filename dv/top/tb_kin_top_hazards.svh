// =============================================================================
// tb_kin_top_hazards.svh : result, acknowledgement and resend hazards
// =============================================================================

// -----------------------------------------------------------------------------
// Windowed children and a prompt parent
// -----------------------------------------------------------------------------
// Every child sends chunk s through the hosts once it holds result s - 4, and
// the hosts acknowledge each result on receipt. At a non-root group the parent
// answers the first copy of each partial between hz_parent_min and
// hz_parent_max cycles after its last beat.
localparam int HZ_GROUPS = 18;

int          hz_groups;
int          hz_id[HZ_GROUPS];
int          hz_start[HZ_GROUPS];
int          hz_count[HZ_GROUPS][$];
int          hz_next[HZ_GROUPS][MAX_CHILDREN];
int          hz_index[int];
int          hz_chunks;
int          hz_parent_min;
int          hz_parent_max;
int          hz_copies[string];
int          hz_results[string];
int          hz_acks_up[string];
bit          hz_answered[string];
host_timer_t hz_parent_q[$];

function automatic int hz_seq(input int i, input int n);
  return (hz_start[i] + n) & 16'hFFFF;
endfunction

function automatic string hz_chunk_key(input int g, input int seq);
  return $sformatf("%0d/%0d", g, seq);
endfunction

// Installs the groups of one run and clears its state
task automatic hz_install(input int first, input int groups, input int chunks, input int min_children,
                          input int max_children, input bit root, input int reserve, input int min_beats,
                          input int max_beats);
  hz_groups = groups;
  hz_chunks = chunks;
  hz_index.delete();
  hz_copies.delete();
  hz_results.delete();
  hz_acks_up.delete();
  hz_answered.delete();
  hz_parent_q.delete();
  for (int i = 0; i < groups; i++) begin
    kin_context ctx;
    int         dtype;
    dtype       = (i % 2 == 0) ? DT_FP32 : DT_INT32;
    hz_id[i]    = first + i;
    hz_start[i] = $urandom_range(65535);
    ctx         = root_context($urandom_range(max_children, min_children), OP_SUM, dtype, 1 + i, hz_start[i],
                               reserve);
    if (!root) begin
      ctx.root         = 1'b0;
      ctx.parent_port  = 50;
      ctx.parent_child = i % MAX_CHILDREN;
    end
    install(hz_id[i], ctx, CST_OK);
    hz_index[hz_id[i]] = i;
    hz_count[i].delete();
    for (int n = 0; n < chunks; n++) hz_count[i].push_back(random_count(dtype, $urandom_range(max_beats, min_beats)));
    for (int c = 0; c < MAX_CHILDREN; c++) hz_next[i][c] = 0;
  end
endtask

// Copies sent by the children, results and acknowledgements sent by the
// engine, and the parent's answers to the partials
function automatic void hz_watch();
  while (engine_in.size() != 0) begin
    kin_packet packet;
    packet = engine_in.pop_front();
    void'(engine_in_outcome.pop_front());
    if (packet.hdr.kind == KIND_CONTRIB) hz_copies[host_key(packet.hdr.group, packet.hdr.seq, packet.hdr.child)]++;
  end
  while (engine_out.size() != 0) begin
    kin_packet packet;
    int        g;
    string     key;
    packet = engine_out.pop_front();
    g      = packet.hdr.group;
    key    = hz_chunk_key(g, packet.hdr.seq);
    if (packet.hdr.kind == KIND_RESULT) hz_results[host_key(g, packet.hdr.seq, packet.hdr.child)]++;
    if (packet.hdr.kind == KIND_ACK) hz_acks_up[key]++;
    if (packet.hdr.kind == KIND_CONTRIB && hz_index.exists(g) && !hz_answered.exists(key)) begin
      int i;
      int n;
      i = hz_index[g];
      n = 16'(int'(packet.hdr.seq) - hz_start[i]);
      hz_answered[key] = 1'b1;
      hz_parent_q.push_back('{parent_result(g, packet.hdr.seq, hz_count[i][n]),
                              packet.last_cycle + $urandom_range(hz_parent_max, hz_parent_min)});
    end
  end
  for (int k = 0; k < hz_parent_q.size(); k++) begin
    if (hz_parent_q[k].due > cycle) continue;
    send(hz_parent_q[k].packet);
    hz_parent_q.delete(k);
    k--;
  end
endfunction

// Next chunk of every child whose window is open
function automatic bit hz_step();
  bit moved;
  moved = 1'b0;
  for (int i = 0; i < hz_groups; i++) begin
    int g;
    g = hz_id[i];
    for (int c = 0; c < model.group[g].ctx.children; c++) begin
      int n;
      n = hz_next[i][c];
      if (n >= hz_chunks) continue;
      if (n >= CHUNK_WINDOW && !host_received(g, hz_seq(i, n - CHUNK_WINDOW), c)) continue;
      host_contribute(contribution(g, hz_seq(i, n), c, hz_count[i][n]));
      hz_next[i][c]++;
      moved = 1'b1;
    end
  end
  return moved;
endfunction

function automatic bit hz_all_held();
  for (int i = 0; i < hz_groups; i++) begin
    for (int c = 0; c < model.group[hz_id[i]].ctx.children; c++) begin
      if (hz_next[i][c] < hz_chunks) return 1'b0;
      for (int n = hz_chunks - CHUNK_WINDOW; n < hz_chunks; n++) begin
        if (n >= 0 && !host_received(hz_id[i], hz_seq(i, n), c)) return 1'b0;
      end
    end
  end
  return 1'b1;
endfunction

// Children still waiting, each with the first result it lacks
function automatic string hz_waiting();
  string text;
  int    shown;
  text  = "";
  shown = 0;
  for (int i = 0; i < hz_groups; i++) begin
    for (int c = 0; c < model.group[hz_id[i]].ctx.children; c++) begin
      for (int n = 0; n < hz_next[i][c]; n++) begin
        if (host_received(hz_id[i], hz_seq(i, n), c)) continue;
        if (shown < 8) text = {text, $sformatf(" [group %0d child %0d chunk %0d sent, no result]", hz_id[i], c,
                                               hz_seq(i, n))};
        shown++;
        break;
      end
    end
  end
  return $sformatf("%0d children waiting:%s", shown, text);
endfunction

// -----------------------------------------------------------------------------
// Counter trace
// -----------------------------------------------------------------------------
// With +hz_trace, port 0's counts and the pool registers are read in turn
// during the run and printed when they change. The reads drive the AXI4-Lite
// read channel directly, because the host's reads draw a random protection
// value and would shift the random sequence of the ports' ready patterns.
localparam int HZ_TRACE_REGS = 9;

bit hz_tracing;
bit hz_trace_busy;

task automatic hz_trace_read(input logic [15:0] address, output logic [31:0] value);
  host.o_arvalid <= 1'b1;
  host.o_araddr  <= address;
  host.o_arprot  <= 3'd0;
  host.o_rready  <= 1'b1;
  do @(posedge clk); while (!host.i_arready);
  host.o_arvalid <= 1'b0;
  do @(posedge clk); while (!host.i_rvalid);
  value = host.i_rdata;
  host.o_rready <= 1'b0;
  @(posedge clk);
endtask

// Port 0's accepted, NO_SPACE, REPLAY and DUPLICATE counts, bank 0's free
// slots and the charged slots of banks 0 to 3, with the model's charges
task automatic hz_trace_loop();
  logic [15:0] address[HZ_TRACE_REGS];
  logic [31:0] value[HZ_TRACE_REGS];
  logic [31:0] shown[HZ_TRACE_REGS];
  address = '{host.REG_PORT_COUNT + 16'(4 * DROP_NONE), host.REG_PORT_COUNT + 16'(4 * DROP_NO_SPACE),
              host.REG_PORT_COUNT + 16'(4 * DROP_REPLAY), host.REG_PORT_COUNT + 16'(4 * DROP_DUPLICATE),
              host.REG_POOL_FREE, host.REG_POOL_CHARGED, host.REG_POOL_CHARGED + 16'd16,
              host.REG_POOL_CHARGED + 16'd32, host.REG_POOL_CHARGED + 16'd48};
  foreach (shown[i]) shown[i] = '1;
  hz_trace_busy = 1'b1;
  while (hz_tracing) begin
    longint started;
    started = cycle;
    foreach (address[i]) hz_trace_read(address[i], value[i]);
    if (value != shown) begin
      $display("hz trace: cycles %0d-%0d port 0 accepted %0d NO_SPACE %0d REPLAY %0d DUPLICATE %0d, bank 0 free %0d, charged %0d %0d %0d %0d, model %0d %0d %0d %0d",
               started, cycle, value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7],
               value[8], model.bank_charged(0), model.bank_charged(1), model.bank_charged(2),
               model.bank_charged(3));
      shown = value;
    end
  end
  hz_trace_busy = 1'b0;
endtask

// Runs until every child holds every result, failing when nothing moves for
// stall_limit cycles
task automatic hz_run(input int stall_limit);
  longint last_progress;
  longint last_results;
  traffic_hooks = 1'b1;
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  last_progress = cycle;
  last_results  = results_seen;
  hz_tracing    = $test$plusargs("hz_trace");
  if (hz_tracing) begin
    fork
      hz_trace_loop();
    join_none
  end
  forever begin
    @(negedge clk);
    hz_watch();
    if (hz_step()) last_progress = cycle;
    if (results_seen != last_results) begin
      last_results  = results_seen;
      last_progress = cycle;
    end
    if (cycle % 64 == 0 && hz_all_held()) break;
    if (cycle - last_progress > stall_limit) begin
      longint totals[NUM_DROP_REASONS];
      hz_read_counts(totals);
      kin_fail($sformatf("no result for %0d cycles, %s, drops UNEXPECTED %0d OVERRUN %0d NO_SPACE %0d, model missing:%s",
                         stall_limit, hz_waiting(), totals[DROP_UNEXPECTED], totals[DROP_OVERRUN],
                         totals[DROP_NO_SPACE], model.missing()));
    end
  end
  $display("windowed run: every child holds all %0d results at cycle %0d", hz_chunks, cycle);
  hz_tracing = 1'b0;
  wait (!hz_trace_busy);
endtask

task automatic hz_read_counts(output longint totals[NUM_DROP_REASONS]);
  logic [31:0] value;
  foreach (totals[r]) totals[r] = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      host.port_count(p, r, value);
      totals[r] += value;
    end
  end
endtask

// Counts of every port against the model's, ahead of the counter check that
// stops at the first difference
task automatic hz_show_ports();
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [31:0] value[NUM_DROP_REASONS];
    for (int r = 0; r < NUM_DROP_REASONS; r++) host.port_count(p, r, value[r]);
    $display("windowed run: port %0d accepted %0d model %0d, NO_SPACE %0d model %0d, DUPLICATE %0d model %0d, REPLAY %0d model %0d with %0d either way",
             p, value[DROP_NONE], model.predicted[p][DROP_NONE], value[DROP_NO_SPACE],
             model.predicted[p][DROP_NO_SPACE], value[DROP_DUPLICATE],
             model.predicted[p][DROP_DUPLICATE], value[DROP_REPLAY], model.predicted[p][DROP_REPLAY],
             model.maybe_replay[p]);
  end
  $display("windowed run: %0d alternatives of the model still open", model.open_alternatives());
endtask

// Checks at the end of a windowed run: every chunk answered, result copies
// only to retransmitting children, one acknowledgement up per result taken,
// no acknowledgement or contribution of the window dropped, and every slot
// returned
task automatic hz_finish();
  longint totals[NUM_DROP_REASONS];
  int     copies_twice;
  drain(20000);
  hz_watch();
  traffic_hooks = 1'b0;
  copies_twice  = 0;
  for (int i = 0; i < hz_groups; i++) begin
    int g;
    g = hz_id[i];
    for (int n = 0; n < hz_chunks; n++) begin
      int seq;
      seq = hz_seq(i, n);
      for (int c = 0; c < model.group[g].ctx.children; c++) begin
        string key;
        int    got;
        int    sent;
        key  = host_key(g, seq, c);
        got  = hz_results.exists(key) ? hz_results[key] : 0;
        sent = hz_copies.exists(key) ? hz_copies[key] : 0;
        if (got == 0) kin_fail($sformatf("child %0d of group %0d never received result %0d", c, g, seq));
        if (got > sent) begin
          kin_fail($sformatf("child %0d of group %0d received result %0d %0d times and sent its contribution %0d times",
                             c, g, seq, got, sent));
        end
        if (got > 1) copies_twice++;
      end
      if (!model.group[g].ctx.root) begin
        int ups;
        ups = hz_acks_up.exists(hz_chunk_key(g, seq)) ? hz_acks_up[hz_chunk_key(g, seq)] : 0;
        if (ups != 1) kin_fail($sformatf("%0d acknowledgements to the parent for result %0d of group %0d", ups, seq, g));
      end
    end
  end
  hz_read_counts(totals);
  $display("windowed run: %0d results answered a retransmission, %0d notices, %0d retransmissions after a notice, %0d after a loss timeout",
           copies_twice, host_notices, host_retransmissions, host_loss_retransmissions);
  $display("windowed run: accepted %0d, NO_SPACE %0d, DUPLICATE %0d, REPLAY %0d, UNEXPECTED %0d, OVERRUN %0d",
           totals[DROP_NONE], totals[DROP_NO_SPACE], totals[DROP_DUPLICATE], totals[DROP_REPLAY],
           totals[DROP_UNEXPECTED], totals[DROP_OVERRUN]);

  // Each child acknowledges a result it holds before it sends the chunk that
  // releases it, so no acknowledgement is unexpected and no chunk overruns
  if (totals[DROP_UNEXPECTED] != 0) kin_fail($sformatf("%0d packets dropped as UNEXPECTED", totals[DROP_UNEXPECTED]));
  if (totals[DROP_OVERRUN] != 0) kin_fail($sformatf("%0d contributions dropped as OVERRUN", totals[DROP_OVERRUN]));
  hz_show_ports();
  check_counters();
  check_errlog();
  check_pools_model();
  for (int k = 0; k < NUM_BANKS; k++) begin
    int avail;
    int unfilled;
    int free_slots;
    int charged;
    host.pool(k, avail, unfilled, free_slots, charged);
    if (charged != 0) kin_fail($sformatf("POOL_CHARGED[%0d] = %0d at idle with every result acknowledged", k, charged));
  end
endtask

// -----------------------------------------------------------------------------
// Results under transmit backpressure
// -----------------------------------------------------------------------------
// Eighteen root groups of one child, no reservation, chunks of 1 to 32 beats.
// Every result leaves on port 0, which is ready one cycle in four with 8
// credits per channel. The long form runs groups of 1 to 4 children for 30
// chunks on ports ready half the time with 2 credits.
task automatic test_result_backpressure(input bit long_form);
  int chunks;
  chunks = long_form ? 30 : 16;
  void'($value$plusargs("chunks=%d", chunks));
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (long_form) mon[p].allotment = '{2, 2};
    else mon[p].allotment = '{8, 8};
  end
  start_engine();
  hosts_start(32, 8000);
  hz_install(700, HZ_GROUPS, chunks, 1, long_form ? 4 : 1, 1'b1, 0, 1, 32);
  for (int p = 0; p < NUM_PORTS; p++) begin
    mon[p].ready_mode    = (long_form || p == 0) ? 1 : 0;
    mon[p].ready_percent = long_form ? 50 : 25;
  end
  hz_run(30000);
  for (int p = 0; p < NUM_PORTS; p++) mon[p].ready_mode = 0;
  hz_finish();
endtask

// Groups of 1 to 4 children with every port ready and 2 credits per channel.
// A child receives each result once, and again only for a copy it sent again.
task automatic test_result_copy_once();
  int chunks;
  chunks = 16;
  void'($value$plusargs("chunks=%d", chunks));
  for (int p = 0; p < NUM_PORTS; p++) mon[p].allotment = '{2, 2};
  start_engine();
  hosts_start(32, 8000);
  hz_install(720, HZ_GROUPS, chunks, 1, 4, 1'b1, 0, 1, 32);
  hz_run(30000);
  hz_finish();
endtask

// -----------------------------------------------------------------------------
// Acknowledgements up while the children acknowledge at once
// -----------------------------------------------------------------------------
// Six non-root groups of 1 to 8 children run 12 chunks of 32 beats each. The
// parent answers every partial 0 to 4 cycles after its last beat, so the
// acknowledgement up waits behind the other groups' send-ups while the
// children's acknowledgements complete the entry.
task automatic test_ack_up_cancel();
  for (int p = 0; p < NUM_PORTS; p++) mon[p].allotment = '{16, 16};
  start_engine();
  hosts_start(32, 20000);
  hz_parent_min = 0;
  hz_parent_max = 4;
  hz_install(740, 6, 12, 1, 8, 1'b0, 128, 32, 32);
  hz_run(30000);
  hz_finish();
endtask

// -----------------------------------------------------------------------------
// Marked resend across an abort
// -----------------------------------------------------------------------------
// Any packet of the group with the epoch it had before the abort, sent after
// the abort started
function automatic void hz_no_old_packet(input int g, input int epoch, input longint since);
  while (engine_out.size() != 0) begin
    kin_packet packet;
    packet = engine_out.pop_front();
    if (int'(packet.hdr.group) == g && int'(packet.hdr.epoch) == epoch && packet.first_cycle >= since) begin
      kin_fail($sformatf("packet of group %0d epoch %0d sent at cycle %0d, after its abort started at cycle %0d: %s",
                         g, epoch, packet.first_cycle, since, packet.describe()));
    end
  end
endfunction

// Partial of chunk seq up and marked by a notice, then the group aborted 100
// cycles later. Returns the cycle the notice was sent and the abort started.
task automatic hz_mark_and_abort(input int g, input int seq, input int count, output longint noticed,
                                 output longint aborted);
  kin_packet notice;
  send_chunk(g, seq, count);
  drain();
  notice = parent_notice(g, seq);
  send(notice);
  wait_sent();
  noticed = notice.first_cycle;
  while (cycle < noticed + 100) @(posedge clk);
  @(negedge clk);
  engine_out.delete();
  aborted = cycle;
  abort_group(g);
endtask

// RESEND_DELAY 40 holds the marked resend 640 cycles. While it waits, the
// group is aborted and another group writes the freed slots. Then the group
// is reinstalled, marked and aborted again, and reinstalled once more with
// the same chunk sent up before the old mark's delay ends.
task automatic test_abort_resend();
  longint noticed;
  longint aborted;
  int     count;
  int     seq;
  start_engine();
  hosts_start(32, 0);
  program_resend_delay(40);
  traffic_hooks = 1'b1;
  seq   = 24;
  count = random_count(DT_INT32, 32);
  install(170, nonroot_context(3, OP_SUM, DT_INT32, 5, seq, 0, 50, 2), CST_OK);
  hz_mark_and_abort(170, seq, count, noticed, aborted);

  // Another group of three children on the freed slots
  install(171, root_context(3, OP_SUM, DT_INT32, 1, 0, 0), CST_OK);
  for (int s = 0; s < 16 && cycle < noticed + 16 * 40 + 600; s++) begin
    send_chunk(171, s, count);
    drain();
    hz_no_old_packet(170, 5, aborted);
  end
  while (cycle < noticed + 16 * 40 + 600) @(posedge clk);
  @(negedge clk);
  hz_no_old_packet(170, 5, aborted);

  // Reinstalled, marked and aborted, then the same chunk of the next install
  // sent up while the mark waits
  install(170, nonroot_context(3, OP_SUM, DT_INT32, 6, seq, 0, 50, 2), CST_OK);
  hz_mark_and_abort(170, seq, count, noticed, aborted);
  install(170, nonroot_context(3, OP_SUM, DT_INT32, 8, seq, 0, 50, 2), CST_OK);
  send_chunk(170, seq, count);
  while (cycle < noticed + 16 * 40 + 600) begin
    @(negedge clk);
    hz_no_old_packet(170, 6, aborted);
  end
  drain();
  hz_no_old_packet(170, 6, aborted);
  traffic_hooks = 1'b0;
  send_wait(parent_result(170, seq, count), 200);
  drain();
  check_counters();
  check_errlog();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Parent's result under sustained retransmissions
// -----------------------------------------------------------------------------
// A non-root group of 32 children sends a 32-beat chunk. The parent's first
// result comes 1,000 cycles after the partial and then 5 cycles after every
// later copy of it, while each child retransmits every 800 cycles, one every
// 25 cycles across the children. Every copy of the parent's result carries the
// same payload, as the parent's final result does.
task automatic test_resend_storm();
  kin_packet answer;
  longint    partial_end;
  longint    first_answer;
  longint    limit;
  int        g;
  int        seq;
  int        count;
  int        copies;
  int        answers;
  int        taken;
  int        refused;
  g   = 175;
  seq = 500;
  start_engine();
  hosts_start(32, 0);
  install(g, nonroot_context(32, OP_SUM, DT_FP32, 9, seq, 128, 50, 4), CST_OK);
  count  = random_count(DT_FP32, 32);
  answer = parent_result(g, seq, count);
  traffic_hooks = 1'b1;
  engine_out.delete();
  for (int c = 0; c < 32; c++) host_contribute(contribution(g, seq, c, count));

  // Partial up, then the children's loss timers staggered by 25 cycles
  partial_end = -1;
  while (partial_end < 0) begin
    @(negedge clk);
    while (engine_out.size() != 0) begin
      kin_packet packet;
      packet = engine_out.pop_front();
      if (packet.hdr.kind == KIND_CONTRIB && int'(packet.hdr.group) == g) partial_end = packet.last_cycle;
    end
    if (cycle > 20000) kin_fail("the partial was not sent up");
  end
  host_loss_timeout = 800;
  for (int c = 0; c < 32; c++) host_loss_q.push_back('{host_sent[host_key(g, seq, c)], partial_end + 25 * (c + 1)});
  engine_in.delete();
  engine_in_outcome.delete();

  // The parent answers until every child holds the result
  first_answer = partial_end + 1000;
  limit        = partial_end + 15000;
  copies       = 1;
  answers      = 0;
  taken        = 0;
  refused      = 0;
  hz_parent_q.delete();
  while (1) begin
    bit held;
    @(negedge clk);
    if (cycle == first_answer) hz_parent_q.push_back('{answer.copy(), cycle});
    while (engine_out.size() != 0) begin
      kin_packet packet;
      packet = engine_out.pop_front();
      if (packet.hdr.kind != KIND_CONTRIB || int'(packet.hdr.group) != g) continue;
      copies++;
      if (cycle >= first_answer) hz_parent_q.push_back('{answer.copy(), packet.last_cycle + 5});
    end
    for (int k = 0; k < hz_parent_q.size(); k++) begin
      if (hz_parent_q[k].due > cycle) continue;
      send(hz_parent_q[k].packet);
      answers++;
      hz_parent_q.delete(k);
      k--;
    end
    while (engine_in.size() != 0) begin
      kin_packet packet;
      kin_drop_e outcome;
      packet  = engine_in.pop_front();
      outcome = engine_in_outcome.pop_front();
      if (packet.hdr.kind != KIND_RESULT) continue;
      if (outcome == DROP_NONE) taken++;
      if (outcome == DROP_DUPLICATE) refused++;
    end
    held = 1'b1;
    for (int c = 0; c < 32; c++) if (!host_received(g, seq, c)) held = 1'b0;
    if (held) break;
    if (cycle > limit) begin
      kin_fail($sformatf("chunk %0d not answered 15,000 cycles after its partial: %0d copies of the partial, %0d results from the parent, %0d dropped as DUPLICATE, %0d taken by the model, %0d retransmissions",
                         seq, copies, answers, refused, taken, host_loss_retransmissions));
    end
  end
  $display("resend storm: answered %0d cycles after the partial, %0d copies of the partial, %0d results from the parent, %0d dropped as DUPLICATE, %0d retransmissions",
           cycle - partial_end, copies, answers, refused, host_loss_retransmissions);
  traffic_hooks = 1'b0;
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Child index of the parent's packets
// -----------------------------------------------------------------------------
// A result and a notice from the parent's port with child index
// parent_child + 1 are BAD_FIELD, before the partial is up and while it is up.
// The partial stays, and the parent's own result is taken after them.
task automatic test_parent_child_index();
  kin_packet packet;
  longint    old_counts[$];
  int        g;
  int        seq;
  int        count;
  int        port;
  g     = 176;
  seq   = 60;
  port  = seq % NUM_PORTS;
  start_engine();
  install(g, nonroot_context(2, OP_MAX, DT_BF16, 3, seq, 64, 50, 6), CST_OK);
  count = random_count(DT_BF16, 4);
  for (int up = 0; up < 2; up++) begin
    if (up == 1) begin
      send_chunk(g, seq, count);
      drain();
      check_pools_model();
    end
    port_counts(port, old_counts);
    packet = parent_result(g, seq, count);
    packet.hdr.child = 7;
    packet.finish();
    send_wait(packet, 200);
    expect_raised(port, old_counts, DROP_BAD_FIELD, $sformatf("result with child index 7, partial %s",
                                                              up ? "up" : "not up"));
    port_counts(port, old_counts);
    packet = parent_notice(g, seq);
    packet.hdr.child = 7;
    packet.finish();
    send_wait(packet, 200);
    expect_raised(port, old_counts, DROP_BAD_FIELD, $sformatf("notice with child index 7, partial %s",
                                                              up ? "up" : "not up"));
  end
  check_pools_model();

  // The partial is still up and the parent's own result is taken
  port_counts(port, old_counts);
  send_wait(parent_result(g, seq, count), 200);
  expect_raised(port, old_counts, DROP_NONE, "parent's own result");
  drain();
  check_counters();
  check_errlog();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Retire while the partial waits for the parent
// -----------------------------------------------------------------------------
// A non-root group of three children sends one chunk up. While the partial
// waits for the parent's result, a retire must end with BUSY and leave the
// group as it was: the parent's result is then taken and multicast, the
// acknowledgement goes up, and the next retire passes.
task automatic hz_retire_expect(input int g, input int epoch, input kin_cmd_status_e want, input string when);
  int              status;
  kin_cmd_status_e predicted;
  predicted = model.retire(g, epoch);
  host.retire(g, epoch, status);
  if (status != int'(predicted)) begin
    kin_fail($sformatf("retire of group %0d %s returned %0d, model %0d", g, when, status, predicted));
  end
  if (status != int'(want)) kin_fail($sformatf("retire of group %0d %s returned %0d, %s expected", g, when, status,
                                               want.name()));
endtask

task automatic test_retire_partial();
  int g;
  int seq;
  int count;
  g   = 177;
  seq = 43;
  start_engine();
  install(g, nonroot_context(3, OP_SUM, DT_INT32, 4, seq, 32, 50, 1), CST_OK);
  count = random_count(DT_INT32, 8);
  send_chunk(g, seq, count);
  drain();
  check_pools_model();
  hz_retire_expect(g, 4, CST_BUSY, "with the partial up");

  send_wait(parent_result(g, seq, count), 200);
  drain();
  for (int c = 0; c < 3; c++) send(acknowledgement(g, seq, c));
  drain();
  check_counters();
  check_errlog();
  hz_retire_expect(g, 4, CST_OK, "after the parent's result");
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Port of the acknowledgement up
// -----------------------------------------------------------------------------
// A non-root group of two children runs eight chunks, one at a time, so that
// the sequences cover every value modulo 8. Each partial and each
// acknowledgement of the parent's result must leave on port s mod 8, toward
// parent_port on the contribution channel.
task automatic test_ack_up_port();
  int g;
  int first;
  int parent_port;
  int acks;
  g           = 178;
  first       = 100;
  parent_port = 21;
  start_engine();
  install(g, nonroot_context(2, OP_MAX, DT_FP32, 2, first, 64, parent_port, 5), CST_OK);
  traffic_hooks = 1'b1;
  acks          = 0;
  for (int n = 0; n < ENTRIES_PER_GROUP; n++) begin
    int seq;
    int count;
    int partials;
    int seen;
    seq   = first + n;
    count = random_count(DT_FP32, $urandom_range(4, 1));
    engine_out.delete();
    send_chunk(g, seq, count);
    drain();
    send_wait(parent_result(g, seq, count), 200);
    drain();
    for (int c = 0; c < 2; c++) send(acknowledgement(g, seq, c));
    drain();
    partials = 0;
    seen     = 0;
    while (engine_out.size() != 0) begin
      kin_packet packet;
      packet = engine_out.pop_front();
      if (packet.hdr.kind != KIND_CONTRIB && packet.hdr.kind != KIND_ACK) continue;
      if (packet.port != seq % NUM_PORTS || packet.vc != VC_CONTRIB || packet.ext_port != parent_port) begin
        kin_fail($sformatf("packet to the parent for chunk %0d on port %0d vc %0d ext %0d, port %0d vc 0 ext %0d expected: %s",
                           seq, packet.port, packet.vc, packet.ext_port, seq % NUM_PORTS, parent_port,
                           packet.describe()));
      end
      if (packet.hdr.kind == KIND_CONTRIB) partials++;
      else seen++;
    end
    if (partials != 1 || seen != 1) begin
      kin_fail($sformatf("chunk %0d: %0d partials and %0d acknowledgements to the parent, one of each expected", seq,
                         partials, seen));
    end
    acks += seen;
  end
  traffic_hooks = 1'b0;
  engine_in.delete();
  engine_in_outcome.delete();
  check_counters();
  check_errlog();
  check_pools_model();
  $display("acknowledgement up: %0d acknowledgements, each on port s mod 8", acks);
endtask

// -----------------------------------------------------------------------------
// Parent's result just after the partial
// -----------------------------------------------------------------------------
// Six non-root groups of 1 to 8 children run 16 chunks of 1 to 20 beats. The
// parent answers every partial 0 to 3 cycles after its last beat. The hosts
// acknowledge on receipt and never retransmit, and the reservation holds
// every chunk a group can hold, so no contribution is refused. A parent's
// result dropped as DUPLICATE is then never brought again, so every chunk
// must be answered exactly once, every acknowledgement up sent once, and the
// engine may drop no more of the parent's results as DUPLICATE than the
// model predicts.
localparam int AFTER_GROUPS  = 6;
localparam int AFTER_CHUNKS  = 16;
localparam int AFTER_BEATS   = 20;
localparam int AFTER_RESERVE = ENTRIES_PER_GROUP * AFTER_BEATS;
localparam int AFTER_STALL   = 20000;

task automatic after_duplicates(output longint engine, output longint predicted);
  logic [31:0] value;
  engine    = 0;
  predicted = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    host.port_count(p, DROP_DUPLICATE, value);
    engine    += value;
    predicted += model.predicted[p][DROP_DUPLICATE];
  end
endtask

task automatic test_result_after_partial();
  longint last_progress;
  longint last_results;
  longint duplicates;
  longint duplicates_model;
  int     results_from_parent;
  for (int p = 0; p < NUM_PORTS; p++) mon[p].allotment = '{16, 16};
  start_engine();
  hosts_start(32, 0);
  hz_parent_min = 0;
  hz_parent_max = 3;
  hz_install(760, AFTER_GROUPS, AFTER_CHUNKS, 1, 8, 1'b0, AFTER_RESERVE, 1, AFTER_BEATS);

  // Windowed run, stopped when nothing moves
  traffic_hooks = 1'b1;
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  last_progress = cycle;
  last_results  = results_seen;
  forever begin
    @(negedge clk);
    hz_watch();
    results_from_parent = hz_answered.size() - hz_parent_q.size();
    if (hz_step()) last_progress = cycle;
    if (results_seen != last_results) begin
      last_results  = results_seen;
      last_progress = cycle;
    end
    if (cycle % 64 == 0 && hz_all_held()) break;
    if (cycle - last_progress > AFTER_STALL) begin
      after_duplicates(duplicates, duplicates_model);
      kin_fail($sformatf("no result for %0d cycles after %0d results from the parent, %0d dropped as DUPLICATE where the model predicts %0d, %s",
                         AFTER_STALL, results_from_parent, duplicates, duplicates_model, hz_waiting()));
    end
  end
  $display("result after partial: every child holds all %0d results at cycle %0d, %0d results from the parent",
           AFTER_CHUNKS, cycle, results_from_parent);
  after_duplicates(duplicates, duplicates_model);
  if (duplicates != duplicates_model) begin
    kin_fail($sformatf("%0d packets dropped as DUPLICATE where the model predicts %0d", duplicates, duplicates_model));
  end
  if (host_notices + host_retransmissions + host_loss_retransmissions != 0) begin
    kin_fail($sformatf("%0d retry notices and %0d retransmissions, none expected with the reservation",
                       host_notices, host_retransmissions + host_loss_retransmissions));
  end
  hz_finish();
  $display("result after partial: %0d results from the parent, %0d dropped as DUPLICATE, model %0d",
           results_from_parent, duplicates, duplicates_model);
endtask

// -----------------------------------------------------------------------------
// Parent's result a set number of cycles after each partial
// -----------------------------------------------------------------------------
// A non-root group of 1 to 8 children runs chunks s, s + 1 and s + 2. Every
// child queues its three contributions in three consecutive cycles, each
// child on its own port. The parent starts its result for each chunk k cycles
// after the last beat of that chunk's partial, for k = 0 to 8, with partials
// of 1 and 32 payload beats. No child retransmits, so a refused result is
// never brought again. Every result must be taken, multicast to every child
// and acknowledged up, with no DUPLICATE counted or logged. Each run starts
// from reset, so the runs after a refused result still count.
//
// A 32-beat partial can have multicast beats of an earlier chunk between its
// last beats, which would make an answer meant for k = 0 start before the
// partial ends. The 32-beat groups therefore have at most 5 children and
// start where chunks s to s + 2 are sent up on ports that no child uses.
localparam int PROMPT_CHUNKS   = 3;
localparam int PROMPT_DELAYS   = 9;
localparam int PROMPT_ATTEMPTS = 3;
localparam int PROMPT_SETTLE   = 400;
localparam int PROMPT_LIMIT    = 4000;
localparam int PROMPT_RESERVE  = ENTRIES_PER_GROUP * MAX_BEATS;

// Last beat of the partial of one chunk: the cycle it was taken once the
// monitor holds the partial, or else the cycle it will be taken when the
// partial's next beat is on the wire with tready high, assuming no beat of
// the other channel comes between. Returns -1 while the partial is not seen.
function automatic longint prompt_last_beat(input int g, input int seq, input int total);
  int        port;
  int        taken;
  kin_packet packet;
  kin_hdr_t  hdr;
  port = seq % NUM_PORTS;
  foreach (mon[port].received[i]) begin
    packet = mon[port].received[i];
    if (packet.hdr.kind == KIND_CONTRIB && int'(packet.hdr.group) == g && int'(packet.hdr.seq) == seq) begin
      return packet.last_cycle;
    end
  end
  packet = mon[port].assembling[VC_CONTRIB];
  taken  = 0;
  if (packet != null) begin
    if (packet.hdr.kind != KIND_CONTRIB || int'(packet.hdr.group) != g || int'(packet.hdr.seq) != seq) return -1;
    taken = packet.data.size();
  end
  if (tx_tvalid[port] !== 1'b1 || tx_tready[port] !== 1'b1 || tx_tuser[port].vc !== 1'(VC_CONTRIB)) return -1;
  if (taken == 0) begin
    hdr = tx_tdata[port][HDR_W-1:0];
    if (hdr.kind != KIND_CONTRIB || int'(hdr.group) != g || int'(hdr.seq) != seq) return -1;
  end
  return cycle + total - taken;
endfunction

// Partials and acknowledgements sent up, from the packets the testbench has
// taken from the monitors
function automatic void prompt_watch(input int g, input int seq[PROMPT_CHUNKS], ref longint last_beat[PROMPT_CHUNKS],
                                     ref int acks[PROMPT_CHUNKS]);
  engine_in.delete();
  engine_in_outcome.delete();
  while (engine_out.size() != 0) begin
    kin_packet packet;
    packet = engine_out.pop_front();
    if (int'(packet.hdr.group) != g) continue;
    for (int j = 0; j < PROMPT_CHUNKS; j++) begin
      if (int'(packet.hdr.seq) != seq[j]) continue;
      if (packet.hdr.kind == KIND_CONTRIB && last_beat[j] < 0) last_beat[j] = packet.last_cycle;
      if (packet.hdr.kind == KIND_ACK) acks[j]++;
    end
  end
endfunction

function automatic string prompt_chunk_name(input int j);
  return (j == 0) ? "s" : $sformatf("s + %0d", j);
endfunction

// One run from reset. Each answer is handed to the driver two cycles before
// its first beat is due, because the driver offers a beat in the cycle after
// it is given a packet. Returns the measured k of every chunk and a line for
// every chunk whose result was not taken, multicast and acknowledged. An
// answer that started before its partial's last beat is counted as early and
// not judged, because the rule leaves its outcome open.
task automatic prompt_run(input int g, kin_context ctx, input int count, input int target,
                          output longint delay[PROMPT_CHUNKS], ref string refused[$], ref int early);
  kin_packet   answer[PROMPT_CHUNKS];
  longint      last_beat[PROMPT_CHUNKS];
  int          acks[PROMPT_CHUNKS];
  int          seq[PROMPT_CHUNKS];
  int          total;
  int          beats;
  longint      deadline;
  logic [31:0] value;
  logic [31:0] entry;
  logic [31:0] sequence_word;
  string       logged[PROMPT_CHUNKS];
  string       noun;
  bit          clean;

  restart_engine();
  install(g, ctx, CST_OK);
  traffic_hooks = 1'b1;
  engine_in.delete();
  engine_in_outcome.delete();
  engine_out.delete();
  beats = beats_of(count, ctx.dtype);
  total = 1 + beats;
  for (int j = 0; j < PROMPT_CHUNKS; j++) begin
    seq[j]       = (ctx.start_seq + j) & 16'hFFFF;
    answer[j]    = null;
    last_beat[j] = -1;
    acks[j]      = 0;
    delay[j]     = -1;
    logged[j]    = "";
  end

  // Contributions of the three chunks in consecutive cycles
  for (int j = 0; j < PROMPT_CHUNKS; j++) begin
    @(negedge clk);
    for (int c = 0; c < ctx.children; c++) send(contribution(g, seq[j], c, count));
  end

  // Answers k cycles after each partial's last beat
  deadline = cycle + PROMPT_LIMIT;
  forever begin
    bit sent;
    @(negedge clk);
    prompt_watch(g, seq, last_beat, acks);
    sent = 1'b1;
    for (int j = 0; j < PROMPT_CHUNKS; j++) begin
      longint due;
      if (answer[j] != null) continue;
      sent = 1'b0;
      due  = (last_beat[j] >= 0) ? last_beat[j] : prompt_last_beat(g, seq[j], total);
      if (due < 0 || cycle < due + target - 2) continue;
      answer[j] = parent_result(g, seq[j], count);
      send(answer[j]);
    end
    if (sent && drivers_idle()) break;
    if (cycle > deadline) begin
      kin_fail($sformatf("%0d-beat partials, %0d children: not every partial was sent up within %0d cycles (last beats %0d %0d %0d)",
                         beats, ctx.children, PROMPT_LIMIT, last_beat[0], last_beat[1], last_beat[2]));
    end
  end
  repeat (PROMPT_SETTLE) begin
    @(negedge clk);
    prompt_watch(g, seq, last_beat, acks);
  end
  for (int j = 0; j < PROMPT_CHUNKS; j++) begin
    if (last_beat[j] < 0) kin_fail($sformatf("partial of chunk %s (sequence %0d) never seen", prompt_chunk_name(j),
                                             seq[j]));
    delay[j] = answer[j].first_cycle - last_beat[j];
  end

  // Refusals in the error log
  host.read(host.REG_ERRLOG_STATUS, value);
  for (int i = 0; i < value[4:0]; i++) begin
    host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i), entry);
    host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i + 4), sequence_word);
    for (int j = 0; j < PROMPT_CHUNKS; j++) begin
      if (int'(entry[25:16]) != g || int'(sequence_word[15:0]) != seq[j]) continue;
      logged[j] = {logged[j], $sformatf(", error log %s port %0d child %0d", drop_name(entry[3:0]), entry[6:4],
                                        entry[12:8])};
    end
  end

  // Every result taken, multicast and acknowledged up
  clean = 1'b1;
  for (int j = 0; j < PROMPT_CHUNKS; j++) begin
    logic [31:0] duplicates;
    int          held;
    held = 0;
    for (int c = 0; c < ctx.children; c++) if (host_holds(g, seq[j], c)) held++;
    host.port_count(answer[j].port, DROP_DUPLICATE, duplicates);
    if (delay[j] < 0) early++;
    if (held == ctx.children && acks[j] == 1 && duplicates == 0 && logged[j] == "") continue;
    clean = 1'b0;
    if (delay[j] < 0) continue;
    noun = (ctx.children == 1) ? "child" : "children";
    refused.push_back($sformatf("k %0d, %0d-beat partials, %0d %s, opcode %0d type %0d, chunk %s (group %0d sequence %0d): multicast to %0d of %0d, %0d acknowledgements up, PORT_COUNT[DUPLICATE] %0d on port %0d%s",
                                delay[j], beats, ctx.children, noun, ctx.opcode, ctx.dtype, prompt_chunk_name(j), g,
                                seq[j], held, ctx.children, acks[j], duplicates, answer[j].port, logged[j]));
  end

  // Counters, log and pool against the model when nothing was refused
  if (clean) begin
    drain(5000);
    check_counters();
    check_errlog();
    check_pools_model();
  end
  traffic_hooks = 1'b0;
endtask

// +payload=N keeps the runs of N payload beats only, and +layouts=N sets
// the groups run for each partial length
task automatic test_result_prompt();
  string refused[$];
  string missed[$];
  bit    covered[2][PROMPT_CHUNKS][PROMPT_DELAYS];
  int    payload[2];
  int    only;
  int    layouts;
  int    runs;
  int    early;
  payload = '{1, MAX_BEATS};
  layouts = 3;
  only    = 0;
  void'($value$plusargs("layouts=%d", layouts));
  void'($value$plusargs("payload=%d", only));
  if (only != 0 && only != payload[0] && only != payload[1]) kin_fail($sformatf("+payload=%0d is neither %0d nor %0d",
                                                                                only, payload[0], payload[1]));
  runs  = 0;
  early = 0;
  foreach (covered[b, j, k]) covered[b][j][k] = 1'b0;

  // Channels taken in turn, so that an answer's first beat is not held back
  // by a random choice against a contribution on the same port
  for (int p = 0; p < NUM_PORTS; p++) drv[p].random_vc = 1'b0;

  for (int b = 0; b < 2; b++) begin
    if (only != 0 && payload[b] != only) continue;
    for (int n = 0; n < layouts; n++) begin
      kin_context ctx;
      int         g;
      int         children;
      int         most;
      int         start;
      int         count;
      g        = 810 + layouts * b + n;
      most     = (b == 0) ? NUM_PORTS : NUM_PORTS - PROMPT_CHUNKS;
      children = (n == 0) ? 1 : ((n == 1) ? most : int'($urandom_range(most - 1, 2)));
      start    = $urandom_range(65535);
      if (b == 1) start = (start & ~(NUM_PORTS - 1)) + int'($urandom_range(NUM_PORTS - PROMPT_CHUNKS, children));
      ctx      = nonroot_context(children, $urandom_range(OP_MAX), $urandom_range(DT_INT32), $urandom_range(15, 1),
                                 start, PROMPT_RESERVE, $urandom_range(63), $urandom_range(MAX_CHILDREN - 1));
      count    = random_count(ctx.dtype, payload[b]);
      for (int target = 0; target < PROMPT_DELAYS; target++) begin
        for (int attempt = 0; attempt < PROMPT_ATTEMPTS; attempt++) begin
          longint delay[PROMPT_CHUNKS];
          bit     done;
          prompt_run(g, ctx, count, target, delay, refused, early);
          runs++;
          done = 1'b1;
          for (int j = 0; j < PROMPT_CHUNKS; j++) begin
            if (delay[j] >= 0 && delay[j] < PROMPT_DELAYS) covered[b][j][delay[j]] = 1'b1;
            if (!covered[b][j][target]) done = 1'b0;
          end
          if (done) break;
        end
      end
    end
  end

  // Every k reached for every chunk and partial length
  foreach (covered[b, j, k]) begin
    if (only != 0 && payload[b] != only) continue;
    if (!covered[b][j][k]) missed.push_back($sformatf("k %0d chunk %s %0d-beat", k, prompt_chunk_name(j), payload[b]));
  end
  $display("result prompt: %0d runs, %0d answers, %0d refused, %0d early and not judged, %0d timings not reached",
           runs, runs * PROMPT_CHUNKS, refused.size(), early, missed.size());
  foreach (refused[i]) $display("result prompt: refused: %s", refused[i]);
  foreach (missed[i]) $display("result prompt: not reached: %s", missed[i]);
  if (refused.size() != 0) begin
    kin_fail($sformatf("parent's result not taken: %s (%0d of %0d answers)", refused[0], refused.size(),
                       runs * PROMPT_CHUNKS));
  end
  if (missed.size() != 0) kin_fail($sformatf("answer timing not reached: %s (%0d in all)", missed[0], missed.size()));
endtask
