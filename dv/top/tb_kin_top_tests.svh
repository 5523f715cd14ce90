// =============================================================================
// tb_kin_top_tests.svh : directed top-level tests
// =============================================================================

// -----------------------------------------------------------------------------
// Error log
// -----------------------------------------------------------------------------
function automatic longint errlog_decided(input errlog_t entry);
  if (entry.packet == null) return 0;
  if (entry.packet.header_exit >= 0) return entry.packet.header_exit;
  return entry.packet.last_cycle;
endfunction

// Settles the open alternatives of the expected entries from the engine's
// log. Each logged entry is matched in order: an open entry of the same
// packet key and an allowed reason takes that reason, one that does not match
// takes its unlogged choice, and a settled entry must match as before. Open
// entries beyond a log with room were not logged.
//
// The callers hand the work to one process and wait for it. Verilator copies
// a task or function into every caller, and the matching copied into each of
// the many callers of the error-log checks made one generated function too
// large to compile in reasonable time.
int errlog_follow_asked = 0;
int errlog_follow_done  = 0;

task automatic errlog_follow();
  int ticket;
  errlog_follow_asked++;
  ticket = errlog_follow_asked;
  wait (errlog_follow_done >= ticket);
endtask

initial begin : errlog_follower
  forever begin
    logic [31:0] status;
    logic [31:0] entries  [16];
    logic [31:0] sequences[16];
    wait (errlog_follow_asked > errlog_follow_done);
    if (errlog_prune()) begin
      host.read(host.REG_ERRLOG_STATUS, status);
      for (int i = 0; i < status[4:0]; i++) begin
        host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i), entries[i]);
        host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i + 4), sequences[i]);
      end
      errlog_settle(status, entries, sequences);
    end
    errlog_follow_done++;
  end
end

// Drops the unlogged outcomes whose alternative has closed, and tells whether
// any expected entry is still open
function automatic bit errlog_prune();
  bit any_open;
  // An unlogged outcome stays only while its alternative is open
  for (int i = errlog_expect.size() - 1; i >= 0; i--) begin
    if (!logged_reason(errlog_expect[i].reason) && !errlog_open(errlog_expect[i])) errlog_expect.delete(i);
  end
  any_open = 1'b0;
  foreach (errlog_expect[i]) if (errlog_open(errlog_expect[i])) any_open = 1'b1;
  return any_open;
endfunction

