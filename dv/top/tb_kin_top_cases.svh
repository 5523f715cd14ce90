// =============================================================================
// tb_kin_top_cases.svh : protocol, recovery and concurrency cases
// =============================================================================

// -----------------------------------------------------------------------------
// Steps shared by the cases
// -----------------------------------------------------------------------------
task automatic wait_sent();
  while (!drivers_idle()) @(posedge clk);
endtask

// Sends one packet and waits for its own port only, for use while another
// port is held
task automatic send_alone(kin_packet packet, input int settle = 100);
  send(packet);
  while (!drv[packet.port].idle()) @(posedge clk);
  repeat (settle) @(posedge clk);
  @(negedge clk);
endtask

task automatic wait_held(input int g, input int seq);
  for (int c = 0; c < model.group[g].ctx.children; c++) begin
    while (held_seq[g][c][seq % 8] != seq) @(negedge clk);
  end
endtask

// Holds a port once its packet on a channel has sent some beats
task automatic stall_after(input int p, input int vc, input int beats);
  while (drv[p].active[vc] == null || drv[p].beat_index[vc] < beats) @(posedge clk);
  drv[p].hold = 1'b1;
endtask

// Holds every port, so that packets queued next start in one cycle
function automatic void hold_ports(input bit value);
  for (int p = 0; p < NUM_PORTS; p++) drv[p].hold = value;
endfunction

