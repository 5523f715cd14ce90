// =============================================================================
// tb_kin_top_probe.svh : cycle of each step on the latency path
// =============================================================================

// Each step keeps the first cycle it is seen after the probe is armed. Cycles
// count clock edges as the port driver and monitor do, so a step seen at edge N
// happened in the cycle that ended there.
localparam int PROBE_STEPS = 19;

string probe_names[PROBE_STEPS] = '{
    "adm", "rsp", "cand", "land_set", "wr", "landed", "land_clear", "drain", "pick", "issue",
    "row_req", "row_beat", "dp", "rwrite", "res_start", "prep_load", "rread", "port_push", "job"
};

longint             probe_cycle = 0;
longint             probe_at       [PROBE_STEPS];
bit                 probe_on = 1'b0;
bit                 probe_express;
bit                 probe_land_seen;
logic [ENTRY_W-1:0] probe_entry;

task automatic probe_arm(input int entry);
  foreach (probe_at[step]) probe_at[step] = -1;
  probe_entry     = ENTRY_W'(entry);
  probe_express   = 1'b0;
  probe_land_seen = 1'b0;
  probe_on        = 1'b1;
endtask

function automatic void probe_mark(input int step, input bit seen);
  if (seen && probe_at[step] < 0) probe_at[step] = probe_cycle;
endfunction

always @(posedge clk) begin
  bit named;
  probe_cycle++;
  if (probe_on) begin
    named = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int s = 0; s < LAND_SLOTS; s++) begin
          if (dut.landing[p][v][s].valid && dut.landing[p][v][s].entry == probe_entry) named = 1'b1;
        end
      end
    end
    if (named) probe_land_seen = 1'b1;

    probe_mark(0, |(dut.adm_valid & dut.adm_ready));
    probe_mark(1, |dut.rsp_valid);
    probe_mark(2, (dut.cand_valid[0] && dut.cand[0].entry == probe_entry) ||
                  (dut.cand_valid[1] && dut.cand[1].entry == probe_entry));
    probe_mark(3, named);
    probe_mark(4, |(dut.wr_valid & dut.wr_ready));
    probe_mark(5, |dut.landed_valid);
    probe_mark(6, probe_land_seen && !named);
    probe_mark(7, (dut.u_reduce.u_scheduler.drain_valid[0] &&
                   dut.u_reduce.u_scheduler.drain_entry[0] == probe_entry) ||
                  (dut.u_reduce.u_scheduler.drain_valid[1] &&
                   dut.u_reduce.u_scheduler.drain_entry[1] == probe_entry));
    if (dut.u_reduce.u_scheduler.pick_valid && dut.u_reduce.u_scheduler.pick_entry == probe_entry &&
        probe_at[8] < 0) begin
      probe_express = dut.u_reduce.u_scheduler.express;
    end
    probe_mark(8, dut.u_reduce.u_scheduler.pick_valid &&
                  dut.u_reduce.u_scheduler.pick_entry == probe_entry);
    probe_mark(9, dut.u_reduce.u_scheduler.push && dut.u_reduce.u_scheduler.push_entry == probe_entry);
    probe_mark(10, |(dut.row_req_valid & dut.row_req_ready));
    probe_mark(11, |(dut.row_valid & dut.row_ready));
    probe_mark(12, dut.u_reduce.u_sequencer.o_dp_valid);
    probe_mark(13, |(dut.rwrite_valid & dut.rwrite_ready));
    probe_mark(14, dut.res_start_valid && dut.res_start_entry == probe_entry);
    probe_mark(15, dut.u_egress.u_replicator.g_lane[0].u_lane.prep_load ||
                   dut.u_egress.u_replicator.g_lane[1].u_lane.prep_load);
    probe_mark(16, |(dut.rread_valid & dut.rread_ready));
    probe_mark(17, |dut.u_egress.u_replicator.g_lane[0].u_lane.o_push ||
                   |dut.u_egress.u_replicator.g_lane[1].u_lane.o_push);
    probe_mark(18, |(dut.job_valid & dut.job_ready));
  end
end

// One line per case, each step as its cycle less the cycle of the last beat
task automatic probe_report(input int children, input int beats, input longint last, input longint first);
  string line;
  probe_on = 1'b0;
  line = $sformatf("path: %0d children, %0d beats, %s issue:", children, beats,
                   probe_express ? "express" : "arbitrated");
  foreach (probe_at[step]) begin
    if (probe_at[step] < 0) line = {line, $sformatf(" %s=none", probe_names[step])};
    else line = {line, $sformatf(" %s=%0d", probe_names[step], probe_at[step] - last)};
  end
  line = {line, $sformatf(" first_beat=%0d", first - last)};
  $display("%s", line);
endtask