function automatic void errlog_settle(input logic [31:0] value, input logic [31:0] entries[16],
                                      input logic [31:0] sequences[16]);
  logic [31:0] entry;
  logic [31:0] sequence_word;
  errlog_t     kept[$];
  int          next;
  bit          sure_left;
  bit          open_left;

  // The engine logs a drop when it decides the header, which the model
  // takes as the cycle the header left the credit FIFO
  for (int i = 1; i < errlog_expect.size(); i++) begin
    errlog_t moved;
    int      k;
    moved = errlog_expect[i];
    k     = i;
    while (k > 0 && errlog_decided(errlog_expect[k-1]) > errlog_decided(moved)) begin
      errlog_expect[k] = errlog_expect[k-1];
      k--;
    end
    errlog_expect[k] = moved;
  end

  next = 0;
  for (int i = 0; i < value[4:0]; i++) begin
    bit matched;
    entry         = entries[i];
    sequence_word = sequences[i];
    matched = 1'b0;
    while (!matched && next < errlog_expect.size()) begin
      errlog_t candidate;
      bit      same_key;
      int      other;
      candidate = errlog_expect[next];
      next++;
      same_key = entry[6:4] == candidate.port && entry[12:8] == candidate.child &&
                 entry[25:16] == candidate.group && sequence_word[15:0] == candidate.seq;
      other    = model.alt_reason(candidate.packet);
      if (other < 0) begin
        if (!logged_reason(candidate.reason)) continue;
        kept.push_back(candidate);
        matched = 1'b1;
        continue;
      end
      if (same_key && int'(entry[3:0]) == candidate.reason && logged_reason(candidate.reason)) begin
        model.close_alt(candidate.packet.alt, 1'b0);
        kept.push_back(candidate);
        matched = 1'b1;
      end else if (same_key && int'(entry[3:0]) == other && logged_reason(other)) begin
        model.close_alt(candidate.packet.alt, 1'b1);
        candidate.reason = other;
        kept.push_back(candidate);
        matched = 1'b1;
      end else if (!logged_reason(candidate.reason)) begin
        model.close_alt(candidate.packet.alt, 1'b0);
      end else if (!logged_reason(other)) begin
        model.close_alt(candidate.packet.alt, 1'b1);
        candidate.reason = other;
      end else begin
        kept.push_back(candidate);
        matched = 1'b1;
      end
    end
    if (!matched) begin
      kin_fail($sformatf("ERRLOG_ENTRY[%0d] = %h/%h, no drop of the model allows it", i, entry, sequence_word));
    end
  end

  // Beyond the entries the engine holds
  sure_left = 1'b0;
  open_left = 1'b0;
  for (int k = next; k < errlog_expect.size(); k++) begin
    errlog_t candidate;
    int      other;
    candidate = errlog_expect[k];
    other     = model.alt_reason(candidate.packet);
    if (other < 0) begin
      if (!logged_reason(candidate.reason)) continue;
      sure_left = 1'b1;
      if (value[4:0] < 16) kept.push_back(candidate);
    end else if (value[4:0] < 16 || !value[8]) begin
      if (!logged_reason(candidate.reason)) begin
        model.close_alt(candidate.packet.alt, 1'b0);
      end else if (!logged_reason(other)) begin
        model.close_alt(candidate.packet.alt, 1'b1);
      end else begin
        sure_left = 1'b1;
        if (value[4:0] < 16) kept.push_back(candidate);
      end
    end else begin
      open_left = 1'b1;
    end
  end
  if (value[4:0] == 16 && (sure_left || (value[8] && (open_left || errlog_maybe_overflow)))) errlog_overflow = 1'b1;
  errlog_maybe_overflow = 1'b0;
  errlog_expect         = kept;
  errlog_take_model();
endfunction

task automatic check_errlog();
  logic [31:0] value;
  logic [31:0] entry;
  logic [31:0] sequence_word;
  errlog_follow();
  host.read(host.REG_ERRLOG_STATUS, value);
  if (value[4:0] != errlog_expect.size()) begin
    for (int i = 0; i < value[4:0]; i++) begin
      host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i), entry);
      host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i + 4), sequence_word);
      $display("ERRLOG_ENTRY[%0d] reason %s port %0d child %0d group %0d seq %0d", i, drop_name(entry[3:0]),
               entry[6:4], entry[12:8], entry[25:16], sequence_word[15:0]);
    end
    foreach (errlog_expect[i]) begin
      $display("expected[%0d] reason %s port %0d child %0d group %0d seq %0d", i, drop_name(errlog_expect[i].reason),
               errlog_expect[i].port, errlog_expect[i].child, errlog_expect[i].group, errlog_expect[i].seq);
    end
    kin_fail($sformatf("ERRLOG_STATUS holds %0d entries, expected %0d", value[4:0], errlog_expect.size()));
  end
  if (value[8] != errlog_overflow) kin_fail($sformatf("ERRLOG_STATUS overflow %0d", value[8]));
  foreach (errlog_expect[i]) begin
    host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i), entry);
    host.read(host.REG_ERRLOG_ENTRY + 16'(8 * i + 4), sequence_word);
    if (entry[3:0] != errlog_expect[i].reason || entry[6:4] != errlog_expect[i].port ||
        entry[12:8] != errlog_expect[i].child || entry[25:16] != errlog_expect[i].group ||
        sequence_word[15:0] != errlog_expect[i].seq) begin
      kin_fail($sformatf("ERRLOG_ENTRY[%0d] = %h/%h, expected reason %s port %0d child %0d group %0d seq %0d", i,
                         entry, sequence_word, drop_name(errlog_expect[i].reason), errlog_expect[i].port,
                         errlog_expect[i].child, errlog_expect[i].group, errlog_expect[i].seq));
    end
  end
endtask

task automatic pop_errlog();
  errlog_follow();
  while (errlog_expect.size() != 0) begin
    host.write(host.REG_ERRLOG_POP, 32'd1);
    void'(errlog_expect.pop_front());
  end
  errlog_overflow = 1'b0;
endtask

// -----------------------------------------------------------------------------
// One root group of 2 to 8 children
// -----------------------------------------------------------------------------
task automatic test_basic();
  kin_context  ctx;
  int          status;
  logic [31:0] control;
  logic [31:0] state;
  start_engine();
  ctx = root_context(6, OP_SUM, DT_FP32, 3, 100, 64);
  install(5, ctx, CST_OK);

  // Read back
  host.read_group(5, status, control, state);
  if (status != CST_OK || control[5:0] != 6 || control[7:6] != OP_SUM || control[10:8] != DT_FP32 ||
      control[11] != 1'b1 || control[23:16] != 3 || state[1:0] != GS_ACTIVE) begin
    kin_fail($sformatf("read of group 5: status %0d STG_CTRL %h STG_STATE %h", status, control, state));
  end

  for (int s = 100; s < 104; s++) send_chunk(5, s, random_count(DT_FP32, $urandom_range(8, 1)));
  drain();
  check_counters();
  check_errlog();

  // Retire: wrong epoch, then the group's own
  host.retire(5, 4, status);
  if (status != CST_EPOCH) kin_fail($sformatf("retire with a wrong epoch returned %0d", status));
  host.retire(5, 3, status);
  if (status != CST_OK) kin_fail($sformatf("retire returned %0d", status));
  void'(model.retire(5, 3));
  host.read_group(5, status, control, state);
  if (status != CST_INVALID) kin_fail($sformatf("read of a retired group returned %0d", status));
  send_wait(contribution(5, 104, 0, 8));
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Every type with every opcode, arrival permutations, partial last beats
// -----------------------------------------------------------------------------
task automatic test_types();
  start_engine();
  for (int dtype = 0; dtype <= DT_INT32; dtype++) begin
    for (int opcode = 0; opcode <= OP_MAX; opcode++) begin
      int         g;
      kin_context ctx;
      g   = 3 * dtype + opcode + 40;
      ctx = root_context($urandom_range(8, 2), opcode, dtype, $urandom_range(255), $urandom_range(65535), 40);
      install(g, ctx, CST_OK);
    end
  end
  for (int round = 0; round < 4; round++) begin
    for (int dtype = 0; dtype <= DT_INT32; dtype++) begin
      for (int opcode = 0; opcode <= OP_MAX; opcode++) begin
        int g;
        g = 3 * dtype + opcode + 40;
        send_chunk(g, (model.group[g].ctx.start_seq + round) & 16'hFFFF,
                   random_count(dtype, $urandom_range(4, 1)));
      end
    end
  end
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Groups of 9 to 32 children, reduced in two levels
// -----------------------------------------------------------------------------
task automatic test_wide();
  int sizes[$] = '{9, 12, 16, 17, 24, 31, 32};
  start_engine();
  foreach (sizes[i]) begin
    kin_context ctx;
    ctx = root_context(sizes[i], $urandom_range(2), $urandom_range(5), i, 65534, 64);
    install(200 + i, ctx, CST_OK);
  end
  for (int round = 0; round < 3; round++) begin
    foreach (sizes[i]) begin
      send_chunk(200 + i, (65534 + round) & 16'hFFFF,
                 random_count(model.group[200 + i].ctx.dtype, $urandom_range(3, 1)));
    end
  end
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Special values
// -----------------------------------------------------------------------------
// Encodings of zeros, infinities, NaNs with payloads, subnormals and the
// largest finite values of each type
function automatic logic [31:0] special_value(input int dtype);
  logic [31:0] fp32[$]  = '{32'h0000_0000, 32'h8000_0000, 32'h7F80_0000, 32'hFF80_0000, 32'h7FC0_0000,
                            32'hFFC0_0001, 32'h7F80_0001, 32'h0000_0001, 32'h807F_FFFF, 32'h7F7F_FFFF,
                            32'hFF7F_FFFF, 32'h3F80_0000, 32'h0080_0000};
  logic [31:0] half16[$] = '{32'h0000, 32'h8000, 32'h7C00, 32'hFC00, 32'h7E00, 32'hFE01, 32'h7C01,
                             32'h0001, 32'h83FF, 32'h7BFF, 32'hFBFF, 32'h3C00, 32'h0400};
  logic [31:0] bf16[$]  = '{32'h0000, 32'h8000, 32'h7F80, 32'hFF80, 32'h7FC0, 32'hFFC1, 32'h7F81, 32'h0001,
                            32'h807F, 32'h7F7F, 32'hFF7F, 32'h3F80, 32'h0080};
  logic [31:0] e4m3[$]  = '{32'h00, 32'h80, 32'h7F, 32'hFF, 32'h01, 32'h87, 32'h7E, 32'hFE, 32'h08, 32'h38,
                            32'h77};
  logic [31:0] e5m2[$]  = '{32'h00, 32'h80, 32'h7C, 32'hFC, 32'h7E, 32'hFF, 32'h7D, 32'h01, 32'h83, 32'h7B,
                            32'hFB, 32'h3C, 32'h04};
  logic [31:0] int32[$] = '{32'h0000_0000, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF, 32'h0000_0001};
  if ($urandom_range(3) == 0) return $urandom();
  case (dtype)
    DT_FP32:  return fp32[$urandom_range(fp32.size() - 1)];
    DT_BF16:  return bf16[$urandom_range(bf16.size() - 1)];
    DT_FP16:  return half16[$urandom_range(half16.size() - 1)];
    DT_E4M3:  return e4m3[$urandom_range(e4m3.size() - 1)];
    DT_E5M2:  return e5m2[$urandom_range(e5m2.size() - 1)];
    default:  return int32[$urandom_range(int32.size() - 1)];
  endcase
endfunction

function automatic void special_payload(kin_packet packet);
  int size;
  size = elem_bytes(packet.hdr.dtype);
  foreach (packet.payload[b]) begin
    for (int e = 0; e < KEEP_W / size; e++) begin
      logic [31:0] value;
      value = special_value(packet.hdr.dtype);
      for (int k = 0; k < size; k++) packet.payload[b][8*(e*size+k)+:8] = value[8*k+:8];
    end
  end
  packet.finish();
endfunction

task automatic send_special_chunk(input int g, input int seq, input int count);
  int order[$];
  for (int c = 0; c < model.group[g].ctx.children; c++) order.push_back(c);
  order.shuffle();
  foreach (order[i]) begin
    kin_packet packet;
    packet = contribution(g, seq, order[i], count);
    special_payload(packet);
    send(packet);
  end
endtask

task automatic test_specials();
  int vectors[$];
  start_engine();
  for (int dtype = 0; dtype <= DT_INT32; dtype++) begin
    for (int opcode = 0; opcode <= OP_MAX; opcode++) begin
      kin_context ctx;
      ctx = root_context((dtype == DT_E4M3 || dtype == DT_BF16) ? 8 : $urandom_range(8, 2), opcode, dtype, 7,
                         0, 40);
      install(3 * dtype + opcode, ctx, CST_OK);
    end
  end
  for (int round = 0; round < 4; round++) begin
    for (int g = 0; g < 18; g++) send_special_chunk(g, round, random_count(model.group[g].ctx.dtype, 2));
  end
  drain();
  check_counters();
endtask

// Chunks of BF16 and FP8 special values with results from an independent
// numpy and ml-dtypes reduction. The model must agree with them before the
// engine is checked against the model.
localparam int VECTOR_CASES = 216;
localparam int VECTOR_WORDS = 10;

logic [BEAT_W-1:0] special_vectors[VECTOR_CASES * VECTOR_WORDS];

task automatic test_special_vectors();
  string directory;
  int    next_group;
  int    group_of[string];
  int    chunk_of[string];
  int    file;
  if (!$value$plusargs("vectors=%s", directory)) kin_fail("no +vectors= folder given");

  // An X fill becomes random bits in this simulator, so a missing file is found
  // by opening it and a short one by a marker in its last word
  file = $fopen({directory, "/specials.hex"}, "r");
  if (file == 0) kin_fail({"vector file missing: ", directory, "/specials.hex"});
  $fclose(file);
  for (int i = 0; i < VECTOR_CASES * VECTOR_WORDS; i++) special_vectors[i] = '1;
  $readmemh({directory, "/specials.hex"}, special_vectors);
  if (special_vectors[VECTOR_CASES * VECTOR_WORDS - 1] === '1) kin_fail("vector file short");
  start_engine();
  next_group = 700;
  for (int i = 0; i < VECTOR_CASES; i++) begin
    logic [BEAT_W-1:0]                   head;
    logic [MAX_CHILDREN-1:0]             present;
    logic [MAX_CHILDREN-1:0][BEAT_W-1:0] operands;
    logic [BEAT_W-1:0]                   model_result;
    string                               key;
    int                                  dtype;
    int                                  opcode;
    int                                  children;
    int                                  count;
    int                                  g;
    head     = special_vectors[VECTOR_WORDS * i];
    dtype    = head[2:0];
    opcode   = head[4:3];
    children = head[8:5];
    count    = head[21:9];
    present  = '0;
    operands = '0;
    for (int c = 0; c < children; c++) begin
      present[c]  = 1'b1;
      operands[c] = special_vectors[VECTOR_WORDS * i + 1 + c];
    end
    model_result = kin_arith_reduce(kin_dtype_e'(dtype), kin_op_e'(opcode), present, operands,
                                    count * elem_bytes(dtype));
    if (model_result !== special_vectors[VECTOR_WORDS * i + 9]) begin
      kin_fail($sformatf("vector case %0d: model %h, numpy %h", i, model_result, special_vectors[VECTOR_WORDS * i + 9]));
    end

    key = $sformatf("%0d/%0d/%0d", dtype, opcode, children);
    if (!group_of.exists(key)) begin
      group_of[key] = next_group;
      chunk_of[key] = 0;
      install(next_group, root_context(children, opcode, dtype, 3, 0, 16), CST_OK);
      next_group++;
    end
    g = group_of[key];
    if (chunk_of[key] == CHUNK_WINDOW) drain();
    for (int c = 0; c < children; c++) begin
      kin_packet packet;
      packet = contribution(g, chunk_of[key], c, count);
      packet.payload[0] = operands[c];
      packet.finish();
      send(packet);
    end
    chunk_of[key]++;
  end
  drain();
  check_counters();
endtask

// Single-child groups pass every value through, NaNs made canonical
task automatic test_passthrough();
  start_engine();
  for (int dtype = 0; dtype <= DT_INT32; dtype++) begin
    for (int opcode = 0; opcode <= OP_MAX; opcode++) begin
      kin_context ctx;
      ctx = root_context(1, opcode, dtype, 1, 500, 40);
      install(3 * dtype + opcode + 900, ctx, CST_OK);
    end
  end
  for (int round = 0; round < 4; round++) begin
    for (int g = 900; g < 918; g++) send_special_chunk(g, 500 + round, random_count(model.group[g].ctx.dtype, 3));
  end
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Back-to-back one-beat chunks on every port
// -----------------------------------------------------------------------------
task automatic test_one_beat_directed();
  start_engine();
  for (int g = 0; g < 32; g++) install(g, root_context(8, OP_SUM, DT_INT32, 2, 10, 16), CST_OK);
  for (int round = 0; round < 4; round++) begin
    for (int g = 0; g < 32; g++) send_chunk(g, 10 + round, $urandom_range(32, 1), 1'b0);
  end
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Every drop reason found by the port and by group lookup
// -----------------------------------------------------------------------------
task automatic test_drops();
  kin_packet packet;
  kin_context ctx;
  int         count;
  start_engine();
  ctx = root_context(4, OP_MAX, DT_BF16, 9, 1000, 64);
  install(77, ctx, CST_OK);
  count = random_count(DT_BF16, 3);

  // Format checks
  packet = contribution(77, 1000, 0, count);
  packet.hdr.magic = 8'hA2;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.hdr.kind = 2'd3;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.hdr.opcode = 2'd3;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.hdr.dtype = 3'd6;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.vc = VC_RESULT;
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.hdr.count = 0;
  packet.payload   = '{packet.payload[0]};
  packet.finish();
  packet.keep[1]   = '1;
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.hdr.count = max_elements(DT_BF16) + 1;
  packet.payload   = '{packet.payload[0]};
  packet.finish();
  packet.keep[1]   = '1;
  send_wait(packet);
  packet = contribution(77, 1000, 0, count);
  packet.last[0] = 1'b1;
  packet.data    = '{packet.data[0]};
  packet.keep    = '{packet.keep[0]};
  packet.last    = '{1'b1};
  send_wait(packet);
  packet = acknowledgement(77, 1000, 0);
  packet.data.push_back('0);
  packet.keep.push_back('1);
  packet.last = '{1'b0, 1'b1};
  send_wait(packet);

  // Group checks
  packet = contribution(78, 1000, 0, count);
  packet.hdr.group = 78;
  send_wait(packet);
  packet = contribution(77, 1000, 1, count);
  packet.hdr.epoch = 10;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 1, count);
  packet.hdr.opcode = OP_MIN;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 1, count);
  packet.hdr.dtype = DT_FP16;
  packet.finish();
  send_wait(packet);
  packet = contribution(77, 1000, 1, count);
  packet.ext_port = 63;
  send_wait(packet);
  packet = contribution(77, 1000, 3, count);
  packet.hdr.child = 4;
  packet.ext_port  = ctx.child_port[4];
  packet.finish();
  send_wait(packet);

  // Chunk checks
  send_wait(contribution(77, 1000, 0, count));
  send_wait(contribution(77, 1000, 0, count));
  send_wait(contribution(77, 1000, 1, count - 1));
  send_wait(contribution(77, 1000 - 8, 1, count));
  send_wait(contribution(77, 1000 + 8, 1, count));
  send_wait(contribution(77, 1001 - 16, 2, count));
  send_wait(acknowledgement(77, 1000, 0));
  packet = contribution(77, 1000, 0, count);
  packet.hdr.kind = KIND_RESULT;
  packet.vc       = VC_RESULT;
  packet.finish();
  send_wait(packet);
  drain();
  check_counters();
  check_errlog();

  // Late errors discard the chunk, which the retransmissions then repair
  send_wait(contribution(77, 1001, 0, count));
  packet = contribution(77, 1001, 1, count);
  packet.poison = 1'b1;
  send_wait(packet, 300);
  send_wait(contribution(77, 1001, 0, count), 300);
  packet = contribution(77, 1001, 1, count);
  packet.data.delete(packet.data.size() - 1);
  packet.keep.delete(packet.keep.size() - 1);
  packet.last.delete(packet.last.size() - 1);
  packet.last[packet.last.size() - 1] = 1'b1;
  send_wait(packet, 300);
  send_wait(contribution(77, 1001, 0, count), 300);
  packet = contribution(77, 1001, 2, count);
  packet.keep[1][5] = 1'b0;
  send_wait(packet, 300);
  send_wait(contribution(77, 1001, 0, count), 300);
  packet = contribution(77, 1001, 3, count);
  packet.last[packet.last.size() - 1] = 1'b0;
  packet.data.push_back('0);
  packet.keep.push_back('1);
  packet.last.push_back(1'b1);
  send_wait(packet, 300);
  send_chunk(77, 1001, count);
  drain();
  check_counters();
  pop_errlog();
  check_errlog();
endtask

// -----------------------------------------------------------------------------
// Beats sent without a credit
// -----------------------------------------------------------------------------
// Every port sends 32-beat contributions of children 0, 8, 16 and 24, which
// all land in bank 0. The bank takes two new beats per cycle, so the receive
// FIFOs fill, and the driver breaks the credit rule on purpose. Packets that
// lose beats are malformed in ways the model does not predict, so only the
// NO_CREDIT counts are checked.
task automatic test_no_credit();
  logic [31:0] value;
  longint      total;
  start_engine();
  install(500, root_context(32, OP_SUM, DT_FP32, 6, 0, 1024), CST_OK);
  scoreboard_on = 1'b0;
  for (int i = 0; i < 32; i++) begin
    kin_packet packet;
    packet = contribution(500, i % 8, 8 * (i / 8), 1024);
    packet.ignore_credit = 1'b1;
    drv[i % NUM_PORTS].send(packet);
  end
  while (!drivers_idle()) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) drv[p].done.delete();
  end
  repeat (300) @(posedge clk);
  total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    $display("port %0d: %0d beats without credit, %0d more possible", p, drv[p].no_credit_beats,
             drv[p].maybe_no_credit_beats);
    total += drv[p].no_credit_beats;
    host.port_count(p, DROP_NO_CREDIT, value);
    if (value < drv[p].no_credit_beats || value > drv[p].no_credit_beats + drv[p].maybe_no_credit_beats) begin
      kin_fail($sformatf("port %0d: NO_CREDIT %0d, driver sent %0d beats without credit (%0d more possible)", p,
                         value, drv[p].no_credit_beats, drv[p].maybe_no_credit_beats));
    end
  end
  if (total == 0) kin_fail("no beat was sent without credit, so the check did not run");
endtask

// -----------------------------------------------------------------------------
// Retransmissions: replay, release, stale and a duplicate after completion
// -----------------------------------------------------------------------------
task automatic test_retransmit();
  kin_packet  keep_packet[4];
  int         count;
  start_engine();
  install(300, root_context(4, OP_SUM, DT_FP16, 1, 65532, 64), CST_OK);
  count = random_count(DT_FP16, 2);
  for (int c = 0; c < 4; c++) keep_packet[c] = contribution(300, 65532, c, count);
  foreach (keep_packet[c]) send(keep_packet[c]);
  drain();

  // Replay of a retained result to one child
  send_wait(keep_packet[2].copy(), 200);
  drain();

  // Chunks 65533 to 65535 and 0 to 3 wrap the sequence. Chunk 0 releases
  // chunk 65532, so the old retransmission is then stale.
  for (int s = 65533; s <= 65536; s++) send_chunk(300, s & 16'hFFFF, random_count(DT_FP16, 1));
  drain();
  for (int s = 1; s < 4; s++) send_chunk(300, s, random_count(DT_FP16, 1));
  drain();
  send_wait(keep_packet[1].copy(), 200);
  send_wait(contribution(300, 3, 0, model.group[300].entry[3].count), 200);
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Acknowledgements
// -----------------------------------------------------------------------------
task automatic test_acks();
  int count;
  start_engine();
  install(12, root_context(3, OP_MIN, DT_E5M2, 4, 40, 64), CST_OK);
  count = random_count(DT_E5M2, 2);
  send_chunk(12, 40, count);
  send_chunk(12, 41, count);
  drain();
  send_wait(acknowledgement(12, 40, 0));
  send_wait(acknowledgement(12, 40, 0));
  send_wait(acknowledgement(12, 42, 1));
  send_wait(acknowledgement(12, 40, 1));
  send_wait(acknowledgement(12, 40, 2));
  send_wait(acknowledgement(12, 40, 2));
  send_wait(contribution(12, 40, 1, count), 200);
  send_wait(contribution(12, 41, 1, count), 200);
  drain();
  check_counters();
  check_errlog();
endtask

// -----------------------------------------------------------------------------
// Non-root group: partial up, resend, the parent's result, acknowledgement
// -----------------------------------------------------------------------------
function automatic kin_packet parent_result(input int g, input int seq, input int count);
  kin_packet  packet;
  kin_context ctx;
  ctx    = model.group[g].ctx;
  packet = new();
  packet.hdr.kind   = KIND_RESULT;
  packet.hdr.opcode = ctx.opcode;
  packet.hdr.dtype  = ctx.dtype;
  packet.hdr.group  = g;
  packet.hdr.epoch  = ctx.epoch;
  packet.hdr.seq    = seq;
  packet.hdr.child  = ctx.parent_child;
  packet.hdr.count  = count;
  packet.vc         = VC_RESULT;
  packet.ext_port   = ctx.parent_port;
  packet.port       = seq % NUM_PORTS;
  fill_payload(packet, 1'b0);
  packet.finish();
  return packet;
endfunction

task automatic test_nonroot();
  kin_context ctx;
  kin_packet  packet;
  int         count;
  start_engine();
  ctx              = root_context(5, OP_SUM, DT_FP32, 20, 7, 64);
  ctx.root         = 1'b0;
  ctx.parent_port  = 50;
  ctx.parent_child = 13;
  install(600, ctx, CST_OK);
  count = random_count(DT_FP32, 3);
  send_chunk(600, 7, count);
  send_chunk(600, 8, count);
  drain();

  // Resend of the partial on a retransmission
  send_wait(contribution(600, 7, 4, count), 200);
  drain();

  // Parent's result: wrong count, wrong source, then the good one
  send_wait(parent_result(600, 7, count - 1));
  packet = parent_result(600, 7, count);
  packet.ext_port = 51;
  send_wait(packet);
  send_wait(parent_result(600, 7, count), 200);
  drain();
  send_wait(parent_result(600, 7, count));
  send_wait(contribution(600, 7, 2, count), 200);
  send_wait(parent_result(600, 9, count));
  send_wait(parent_result(600, 8, count), 200);
  drain();
  check_counters();
  check_errlog();
endtask

// -----------------------------------------------------------------------------
// Abort with half the operands present
// -----------------------------------------------------------------------------
task automatic check_pools_free();
  for (int k = 0; k < NUM_BANKS; k++) begin
    int avail;
    int unfilled;
    int free_slots;
    int charged;
    host.pool(k, avail, unfilled, free_slots, charged);
    if (avail != BANK_SLOTS) kin_fail($sformatf("POOL_AVAIL[%0d] = %0d with no group installed", k, avail));
    if (unfilled != 0) kin_fail($sformatf("POOL_UNFILLED[%0d] = %0d with no group installed", k, unfilled));
    if (free_slots != BANK_SLOTS) kin_fail($sformatf("POOL_FREE[%0d] = %0d with no group installed", k, free_slots));
    if (charged != 0) kin_fail($sformatf("POOL_CHARGED[%0d] = %0d with no group installed", k, charged));
  end
endtask

task automatic test_abort();
  int          status;
  int          count;
  logic [31:0] control;
  logic [31:0] state;
  start_engine();
  install(33, root_context(8, OP_MAX, DT_E4M3, 200, 64, 100), CST_OK);
  count = random_count(DT_E4M3, 20);
  for (int c = 0; c < 4; c++) send(contribution(33, 64, c, count));
  for (int c = 0; c < 8; c += 2) send(contribution(33, 65, c, count));
  while (!drivers_idle()) @(posedge clk);
  repeat (100) @(posedge clk);
  host.abort(33, status);
  if (status != CST_OK) kin_fail($sformatf("abort returned %0d", status));
  void'(model.abort(33));
  host.read_group(33, status, control, state);
  if (status != CST_INVALID) kin_fail($sformatf("read after abort returned %0d", status));
  check_pools_free();
  send_wait(contribution(33, 64, 5, count));
  host.abort(33, status);
  if (status != CST_INVALID) kin_fail($sformatf("abort of an invalid group returned %0d", status));

  // The group is installed again with the next epoch and works
  install(33, root_context(8, OP_MAX, DT_E4M3, 201, 64, 100), CST_OK);
  send_chunk(33, 64, count);
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// One group draining the shared pool
// -----------------------------------------------------------------------------
// A 32-child group without a reservation charges 128 slots in every bank at
// the first contribution of each 32-beat chunk, so each charge draws on the
// shared slots and the fair share must stop it. The test's own reading of the
// rule decides each first contribution beside the model. The other children
// of an admitted chunk are never refused, and the chunk completes.
function automatic bit shared_charge_fits(input int used, input int shared_free, input int need, input int fair);
  int share;
  share = (fair == 0) ? 16 : fair;
  return need <= shared_free && used * 16 < share * shared_free;
endfunction

task automatic test_pool();
  int     used;
  int     refusals;
  longint old_counts[$];
  longint new_counts[$];
  start_engine();
  install(400, root_context(32, OP_SUM, DT_FP32, 5, 0, 0), CST_OK);
  install(401, root_context(1, OP_SUM, DT_FP32, 5, 0, 0), CST_OK);
  used     = 0;
  refusals = 0;
  for (int s = 0; s < 8; s++) begin
    bit fits;
    fits = shared_charge_fits(used, BANK_SLOTS - used, 128, model.fair_num);
    port_counts(0, old_counts);
    send_wait(contribution(400, s, 0, 1024), 60);
    port_counts(0, new_counts);
    if (new_counts[DROP_NO_SPACE] != old_counts[DROP_NO_SPACE]) begin
      refusals++;
      if (fits) kin_fail($sformatf("chunk %0d refused for space with %0d shared slots in use", s, used));
    end else begin
      if (!fits) kin_fail($sformatf("chunk %0d charged beyond the fair share with %0d shared slots in use", s, used));
      used += 128;
    end
  end
  $display("pool: group 400 holds %0d slots of every bank after %0d refusals", used, refusals);
  if (refusals == 0) kin_fail("no chunk was refused for space, so the fairness rule did not run");
  if (model.refusals_predicted != refusals) kin_fail($sformatf("model predicted %0d refusals, the engine made %0d",
                                                               model.refusals_predicted, refusals));
  drain();
  check_pools_model();

  // The rest of chunk 0 charges nothing more, while the share stays exhausted
  port_counts(0, old_counts);
  for (int c = 1; c < 32; c++) send(contribution(400, 0, c, 1024));
  drain();
  port_counts(0, new_counts);
  if (new_counts[DROP_NO_SPACE] != old_counts[DROP_NO_SPACE]) kin_fail("a later contribution was refused for space");

  // Another group is still admitted in bank 0
  send_chunk(401, 0, 1024);
  drain();
  check_counters();
  check_pools_model();
endtask

// -----------------------------------------------------------------------------
// Install under traffic refused for space, and command argument checks
// -----------------------------------------------------------------------------
task automatic test_install_space();
  kin_context ctx;
  int         status;
  start_engine();
  install(10, root_context(8, OP_SUM, DT_INT32, 1, 0, 600), CST_OK);
  for (int s = 0; s < 4; s++) send_chunk(10, s, random_count(DT_INT32, 2));
  install(11, root_context(1, OP_SUM, DT_INT32, 1, 0, 425), CST_NO_SPACE);
  install(11, root_context(1, OP_SUM, DT_INT32, 1, 0, 424), CST_OK);
  install(12, root_context(2, OP_SUM, DT_INT32, 1, 0, 1), CST_NO_SPACE);
  install(12, root_context(2, OP_SUM, DT_INT32, 1, 0, 0), CST_OK);
  install(10, root_context(8, OP_SUM, DT_INT32, 1, 0, 0), CST_BUSY);
  drain();
  for (int s = 4; s < 8; s++) send_chunk(10, s, random_count(DT_INT32, 2));
  drain();

  // Never-written slots of a charged chunk count as charged at install
  host.retire(11, 1, status);
  if (status != CST_OK || model.retire(11, 1) != CST_OK) kin_fail($sformatf("retire of group 11 returned %0d", status));
  send_wait(contribution(12, 0, 0, random_count(DT_INT32, 32)), 100);
  check_pools_model();
  if (model.never_written(1) != 32) kin_fail($sformatf("%0d never-written slots in bank 1, 32 expected",
                                                       model.never_written(1)));
  begin
    int room;
    room = BANK_SLOTS;
    for (int k = 0; k < 2; k++) begin
      if (BANK_SLOTS - model.bank_charged(k) - model.bank_unfilled(k, 14) < room) begin
        room = BANK_SLOTS - model.bank_charged(k) - model.bank_unfilled(k, 14);
      end
    end
    install(14, root_context(2, OP_SUM, DT_INT32, 1, 0, room + 1), CST_NO_SPACE);
    install(14, root_context(2, OP_SUM, DT_INT32, 1, 0, room), CST_OK);
  end
  send(contribution(12, 0, 1, model.group[12].entry[0].count));

  // Fields out of range
  ctx = root_context(1, OP_SUM, DT_INT32, 1, 0, 0);
  ctx.children = 0;
  install(13, ctx, CST_BAD_ARG);
  ctx.children = 33;
  install(13, ctx, CST_BAD_ARG);
  ctx.children = 2;
  ctx.opcode   = 3;
  install(13, ctx, CST_BAD_ARG);
  ctx.opcode   = OP_MIN;
  ctx.dtype    = 6;
  install(13, ctx, CST_BAD_ARG);
  ctx.dtype    = DT_FP16;
  ctx.reserve  = 1025;
  install(13, ctx, CST_BAD_ARG);

  // Commands on an invalid group
  host.retire(13, 0, status);
  if (status != CST_INVALID) kin_fail($sformatf("retire of an invalid group returned %0d", status));
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Egress backpressure and throttled transmit credits
// -----------------------------------------------------------------------------
task automatic test_backpressure();
  start_engine();
  for (int p = 0; p < NUM_PORTS; p++) begin
    mon[p].ready_mode    = 1;
    mon[p].ready_percent = 20 + 10 * p;
    mon[p].credit_period = 1 + p % 4;
    mon[p].round_trip    = 20;
    drv[p].idle_percent  = 10;
  end
  for (int g = 0; g < 8; g++) begin
    install(g * 37, root_context($urandom_range(8, 2), $urandom_range(2), $urandom_range(5), g, g * 100, 100),
            CST_OK);
  end
  for (int round = 0; round < 4; round++) begin
    for (int g = 0; g < 8; g++) begin
      send_chunk(g * 37, g * 100 + round, random_count(model.group[g * 37].ctx.dtype, $urandom_range(12, 1)));
    end
  end
  drain(400000);
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Reset in mid-traffic
// -----------------------------------------------------------------------------
task automatic test_reset();
  logic [31:0] value;
  int          response;
  start_engine();
  for (int g = 0; g < 8; g++) install(g, root_context(8, OP_SUM, DT_FP32, 1, 0, 100), CST_OK);
  for (int round = 0; round < 4; round++) begin
    for (int g = 0; g < 8; g++) send_chunk(g, round, random_count(DT_FP32, $urandom_range(12, 1)));
  end
  repeat (400) @(posedge clk);

  // Reset with packets in flight both ways, then a read in the first cycle
  scoreboard_on = 1'b0;
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  if (link_ready !== '0 || rx_tready !== '0 || tx_tvalid !== '0) kin_fail("ports active in reset");
  if (awready || wready || arready) kin_fail("AXI4-Lite ready in reset");
  model.reset();
  clear_held();
  for (int p = 0; p < NUM_PORTS; p++) begin
    drv[p].flush();
    drv[p].done.delete();
    drv[p].clear_counts();
    mon[p].received.delete();
    mon[p].clear_counts();
  end
  errlog_expect.delete();
  rst_n <= 1'b1;
  fork
    host.read_response(host.REG_ID, value, response);
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!arready && waited < 20);
      if (waited > 2) begin
        kin_fail($sformatf("AXI4-Lite read accepted %0d cycles after reset ended, not in the first", waited - 1));
      end
    end
  join
  if (response != 0 || value != 32'h4B49_4E41) kin_fail($sformatf("first read after reset: %h resp %0d", value,
                                                                   response));
  scoreboard_on = 1'b1;
  host.read(host.REG_STATUS, value);
  if (value != 0) kin_fail($sformatf("STATUS %h after reset", value));
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int r = 0; r < NUM_DROP_REASONS; r++) begin
      host.port_count(p, r, value);
      if (value != 0) kin_fail($sformatf("PORT_COUNT[%0d][%0d] = %0d after reset", p, r, value));
    end
  end
  check_pools_free();

  // Beats queued before link-ready rises leave in its first cycle
  for (int g = 0; g < 8; g++) install(g, root_context(8, OP_MIN, DT_BF16, 2, 0, 100), CST_OK);
  for (int g = 0; g < 8; g++) send_chunk(g, 0, random_count(DT_BF16, 4));
  enable_engine(8);
  for (int round = 1; round < 4; round++) begin
    for (int g = 0; g < 8; g++) send_chunk(g, round, random_count(DT_BF16, $urandom_range(12, 1)));
  end
  drain();
  check_counters();
endtask

// -----------------------------------------------------------------------------
// Registers, responses and the interrupt
// -----------------------------------------------------------------------------
task automatic test_registers();
  logic [31:0] value;
  int          response;
  int          status;
  reset_engine(8);
  host.read(host.REG_ID, value);
  if (value != 32'h4B49_4E41) kin_fail($sformatf("ID %h", value));
  host.read(host.REG_VERSION, value);
  if (value != 32'h0001_0000) kin_fail($sformatf("VERSION %h", value));
  host.read(host.REG_CAPS0, value);
  if (value != {16'd1024, 8'd8, 8'd8}) kin_fail($sformatf("CAPS0 %h", value));
  host.read(host.REG_CAPS1, value);
  if (value != {8'd128, 8'd32, 16'd1024}) kin_fail($sformatf("CAPS1 %h", value));
  host.read(host.REG_CTRL, value);
  if (value != 32'h0000_0800) kin_fail($sformatf("CTRL %h after reset", value));
  if (link_ready !== '0) kin_fail("link-ready high before enable");
  host.write_response(host.REG_ID, 32'h1234, response);
  if (response != 2) kin_fail($sformatf("write to ID answered %0d", response));
  host.read_response(16'h0030, value, response);
  if (response != 3 || value != 0) kin_fail($sformatf("read of a hole answered %0d with %h", response, value));
  host.write_response(16'h0030, 32'h1, response);
  if (response != 3) kin_fail($sformatf("write to a hole answered %0d", response));
  host.read(host.REG_CMD, value);
  if (value != 0) kin_fail($sformatf("CMD read %h", value));

  // Byte strobes on a read-write register
  host.write(host.REG_STG_SEQ, 32'h0000_1234);
  host.write_response(host.REG_STG_SEQ, 32'h0000_AB00, response, 4'b0010);
  host.read(host.REG_STG_SEQ, value);
  if (value != 32'h0000_AB34) kin_fail($sformatf("STG_SEQ %h after a strobed write", value));

  // Interrupt on command completion
  enable_engine(8);
  host.write(host.REG_IRQ_ENABLE, 32'h1);
  if (irq) kin_fail("interrupt high before any command");
  install(1, root_context(2, OP_SUM, DT_FP32, 0, 0, 0), CST_OK);
  repeat (2) @(posedge clk);
  if (!irq) kin_fail("no interrupt after a command completed");
  host.read(host.REG_IRQ_STATUS, value);
  if (value[0] != 1'b1) kin_fail($sformatf("IRQ_STATUS %h", value));
  host.write(host.REG_IRQ_STATUS, 32'h1);
  repeat (2) @(posedge clk);
  if (irq) kin_fail("interrupt still high after the write-one-to-clear");
  host.abort(1, status);
  void'(model.abort(1));
  if (status != CST_OK) kin_fail($sformatf("abort returned %0d", status));
endtask
