// =============================================================================
// tb_kin_top.sv : top-level testbench of the engine
// =============================================================================

module tb_kin_top;

  import kin_pkg::*;
  import kin_model_pkg::*;
  import kin_bfm_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  longint watchdog_limit;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #1.042 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog_limit) kin_fail($sformatf("watchdog: %0d cycles in test %s", cycle, test_name));
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic       [NUM_PORTS-1:0]              rx_tvalid;
  logic       [NUM_PORTS-1:0]              rx_tready;
  logic       [NUM_PORTS-1:0][BEAT_W-1:0]  rx_tdata;
  logic       [NUM_PORTS-1:0][KEEP_W-1:0]  rx_tkeep;
  logic       [NUM_PORTS-1:0]              rx_tlast;
  kin_tuser_t [NUM_PORTS-1:0]              rx_tuser;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] rx_credit;
  logic       [NUM_PORTS-1:0]              link_ready;
  logic       [NUM_PORTS-1:0]              tx_tvalid;
  logic       [NUM_PORTS-1:0]              tx_tready;
  logic       [NUM_PORTS-1:0][BEAT_W-1:0]  tx_tdata;
  logic       [NUM_PORTS-1:0][KEEP_W-1:0]  tx_tkeep;
  logic       [NUM_PORTS-1:0]              tx_tlast;
  kin_tuser_t [NUM_PORTS-1:0]              tx_tuser;
  logic       [NUM_PORTS-1:0][NUM_VCS-1:0] tx_credit;

  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
  logic        irq;

  kin_top dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_rx_tvalid    (rx_tvalid),
    .o_rx_tready    (rx_tready),
    .i_rx_tdata     (rx_tdata),
    .i_rx_tkeep     (rx_tkeep),
    .i_rx_tlast     (rx_tlast),
    .i_rx_tuser     (rx_tuser),
    .o_rx_credit    (rx_credit),
    .o_link_ready   (link_ready),
    .o_tx_tvalid    (tx_tvalid),
    .i_tx_tready    (tx_tready),
    .o_tx_tdata     (tx_tdata),
    .o_tx_tkeep     (tx_tkeep),
    .o_tx_tlast     (tx_tlast),
    .o_tx_tuser     (tx_tuser),
    .i_tx_credit    (tx_credit),
    .i_axil_awvalid (awvalid),
    .o_axil_awready (awready),
    .i_axil_awaddr  (awaddr),
    .i_axil_awprot  (awprot),
    .i_axil_wvalid  (wvalid),
    .o_axil_wready  (wready),
    .i_axil_wdata   (wdata),
    .i_axil_wstrb   (wstrb),
    .o_axil_bvalid  (bvalid),
    .i_axil_bready  (bready),
    .o_axil_bresp   (bresp),
    .i_axil_arvalid (arvalid),
    .o_axil_arready (arready),
    .i_axil_araddr  (araddr),
    .i_axil_arprot  (arprot),
    .o_axil_rvalid  (rvalid),
    .i_axil_rready  (rready),
    .o_axil_rdata   (rdata),
    .o_axil_rresp   (rresp),
    .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------
  kin_driver_state  drv[NUM_PORTS];
  kin_monitor_state mon[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    kin_port_driver driver (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_tvalid     (rx_tvalid[p]),
      .i_tready     (rx_tready[p]),
      .o_tdata      (rx_tdata[p]),
      .o_tkeep      (rx_tkeep[p]),
      .o_tlast      (rx_tlast[p]),
      .o_tuser      (rx_tuser[p]),
      .i_credit     (rx_credit[p]),
      .i_link_ready (link_ready[p])
    );

    kin_port_monitor monitor (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tvalid     (tx_tvalid[p]),
      .o_tready     (tx_tready[p]),
      .i_tdata      (tx_tdata[p]),
      .i_tkeep      (tx_tkeep[p]),
      .i_tlast      (tx_tlast[p]),
      .i_tuser      (tx_tuser[p]),
      .o_credit     (tx_credit[p]),
      .i_link_ready (link_ready[p])
    );

    initial begin
      drv[p]        = new(p);
      mon[p]        = new(p);
      driver.state  = drv[p];
      monitor.state = mon[p];
    end
  end

  kin_axil_host host (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .o_awvalid (awvalid),
    .i_awready (awready),
    .o_awaddr  (awaddr),
    .o_awprot  (awprot),
    .o_wvalid  (wvalid),
    .i_wready  (wready),
    .o_wdata   (wdata),
    .o_wstrb   (wstrb),
    .i_bvalid  (bvalid),
    .o_bready  (bready),
    .i_bresp   (bresp),
    .o_arvalid (arvalid),
    .i_arready (arready),
    .o_araddr  (araddr),
    .o_arprot  (arprot),
    .i_rvalid  (rvalid),
    .o_rready  (rready),
    .i_rdata   (rdata),
    .i_rresp   (rresp)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  kin_model  model;
  bit        scoreboard_on;
  longint    outcome_count[NUM_DROP_REASONS];

  // Drops found by group lookup, oldest first, as the error log holds them.
  // An entry with a packet follows the packet's open alternative, and one
  // whose reason is not logged stays only while that alternative is open.
  typedef struct {
    int        reason;
    int        port;
    int        child;
    int        group;
    int        seq;
    kin_packet packet;
  } errlog_t;

  errlog_t   errlog_expect[$];
  bit        errlog_overflow;
  bit        errlog_maybe_overflow;

  // Results held by each child, by sequence modulo 8
  int        held_seq[NUM_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
  longint    held_cycle[NUM_GROUPS][MAX_CHILDREN][ENTRIES_PER_GROUP];
  int        partial_seq[NUM_GROUPS][ENTRIES_PER_GROUP];
  longint    results_seen;

  // Goodput of the measured window: first transmissions only, so that a
  // contribution refused and sent again counts once
  bit        perf_active;
  longint    perf_start;
  longint    perf_window_end;
  longint    perf_first_beats;
  longint    first_result_cycle;
  longint    last_result_cycle;

  // Packets for traffic generators that react to the engine, kept while
  // traffic_hooks is set
  bit        traffic_hooks;
  kin_packet engine_in[$];
  kin_drop_e engine_in_outcome[$];
  kin_packet engine_out[$];

  // ---------------------------------------------------------------------------
  // Hosts
  // ---------------------------------------------------------------------------
  // While hosts_on is set, every child acknowledges each result once, on
  // receipt, and sends its contribution again host_retry_delay cycles after a
  // retry notice for it. With host_loss_timeout above zero a child also sends
  // a contribution again when no result came in that many cycles. Only
  // contributions sent through host_contribute are known to the hosts.
  // host_lose_notices makes every notice lost on its way to the host.
  typedef struct {
    kin_packet packet;
    longint    due;
  } host_timer_t;

  bit          hosts_on;
  bit          host_ack_on;
  bit          host_lose_notices;
  int          host_retry_delay;
  int          host_loss_timeout;
  longint      host_acks;
  longint      host_notices;
  longint      host_retransmissions;
  longint      host_loss_retransmissions;
  kin_packet   host_sent[string];
  bit          host_acked[string];
  bit          host_got[string];
  bit          host_ack_off[int];
  host_timer_t host_retry_q[$];
  host_timer_t host_loss_q[$];

  function automatic string host_key(input int g, input int seq, input int child);
    return $sformatf("%0d/%0d/%0d", g, seq, child);
  endfunction

  function automatic void hosts_clear();
    hosts_on          = 1'b0;
    host_ack_on       = 1'b1;
    host_lose_notices = 1'b0;
    host_retry_delay  = 32;
    host_loss_timeout = 0;
    host_acks                 = 0;
    host_notices              = 0;
    host_retransmissions      = 0;
    host_loss_retransmissions = 0;
    host_sent.delete();
    host_acked.delete();
    host_got.delete();
    host_ack_off.delete();
    host_retry_q.delete();
    host_loss_q.delete();
  endfunction

  function automatic bit host_holds(input int g, input int seq, input int child);
    return held_seq[g][child][seq % ENTRIES_PER_GROUP] == seq;
  endfunction

  // A loss timer ends once its child has received the result, even when a
  // later result has taken its place in held_seq since
  function automatic bit host_received(input int g, input int seq, input int child);
    return host_got.exists(host_key(g, seq, child)) || host_holds(g, seq, child);
  endfunction

  // Sends a contribution as its child's host, which keeps it for retransmission
  function automatic void host_contribute(kin_packet packet);
    host_sent[host_key(packet.hdr.group, packet.hdr.seq, packet.hdr.child)] = packet;
    if (host_loss_timeout > 0) host_loss_q.push_back('{packet, cycle + host_loss_timeout});
    send(packet);
  endfunction

  // Copy of a contribution sent again at cycle due, for any traffic source
  function automatic void host_retransmit_at(kin_packet packet, input longint due);
    host_retry_q.push_back('{packet, due});
  endfunction

  // A packet from the engine, as the receiving child's host sees it
  function automatic void host_answer(kin_packet packet);
    string key;
    key = host_key(packet.hdr.group, packet.hdr.seq, packet.hdr.child);
    if (packet.hdr.kind == KIND_RESULT) host_got[key] = 1'b1;
    if (packet.hdr.kind == KIND_RESULT && host_ack_on && !host_ack_off.exists(int'(packet.hdr.group)) &&
        !host_acked.exists(key)) begin
      kin_packet ack;
      host_acked[key] = 1'b1;
      ack = acknowledgement(packet.hdr.group, packet.hdr.seq, packet.hdr.child);
      if (host_sent.exists(key)) ack.port = host_sent[key].port;
      host_acks++;
      send(ack);
    end
    if (packet.hdr.kind == KIND_RETRY && !host_lose_notices) begin
      host_notices++;
      if (!host_sent.exists(key)) kin_fail($sformatf("retry notice for a contribution no host sent: %s", packet.describe()));
      host_retransmit_at(host_sent[key], cycle + host_retry_delay);
    end
  endfunction

  // Retransmissions that fall due, once per cycle
  function automatic void host_step();
    for (int i = 0; i < host_retry_q.size(); i++) begin
      kin_packet again;
      if (host_retry_q[i].due > cycle) continue;
      again = host_retry_q[i].packet.copy();
      again.retransmission = 1'b1;
      host_retransmissions++;
      send(again);
      host_retry_q.delete(i);
      i--;
    end
    while (host_loss_q.size() != 0 && host_loss_q[0].due <= cycle) begin
      host_timer_t timer;
      timer = host_loss_q.pop_front();
      if (!host_received(timer.packet.hdr.group, timer.packet.hdr.seq, timer.packet.hdr.child)) begin
        kin_packet again;
        again = timer.packet.copy();
        again.retransmission = 1'b1;
        host_loss_retransmissions++;
        send(again);
        host_loss_q.push_back('{timer.packet, cycle + host_loss_timeout});
      end
    end
  endfunction

  // No retransmission waits, and every loss timer's child holds its result
  function automatic bit hosts_idle();
    if (host_retry_q.size() != 0) return 1'b0;
    foreach (host_loss_q[i]) begin
      if (!host_received(host_loss_q[i].packet.hdr.group, host_loss_q[i].packet.hdr.seq,
                         host_loss_q[i].packet.hdr.child)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void clear_held();
    foreach (held_seq[g, c, e]) begin
      held_seq[g][c][e]   = -1;
      held_cycle[g][c][e] = 0;
    end
    foreach (partial_seq[g, e]) partial_seq[g][e] = -1;
  endfunction

  // The engine decides a contribution at its header, so a retry notice or a
  // replay can leave before the contribution's last beat has been sent and
  // the model has decided it. Such a packet is checked once the
  // contributions of its chunk that were in flight when it arrived have been
  // decided, and every later one of the chunk waits behind it. Copies that
  // start later cannot have caused it, and children that retransmit without
  // pause keep some copy of the chunk in flight at every cycle.
  kin_packet early_out[$];

  // A host acknowledges a result on receipt, which can be before the result
  // is checked, so an acknowledgement of a chunk with a held packet is decided
  // once that packet has been checked. Decided earlier, it would find the
  // model's chunk still collecting where the engine's result is final.
  kin_packet early_in[$];

  function automatic void hold_early(kin_packet packet);
    packet.in_flight.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      kin_packet active;
      active = drv[p].active[VC_CONTRIB];
      if (active != null && active.hdr.kind == KIND_CONTRIB && active.hdr.group == packet.hdr.group &&
          active.hdr.seq == packet.hdr.seq) begin
        packet.in_flight.push_back(active);
      end
    end
    early_out.push_back(packet);
  endfunction

  function automatic bit still_in_flight(kin_packet packet);
    foreach (packet.in_flight[i]) begin
      for (int p = 0; p < NUM_PORTS; p++) if (drv[p].active[VC_CONTRIB] == packet.in_flight[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit contribution_in_flight(kin_packet packet);
    for (int p = 0; p < NUM_PORTS; p++) begin
      kin_packet active;
      active = drv[p].active[VC_CONTRIB];
      if (active != null && active.hdr.kind == KIND_CONTRIB && active.hdr.group == packet.hdr.group &&
          active.hdr.seq == packet.hdr.seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit waits_behind(kin_packet packet);
    foreach (early_out[i]) begin
      if (early_out[i].hdr.group == packet.hdr.group && early_out[i].hdr.seq == packet.hdr.seq) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void check_engine_out(kin_packet packet);
    model.check_out(packet);

    errlog_take_model();
  endfunction

  // Outcomes the model took from the engine's packets, and alternatives it
  // opened on older packets, change the entries the error log may hold
  function automatic void errlog_take_model();
    while (model.relabel_packet.size() != 0) begin
      errlog_relabel(model.relabel_packet.pop_front(), model.relabel_from.pop_front(), model.relabel_to.pop_front());
    end
    while (model.alt_joined.size() != 0) errlog_join(model.alt_joined.pop_front());
  endfunction

  function automatic bit logged_reason(input int reason);
    return reason >= DROP_UNKNOWN_GROUP && reason <= DROP_UNEXPECTED;
  endfunction

  function automatic bit errlog_open(input errlog_t entry);
    return model.alt_reason(entry.packet) >= 0;
  endfunction

  // Entries the log must hold whatever the open alternatives
  function automatic int errlog_sure();
    int count;
    count = 0;
    foreach (errlog_expect[i]) if (logged_reason(errlog_expect[i].reason) && !errlog_open(errlog_expect[i])) count++;
    return count;
  endfunction

  function automatic int errlog_find(kin_packet packet);
    for (int i = errlog_expect.size() - 1; i >= 0; i--) if (errlog_expect[i].packet == packet) return i;
    return -1;
  endfunction

  // A packet whose open alternative is logged while its outcome is not, or
  // the other way round, placed by arrival (last beat, then port)
  function automatic void errlog_add(kin_packet packet, input int reason);
    int      at;
    errlog_t added;
    if (errlog_sure() >= 16) begin
      if (logged_reason(reason) && model.alt_reason(packet) < 0) errlog_overflow = 1'b1;
      else errlog_maybe_overflow = 1'b1;
      return;
    end
    at = errlog_expect.size();
    while (at > 0 && errlog_expect[at-1].packet != null &&
           (errlog_expect[at-1].packet.last_cycle > packet.last_cycle ||
            (errlog_expect[at-1].packet.last_cycle == packet.last_cycle && errlog_expect[at-1].port > packet.port))) begin
      at--;
    end
    added = '{reason, packet.port, int'(packet.hdr.child), int'(packet.hdr.group), int'(packet.hdr.seq), packet};
    errlog_expect.insert(at, added);
  endfunction

  function automatic void errlog_join(kin_packet packet);
    if (packet.stopped || errlog_find(packet) >= 0) return;
    if (!logged_reason(packet.outcome) && !logged_reason(model.alt_reason(packet))) return;
    errlog_add(packet, packet.outcome);
  endfunction

  // The newest entry of the packet's old outcome changes reason or goes, and
  // a new logged outcome is added when the old one was not logged
  function automatic void errlog_relabel(kin_packet packet, input int from, input int to);
    int held;
    held = errlog_find(packet);
    if (held >= 0) begin
      errlog_expect[held].reason = to;
      if (!logged_reason(to) && !errlog_open(errlog_expect[held])) errlog_expect.delete(held);
      return;
    end
    for (int i = errlog_expect.size() - 1; logged_reason(from) && i >= 0; i--) begin
      if (errlog_expect[i].reason == from && errlog_expect[i].port == packet.port &&
          errlog_expect[i].child == int'(packet.hdr.child) && errlog_expect[i].group == int'(packet.hdr.group) &&
          errlog_expect[i].seq == int'(packet.hdr.seq)) begin
        if (logged_reason(to)) errlog_expect[i].reason = to;
        else errlog_expect.delete(i);
        return;
      end
    end
    if (!logged_reason(to)) return;
    if (errlog_sure() < 16) begin
      errlog_expect.push_back('{to, packet.port, int'(packet.hdr.child), int'(packet.hdr.group), int'(packet.hdr.seq),
                                packet});
    end else begin
      errlog_overflow = 1'b1;
    end
  endfunction

  // A packet the engine received in full on port, decided by the model
  function automatic void take_in(input int port, kin_packet packet);
    kin_drop_e outcome;
    outcome = model.receive(port, packet);
    outcome_count[outcome]++;
    if (traffic_hooks) begin
      engine_in.push_back(packet);
      engine_in_outcome.push_back(outcome);
    end
    if (!packet.stopped && model.alt_reason(packet) >= 0 &&
        (logged_reason(outcome) || logged_reason(model.alt_reason(packet)))) begin
      errlog_add(packet, int'(outcome));
    end else if (outcome >= DROP_UNKNOWN_GROUP && outcome <= DROP_UNEXPECTED && !packet.stopped) begin
      if (errlog_sure() < 16) begin
        errlog_expect.push_back('{int'(outcome), port, int'(packet.hdr.child), int'(packet.hdr.group),
                                int'(packet.hdr.seq), packet});
      end else begin
        errlog_overflow = 1'b1;
      end
    end
    while (model.alt_joined.size() != 0) errlog_join(model.alt_joined.pop_front());
    if (perf_active && !packet.retransmission && packet.first_cycle > perf_start &&
        packet.last_cycle <= perf_window_end) begin
      perf_first_beats += packet.data.size();
    end
  endfunction

  // Runs between clock edges, after every model of the edge has updated
  always @(negedge clk) begin
    if (model != null) model.now = cycle;
    if (scoreboard_on) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (drv[p].done.size() != 0) begin
          kin_packet packet;
          packet = drv[p].done.pop_front();
          if (packet.hdr.kind == KIND_ACK && waits_behind(packet)) early_in.push_back(packet);
          else take_in(p, packet);
        end
      end
      for (int i = 0; i < early_out.size(); i++) begin
        bit behind;
        behind = 1'b0;
        for (int k = 0; k < i; k++) begin
          if (early_out[k].hdr.group == early_out[i].hdr.group && early_out[k].hdr.seq == early_out[i].hdr.seq) begin
            behind = 1'b1;
          end
        end
        if (behind || still_in_flight(early_out[i])) continue;
        check_engine_out(early_out[i]);
        early_out.delete(i);
        i--;
      end
      for (int i = 0; i < early_in.size(); i++) begin
        if (waits_behind(early_in[i])) continue;
        take_in(early_in[i].port, early_in[i]);
        early_in.delete(i);
        i--;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        while (mon[p].received.size() != 0) begin
          kin_packet packet;
          packet = mon[p].received.pop_front();
          if (waits_behind(packet) || (!model.is_expected(packet) && contribution_in_flight(packet))) begin
            hold_early(packet);
          end else begin
            check_engine_out(packet);
          end
          if (traffic_hooks) engine_out.push_back(packet);
          if (packet.hdr.kind == KIND_CONTRIB) partial_seq[packet.hdr.group][packet.hdr.seq % 8] = packet.hdr.seq;
          if (packet.hdr.kind == KIND_RESULT) begin
            held_seq[packet.hdr.group][packet.hdr.child][packet.hdr.seq % 8]   = packet.hdr.seq;
            held_cycle[packet.hdr.group][packet.hdr.child][packet.hdr.seq % 8] = cycle;
            results_seen++;
            if (first_result_cycle < 0) first_result_cycle = packet.first_cycle;
            last_result_cycle = cycle;
          end
          if (hosts_on) host_answer(packet);
        end
      end
      if (hosts_on) host_step();
    end
  end

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  task automatic reset_engine(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model.reset();
    clear_held();
    hosts_clear();
    errlog_expect.delete();
    errlog_overflow       = 1'b0;
    errlog_maybe_overflow = 1'b0;
    early_out.delete();
    early_in.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      drv[p].flush();
      drv[p].done.delete();
      mon[p].received.delete();
    end
    model.time_origin = cycle;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic enable_engine(input int fair_num);
    logic [31:0] value;
    int          waited;
    host.write(host.REG_CTRL, {20'd0, 4'(fair_num), 7'd0, 1'b1});
    model.fair_num = fair_num;
    waited = 0;
    while (link_ready !== '1) begin
      @(posedge clk);
      waited++;
      if (waited > 8) kin_fail($sformatf("link-ready %b %0d cycles after enable", link_ready, waited));
    end
    host.read(host.REG_STATUS, value);
    if (value[0] !== 1'b1 || value[15:8] !== 8'hFF) kin_fail($sformatf("STATUS %h after enable", value));
  endtask

  task automatic start_engine();
    reset_engine(8);
    enable_engine(8);
  endtask

  // Contributions whose header the engine may have decided before the model
  function automatic void model_flight();
    model.flight.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (drv[p].active[VC_CONTRIB] != null) model.flight.push_back(drv[p].active[VC_CONTRIB]);
    end
  endfunction

  // The model may leave the outcome open between OK and NO_SPACE while
  // charges are still being decided
  task automatic install(input int g, input kin_context ctx, input int want = -1);
    int status;
    int expected;
    model_flight();
    expected = model.install_start(g, ctx);
    host.install(g, ctx, status);
    model_flight();
    expected = model.install_end(g, ctx, expected, status);
    if (expected >= 0 ? status != expected : status != int'(CST_OK) && status != int'(CST_NO_SPACE)) begin
      kin_fail($sformatf("install of group %0d returned status %0d, model %0d", g, status, expected));
    end
    if (want >= 0 && status != want) kin_fail($sformatf("install of group %0d status %0d, test wanted %0d", g,
                                                        status, want));
  endtask

  function automatic kin_context root_context(input int children, input int opcode, input int dtype,
                                              input int epoch, input int start_seq, input int reserve);
    kin_context ctx;
    ctx           = new();
    ctx.children  = children;
    ctx.opcode    = opcode;
    ctx.dtype     = dtype;
    ctx.epoch     = epoch;
    ctx.start_seq = start_seq;
    ctx.reserve   = reserve;
    ctx.root      = 1'b1;
    for (int c = 0; c < MAX_CHILDREN; c++) ctx.child_port[c] = (c * 7 + 3) % 64;
    return ctx;
  endfunction

  // Contribution from child, sent on port child mod 8
  function automatic kin_packet contribution(input int g, input int seq, input int child, input int count,
                                             input bit junk = 1'b1);
    return contribution_of(model.group[g].ctx, g, seq, child, count, junk);
  endfunction

  function automatic kin_packet contribution_of(kin_context ctx, input int g, input int seq, input int child,
                                                input int count, input bit junk = 1'b1);
    kin_packet packet;
    packet = new();
    packet.hdr.kind   = KIND_CONTRIB;
    packet.hdr.opcode = ctx.opcode;
    packet.hdr.dtype  = ctx.dtype;
    packet.hdr.group  = g;
    packet.hdr.epoch  = ctx.epoch;
    packet.hdr.seq    = seq;
    packet.hdr.child  = child;
    packet.hdr.count  = count;
    packet.vc         = VC_CONTRIB;
    packet.ext_port   = ctx.child_port[child];
    packet.port       = child % NUM_PORTS;
    fill_payload(packet, junk);
    packet.finish();
    return packet;
  endfunction

  function automatic kin_packet acknowledgement(input int g, input int seq, input int child);
    kin_packet  packet;
    kin_context ctx;
    ctx    = model.group[g].ctx;
    packet = new();
    packet.hdr.kind   = KIND_ACK;
    packet.hdr.opcode = ctx.opcode;
    packet.hdr.dtype  = ctx.dtype;
    packet.hdr.group  = g;
    packet.hdr.epoch  = ctx.epoch;
    packet.hdr.seq    = seq;
    packet.hdr.child  = child;
    packet.vc         = VC_CONTRIB;
    packet.ext_port   = ctx.child_port[child];
    packet.port       = child % NUM_PORTS;
    packet.finish();
    return packet;
  endfunction

  // Packets of this group report when their header leaves the credit FIFO
  int trace_group = -1;

  function automatic void send(kin_packet packet);
    if (int'(packet.hdr.group) == trace_group) packet.trace = 1'b1;
    drv[packet.port].send(packet);
  endfunction

  function automatic bit drivers_idle();
    for (int p = 0; p < NUM_PORTS; p++) if (!drv[p].idle() || drv[p].done.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Waits until every packet is sent and every expected packet has arrived,
  // then for quiet cycles in which nothing more may arrive
  task automatic drain(input int limit = 200000, input int quiet = 300);
    longint start;
    start = cycle;
    while (!drivers_idle() || model.expected_required != 0 || (hosts_on && !hosts_idle())) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        kin_fail($sformatf("results did not drain in %0d cycles, drivers %s, hosts %s, missing:%s", limit,
                           drivers_idle() ? "idle" : "busy", (hosts_on && !hosts_idle()) ? "waiting" : "idle",
                           model.missing()));
      end
    end
    repeat (quiet) @(posedge clk);
    @(negedge clk);
    if (model.expected_required != 0) kin_fail($sformatf("missing packets:%s", model.missing()));

    // With every port taking beats, an optional packet still missing never comes
    for (int p = 0; p < NUM_PORTS; p++) if (mon[p].ready_mode != 0) return;
    model.expire_optional();
  endtask

  // Waits for one packet to be sent and its outcome decided
  task automatic send_wait(kin_packet packet, input int settle = 100);
    send(packet);
    while (!drivers_idle()) @(posedge clk);
    repeat (settle) @(posedge clk);
    @(negedge clk);
  endtask

  // Every receive port's counters against the model
  task automatic check_counters(input bit loose = 1'b0);
    logic [31:0] value;
    longint      total;
    longint      seen[NUM_PORTS][NUM_DROP_REASONS];
    string       why;
    for (int p = 0; p < NUM_PORTS; p++) begin
      total = 0;
      for (int r = 0; r < NUM_DROP_REASONS; r++) begin
        host.port_count(p, r, value);
        seen[p][r] = value;
        if (r == DROP_NO_CREDIT) begin
          if (value < drv[p].no_credit_beats || value > drv[p].no_credit_beats + drv[p].maybe_no_credit_beats) begin
            kin_fail($sformatf("port %0d: NO_CREDIT %0d, driver sent %0d beats without credit (%0d more possible)",
                               p, value, drv[p].no_credit_beats, drv[p].maybe_no_credit_beats));
          end
          continue;
        end
        total += value;
        if (loose && (r == DROP_NONE || r == DROP_NO_SPACE || r == DROP_DUPLICATE || r == DROP_REPLAY)) continue;
        if (loose && r == DROP_UNEXPECTED && value < model.predicted[p][r] &&
            value >= model.predicted[p][r] - model.maybe_unexpected[p]) begin
          continue;
        end
        if (loose && value != model.predicted[p][r]) begin
          kin_fail($sformatf("port %0d: PORT_COUNT[%s] = %0d, model %0d", p, drop_name(r), value,
                             model.predicted[p][r]));
        end
      end
      if (total != model.packets_in[p]) begin
        kin_fail($sformatf("port %0d: counters hold %0d packets, %0d were received", p, total,
                           model.packets_in[p]));
      end
    end

    // The model's counts, with any choice of the outcomes it left open that
    // the error log allows
    if (!loose) errlog_follow();
    if (!loose && !model.counters_allowed(seen, why)) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int q = 0; q < NUM_DROP_REASONS; q++) begin
          if (seen[p][q] != 0 || model.predicted[p][q] != 0) begin
            $display("port %0d %-14s engine %0d model %0d", p, drop_name(q), seen[p][q], model.predicted[p][q]);
          end
        end
      end
      kin_fail($sformatf("counters: %s", why));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        host.read(host.REG_TX_PACKETS + 16'(8 * p + 4 * v), value);
        if (value != mon[p].packets[v]) begin
          kin_fail($sformatf("TX_PACKETS[%0d][%0d] = %0d, monitor saw %0d", p, v, value, mon[p].packets[v]));
        end
      end
    end
    host.read(host.REG_RESULTS_FINAL, value);
    if (!loose && value != model.results_final) begin
      kin_fail($sformatf("RESULTS_FINAL = %0d, model %0d", value, model.results_final));
    end
    check_credits();
  endtask

  // Receive credits counted beat for beat: once the ports are idle, every beat
  // that took a credit has returned one, so the engine's allotment is whole
  function automatic void check_credits();
    int allotment[NUM_VCS] = '{CONTRIB_FIFO_DEPTH, RESULT_FIFO_DEPTH};
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint beats;
      longint pulses;
      if (link_ready[p] !== 1'b1) continue;
      beats  = drv[p].beats_sent[0] + drv[p].beats_sent[1] - drv[p].no_credit_beats;
      pulses = drv[p].credit_pulses[0] + drv[p].credit_pulses[1];
      if (pulses > beats || pulses < beats - drv[p].maybe_no_credit_beats) begin
        kin_fail($sformatf("port %0d: %0d credit pulses for %0d beats taken with credit", p, pulses, beats));
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (drv[p].maybe_no_credit_beats == 0 && drv[p].engine_credits[v] != allotment[v]) begin
          kin_fail($sformatf("port %0d vc %0d: switch side holds %0d credits of %0d when idle", p, v,
                             drv[p].engine_credits[v], allotment[v]));
        end
      end
    end
  endfunction

  // Claim lifetime and resend delay, written and read back, in the engine and
  // the model
  task automatic program_claim_time(input int units);
    logic [31:0] value;
    host.write(host.REG_CLAIM_TIME, 32'(units));
    model.claim_time = units & 'hFFF;
    host.read(host.REG_CLAIM_TIME, value);
    if (value != 32'(units & 'hFFF)) kin_fail($sformatf("CLAIM_TIME %h after writing %h", value, units));
  endtask

  task automatic program_resend_delay(input int units);
    logic [31:0] value;
    host.write(host.REG_RESEND_DELAY, 32'(units));
    model.resend_delay = units & 'hFFF;
    host.read(host.REG_RESEND_DELAY, value);
    if (value != 32'(units & 'hFFF)) kin_fail($sformatf("RESEND_DELAY %h after writing %h", value, units));
  endtask

  // ---------------------------------------------------------------------------
  // Pool invariant
  // ---------------------------------------------------------------------------
  // Waits until every port model is idle and no beat moves either way for
  // quiet cycles in a row. Returns 0 when that is not reached within limit.
  task automatic wait_idle(output bit idle, input int limit = 20000, input int quiet = 500);
    longint start;
    int     still;
    start = cycle;
    still = 0;
    idle  = 1'b0;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (!drivers_idle() || (hosts_on && !hosts_idle()) || rx_tvalid != '0 || tx_tvalid != '0) still = 0;
      else still++;
      if (still >= quiet) begin
        idle = 1'b1;
        break;
      end
    end
    @(negedge clk);
  endtask

  // In every bank POOL_AVAIL + POOL_CHARGED is 1,024 and POOL_UNFILLED is at
  // most POOL_AVAIL. At the idle point POOL_FREE + POOL_CHARGED - 1,024 equals
  // the never-written slots of the chunks still collecting with a charge, and
  // the accounts equal the model's while it follows the engine.
  task automatic check_pool_invariant();
    bit idle;
    wait_idle(idle);
    for (int k = 0; k < NUM_BANKS; k++) begin
      int avail;
      int unfilled;
      int free_slots;
      int charged;
      host.pool(k, avail, unfilled, free_slots, charged);
      if (avail + charged != BANK_SLOTS) begin
        kin_fail($sformatf("bank %0d: POOL_AVAIL %0d + POOL_CHARGED %0d is not %0d", k, avail, charged, BANK_SLOTS));
      end
      if (unfilled > avail) kin_fail($sformatf("bank %0d: POOL_UNFILLED %0d above POOL_AVAIL %0d", k, unfilled, avail));
      if (!idle) continue;
      if (free_slots + charged < BANK_SLOTS) begin
        kin_fail($sformatf("bank %0d idle: POOL_FREE %0d + POOL_CHARGED %0d below %0d", k, free_slots, charged,
                           BANK_SLOTS));
      end
      if (!scoreboard_on) continue;
      if (free_slots + charged - BANK_SLOTS != model.never_written(k)) begin
        kin_fail($sformatf("bank %0d idle: POOL_FREE %0d + POOL_CHARGED %0d - %0d = %0d, model's never-written slots %0d",
                           k, free_slots, charged, BANK_SLOTS, free_slots + charged - BANK_SLOTS,
                           model.never_written(k)));
      end
      if (charged != model.bank_charged(k) || unfilled != model.bank_unfilled(k, -1)) begin
        kin_fail($sformatf("bank %0d idle: POOL_CHARGED %0d POOL_UNFILLED %0d, model %0d and %0d", k, charged, unfilled,
                           model.bank_charged(k), model.bank_unfilled(k, -1)));
      end
    end
    if (!idle) begin
      $display("pool invariant: sums checked, idle relation not checked because the ports did not go quiet");
    end else if (!scoreboard_on) begin
      $display("pool invariant: sums and idle relation checked, model comparison not run with the scoreboard off");
    end else begin
      $display("pool invariant: checked in %0d banks at the idle point against the model", NUM_BANKS);
    end
  endtask

  // Every contribution of one chunk, children in a random order
  function automatic void send_chunk(input int g, input int seq, input int count, input bit shuffle = 1'b1);
    int order[$];
    for (int c = 0; c < model.group[g].ctx.children; c++) order.push_back(c);
    if (shuffle) order.shuffle();
    foreach (order[i]) send(contribution(g, seq, order[i], count));
  endfunction

  function automatic int random_count(input int dtype, input int beats);
    int per_beat;
    per_beat = KEEP_W / elem_bytes(dtype);
    return (beats - 1) * per_beat + int'($urandom_range(per_beat, 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_kin_top_tests.svh"
  `include "tb_kin_top_probe.svh"
  `include "tb_kin_top_perf.svh"
  `include "tb_kin_top_stress.svh"
  `include "tb_kin_top_cases.svh"
  `include "tb_kin_top_features.svh"
  `include "tb_kin_top_limits.svh"
  `include "tb_kin_top_hazards.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  // Each test runs from its own initial block, so that its inlined tasks form
  // a coroutine of their own. One case statement over every test gave a single
  // coroutine of over 300,000 lines, which gcc takes half an hour to optimize.
  logic test_started  = 1'b0;
  logic test_claimed  = 1'b0;
  logic test_finished = 1'b0;

`define KIN_TOP_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_claimed = 1'b1; \
      CALL; \
      test_finished = 1'b1; \
    end \
  end

  `KIN_TOP_TEST("basic",           test_basic())
  `KIN_TOP_TEST("types",           test_types())
  `KIN_TOP_TEST("wide",            test_wide())
  `KIN_TOP_TEST("passthrough",     test_passthrough())
  `KIN_TOP_TEST("specials",        test_specials())
  `KIN_TOP_TEST("vectors",         test_special_vectors())
  `KIN_TOP_TEST("one_beat",        test_one_beat_directed())
  `KIN_TOP_TEST("drops",           test_drops())
  `KIN_TOP_TEST("no_credit",       test_no_credit())
  `KIN_TOP_TEST("retransmit",      test_retransmit())
  `KIN_TOP_TEST("acks",            test_acks())
  `KIN_TOP_TEST("nonroot",         test_nonroot())
  `KIN_TOP_TEST("abort",           test_abort())
  `KIN_TOP_TEST("pool",            test_pool())
  `KIN_TOP_TEST("install_space",   test_install_space())
  `KIN_TOP_TEST("backpressure",    test_backpressure())
  `KIN_TOP_TEST("reset",           test_reset())
  `KIN_TOP_TEST("registers",       test_registers())
  `KIN_TOP_TEST("install_first",   test_case_install_first())
  `KIN_TOP_TEST("same_entry",      test_case_same_entry())
  `KIN_TOP_TEST("next_chunk",      test_case_next_chunk())
  `KIN_TOP_TEST("ack_release",     test_case_ack_release())
  `KIN_TOP_TEST("ack_replay",      test_case_ack_replay())
  `KIN_TOP_TEST("replay_flood",    test_case_replay_flood())
  `KIN_TOP_TEST("resend_parent",   test_case_resend_parent())
  `KIN_TOP_TEST("count_timeout",   test_case_count_timeout())
  `KIN_TOP_TEST("discard_seen",    test_case_discard_seen())
  `KIN_TOP_TEST("abort_half",      test_case_abort_half())
  `KIN_TOP_TEST("abort_multicast", test_case_abort_multicast())
  `KIN_TOP_TEST("duplicate_done",  test_case_duplicate_done())
  `KIN_TOP_TEST("discard_landing", test_case_discard_landing())
  `KIN_TOP_TEST("replay_four",     test_case_replay_four())
  `KIN_TOP_TEST("late_errors",     test_case_late_errors())
  `KIN_TOP_TEST("retire",          test_case_retire())
  `KIN_TOP_TEST("errlog_overflow", test_case_errlog_overflow())
  `KIN_TOP_TEST("nonroot_sizes",   test_case_nonroot_sizes())
  `KIN_TOP_TEST("permutations",    test_case_permutations())
  `KIN_TOP_TEST("port_mix",        test_case_port_mix())
  `KIN_TOP_TEST("concurrent",      test_case_concurrent())
  `KIN_TOP_TEST("reset_busy",      test_case_reset_busy())
  `KIN_TOP_TEST("pool_share",      test_case_pool_share())
  `KIN_TOP_TEST("replay_half",     test_case_replay_half())
  `KIN_TOP_TEST("release_order",   test_case_release_order())
  `KIN_TOP_TEST("fair_share",      test_fair_share())
  `KIN_TOP_TEST("drop_log",        test_drop_log())
  `KIN_TOP_TEST("irq",             test_irq())
  `KIN_TOP_TEST("commands",        test_commands())
  `KIN_TOP_TEST("egress_stall",    test_egress_stall())
  `KIN_TOP_TEST("credit_same_cycle", test_credit_same_cycle())
  `KIN_TOP_TEST("passthrough_nonroot", test_passthrough_nonroot())
  `KIN_TOP_TEST("wide_all",        test_wide_all())
  `KIN_TOP_TEST("release_replay",  test_release_replay())
  `KIN_TOP_TEST("ops_flood",       test_ops_flood())
  `KIN_TOP_TEST("charge_exhaust",    test_charge_exhaust())
  `KIN_TOP_TEST("charge_notice",     test_charge_notice())
  `KIN_TOP_TEST("charge_notice_lost",  test_charge_notice_lost())
  `KIN_TOP_TEST("charge_notice_half",  test_charge_notice_half())
  `KIN_TOP_TEST("charge_follow",     test_charge_follow())
  `KIN_TOP_TEST("charge_pair",       test_charge_pair())
  `KIN_TOP_TEST("charge_count",      test_charge_count())
  `KIN_TOP_TEST("charge_claim",      test_charge_claim())
  `KIN_TOP_TEST("charge_claim_off",  test_charge_claim_off())
  `KIN_TOP_TEST("charge_resend",     test_charge_resend())
  `KIN_TOP_TEST("charge_return",     test_charge_return())
  `KIN_TOP_TEST("charge_registers",  test_charge_registers())
  `KIN_TOP_TEST("latency",         test_latency())
  `KIN_TOP_TEST("latency_phases",  test_latency_phases())
  `KIN_TOP_TEST("throughput",      test_throughput(0))
  `KIN_TOP_TEST("one_beat_rate",   test_throughput(1))
  `KIN_TOP_TEST("skew",            test_throughput(2))
  `KIN_TOP_TEST("skew_lag",        test_throughput(3))
  `KIN_TOP_TEST("throughput32",    test_throughput(4))
  `KIN_TOP_TEST("stress",          test_stress())

  // Result length, streaming, reset and install limits
  `KIN_TOP_TEST("result_length",   test_result_length())
  `KIN_TOP_TEST("result_length_load", test_result_length_load())
  `KIN_TOP_TEST("result_length_mix", test_result_length_mix())
  `KIN_TOP_TEST("three_beat",      test_three_beat())
  `KIN_TOP_TEST("three_beat_stream", test_three_beat_stream())
  `KIN_TOP_TEST("reset_readies",   test_reset_readies())
  `KIN_TOP_TEST("reset_one_cycle", test_reset_one_cycle())
  `KIN_TOP_TEST("install_traffic", test_install_traffic())

  // Results under backpressure, acknowledgements up, resends and the parent's index
  `KIN_TOP_TEST("result_backpressure",      test_result_backpressure(1'b0))
  `KIN_TOP_TEST("result_backpressure_long", test_result_backpressure(1'b1))
  `KIN_TOP_TEST("result_copy_once",         test_result_copy_once())
  `KIN_TOP_TEST("ack_up_cancel",            test_ack_up_cancel())
  `KIN_TOP_TEST("abort_resend",             test_abort_resend())
  `KIN_TOP_TEST("resend_storm",             test_resend_storm())
  `KIN_TOP_TEST("parent_child_index",       test_parent_child_index())
  `KIN_TOP_TEST("retire_partial",           test_retire_partial())
  `KIN_TOP_TEST("ack_up_port",              test_ack_up_port())
  `KIN_TOP_TEST("result_after_partial",     test_result_after_partial())
  `KIN_TOP_TEST("result_prompt",            test_result_prompt())

`undef KIN_TOP_TEST

  initial begin
    rst_n          = 1'b0;
    scoreboard_on  = 1'b0;
    perf_active    = 1'b0;
    traffic_hooks  = 1'b0;
    watchdog_limit = 2000000;
    results_seen   = 0;
    first_result_cycle = -1;
    model          = new();
    hosts_clear();
    foreach (outcome_count[r]) outcome_count[r] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    model.verbose = $test$plusargs("verbose");
    @(posedge clk);
    clear_held();
    scoreboard_on = 1'b1;
    $display("test %s", test_name);
    test_started = 1'b1;
    @(posedge clk);
    if (!test_claimed) kin_fail($sformatf("unknown test %s", test_name));
    wait (test_finished);
    check_pool_invariant();
    if (early_out.size() != 0) kin_fail($sformatf("%0d packets from the engine never checked, first %s", early_out.size(),
                                                  early_out[0].describe()));
    if (early_in.size() != 0) kin_fail($sformatf("%0d packets to the engine never decided, first %s", early_in.size(),
                                                 early_in[0].describe()));
    $display("results checked %0d, packets in %0d", model.matched, outcome_count.sum());
    $display("outcomes taken from the engine: %0d refusals admitted, %0d admissions refused, %0d duplicates or replays refused or replayed, %0d discards by timeout",
             model.refusals_overturned, model.admissions_overturned, model.duplicates_overturned,
             model.timeouts_followed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