// =============================================================================
// Loss account of a measured window
// =============================================================================
// Every beat slot of every port in the window falls in exactly one class: a
// beat of a packet that was accepted, a beat of a dropped packet (by reason),
// a beat whose packet was still undecided when the account closed, a slot in
// which a packet waited for credit, or an idle slot with nothing to send.
// Slots are taken at the falling edge, so a beat is the one that the next
// rising edge transfers. A stalled slot also records what the head of that
// credit FIFO waited on in the same cycle.
localparam int ACCT_STAGE_CAPACITY = 128;
localparam int ACCT_STAGE_PUSHES   = 3;
localparam int ACCT_SAMPLE_CYCLES  = 2000;

// Head of a credit FIFO
localparam int HEAD_MOVING   = 0;
localparam int HEAD_EMPTY    = 1;
localparam int HEAD_REQUEST  = 2;
localparam int HEAD_DECISION = 3;
localparam int HEAD_LANDING  = 4;
localparam int HEAD_GRANT    = 5;
localparam int HEAD_STAGING  = 6;
localparam int HEAD_EVENT    = 7;
localparam int HEAD_OTHER    = 8;
localparam int HEAD_CAUSES   = 9;

string head_names[HEAD_CAUSES] = '{
    "moving", "empty", "request", "decision", "landing", "grant", "staging", "event", "other"
};

// Quarter accesses by kind
localparam int ACCESS_PAYLOAD = 0;
localparam int ACCESS_ROW     = 1;
localparam int ACCESS_RWRITE  = 2;
localparam int ACCESS_RREAD   = 3;
localparam int ACCESS_WALKER  = 4;
localparam int ACCESS_KINDS   = 5;

string access_names[ACCESS_KINDS] = '{"payload write", "row read", "result write", "result read", "walker"};

// Egress slot classes
localparam int TX_SENT   = 0;
localparam int TX_CREDIT = 1;
localparam int TX_BEATS  = 2;
localparam int TX_ROUND  = 3;
localparam int TX_NO_JOB = 4;
localparam int TX_KINDS  = 5;

string tx_names[TX_KINDS] = '{"sent", "credit", "result beats", "round", "no job"};

// ---------------------------------------------------------------------------
// Engine state read each cycle
// ---------------------------------------------------------------------------
logic [3:0] acct_head_cause[NUM_PORTS][NUM_VCS];
logic       acct_tag_wait[NUM_PORTS][NUM_VCS];
logic       acct_event_valid[NUM_PORTS][NUM_VCS];
kin_drop_e  acct_event_reason[NUM_PORTS][NUM_VCS];
int         acct_stage_room[NUM_BANKS];
int         acct_access[NUM_BANKS][ACCESS_KINDS];
int         acct_wait_beats[NUM_BANKS];
logic [2:0] acct_tx_state[NUM_PORTS];

for (genvar k = 0; k < NUM_BANKS; k++) begin : g_acct_bank
  assign acct_stage_room[k] = int'(dut.u_store.u_xbar.g_bank[k].u_bank.room);
  assign acct_access[k][ACCESS_PAYLOAD] = $countones(dut.u_store.g_bank[k].u_bank.lane_write) +
      int'(dut.u_store.g_bank[k].u_bank.land_write);
  assign acct_access[k][ACCESS_ROW] = int'(dut.u_store.g_bank[k].u_bank.reader_read[0]);
  assign acct_access[k][ACCESS_RWRITE] = int'(dut.u_store.g_bank[k].u_bank.result_write);
  assign acct_access[k][ACCESS_RREAD] = int'(dut.u_store.g_bank[k].u_bank.reader_read[1]) +
      int'(dut.u_store.g_bank[k].u_bank.reader_read[2]);
  assign acct_access[k][ACCESS_WALKER] = int'(dut.u_store.g_bank[k].u_bank.walker_read);
  assign acct_wait_beats[k] = $countones(dut.u_store.g_bank[k].u_bank.i_wr_valid &
                                         ~dut.u_store.g_bank[k].u_bank.o_wr_pop);
end