task automatic release_ports();
  @(negedge clk);
  hold_ports(1'b0);
endtask

task automatic port_counts(input int p, output longint counts[$]);
  logic [31:0] value;
  counts.delete();
  for (int r = 0; r < NUM_DROP_REASONS; r++) begin
    host.port_count(p, r, value);
    counts.push_back(longint'(value));
  end
endtask

// The one reason that rose on a port between two readings
function automatic int raised_reason(input longint old_counts[$], input longint new_counts[$]);
  int reason;
  reason = -1;
  for (int r = 1; r < NUM_DROP_REASONS; r++) begin
    if (new_counts[r] != old_counts[r]) begin
      if (reason >= 0 || new_counts[r] != old_counts[r] + 1) return -2;
      reason = r;
    end
  end
  if (new_counts[0] != old_counts[0]) return (reason >= 0 || new_counts[0] != old_counts[0] + 1) ? -2 : 0;
  return reason;
endfunction

// Moves one predicted outcome of a port to the reason the engine counted,
// where the specification allows either
function automatic void take_outcome(input int p, input int predicted, input int seen);
  model.predicted[p][predicted]--;
  model.predicted[p][seen]++;
endfunction

task automatic command_start(input kin_cmd_e op, input int g, output int response);
  host.write_response(host.REG_CMD, {6'd0, 10'(g), 14'd0, 2'(op)}, response);
endtask

task automatic command_busy(output bit busy);
  logic [31:0] value;
  host.read(host.REG_CMD_STATUS, value);
  busy = value[0];
endtask

task automatic command_finish(output int status);
  logic [31:0] value;
  int          polls;
  polls = 0;
  do begin
    host.read(host.REG_CMD_STATUS, value);
    polls++;
    if (polls > 100000) kin_fail("group command never completed");
  end while (value[0] || !value[1]);
  status = int'(value[6:4]);
endtask

// Every bank's accounts against the model, with no packet landing. Free
// slots exceed the uncharged ones by the never-written slots of chunks still
// collecting.
task automatic check_pools_model();
  for (int k = 0; k < NUM_BANKS; k++) begin
    int avail;
    int unfilled;
    int free_slots;
    int charged;
    int want;
    host.pool(k, avail, unfilled, free_slots, charged);
    want = BANK_SLOTS - model.bank_charged(k);
    if (avail != want) kin_fail($sformatf("POOL_AVAIL[%0d] = %0d, model %0d", k, avail, want));
    if (charged != model.bank_charged(k)) begin
      kin_fail($sformatf("POOL_CHARGED[%0d] = %0d, model %0d", k, charged, model.bank_charged(k)));
    end
    want = BANK_SLOTS - model.bank_charged(k) + model.never_written(k);
    if (free_slots != want) kin_fail($sformatf("POOL_FREE[%0d] = %0d, model %0d", k, free_slots, want));
    want = model.bank_unfilled(k, -1);
    if (unfilled != want) kin_fail($sformatf("POOL_UNFILLED[%0d] = %0d, model %0d", k, unfilled, want));
  end
endtask

task automatic pool_free(input int bank, output int value);
  logic [31:0] word;
  host.read(host.REG_POOL + 16'(16 * bank + 8), word);
  value = int'(word);
endtask

task automatic expect_irq(input logic [3:0] bits);
  logic [31:0] value;
  repeat (2) @(posedge clk);
  host.read(host.REG_IRQ_STATUS, value);
  if ((value[3:0] & bits) != bits) kin_fail($sformatf("IRQ_STATUS %h, bits %b expected", value, bits));
  if (!irq) kin_fail($sformatf("interrupt low with IRQ_STATUS %h", value));
  host.write(host.REG_IRQ_STATUS, 32'hF);
  repeat (2) @(posedge clk);
  if (irq) kin_fail("interrupt still high after clearing IRQ_STATUS");
endtask

function automatic kin_context nonroot_context(input int children, input int opcode, input int dtype,
                                               input int epoch, input int start_seq, input int reserve,
                                               input int parent_port, input int parent_child);
  kin_context ctx;
  ctx              = root_context(children, opcode, dtype, epoch, start_seq, reserve);
  ctx.root         = 1'b0;
  ctx.parent_port  = parent_port;
  ctx.parent_child = parent_child;
  return ctx;
endfunction

function automatic kin_packet stale_epoch(input int g, input int seq, input int child, input int count,
                                          input int epoch);
  kin_packet packet;
  packet = contribution(g, seq, child, count);
  packet.hdr.epoch = epoch;
  packet.finish();
  return packet;
endfunction

// -----------------------------------------------------------------------------
// T-INS-1: first chunks after install, in any order
// -----------------------------------------------------------------------------
task automatic test_case_install_first();
  int order[$];
  int count;
  start_engine();
  install(20, root_context(2, OP_SUM, DT_FP32, 4, 65534, 64), CST_OK);
  count = random_count(DT_FP32, 3);
  for (int i = 0; i < 4; i++) order.push_back(i);
  order.shuffle();
  foreach (order[i]) send_chunk(20, (65534 + order[i]) & 16'hFFFF, count);
  drain();
  check_pools_model();
  send_chunk(20, 2, count);
  drain();
  send_wait(contribution(20, 65534, 1, count), 200);
  send_wait(contribution(20, 65535, 0, count), 200);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-PL-1: one entry on both admission lanes in one cycle
// -----------------------------------------------------------------------------
task automatic test_case_same_entry();
  kin_packet   first;
  kin_packet   second;
  longint      port0[$];
  longint      port2[$];
  longint      later0[$];
  longint      later2[$];
  int          count;
  start_engine();
  install(21, root_context(2, OP_MAX, DT_BF16, 8, 500, 64), CST_OK);
  count = random_count(DT_BF16, 3);

  hold_ports(1'b1);
  send(contribution(21, 500, 0, count));
  send(contribution(21, 500, 1, count));
  release_ports();
  drain();

  // Two copies of child 0's chunk on ports 0 and 2 in one cycle
  port_counts(0, port0);
  port_counts(2, port2);
  hold_ports(1'b1);
  first  = contribution(21, 501, 0, count);
  second = first.copy();
  drv[0].send(first);
  drv[2].send(second);
  release_ports();
  wait_sent();
  repeat (100) @(posedge clk);
  port_counts(0, later0);
  port_counts(2, later2);
  if (raised_reason(port0, later0) + raised_reason(port2, later2) != DROP_DUPLICATE ||
      raised_reason(port0, later0) * raised_reason(port2, later2) != 0) begin
    kin_fail($sformatf("two copies in one cycle counted as reasons %0d and %0d", raised_reason(port0, later0),
                       raised_reason(port2, later2)));
  end
  if (raised_reason(port2, later2) == DROP_NONE) begin
    take_outcome(0, DROP_NONE, DROP_DUPLICATE);
    take_outcome(2, DROP_DUPLICATE, DROP_NONE);
  end
  send(contribution(21, 501, 1, count));
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-PL-2: each child sends chunk s + 4 as soon as it holds result s
// -----------------------------------------------------------------------------
task automatic window_child(input int g, input int child, input int first, input int last, input int count);
  for (int s = first; s <= last; s++) begin
    while (held_seq[g][child][(s - CHUNK_WINDOW) % 8] != ((s - CHUNK_WINDOW) & 16'hFFFF)) @(negedge clk);
    send(contribution(g, s & 16'hFFFF, child, count));
  end
endtask

task automatic test_case_next_chunk();
  int count;
  start_engine();
  install(22, root_context(2, OP_SUM, DT_INT32, 1, 10, 64), CST_OK);
  count = random_count(DT_INT32, 2);
  for (int s = 10; s < 14; s++) send_chunk(22, s, count);
  fork
    window_child(22, 0, 14, 22, count);
    window_child(22, 1, 14, 22, count);
  join
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-PL-3: an acknowledgement and the release of its chunk in one cycle
// -----------------------------------------------------------------------------
task automatic test_case_ack_release();
  kin_packet ack;
  longint    old_counts[$];
  longint    new_counts[$];
  longint    model_unexpected;
  int        reason;
  int        model_reason;
  int        count;
  start_engine();
  install(23, root_context(2, OP_MIN, DT_FP16, 2, 0, 64), CST_OK);
  count = random_count(DT_FP16, 3);
  for (int s = 0; s < 4; s++) send_chunk(23, s, count);
  drain();
  send_wait(acknowledgement(23, 0, 0));

  // Child 1's ACK for chunk 0 on port 5 beside its chunk 4 header on port 1.
  // Taken before the release it completes the entry, after it the ACK matches
  // no waiting entry and is UNEXPECTED.
  port_counts(5, old_counts);
  model_unexpected = model.predicted[5][DROP_UNEXPECTED];
  hold_ports(1'b1);
  send(contribution(23, 4, 0, count));
  send(contribution(23, 4, 1, count));
  ack = acknowledgement(23, 0, 1);
  drv[5].send(ack);
  release_ports();
  drain();
  port_counts(5, new_counts);
  reason = raised_reason(old_counts, new_counts);
  model_reason = (model.predicted[5][DROP_UNEXPECTED] != model_unexpected) ? DROP_UNEXPECTED : DROP_NONE;
  $display("ack beside the release: engine %s, model %s", drop_name(reason < 0 ? 0 : reason),
           drop_name(model_reason));
  if (reason != DROP_NONE && reason != DROP_UNEXPECTED) begin
    kin_fail($sformatf("ack beside the release counted as reason %0d", reason));
  end
  if (reason != model_reason) begin
    take_outcome(5, model_reason, reason);
    if (reason == DROP_UNEXPECTED) errlog_expect.push_back('{int'(DROP_UNEXPECTED), 5, 1, 23, 0, null});
    else void'(errlog_expect.pop_back());
  end

  // Entry 0 now serves chunk 8
  for (int s = 5; s < 8; s++) send_chunk(23, s, count);
  drain();
  send_chunk(23, 8, count);
  drain();
  check_counters();
  check_errlog();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-MC-1: acknowledgement free during a running replay
// -----------------------------------------------------------------------------
task automatic test_case_ack_replay();
  int     count;
  int     beats;
  int     bank;
  int     free_before;
  int     free_after;
  longint results_before;
  start_engine();
  install(24, root_context(2, OP_SUM, DT_FP32, 6, 40, 64), CST_OK);
  count = random_count(DT_FP32, 32);
  beats = beats_of(count, DT_FP32);
  bank  = result_child_of(40, 24, 2) % NUM_BANKS;
  send_chunk(24, 40, count);
  drain();

  // The replay to child 0 sends its header and stalls. The result has 32
  // beats, so that the replay is still reading it while port 0 is stalled.
  mon[0].ready_mode   = 3;
  mon[0].ready_budget = 1;
  send_wait(contribution(24, 40, 0, count), 100);
  if (mon[0].ready_budget != 0) kin_fail("the replay did not start");
  pool_free(bank, free_before);
  send_wait(acknowledgement(24, 40, 0));
  send_wait(acknowledgement(24, 40, 1));
  pool_free(bank, free_after);
  if (free_after != free_before) begin
    kin_fail($sformatf("result slots freed while the replay reads them: POOL_FREE[%0d] %0d to %0d", bank,
                       free_before, free_after));
  end

  // The last ACK cancels queued jobs only, so the running replay must end
  if (mon[0].assembling[VC_RESULT] == null) kin_fail("the replay is not in progress on port 0");
  results_before = mon[0].packets[VC_RESULT];
  mon[0].ready_mode = 0;
  drain();
  if (mon[0].packets[VC_RESULT] != results_before + 1) kin_fail("the running replay did not finish");
  pool_free(bank, free_after);
  if (free_after != free_before + beats) begin
    kin_fail($sformatf("POOL_FREE[%0d] %0d after the replay ended, %0d expected", bank, free_after,
                       free_before + beats));
  end
  send_wait(contribution(24, 40, 0, count), 200);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-MC-2: replay flood while the multicasts are queued
// -----------------------------------------------------------------------------
task automatic test_case_replay_flood();
  int count;
  start_engine();
  install(25, root_context(2, OP_MAX, DT_FP32, 3, 100, 64), CST_OK);
  count = random_count(DT_FP32, 2);
  mon[0].ready_mode = 2;
  mon[1].ready_mode = 2;
  send_chunk(25, 100, count);
  send_chunk(25, 101, count);
  wait_sent();
  repeat (200) @(posedge clk);

  // Replays are optional here: none may be queued behind a queued multicast
  model.replay_optional = 1'b1;
  for (int i = 0; i < 3; i++) begin
    send(contribution(25, 100, 0, count));
    send(contribution(25, 100, 1, count));
    wait_sent();
    repeat (50) @(posedge clk);
  end
  @(negedge clk);
  model.replay_optional = 1'b0;
  mon[0].ready_mode = 0;
  mon[1].ready_mode = 0;
  drain();

  for (int s = 102; s < 110; s++) begin
    send_chunk(25, s, count);
    if (s % 4 == 1) drain();
  end
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-MC-3: the parent's result while a resend reads the partial
// -----------------------------------------------------------------------------
task automatic test_case_resend_parent();
  kin_packet packet;
  longint    old_counts[$];
  longint    new_counts[$];
  int        reason;
  int        count;
  start_engine();
  install(26, nonroot_context(2, OP_SUM, DT_FP32, 11, 13, 64, 50, 3), CST_OK);
  count = random_count(DT_FP32, 32);
  send_chunk(26, 13, count);
  drain();

  // Resend of partial 13 on port 5 stalls after its header. The partial has
  // 32 beats, so that the job is still reading it while the port is stalled.
  mon[5].ready_mode   = 3;
  mon[5].ready_budget = 1;
  send_wait(contribution(26, 13, 1, count), 100);
  if (mon[5].ready_budget != 0) kin_fail("the resend did not start");

  port_counts(5, old_counts);
  send_wait(parent_result(26, 13, count), 100);
  port_counts(5, new_counts);
  reason = raised_reason(old_counts, new_counts);
  $display("parent's result during the resend: %s", drop_name(reason < 0 ? 0 : reason));
  if (reason != DROP_DUPLICATE) begin
    kin_fail($sformatf("parent's result during the resend counted as reason %0d, not DUPLICATE", reason));
  end
  mon[5].ready_mode = 0;
  drain();

  // The second result lands slowly, and child 0 retransmits meanwhile
  packet = parent_result(26, 13, count);
  send(packet);
  stall_after(5, VC_RESULT, 2);
  packet = contribution(26, 13, 0, count);
  packet.forced_outcome = DROP_DUPLICATE;
  send(packet);
  while (!drv[0].idle()) @(posedge clk);
  repeat (100) @(posedge clk);
  drv[5].hold = 1'b0;
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-MC-4 and the chunk timeout: a wrong count fixes the chunk until it times out
// -----------------------------------------------------------------------------
task automatic test_case_count_timeout();
  kin_context  ctx;
  logic [31:0] value;
  longint      start;
  start_engine();
  host.write(host.REG_IRQ_ENABLE, 32'h8);
  ctx         = root_context(2, OP_SUM, DT_FP32, 12, 700, 64);
  ctx.timeout = 1;
  install(27, ctx, CST_OK);
  send_wait(contribution(27, 700, 0, 100));
  send_wait(contribution(27, 700, 1, 512));

  start = cycle;
  do begin
    repeat (256) @(posedge clk);
    host.read(host.REG_TIMEOUTS, value);
    if (cycle - start > 400000) kin_fail("the chunk did not time out in 400,000 cycles");
  end while (value == 0);
  $display("chunk timed out %0d cycles after its first admission", cycle - start);
  if (value != 1) kin_fail($sformatf("TIMEOUTS = %0d", value));
  if (cycle - start < 1024) kin_fail("chunk discarded before its timeout");
  model.discard(27, 700);
  expect_irq(4'h8);
  repeat (50) @(posedge clk);
  check_pools_model();

  send_chunk(27, 700, 512);
  drain();
  send_chunk(27, 701, 512);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-MC-5: a discard after the chunk was fully seen releases nothing twice
// -----------------------------------------------------------------------------
task automatic test_case_discard_seen();
  kin_packet packet;
  int        count;
  start_engine();
  install(28, root_context(2, OP_MIN, DT_E4M3, 5, 200, 64), CST_OK);
  count = random_count(DT_E4M3, 4);
  for (int s = 200; s < 204; s++) send_chunk(28, s, count);
  drain();

  packet        = contribution(28, 204, 0, count);
  packet.poison = 1'b1;
  send(packet);
  stall_after(0, VC_CONTRIB, 2);
  send_alone(contribution(28, 204, 1, count), 100);
  drv[0].hold = 1'b0;
  wait_sent();
  repeat (200) @(posedge clk);

  send_chunk(28, 204, count);
  drain();
  send_chunk(28, 208, count);
  drain();
  check_counters();
  check_errlog();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// T-AB-1: abort with half the operands present
// -----------------------------------------------------------------------------
task automatic test_case_abort_half();
  kin_packet packet;
  int        response;
  int        status;
  bit        busy;
  int        count;
  start_engine();
  host.write(host.REG_IRQ_ENABLE, 32'h1);
  install(29, root_context(2, OP_SUM, DT_BF16, 50, 300, 64), CST_OK);
  host.write(host.REG_IRQ_STATUS, 32'hF);
  count = random_count(DT_BF16, 8);
  send_chunk(29, 300, count);
  drain();

  // Child 0's chunk 301 stalls mid-packet
  packet = contribution(29, 301, 0, count);
  packet.forced_outcome = DROP_DISCARD;
  packet.stopped        = 1'b1;
  send(packet);
  stall_after(0, VC_CONTRIB, 3);
  repeat (50) @(posedge clk);

  command_start(CMD_ABORT, 29, response);
  if (response != 0) kin_fail($sformatf("CMD write for the abort answered %0d", response));
  repeat (100) @(posedge clk);
  command_busy(busy);
  if (!busy) kin_fail("abort completed while a packet of the group was still landing");

  // A second command while the abort runs is refused
  command_start(CMD_READ, 0, response);
  if (response != host.RESP_SLVERR) kin_fail($sformatf("CMD write during a command answered %0d", response));
  if (irq) kin_fail("interrupt before the abort completed");

  drv[0].hold = 1'b0;
  command_finish(status);
  if (status != CST_OK) kin_fail($sformatf("abort returned %0d", status));
  void'(model.abort(29));
  expect_irq(4'h1);
  wait_sent();
  repeat (20) @(posedge clk);
  @(negedge clk);
  model.forget_group(29);
  check_pools_free();

  // Packets of the old epoch, before and after the group is installed again
  send_wait(contribution(29, 301, 0, count));
  send_wait(contribution(29, 301, 1, count));
  install(29, root_context(2, OP_SUM, DT_BF16, 51, 300, 64), CST_OK);
  send_wait(stale_epoch(29, 300, 0, count, 50));
  send_wait(stale_epoch(29, 300, 1, count, 50));
  send_chunk(29, 300, count);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Abort during a multicast
// -----------------------------------------------------------------------------
task automatic test_case_abort_multicast();
  int response;
  int status;
  bit busy;
  int count;
  start_engine();
  install(30, root_context(8, OP_SUM, DT_FP16, 7, 0, 64), CST_OK);
  count = random_count(DT_FP16, 32);

  // Port 3 takes three beats of the 32-beat result, so the round stalls
  // with most of the result still to be read
  mon[3].ready_mode   = 3;
  mon[3].ready_budget = 3;
  send_chunk(30, 0, count);
  while (mon[3].ready_budget != 0) @(posedge clk);
  repeat (20) @(posedge clk);

  command_start(CMD_ABORT, 30, response);
  if (response != 0) kin_fail($sformatf("CMD write for the abort answered %0d", response));
  repeat (100) @(posedge clk);
  command_busy(busy);
  if (!busy) kin_fail("abort completed while the multicast was running");
  mon[3].ready_mode = 0;
  command_finish(status);
  if (status != CST_OK) kin_fail($sformatf("abort returned %0d", status));
  void'(model.abort(30));

  // The running multicast finished on every port with the old epoch
  repeat (20) @(posedge clk);
  @(negedge clk);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (mon[p].packets[VC_RESULT] != 1 || mon[p].assembling[VC_RESULT] != null) begin
      kin_fail($sformatf("port %0d: %0d results after the abort, one unfinished: %0d", p,
                         mon[p].packets[VC_RESULT], mon[p].assembling[VC_RESULT] != null));
    end
  end
  model.forget_group(30);
  check_pools_free();

  install(30, root_context(8, OP_SUM, DT_FP16, 8, 0, 64), CST_OK);
  send_chunk(30, 0, count);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Duplicates after completion, and a replay before it
// -----------------------------------------------------------------------------
task automatic test_case_duplicate_done();
  int count;
  start_engine();
  install(31, root_context(3, OP_SUM, DT_E5M2, 2, 5, 64), CST_OK);
  count = random_count(DT_E5M2, 2);
  send_chunk(31, 5, count);
  send_chunk(31, 6, count);
  drain();
  for (int c = 0; c < 3; c++) send_wait(acknowledgement(31, 5, c));
  send_wait(contribution(31, 5, 1, count), 200);
  send_wait(acknowledgement(31, 5, 1));
  send_wait(contribution(31, 6, 2, count), 200);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Discard with a packet still landing
// -----------------------------------------------------------------------------
task automatic test_case_discard_landing();
  kin_packet packet;
  int        count;
  start_engine();
  install(32, root_context(2, OP_MAX, DT_INT32, 9, 60, 64), CST_OK);
  count = random_count(DT_INT32, 6);
  packet = contribution(32, 60, 0, count);
  packet.forced_outcome = DROP_DISCARD;
  packet.stopped        = 1'b1;
  send(packet);
  stall_after(0, VC_CONTRIB, 2);
  packet        = contribution(32, 60, 1, count);
  packet.poison = 1'b1;
  send_alone(packet, 100);
  drv[0].hold = 1'b0;
  wait_sent();
  repeat (100) @(posedge clk);
  check_pools_model();
  send_chunk(32, 60, count);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Replay of each of the four retained results, and retention of exactly four
// -----------------------------------------------------------------------------
task automatic test_case_replay_four();
  int count;
  start_engine();
  install(33, root_context(4, OP_MIN, DT_FP32, 3, 65530, 64), CST_OK);
  count = random_count(DT_FP32, 2);
  for (int s = 0; s < 4; s++) send_chunk(33, (65530 + s) & 16'hFFFF, count);
  drain();
  for (int s = 0; s < 4; s++) send_wait(contribution(33, (65530 + s) & 16'hFFFF, s, count), 200);
  drain();
  send_chunk(33, 65534, count);
  drain();
  send_wait(contribution(33, 65530, 0, count), 200);
  send_wait(contribution(33, 65531, 2, count), 200);
  send_wait(contribution(33, 65534, 3, count), 200);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Late errors on contributions and on the parent's result
// -----------------------------------------------------------------------------
task automatic test_case_late_errors();
  kin_packet packet;
  int        count;
  start_engine();
  install(34, nonroot_context(3, OP_SUM, DT_BF16, 4, 16, 64, 40, 2), CST_OK);
  count = random_count(DT_BF16, 3);
  send_chunk(34, 16, count);
  drain();

  // Poisoned result: the chunk is discarded and collected again
  packet        = parent_result(34, 16, count);
  packet.poison = 1'b1;
  send_wait(packet, 200);
  check_pools_model();
  send_chunk(34, 16, count);
  drain();

  // Result that ends a beat early
  packet = parent_result(34, 16, count);
  packet.data.delete(packet.data.size() - 1);
  packet.keep.delete(packet.keep.size() - 1);
  packet.last.delete(packet.last.size() - 1);
  packet.last[packet.last.size() - 1] = 1'b1;
  send_wait(packet, 200);
  check_pools_model();
  send_chunk(34, 16, count);
  drain();
  send_wait(parent_result(34, 16, count), 200);
  drain();

  // Contributions of chunk 17: one poisoned, one short
  send_wait(contribution(34, 17, 0, count), 100);
  packet        = contribution(34, 17, 1, count);
  packet.poison = 1'b1;
  send_wait(packet, 200);
  send_wait(contribution(34, 17, 0, count), 100);
  packet = contribution(34, 17, 2, count);
  packet.data.delete(packet.data.size() - 1);
  packet.keep.delete(packet.keep.size() - 1);
  packet.last.delete(packet.last.size() - 1);
  packet.last[packet.last.size() - 1] = 1'b1;
  send_wait(packet, 200);
  check_pools_model();
  send_chunk(34, 17, count);
  drain();
  send_wait(parent_result(34, 17, count), 200);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Retire refused with BUSY and retire by epoch
// -----------------------------------------------------------------------------
task automatic test_case_retire();
  logic [31:0] control;
  logic [31:0] state;
  int          status;
  int          count;
  start_engine();
  install(35, root_context(2, OP_SUM, DT_FP32, 9, 0, 64), CST_OK);
  count = random_count(DT_FP32, 32);

  // Chunk collecting. A refused retire leaves the group active.
  send_wait(contribution(35, 0, 0, count));
  host.retire(35, 9, status);
  if (status != CST_BUSY || model.retire(35, 9) != CST_BUSY) begin
    kin_fail($sformatf("retire with a chunk collecting returned %0d", status));
  end
  host.read_group(35, status, control, state);
  if (status != CST_OK || state[1:0] != GS_ACTIVE) begin
    kin_fail($sformatf("read after a refused retire: status %0d STG_STATE %h", status, state));
  end

  // Result final with its multicast held on port 1
  mon[1].ready_mode = 2;
  send_wait(contribution(35, 0, 1, count), 200);
  host.retire(35, 9, status);
  if (status != CST_BUSY) kin_fail($sformatf("retire with a multicast queued returned %0d", status));
  mon[1].ready_mode = 0;
  drain();

  host.retire(35, 10, status);
  if (status != CST_EPOCH) kin_fail($sformatf("retire with a wrong epoch returned %0d", status));
  host.retire(35, 9, status);
  if (status != CST_OK) kin_fail($sformatf("retire of a drained group returned %0d", status));
  void'(model.retire(35, 9));
  check_pools_free();
  send_wait(contribution(35, 1, 0, count));
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Error log overflow
// -----------------------------------------------------------------------------
task automatic test_case_errlog_overflow();
  kin_packet packet;
  start_engine();
  host.write(host.REG_IRQ_ENABLE, 32'h6);
  install(36, root_context(2, OP_SUM, DT_FP32, 1, 0, 64), CST_OK);
  for (int i = 0; i < 20; i++) begin
    case (i % 3)
      0: packet = contribution(37, i, 0, 8);
      1: packet = stale_epoch(36, 0, 1, 8, 2);
      default: begin
        packet = contribution(36, 0, 0, 8);
        packet.ext_port = 63;
      end
    endcase
    send_wait(packet, 20);
  end
  repeat (100) @(posedge clk);
  check_errlog();
  expect_irq(4'h6);

  // A pop makes room and clears the overflow flag
  host.write(host.REG_ERRLOG_POP, 32'd1);
  void'(errlog_expect.pop_front());
  errlog_overflow = 1'b0;
  check_errlog();
  send_wait(contribution(38, 0, 1, 8));
  send_wait(contribution(39, 0, 1, 8));
  check_errlog();
  expect_irq(4'h6);
  pop_errlog();
  check_errlog();
  send_chunk(36, 0, 8);
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Non-root groups of 1, 8, 9 and 32 children
// -----------------------------------------------------------------------------
task automatic test_case_nonroot_sizes();
  int sizes[4] = '{1, 8, 9, 32};
  int count[4];
  start_engine();
  foreach (sizes[i]) begin
    install(40 + i, nonroot_context(sizes[i], $urandom_range(2), $urandom_range(5), i + 1, 1000 * i, 64, 60 - i,
                                    i + 1), CST_OK);
    count[i] = random_count(model.group[40 + i].ctx.dtype, $urandom_range(4, 1));
  end
  foreach (sizes[i]) begin
    send_chunk(40 + i, 1000 * i, count[i]);
    send_chunk(40 + i, 1000 * i + 1, count[i]);
  end
  drain();

  // A retransmission resends the partial
  foreach (sizes[i]) send_wait(contribution(40 + i, 1000 * i, sizes[i] - 1, count[i]), 200);
  drain();

  foreach (sizes[i]) begin
    send(parent_result(40 + i, 1000 * i, count[i]));
    send(parent_result(40 + i, 1000 * i + 1, count[i]));
  end
  drain();
  for (int s = 2; s < 5; s++) begin
    foreach (sizes[i]) send_chunk(40 + i, 1000 * i + s, count[i]);
    drain();
    foreach (sizes[i]) send(parent_result(40 + i, 1000 * i + s, count[i]));
    drain();
  end
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Every arrival order of one chunk gives the same result
// -----------------------------------------------------------------------------
task automatic test_case_permutations();
  beat_t operands[4][$];
  int    count;
  start_engine();
  install(41, root_context(4, OP_SUM, DT_FP32, 1, 0, 64), CST_OK);
  count = random_count(DT_FP32, 2);
  for (int c = 0; c < 4; c++) begin
    kin_packet packet;
    packet      = contribution(41, 0, c, count);
    operands[c] = packet.payload;
  end

  // Permutation k in the factorial number system, all on port 0 so that
  // the arrival order is the order sent
  for (int k = 0; k < 24; k++) begin
    int left[$];
    int rest;
    left = '{0, 1, 2, 3};
    rest = k;
    for (int n = 4; n > 0; n--) begin
      int        pick;
      int        child;
      kin_packet packet;
      pick  = rest % n;
      rest  = rest / n;
      child = left[pick];
      left.delete(pick);
      packet         = contribution(41, k, child, count);
      packet.payload = operands[child];
      packet.finish();
      drv[0].send(packet);
    end
    if (k % 4 == 3) drain();
  end
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Packets of every child on random ports, both channels back to back
// -----------------------------------------------------------------------------
task automatic test_case_port_mix();
  int count[6];
  start_engine();
  for (int g = 0; g < 4; g++) install(60 + g, root_context(8, $urandom_range(2), $urandom_range(5), g, 0, 100), CST_OK);
  install(64, nonroot_context(8, OP_SUM, DT_INT32, 3, 0, 100, 33, 0), CST_OK);
  install(65, nonroot_context(16, OP_MAX, DT_FP16, 4, 0, 100, 34, 1), CST_OK);
  for (int g = 0; g < 6; g++) count[g] = random_count(model.group[60 + g].ctx.dtype, $urandom_range(6, 1));

  for (int s = 0; s < 8; s++) begin
    // Non-root children keep the window on results that came from the parent
    if (s >= CHUNK_WINDOW) for (int g = 4; g < 6; g++) wait_held(60 + g, s - CHUNK_WINDOW);
    for (int g = 0; g < 6; g++) begin
      int order[$];
      for (int c = 0; c < model.group[60 + g].ctx.children; c++) order.push_back(c);
      order.shuffle();
      foreach (order[i]) drv[$urandom_range(NUM_PORTS - 1)].send(contribution(60 + g, s, order[i], count[g]));
    end

    // Results of the previous chunk from the parents beside these, each once
    // its partial has gone up
    if (s > 0) begin
      for (int g = 4; g < 6; g++) begin
        while (partial_seq[60 + g][(s - 1) % 8] != s - 1) @(negedge clk);
        drv[$urandom_range(NUM_PORTS - 1)].send(parent_result(60 + g, s - 1, count[g]));
      end
    end
    if (s % 4 == 3) drain();
  end
  drain();
  for (int g = 4; g < 6; g++) send(parent_result(60 + g, 7, count[g]));
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Concurrent requests on one resource
// -----------------------------------------------------------------------------
task automatic test_case_concurrent();
  kin_packet   packet;
  logic [31:0] value;
  int          read_resp;
  int          write_resp;
  int          count;
  start_engine();
  install(45, root_context(8, OP_SUM, DT_FP32, 2, 0, 100), CST_OK);
  install(46, root_context(16, OP_MIN, DT_BF16, 2, 0, 100), CST_OK);
  count = random_count(DT_FP32, 8);

  // Two admissions to bank 0 in one cycle
  hold_ports(1'b1);
  drv[0].send(contribution(46, 0, 0, count));
  drv[1].send(contribution(46, 0, 8, count));
  release_ports();
  for (int c = 1; c < 16; c++) if (c != 8) send(contribution(46, 0, c, count));
  drain();

  // A duplicate that arrives while the original lands
  send(contribution(45, 0, 3, count));
  stall_after(3, VC_CONTRIB, 2);
  drv[3].hold    = 1'b0;
  packet         = contribution(45, 0, 3, count);
  packet.forced_outcome = DROP_DUPLICATE;
  drv[4].send(packet);
  for (int c = 0; c < 8; c++) if (c != 3) send(contribution(45, 0, c, count));
  drain();

  // A retransmission while the chunk is in the tree
  for (int c = 0; c < 7; c++) send(contribution(45, 1, c, count));
  wait_sent();
  repeat (50) @(posedge clk);
  send(contribution(45, 1, 7, count));
  while (!drv[7].idle()) @(posedge clk);
  packet = contribution(45, 1, 0, count);
  packet.forced_outcome = DROP_DUPLICATE;
  drv[6].send(packet);
  drain();

  // AXI4-Lite read and write of one register in one cycle
  host.write(host.REG_STG_SEQ, 32'h0000_1111);
  host.read_write(host.REG_STG_SEQ, value, read_resp, host.REG_STG_SEQ, 32'h0000_2222, write_resp);
  if (read_resp != 0 || write_resp != 0 || value != 32'h0000_1111) begin
    kin_fail($sformatf("read beside a write of STG_SEQ returned %h (responses %0d %0d)", value, read_resp,
                       write_resp));
  end
  host.read(host.REG_STG_SEQ, value);
  if (value != 32'h0000_2222) kin_fail($sformatf("STG_SEQ %h after the write", value));
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Reset with every port busy, then traffic in the first cycle
// -----------------------------------------------------------------------------
task automatic test_case_reset_busy();
  logic [31:0] value;
  kin_context  ctx;
  int          response;
  int          waited;
  bit          seen;
  start_engine();
  for (int p = 0; p < NUM_PORTS; p++) begin
    mon[p].ready_mode    = 1;
    mon[p].ready_percent = 50;
  end
  for (int g = 0; g < 8; g++) install(g, root_context(8, OP_SUM, DT_FP32, 1, 0, 100), CST_OK);
  for (int round = 0; round < 4; round++) begin
    for (int g = 0; g < 8; g++) send_chunk(g, round, random_count(DT_FP32, $urandom_range(12, 4)));
  end
  seen = 1'b0;
  for (int i = 0; i < 3000 && !seen; i++) begin
    @(posedge clk);
    seen = (&rx_tvalid) && (&tx_tvalid);
  end
  if (!seen) kin_fail("no cycle with every port busy in both directions");

  // Reset with packets in flight both ways
  scoreboard_on = 1'b0;
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  model.reset();
  clear_held();
  for (int p = 0; p < NUM_PORTS; p++) begin
    drv[p].flush();
    drv[p].done.delete();
    drv[p].clear_counts();
    mon[p].received.delete();
    mon[p].clear_counts();
    mon[p].ready_mode = 0;
  end
  errlog_expect.delete();

  // A header waits on every port from the first cycle after reset, and is
  // taken only once link-ready rises
  ctx = root_context(8, OP_MAX, DT_FP16, 2, 0, 100);
  for (int p = 0; p < NUM_PORTS; p++) begin
    drv[p].eager = 1'b1;
    drv[p].send(contribution_of(ctx, 0, 0, p, random_count(DT_FP16, 3)));
  end
  rst_n <= 1'b1;
  fork
    host.read_response(host.REG_ID, value, response);
    begin
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!arready && waited < 20);
    end
  join
  if (waited > 2) kin_fail($sformatf("AXI4-Lite read accepted %0d cycles after reset ended", waited - 1));
  if (response != 0 || value != 32'h4B49_4E41) kin_fail($sformatf("first read after reset: %h resp %0d", value,
                                                                   response));
  scoreboard_on = 1'b1;
  check_pools_free();

  repeat (20) @(posedge clk);
  if (rx_tready !== '0 || link_ready !== '0) kin_fail("a port took a beat before enable");
  install(0, ctx, CST_OK);
  fork
    host.write(host.REG_CTRL, 32'h0000_0801);
    begin
      // Link-ready rose at the edge before the first negedge that shows it,
      // so the waiting header is taken at the next edge
      do @(negedge clk); while (link_ready !== '1);
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (drv[p].active[VC_CONTRIB] == null) kin_fail($sformatf("port %0d took no beat in the first cycle", p));
      end
      host.read_response(host.REG_STATUS, value, response);
    end
  join
  if (response != 0 || value[15:8] != 8'hFF) kin_fail($sformatf("STATUS %h resp %0d after enable", value, response));
  for (int p = 0; p < NUM_PORTS; p++) drv[p].eager = 1'b0;
  drain();
  send_chunk(0, 1, random_count(DT_FP16, 2));
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// One group draining the shared pool while others keep their share
// -----------------------------------------------------------------------------
// Group 50 has no reservation and 32 children, so each of its 32-beat chunks
// charges 128 slots in every bank at its first contribution, child 0's. Group
// 51 holds a reservation of 200 in bank 0 and group 52 holds none, so it draws
// on the shared pool with its fair share. Bank 0 holds the fewest shared
// slots. The other children of a charged chunk are never refused.
task automatic test_case_pool_share();
  int          used;
  int          refusals;
  longint      old_counts[$];
  longint      new_counts[$];
  start_engine();
  install(51, root_context(1, OP_SUM, DT_FP32, 5, 0, 200), CST_OK);
  install(50, root_context(32, OP_SUM, DT_FP32, 5, 0, 0), CST_OK);
  install(52, root_context(1, OP_SUM, DT_FP32, 5, 0, 0), CST_OK);
  used     = 0;
  refusals = 0;
  for (int s = 0; s < 8; s++) begin
    bit fits;
    fits = shared_charge_fits(used, BANK_SLOTS - 200 - used, 128, model.fair_num);
    port_counts(0, old_counts);
    send_wait(contribution(50, s, 0, 1024), 60);
    port_counts(0, new_counts);
    if (new_counts[DROP_NO_SPACE] != old_counts[DROP_NO_SPACE]) begin
      refusals++;
      if (fits) kin_fail($sformatf("chunk %0d refused for space with %0d shared slots in use", s, used));
    end else begin
      if (!fits) kin_fail($sformatf("chunk %0d charged beyond the fair share with %0d shared slots in use", s, used));
      used += 128;
      port_counts(0, old_counts);
      for (int c = 8; c < 32; c += 8) send_wait(contribution(50, s, c, 1024), 60);
      port_counts(0, new_counts);
      if (new_counts[DROP_NONE] != old_counts[DROP_NONE] + 3) kin_fail($sformatf("a later contribution of chunk %0d was not admitted", s));
    end
  end
  $display("pool: group 50 holds %0d slots of every bank after %0d refusals", used, refusals);
  if (refusals == 0) kin_fail("no chunk was refused for space, so the fairness rule did not run");
  check_pools_model();

  // The reserved group and the small one are still admitted
  port_counts(0, old_counts);
  for (int s = 0; s < 4; s++) send_chunk(51, s, 1024);
  drain();
  send_chunk(52, 0, 256);
  drain();
  port_counts(0, new_counts);
  if (new_counts[DROP_NO_SPACE] != old_counts[DROP_NO_SPACE]) kin_fail("a group within its reservation or share was refused");
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Replay and resend under the half-free rule of the job queues
// -----------------------------------------------------------------------------
// Ports 0 and 1 take no beat while fourteen multicasts of 16 beats wait for
// them, so that more than half of the result job queue stays taken and a
// retransmission gets no replay. The retransmission after the queue drains
// gets one. Send-ups and a resend repeat this on the contribution channel.
task automatic test_case_replay_half();
  int count;
  start_engine();
  for (int g = 70; g < 85; g++) install(g, root_context(2, OP_SUM, DT_FP32, 4, 0, 64), CST_OK);
  count = random_count(DT_FP32, 16);
  send_chunk(70, 0, count);
  drain();

  mon[0].ready_mode = 2;
  mon[1].ready_mode = 2;
  for (int g = 71; g < 85; g++) send_chunk(g, 0, count);
  wait_sent();
  repeat (400) @(posedge clk);

  @(negedge clk);
  model.queue_held = 1'b1;
  send_wait(contribution(70, 0, 0, count), 50);
  send_wait(contribution(70, 0, 1, count), 50);
  model.queue_held = 1'b0;
  mon[0].ready_mode = 0;
  mon[1].ready_mode = 0;
  drain();

  send_wait(contribution(70, 0, 1, count), 200);
  drain();
  for (int g = 70; g < 85; g++) begin
    int status;
    host.retire(g, 4, status);
    if (status != CST_OK || model.retire(g, 4) != CST_OK) begin
      kin_fail($sformatf("retire of group %0d returned %0d", g, status));
    end
  end

  // The same with fourteen send-ups for port 0 and a resend
  for (int g = 85; g < 100; g++) install(g, nonroot_context(2, OP_SUM, DT_FP32, 4, 0, 32, 50, 0), CST_OK);
  send_chunk(85, 0, count);
  drain();
  mon[0].ready_mode = 2;
  for (int g = 86; g < 100; g++) send_chunk(g, 0, count);
  wait_sent();
  repeat (400) @(posedge clk);

  @(negedge clk);
  model.queue_held = 1'b1;
  send_wait(contribution(85, 0, 1, count), 50);
  model.queue_held = 1'b0;
  mon[0].ready_mode = 0;
  drain();

  send_wait(contribution(85, 0, 1, count), 200);
  drain();
  check_counters();
  check_errlog();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Release before issue while the result free queue is busy
// -----------------------------------------------------------------------------
// Sixteen results of 32 beats in bank 0 are acknowledged together, so that
// their frees keep the bank's free queue busy while a two-child group runs one
// chunk after another. Each child sends chunk s + 4 as soon as it holds result
// s, which overruns the window if chunk s issued before the release of s - 4.
task automatic test_case_release_order();
  int count_long;
  int count_short;
  start_engine();
  for (int f = 0; f < 4; f++) install(100 + f, root_context(1, OP_SUM, DT_FP32, 3, 0, 128), CST_OK);
  install(104, root_context(2, OP_MAX, DT_BF16, 5, 40, 16), CST_OK);
  count_long  = random_count(DT_FP32, 32);
  count_short = random_count(DT_BF16, 1);
  for (int s = 40; s < 44; s++) send_chunk(104, s, count_short);
  drain();

  for (int round = 0; round < 3; round++) begin
    int first;
    first = 4 * round;
    for (int f = 0; f < 4; f++) begin
      for (int s = first; s < first + 4; s++) send(contribution(100 + f, s, 0, count_long));
    end
    drain();

    // Acknowledgements of every retained result, spread over the ports
    for (int f = 0; f < 4; f++) begin
      for (int s = first; s < first + 4; s++) begin
        kin_packet ack;
        ack      = acknowledgement(100 + f, s, 0);
        ack.port = (4 * f + s) % NUM_PORTS;
        send(ack);
      end
    end
    fork
      window_child(104, 0, 44 + 8 * round, 51 + 8 * round, count_short);
      window_child(104, 1, 44 + 8 * round, 51 + 8 * round, count_short);
    join
    drain();
  end
  check_counters();
  check_errlog();
  check_pools_model();
endtask
