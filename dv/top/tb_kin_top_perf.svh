// =============================================================================
// tb_kin_top_perf.svh : latency and throughput measurements
// =============================================================================

localparam int LATENCY_TARGET    = 48;
localparam int THROUGHPUT_TARGET = 95;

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
      send(last_packet);
      drain();
      first = -1;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (mon[p].first_beat_cycle >= 0 && (first < 0 || mon[p].first_beat_cycle < first)) begin
          first = mon[p].first_beat_cycle;
        end
      end
      latency = int'(first - last_packet.last_cycle);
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
// Mode 0 sends chunks of 1 to 32 beats, mode 1 one-beat chunks, mode 2 delays
// each child by a fixed random 0 to 800 cycles after every result, and mode 3
// delays child 7 of every group by 800 cycles.
localparam int PERF_GROUPS   = 64;
localparam int PERF_CHILDREN = 8;
localparam int RETRY_CYCLES  = 30000;

int        perf_next[PERF_GROUPS][PERF_CHILDREN];
int        perf_delay[PERF_GROUPS][PERF_CHILDREN];
longint    perf_sent_cycle[PERF_GROUPS][PERF_CHILDREN][ENTRIES_PER_GROUP];
kin_packet perf_sent[PERF_GROUPS][PERF_CHILDREN][ENTRIES_PER_GROUP];
int        perf_count[PERF_GROUPS][ENTRIES_PER_GROUP];
int        perf_count_seq[PERF_GROUPS][ENTRIES_PER_GROUP];
int        perf_rotate[NUM_PORTS];

// Results of chunk seq held by child
function automatic bit perf_held(input int g, input int child, input int seq);
  return held_seq[g][child][seq % 8] == seq;
endfunction

function automatic bit perf_ready(input int g, input int child, input int mode);
  int     seq;
  longint since;
  seq = perf_next[g][child];
  if (seq >= CHUNK_WINDOW && !perf_held(g, child, seq - CHUNK_WINDOW)) return 1'b0;
  since = (seq >= CHUNK_WINDOW) ? held_cycle[g][child][(seq - CHUNK_WINDOW) % 8] : perf_start;
  return cycle >= since + perf_delay[g][child];
endfunction

function automatic int perf_chunk_count(input int g, input int seq, input int mode);
  if (perf_count_seq[g][seq % 8] != seq) begin
    perf_count_seq[g][seq % 8] = seq;
    perf_count[g][seq % 8]     = random_count(model.group[g].ctx.dtype, (mode == 1) ? 1 : $urandom_range(32, 1));
  end
  return perf_count[g][seq % 8];
endfunction

// Keeps two packets queued on every port, and retransmits a contribution
// whose result has not come back in RETRY_CYCLES
function automatic void perf_feed(input int mode, input bit stop);
  for (int p = 0; p < NUM_PORTS; p++) begin
    int child;
    child = p;
    for (int g = 0; g < PERF_GROUPS; g++) begin
      for (int back = 1; back <= CHUNK_WINDOW; back++) begin
        int seq;
        seq = perf_next[g][child] - back;
        if (seq >= 0 && !perf_held(g, child, seq) && cycle - perf_sent_cycle[g][child][seq % 8] > RETRY_CYCLES) begin
          kin_packet again;
          again = perf_sent[g][child][seq % 8].copy();
          again.retransmission = 1'b1;
          perf_sent_cycle[g][child][seq % 8] = cycle;
          send(again);
        end
      end
    end
    if (stop) continue;
    for (int tries = 0; tries < PERF_GROUPS && drv[p].pending[0].size() < 2; tries++) begin
      int g;
      g = perf_rotate[p];
      perf_rotate[p] = (perf_rotate[p] + 1) % PERF_GROUPS;
      if (perf_ready(g, child, mode)) begin
        int        seq;
        kin_packet packet;
        seq    = perf_next[g][child];
        packet = contribution(g, seq & 16'hFFFF, child, perf_chunk_count(g, seq, mode));
        perf_sent[g][child][seq % 8]       = packet;
        perf_sent_cycle[g][child][seq % 8] = cycle;
        perf_next[g][child]++;
        send(packet);
      end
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
  int     percent_x100;
  logic [31:0] value;
  string  name;
  name   = (mode == 0) ? "throughput" : (mode == 1) ? "one_beat_rate" : (mode == 2) ? "skew" : "skew_lag";
  window = 200000;
  void'($value$plusargs("cycles=%d", window));
  start_engine();
  for (int g = 0; g < PERF_GROUPS; g++) begin
    install(g, root_context(PERF_CHILDREN, $urandom_range(2), $urandom_range(5), 1, 0, 0), CST_OK);
    for (int c = 0; c < PERF_CHILDREN; c++) begin
      perf_next[g][c]  = 0;
      perf_delay[g][c] = (mode == 2) ? $urandom_range(800) : (mode == 3 && c == 7) ? 800 : 0;
      for (int e = 0; e < ENTRIES_PER_GROUP; e++) perf_sent_cycle[g][c][e] = 0;
    end
    for (int e = 0; e < ENTRIES_PER_GROUP; e++) perf_count_seq[g][e] = -1;
  end
  foreach (perf_rotate[p]) perf_rotate[p] = $urandom_range(PERF_GROUPS - 1);

  // Measured window
  for (int p = 0; p < NUM_PORTS; p++) drv[p].clear_counts();
  perf_start       = cycle;
  window_end       = cycle + window;
  perf_window_end  = window_end;
  perf_first_beats = 0;
  perf_active      = 1'b1;
  while (cycle < window_end) begin
    @(negedge clk);
    perf_feed(mode, 1'b0);
  end
  beats_in = 0;
  stalls   = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    beats_in += drv[p].beats_sent[0];
    stalls   += drv[p].credit_stall_cycles;
  end
  perf_active = 1'b0;
  accepted    = perf_first_beats;
  offered  = NUM_PORTS * window;

  // Drain, retransmitting what was refused
  while (!drivers_idle() || model.expected_required != 0) begin
    @(negedge clk);
    perf_feed(mode, 1'b1);
    if (cycle > window_end + 400000) kin_fail($sformatf("traffic did not drain, missing:%s", model.missing()));
  end
  drain();
  refused = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    host.port_count(p, DROP_NO_SPACE, value);
    refused += value;
  end
  check_counters(model.uncertain.sum() != 0);

  percent_x100 = int'((accepted * 10000) / offered);
  $display("%s: %0d cycles, %0d beats offered, %0d beats in, %0d accepted once, %0d refused for space, %0d credit stall cycles",
           name, window, offered, beats_in, accepted, refused, stalls);
  $display("figure %s_percent %0d.%02d", name, percent_x100 / 100, percent_x100 % 100);
  case (mode)
    0: if (percent_x100 < THROUGHPUT_TARGET * 100) begin
      kin_fail($sformatf("throughput %0d.%02d%% below the target of %0d%%", percent_x100 / 100, percent_x100 % 100,
                         THROUGHPUT_TARGET));
    end
    2: if (refused != 0 || stalls != 0) begin
      kin_fail($sformatf("skew: %0d packets refused for space and %0d credit stall cycles, target none of either",
                         refused, stalls));
    end
    default: ;
  endcase
endtask