for (genvar p = 0; p < NUM_PORTS; p++) begin : g_acct_port
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_acct_vc
    logic              popped;
    logic              valid;
    logic              header;
    logic [1:0]        state;
    logic [1:0]        slot;
    logic              fresh;
    logic              out_free;
    logic              event_free;
    logic              only;
    logic [BANK_W-1:0] bank;

    assign popped     = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.o_pop;
    assign valid      = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.head_valid;
    assign header     = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.head_header;
    assign state      = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.head_state_r;
    assign slot       = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.slot_state_r[
                          dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.head_tag_r];
    assign fresh      = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.slot_fresh_r[
                          dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.head_tag_r];
    assign out_free   = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.out_free;
    assign event_free = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.event_free;
    assign only       = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.head_only;
    assign bank       = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.wr_beat_r.bank;

    // Head states 0 idle, 1 write, 3 header held for its decision; landing
    // slots 0 free, 1 waiting, 3 landing. A header-only packet takes no
    // landing tag and waits for its decision.
    assign acct_head_cause[p][v] =
        popped ? 4'(HEAD_MOVING) :
        !valid ? 4'(HEAD_EMPTY) :
        (state == 2'd3) ? 4'(HEAD_DECISION) :
        (state == 2'd1) ?
          (!out_free ? ((acct_stage_room[bank] < ACCT_STAGE_PUSHES) ? 4'(HEAD_STAGING) : 4'(HEAD_GRANT)) :
           !event_free ? 4'(HEAD_EVENT) : 4'(HEAD_OTHER)) :
        (state == 2'd0 && header && only) ? 4'(HEAD_DECISION) :
        (state == 2'd0 && header) ?
          ((slot == 2'd1) ? 4'(HEAD_DECISION) :
           (slot == 2'd0) ? 4'(HEAD_REQUEST) :
           (slot == 2'd3 && !fresh) ? 4'(HEAD_LANDING) :
           !event_free ? 4'(HEAD_EVENT) : 4'(HEAD_OTHER)) :
        4'(HEAD_OTHER);

    // A parsed request waits for the landing tag of an older packet
    assign acct_tag_wait[p][v] = dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.request_ready &&
        !dut.u_ingress.g_port[p].u_port.g_vc[v].u_vc.tag_free;

    assign acct_event_valid[p][v]  = dut.u_ingress.g_port[p].u_port.event_valid[v] &&
        dut.u_ingress.g_port[p].u_port.event_ready[v];
    assign acct_event_reason[p][v] = dut.u_ingress.g_port[p].u_port.event_reason[v];
  end

  // A port in the round of a lane's job waits on that job, for a result beat
  // from the bank or for the other ports of the round
  logic [NUM_VCS-1:0] credit_wait;
  logic [1:0]         in_round;
  logic [1:0]         beat_wait;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_acct_tx_vc
    assign credit_wait[v] = dut.u_egress.g_port[p].u_port.head_valid[v] &&
        dut.u_egress.g_port[p].u_port.credit_r[v] == '0;
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_acct_lane
    assign in_round[lane]  = dut.u_egress.u_replicator.g_lane[lane].u_lane.u_emit.i_job_valid &&
        dut.u_egress.u_replicator.g_lane[lane].u_lane.u_emit.round_mask[p];
    assign beat_wait[lane] = in_round[lane] &&
        !dut.u_egress.u_replicator.g_lane[lane].u_lane.u_emit.header &&
        !dut.u_egress.u_replicator.g_lane[lane].u_lane.u_emit.beat_valid;
  end

  assign acct_tx_state[p] =
      (tx_tvalid[p] && tx_tready[p]) ? 3'(TX_SENT) :
      (credit_wait != '0) ? 3'(TX_CREDIT) :
      (beat_wait != '0) ? 3'(TX_BEATS) :
      (in_round != '0) ? 3'(TX_ROUND) : 3'(TX_NO_JOB);
end

// ---------------------------------------------------------------------------
// Account state
// ---------------------------------------------------------------------------
// Strings are padded here, because Verilator 5.052 misformats the fields
// that follow a left-justified string field taken from a queue
function automatic string acct_pad(input string text, input int width);
  string padded;
  padded = text;
  while (padded.len() < width) padded = {padded, " "};
  return padded;
endfunction

bit     acct_on = 1'b0;
longint acct_start = 64'h7fff_ffff_ffff_ffff;
longint acct_end   = 64'h7fff_ffff_ffff_ffff;
string  acct_name;

// One record per packet on the wire, beats counted inside the window
int     acct_pkt_beats[$];
int     acct_pkt_port[$];
int     acct_pkt_vc[$];
int     acct_pkt_kind[$];
int     acct_pkt_reason[$];
int     acct_open[NUM_PORTS][NUM_VCS];
int     acct_undecided_q[NUM_PORTS][NUM_VCS][$];
int     acct_landing_q[NUM_PORTS][NUM_VCS][$];

longint acct_slots[NUM_PORTS];
longint acct_idle[NUM_PORTS];
longint acct_stall[NUM_PORTS][NUM_VCS][HEAD_CAUSES];

// Head of each credit FIFO in every cycle of the window, the cycles a request
// waited for a landing tag, and the credit stalls while the FIFO moved by the
// cause that last held the head before it
longint acct_head[NUM_PORTS][NUM_VCS][HEAD_CAUSES];
longint acct_tag_waits[NUM_PORTS][NUM_VCS];
int     acct_last_block[NUM_PORTS][NUM_VCS];
longint acct_moving_after[NUM_PORTS][NUM_VCS][HEAD_CAUSES];
longint acct_beats_outside;
longint acct_unmatched;

longint acct_stage_sum[NUM_BANKS];
int     acct_stage_max[NUM_BANKS];
longint acct_access_sum[NUM_BANKS][ACCESS_KINDS];
longint acct_access_hist[NUM_BANKS][5];
longint acct_wait_sum[NUM_BANKS];
longint acct_wait_cycles[NUM_BANKS];
longint acct_tx[NUM_PORTS][TX_KINDS];

// Collection span of each chunk, first to last admitted contribution
longint acct_span_first[int];
int     acct_span_count[int];
longint acct_spans;
longint acct_span_sum;
longint acct_span_max;
longint acct_admitted;

int     acct_charged_max[NUM_BANKS];
longint acct_charged_sum[NUM_BANKS];
longint acct_charged_samples;

task automatic acct_arm(input string name);
  acct_name  = name;
  acct_start = 64'h7fff_ffff_ffff_ffff;
  acct_end   = 64'h7fff_ffff_ffff_ffff;
  acct_pkt_beats.delete();
  acct_pkt_port.delete();
  acct_pkt_vc.delete();
  acct_pkt_kind.delete();
  acct_pkt_reason.delete();
  acct_span_first.delete();
  acct_span_count.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    acct_slots[p] = 0;
    acct_idle[p]  = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      acct_open[p][v] = -1;
      acct_undecided_q[p][v].delete();
      acct_landing_q[p][v].delete();
      acct_tag_waits[p][v]  = 0;
      acct_last_block[p][v] = HEAD_OTHER;
      for (int c = 0; c < HEAD_CAUSES; c++) begin
        acct_stall[p][v][c]        = 0;
        acct_head[p][v][c]         = 0;
        acct_moving_after[p][v][c] = 0;
      end
    end
    for (int t = 0; t < TX_KINDS; t++) acct_tx[p][t] = 0;
  end
  for (int k = 0; k < NUM_BANKS; k++) begin
    acct_stage_sum[k]   = 0;
    acct_stage_max[k]   = 0;
    acct_wait_sum[k]    = 0;
    acct_wait_cycles[k] = 0;
    acct_charged_max[k] = 0;
    acct_charged_sum[k] = 0;
    for (int a = 0; a < ACCESS_KINDS; a++) acct_access_sum[k][a] = 0;
    for (int n = 0; n < 5; n++) acct_access_hist[k][n] = 0;
  end
  acct_beats_outside   = 0;
  acct_unmatched       = 0;
  acct_spans           = 0;
  acct_span_sum        = 0;
  acct_span_max        = 0;
  acct_admitted        = 0;
  acct_charged_samples = 0;
  acct_on              = 1'b1;
endtask

// Slots after start up to and including end are counted
function automatic void acct_window(input longint start, input longint stop);
  acct_start = start;
  acct_end   = stop;
endfunction

function automatic bit acct_in_window();
  return cycle > acct_start && cycle <= acct_end;
endfunction

// ---------------------------------------------------------------------------
// Each cycle
// ---------------------------------------------------------------------------
function automatic void acct_wire(input int p, input bit in_window);
  int vc;
  int id;
  vc = int'(rx_tuser[p].vc);
  if (acct_open[p][vc] < 0) begin
    kin_hdr_t hdr;
    hdr = kin_hdr_t'(rx_tdata[p][HDR_W-1:0]);
    acct_pkt_beats.push_back(0);
    acct_pkt_port.push_back(p);
    acct_pkt_vc.push_back(vc);
    acct_pkt_kind.push_back(int'(hdr.kind));
    acct_pkt_reason.push_back(-1);
    acct_open[p][vc] = acct_pkt_beats.size() - 1;
    acct_undecided_q[p][vc].push_back(acct_open[p][vc]);
  end
  id = acct_open[p][vc];
  if (in_window) acct_pkt_beats[id]++;
  else acct_beats_outside++;
  if (rx_tlast[p]) acct_open[p][vc] = -1;
endfunction

function automatic void acct_decide(input int p, input int v);
  int     id;
  int     entry;
  int     children;
  if (acct_undecided_q[p][v].size() == 0) begin
    acct_unmatched++;
    return;
  end
  id = acct_undecided_q[p][v].pop_front();
  if (dut.rsp[p][v].reason != DROP_NONE) begin
    acct_pkt_reason[id] = int'(dut.rsp[p][v].reason);
    return;
  end
  if (dut.rsp[p][v].write) acct_landing_q[p][v].push_back(id);
  else acct_pkt_reason[id] = int'(DROP_NONE);
  if (acct_pkt_kind[id] != int'(KIND_CONTRIB)) return;

  acct_admitted++;
  entry = int'(dut.rsp[p][v].entry);
  children = model.group[entry / ENTRIES_PER_GROUP].ctx.children;
  if (!acct_span_count.exists(entry) || acct_span_count[entry] == 0) begin
    acct_span_first[entry] = cycle;
    acct_span_count[entry] = 0;
  end
  acct_span_count[entry]++;
  if (acct_span_count[entry] >= children) begin
    longint span;
    span = cycle - acct_span_first[entry];
    acct_spans++;
    acct_span_sum += span;
    if (span > acct_span_max) acct_span_max = span;
    acct_span_count[entry] = 0;
  end
endfunction

function automatic void acct_land(input int p, input int v);
  int id;
  if (acct_event_reason[p][v] == DROP_MALFORMED) return;
  if (acct_landing_q[p][v].size() == 0) begin
    acct_unmatched++;
    return;
  end
  id = acct_landing_q[p][v].pop_front();
  acct_pkt_reason[id] = int'(acct_event_reason[p][v]);
endfunction

function automatic void acct_step();
  bit in_window;
  in_window = acct_in_window();

  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (dut.rsp_valid[p][v]) acct_decide(p, v);
      if (acct_event_valid[p][v]) acct_land(p, v);
    end
  end

  for (int p = 0; p < NUM_PORTS; p++) begin
    if (rx_tvalid[p] && rx_tready[p]) begin
      acct_wire(p, in_window);
    end else if (in_window) begin
      int stalled;
      stalled = -1;
      for (int v = NUM_VCS - 1; v >= 0; v--) begin
        if (drv[p].next_packet(v) != null && drv[p].credits[v] <= 0) stalled = v;
      end
      if (stalled >= 0) begin
        acct_stall[p][stalled][acct_head_cause[p][stalled]]++;
        if (acct_head_cause[p][stalled] == HEAD_MOVING) begin
          acct_moving_after[p][stalled][acct_last_block[p][stalled]]++;
        end
      end else begin
        acct_idle[p]++;
      end
    end
    for (int v = 0; v < NUM_VCS; v++) begin
      int cause;
      cause = int'(acct_head_cause[p][v]);
      if (in_window) begin
        acct_head[p][v][cause]++;
        if (acct_tag_wait[p][v]) acct_tag_waits[p][v]++;
      end
      if (cause != HEAD_MOVING && cause != HEAD_EMPTY) acct_last_block[p][v] = cause;
    end
    if (in_window) begin
      acct_slots[p]++;
      acct_tx[p][acct_tx_state[p]]++;
    end
  end
  if (!in_window) return;

  for (int k = 0; k < NUM_BANKS; k++) begin
    int occupancy;
    int accesses;
    occupancy = ACCT_STAGE_CAPACITY - acct_stage_room[k];
    acct_stage_sum[k] += occupancy;
    if (occupancy > acct_stage_max[k]) acct_stage_max[k] = occupancy;
    accesses = 0;
    for (int a = 0; a < ACCESS_KINDS; a++) begin
      acct_access_sum[k][a] += acct_access[k][a];
      accesses += acct_access[k][a];
    end
    acct_access_hist[k][(accesses > 4) ? 4 : accesses]++;
    acct_wait_sum[k] += acct_wait_beats[k];
    if (acct_wait_beats[k] != 0) acct_wait_cycles[k]++;
  end

  if ((cycle - acct_start) % ACCT_SAMPLE_CYCLES == 0) begin
    string line;
    line = "";
    acct_charged_samples++;
    for (int k = 0; k < NUM_BANKS; k++) begin
      int charged;
      charged = BANK_SLOTS - int'(dut.avail[k]);
      acct_charged_sum[k] += charged;
      if (charged > acct_charged_max[k]) acct_charged_max[k] = charged;
      line = {line, $sformatf(" %5d", charged)};
    end
    $display("%s account charged: cycle %7d |%s", acct_name, cycle - acct_start, line);
  end
endfunction

always @(negedge clk) begin
  if (acct_on && rst_n) acct_step();
end

// ---------------------------------------------------------------------------
// Cycle trace of one port's contribution channel
// ---------------------------------------------------------------------------
// +acct_trace_port=P prints one line per cycle of the window, from
// +acct_trace_from=C cycles after its start for +acct_trace_cycles=N cycles
// (200 by default): the beat on the wire, the switch's credits, the FIFO count, the
// head's cause, the landing tags and the decision of the cycle.
int         acct_trace_port = -1;
int         acct_trace_from = 0;
int         acct_trace_cycles = 200;
logic [5:0] acct_trace_fill;
logic [LAND_TAG_W-1:0] acct_trace_tags[3];
logic [1:0]            acct_trace_slot[NUM_VCS * LAND_SLOTS];
int                    acct_trace_slots;
logic       acct_trace_rsp;
logic       acct_trace_rsp_only;
logic       acct_trace_request;
logic       acct_trace_take;

initial begin
  void'($value$plusargs("acct_trace_port=%d", acct_trace_port));
  void'($value$plusargs("acct_trace_from=%d", acct_trace_from));
  void'($value$plusargs("acct_trace_cycles=%d", acct_trace_cycles));
end

// Hierarchical names take constant indices, so each port has its own copy
function automatic void acct_trace_copy0();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[0].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy1();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[1].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy2();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[2].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy3();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[3].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy4();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[4].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy5();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[5].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy6();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[6].u_port.g_vc[0].u_vc.request_take;
endfunction

function automatic void acct_trace_copy7();
  acct_trace_fill     = 6'(dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.buffer_count);
  acct_trace_tags[0]  = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.request_tag_r;
  acct_trace_tags[1]  = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.decide_tag_r;
  acct_trace_tags[2]  = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.head_tag_r;
  acct_trace_slots    = $size(dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.slot_state_r);
  for (int s = 0; s < acct_trace_slots; s++) acct_trace_slot[s] = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.slot_state_r[s];
  acct_trace_rsp      = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.i_rsp_valid;
  acct_trace_rsp_only = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.rsp_only;
  acct_trace_request  = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.request_ready;
  acct_trace_take     = dut.u_ingress.g_port[7].u_port.g_vc[0].u_vc.request_take;
endfunction

always @(negedge clk) begin
  if (acct_on && rst_n && acct_trace_port >= 0 && acct_trace_port < NUM_PORTS && acct_in_window() &&
      cycle - acct_start > acct_trace_from && cycle - acct_start <= acct_trace_from + acct_trace_cycles) begin
    int       p;
    string    beat_text;
    string    tags;
    kin_hdr_t hdr;
    p   = acct_trace_port;
    hdr = kin_hdr_t'(rx_tdata[p][HDR_W-1:0]);
    if (!(rx_tvalid[p] && rx_tready[p])) begin
      beat_text = "-";
    end else if (acct_open[p][int'(rx_tuser[p].vc)] < 0) begin
      beat_text = $sformatf("header vc %0d kind %0d beats %0d", int'(rx_tuser[p].vc), hdr.kind,
                       int'(count_to_beats(hdr.count, hdr.dtype)));
    end else begin
      beat_text = $sformatf("payload vc %0d%s", int'(rx_tuser[p].vc), rx_tlast[p] ? " last" : "");
    end
    case (p)
      0:       acct_trace_copy0();
      1:       acct_trace_copy1();
      2:       acct_trace_copy2();
      3:       acct_trace_copy3();
      4:       acct_trace_copy4();
      5:       acct_trace_copy5();
      6:       acct_trace_copy6();
      default: acct_trace_copy7();
    endcase
    tags = "";
    for (int s = 0; s < acct_trace_slots; s++) tags = {tags, $sformatf("%0d", acct_trace_slot[s])};
    $display("%s trace: %7d port %0d | %s | credits %2d | fill %2d | head %s | tags request %0d decide %0d head %0d states %s | request %0d taken %0d | decision %0d%s",
             acct_name, cycle - acct_start, p, acct_pad(beat_text, 28), drv[p].credits[0], acct_trace_fill,
             acct_pad(head_names[acct_head_cause[p][0]], 8), acct_trace_tags[0], acct_trace_tags[1], acct_trace_tags[2], tags,
             acct_trace_request, acct_trace_take, acct_trace_rsp, acct_trace_rsp_only ? " header-only" : "");
  end
end

// ---------------------------------------------------------------------------
// Close and report
// ---------------------------------------------------------------------------
// Returns the accepted slots of every port and checks that the classes of
// each port add up to its slots and that those are the window's
task automatic acct_close(input longint window, output longint accepted);
  longint port_accepted[NUM_PORTS][NUM_VCS];
  longint port_dropped[NUM_PORTS][NUM_VCS][NUM_DROP_REASONS];
  longint port_undecided[NUM_PORTS][NUM_VCS];
  longint total_dropped[NUM_DROP_REASONS];
  longint total_stall[HEAD_CAUSES];
  longint total_idle;
  longint total_undecided;
  longint total_slots;
  longint class_value[$];
  string  class_name[$];
  int     order[$];
  bit     bad;
  acct_on = 1'b0;

  port_accepted   = '{default: 0};
  port_dropped    = '{default: 0};
  port_undecided  = '{default: 0};
  total_dropped   = '{default: 0};
  total_stall     = '{default: 0};
  total_idle      = 0;
  total_undecided = 0;
  total_slots     = 0;
  accepted        = 0;
  foreach (acct_pkt_beats[id]) begin
    int p;
    int v;
    p = acct_pkt_port[id];
    v = acct_pkt_vc[id];
    if (acct_pkt_reason[id] < 0) port_undecided[p][v] += acct_pkt_beats[id];
    else if (acct_pkt_reason[id] == int'(DROP_NONE)) port_accepted[p][v] += acct_pkt_beats[id];
    else port_dropped[p][v][acct_pkt_reason[id]] += acct_pkt_beats[id];
  end

  $display("%s account: port vc | accepted | dropped by reason | undecided | credit stall by head of the FIFO | idle",
           acct_name);
  bad = 1'b0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint sum;
    sum = acct_idle[p];
    for (int v = 0; v < NUM_VCS; v++) begin
      string drops;
      string stalls;
      drops  = "";
      stalls = "";
      sum += port_accepted[p][v] + port_undecided[p][v];
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        sum += port_dropped[p][v][r];
        total_dropped[r] += port_dropped[p][v][r];
        if (port_dropped[p][v][r] != 0) drops = {drops, $sformatf(" %s %0d", drop_name(r), port_dropped[p][v][r])};
      end
      for (int c = 0; c < HEAD_CAUSES; c++) begin
        sum += acct_stall[p][v][c];
        total_stall[c] += acct_stall[p][v][c];
        if (acct_stall[p][v][c] != 0) stalls = {stalls, $sformatf(" %s %0d", head_names[c], acct_stall[p][v][c])};
      end
      accepted        += port_accepted[p][v];
      total_undecided += port_undecided[p][v];
      $display("%s account: %4d %2d | %7d |%s | %0d |%s | %0d", acct_name, p, v, port_accepted[p][v],
               (drops == "") ? " none" : drops, port_undecided[p][v], (stalls == "") ? " none" : stalls,
               (v == 0) ? acct_idle[p] : 0);
    end
    total_idle  += acct_idle[p];
    total_slots += acct_slots[p];
    if (sum != acct_slots[p] || acct_slots[p] != window) begin
      $display("%s account: port %0d classes sum to %0d, %0d slots counted, window %0d", acct_name, p, sum,
               acct_slots[p], window);
      bad = 1'b1;
    end
  end

  // Largest classes over every port
  class_name.push_back("accepted");
  class_value.push_back(accepted);
  class_name.push_back("idle");
  class_value.push_back(total_idle);
  class_name.push_back("undecided");
  class_value.push_back(total_undecided);
  for (int r = 1; r < NUM_DROP_REASONS; r++) begin
    class_name.push_back({"dropped ", drop_name(r)});
    class_value.push_back(total_dropped[r]);
  end
  for (int c = 0; c < HEAD_CAUSES; c++) begin
    class_name.push_back({"stall ", head_names[c]});
    class_value.push_back(total_stall[c]);
  end
  foreach (class_value[i]) begin
    int at;
    at = 0;
    while (at < order.size() && class_value[order[at]] >= class_value[i]) at++;
    order.insert(at, i);
  end
  for (int i = 0; i < order.size() && i < 6; i++) begin
    longint share;
    if (class_value[order[i]] == 0) break;
    share = (class_value[order[i]] * 10000) / total_slots;
    $display("%s account largest: %s %9d slots, %0d.%02d%%", acct_name, acct_pad(class_name[order[i]], 20),
             class_value[order[i]], share / 100, share % 100);
  end

  // Head of each credit FIFO in every cycle, and the credit stalls while it
  // moved by the cause that held it last
  $display("%s account head: port vc | cycles by head of the FIFO | request cycles waiting for a landing tag | credit stalls while moving, by the cause that held the head before",
           acct_name);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      string heads;
      string after;
      longint sum;
      heads = "";
      after = "";
      sum   = 0;
      for (int c = 0; c < HEAD_CAUSES; c++) begin
        sum += acct_head[p][v][c];
        if (acct_head[p][v][c] != 0) heads = {heads, $sformatf(" %s %0d", head_names[c], acct_head[p][v][c])};
        if (acct_moving_after[p][v][c] != 0) begin
          after = {after, $sformatf(" %s %0d", head_names[c], acct_moving_after[p][v][c])};
        end
      end
      if (sum != window) bad = 1'b1;
      $display("%s account head: %4d %2d |%s | %0d |%s", acct_name, p, v, heads, acct_tag_waits[p][v],
               (after == "") ? " none" : after);
    end
  end
  begin
    longint head_total[HEAD_CAUSES];
    longint after_total[HEAD_CAUSES];
    longint tag_total;
    string  heads;
    string  after;
    head_total  = '{default: 0};
    after_total = '{default: 0};
    tag_total   = 0;
    heads       = "";
    after       = "";
    foreach (acct_head[p, v, c]) begin
      head_total[c]  += acct_head[p][v][c];
      after_total[c] += acct_moving_after[p][v][c];
    end
    foreach (acct_tag_waits[p, v]) tag_total += acct_tag_waits[p][v];
    for (int c = 0; c < HEAD_CAUSES; c++) begin
      if (head_total[c] != 0) heads = {heads, $sformatf(" %s %0d", head_names[c], head_total[c])};
      if (after_total[c] != 0) after = {after, $sformatf(" %s %0d", head_names[c], after_total[c])};
    end
    $display("%s account head total:%s | %0d | %s", acct_name, heads, tag_total, (after == "") ? " none" : after);
  end

  // Banks
  $display("%s account bank: bank | staging mean max | quarter accesses per 100 cycles: %s | cycles with 0..4 accesses | payload beat-cycles waiting, cycles with a wait",
           acct_name, "payload write, row read, result write, result read, walker");
  for (int k = 0; k < NUM_BANKS; k++) begin
    string access;
    string hist;
    access = "";
    hist   = "";
    for (int a = 0; a < ACCESS_KINDS; a++) access = {access, $sformatf(" %4d", (acct_access_sum[k][a] * 100) / window)};
    for (int n = 0; n < 5; n++) hist = {hist, $sformatf(" %6d", acct_access_hist[k][n])};
    $display("%s account bank: %4d | %5d %4d |%s |%s | %7d %6d", acct_name, k, acct_stage_sum[k] / window,
             acct_stage_max[k], access, hist, acct_wait_sum[k], acct_wait_cycles[k]);
  end

  // Egress
  for (int p = 0; p < NUM_PORTS; p++) begin
    string line;
    longint sum;
    line = "";
    sum  = 0;
    for (int t = 0; t < TX_KINDS; t++) begin
      line = {line, $sformatf(" %s %0d", tx_names[t], acct_tx[p][t])};
      sum += acct_tx[p][t];
    end
    $display("%s account egress: port %0d |%s", acct_name, p, line);
    if (sum != window) bad = 1'b1;
  end

  // Chunks
  if (acct_spans != 0) begin
    $display("%s account span: %0d chunks collected, mean %0d cycles, largest %0d, %0d contributions admitted",
             acct_name, acct_spans, acct_span_sum / acct_spans, acct_span_max, acct_admitted);
  end else begin
    $display("%s account span: no chunk collected, %0d contributions admitted", acct_name, acct_admitted);
  end
  if (acct_charged_samples != 0) begin
    string line;
    line = "";
    for (int k = 0; k < NUM_BANKS; k++) begin
      line = {line, $sformatf(" %0d/%0d", acct_charged_sum[k] / acct_charged_samples, acct_charged_max[k])};
    end
    $display("%s account charged: mean/largest per bank%s", acct_name, line);
  end
  $display("%s account: %0d of %0d slots accepted, %0d beats outside the window, %0d decisions or events unmatched",
           acct_name, accepted, total_slots, acct_beats_outside, acct_unmatched);

  if (bad) kin_fail($sformatf("%s: the loss account does not add up to the window's beat slots", acct_name));
  if (acct_unmatched != 0) kin_fail($sformatf("%s: %0d decisions or events match no packet", acct_name, acct_unmatched));
endtask

// ---------------------------------------------------------------------------
// Decisions of one port
// ---------------------------------------------------------------------------
// +admit_trace_port=P prints every admission decision of port P with the
// header it was made for, and every landing event that the port counters take
// for an admitted packet. Only nets are read, so the stimulus is unchanged.
int           admit_trace_port = -1;
kin_adm_req_t admit_trace_q[NUM_VCS][$];

initial void'($value$plusargs("admit_trace_port=%d", admit_trace_port));

always @(negedge clk) begin
  if (rst_n && admit_trace_port >= 0 && admit_trace_port < NUM_PORTS) begin
    int p;
    p = admit_trace_port;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (dut.adm_valid[p][v] && dut.adm_ready[p][v]) admit_trace_q[v].push_back(dut.adm_req[p][v]);

      if (dut.rsp_valid[p][v]) begin
        kin_adm_req_t request;
        if (admit_trace_q[v].size() == 0) begin
          $display("admit: cycle %0d port %0d vc %0d decision %s without a request", cycle, p, v,
                   drop_name(int'(dut.rsp[p][v].reason)));
        end else begin
          request = admit_trace_q[v].pop_front();
          $display("admit: cycle %0d port %0d vc %0d kind %0d group %0d seq %0d child %0d count %0d: %s entry %0d%s",
                   cycle, p, v, request.kind, request.group, request.seq, request.child, request.count,
                   drop_name(int'(dut.rsp[p][v].reason)), dut.rsp[p][v].entry, dut.rsp[p][v].write ? " write" : "");
        end
      end

      if (acct_event_valid[p][v]) begin
        $display("admit: cycle %0d port %0d vc %0d counted %s", cycle, p, v, drop_name(int'(acct_event_reason[p][v])));
      end
    end
  end
end
