// =============================================================================
// tb_kin_store.sv : store traffic test and staging measurement
// =============================================================================

module tb_kin_store #(
    parameter int STAGE_PUSHES  = 3,
    parameter int STAGE_COLUMNS = 4,
    parameter int STAGE_DEPTH   = 32
);

  import kin_pkg::*;
  import kin_store_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int ENTRIES_USED = 96;
  localparam int WATCHDOG = 200000;

  int unsigned seed;
  int          warmup;
  int          window;
  int          hot_banks;
  real         accept_floor;
  bit          port_banks;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail($sformatf("watchdog at cycle %0d", cycle));
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic            [NUM_PORTS-1:0][  NUM_VCS-1:0]                 wr_valid;
  logic            [NUM_PORTS-1:0][  NUM_VCS-1:0]                 wr_ready;
  kin_wbeat_t      [NUM_PORTS-1:0][  NUM_VCS-1:0]                 wr_beat;
  logic            [NUM_PORTS-1:0][  NUM_VCS-1:0]                 landed_valid;
  logic            [NUM_PORTS-1:0][  NUM_VCS-1:0][LAND_TAG_W-1:0] landed_tag;
  logic            [NUM_BANKS-1:0]                                row_req_valid;
  logic            [NUM_BANKS-1:0]                                row_req_ready;
  kin_row_req_t    [NUM_BANKS-1:0]                                row_req;
  logic            [NUM_BANKS-1:0]                                row_valid;
  logic            [NUM_BANKS-1:0]                                row_ready;
  kin_row_beat_t   [NUM_BANKS-1:0]                                row_beat;
  logic            [NUM_BANKS-1:0]                                free_valid;
  logic            [NUM_BANKS-1:0]                                free_ready;
  kin_free_req_t   [NUM_BANKS-1:0]                                free_req;
  logic            [NUM_BANKS-1:0]                                free_done_valid;
  logic            [NUM_BANKS-1:0][  ENTRY_W-1:0]                 free_done_entry;
  kin_credit_t     [NUM_BANKS-1:0]                                credit;
  logic            [NUM_BANKS-1:0][ACCOUNT_W-1:0]                 free_count;
  logic            [NUM_BANKS-1:0]                                rwrite_ready;
  logic            [NUM_BANKS-1:0][          1:0]                 rread_ready;
  logic            [NUM_BANKS-1:0][          1:0]                 rbeat_valid;
  kin_rread_beat_t [NUM_BANKS-1:0][          1:0]                 rbeat;
  logic            [NUM_BANKS-1:0][          1:0]                 rbeat_soon;
  logic            [NUM_BANKS-1:0]                                rwrite_valid;
  kin_rwrite_t     [NUM_BANKS-1:0]                                rwrite;
  logic            [NUM_BANKS-1:0][          1:0]                 rread_valid;
  kin_rread_req_t  [NUM_BANKS-1:0][          1:0]                 rread_req;

  // Result traffic is left to the bank testbench
  assign rwrite_valid = '0;
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) rwrite[bank] = '0;
  end
  assign rread_valid = '0;
  assign rread_req   = '0;

  kin_store #(
      .STAGE_PUSHES (STAGE_PUSHES),
      .STAGE_COLUMNS(STAGE_COLUMNS),
      .STAGE_DEPTH  (STAGE_DEPTH)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_wr_valid       (wr_valid),
      .o_wr_ready       (wr_ready),
      .i_wr_beat        (wr_beat),
      .o_landed_valid   (landed_valid),
      .o_landed_tag     (landed_tag),
      .i_row_req_valid  (row_req_valid),
      .o_row_req_ready  (row_req_ready),
      .i_row_req        (row_req),
      .o_row_valid      (row_valid),
      .i_row_ready      (row_ready),
      .o_row_beat       (row_beat),
      .i_rwrite_valid   (rwrite_valid),
      .o_rwrite_ready   (rwrite_ready),
      .i_rwrite         (rwrite),
      .i_rread_valid    (rread_valid),
      .o_rread_ready    (rread_ready),
      .i_rread_req      (rread_req),
      .o_rbeat_valid    (rbeat_valid),
      .i_rbeat_ready    ('1),
      .o_rbeat          (rbeat),
      .o_rbeat_soon     (rbeat_soon),
      .i_free_valid     (free_valid),
      .o_free_ready     (free_ready),
      .i_free_req       (free_req),
      .o_free_done_valid(free_done_valid),
      .o_free_done_entry(free_done_entry),
      .o_credit         (credit),
      .o_free_count     (free_count)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class packet_c;
    int                entry;
    int                child;
    int                beats;
    int                port;
    int                tag;
    logic [BEAT_W-1:0] data  [$];
  endclass

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  int      entry_pool  [NUM_BANKS] [                 $];
  packet_c tag_owner   [NUM_PORTS] [CONTRIB_LAND_SLOTS];
  bit      tag_busy    [NUM_PORTS] [CONTRIB_LAND_SLOTS];
  packet_c ready_q     [NUM_BANKS] [                 $];
  bit      started;
  bit      measuring;
  bit      draining;

  // ---------------------------------------------------------------------------
  // Ports: back-to-back packets at full rate, one header cycle each
  // ---------------------------------------------------------------------------
  packet_c port_packet [NUM_PORTS];
  int      port_beat   [NUM_PORTS];
  int      port_gap    [NUM_PORTS];
  longint  offered     [NUM_PORTS];
  longint  accepted    [NUM_PORTS];
  int      packets_out;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    always @(posedge clk) begin
      if (!rst_n || !started) begin
        wr_valid[port] <= '0;
        wr_beat[port]  <= '0;
        port_packet[port] = null;
        port_gap[port]    = 0;
      end else begin
        // Beat taken at this edge
        if (wr_valid[port][0] && wr_ready[port][0]) begin
          if (measuring) accepted[port]++;
          port_beat[port]++;
          if (port_beat[port] == port_packet[port].beats) begin
            port_packet[port] = null;
            port_gap[port]    = 1;
          end
        end
        if (wr_valid[port][0] && measuring) offered[port]++;

        // Next packet after the header cycle
        if (port_packet[port] == null && port_gap[port] != 0) begin
          port_gap[port]--;
        end else if (port_packet[port] == null && !draining) begin
          int bank;
          int free_tag;
          // Each port one child link, or every packet to a random bank
          bank     = port_banks ? port : $urandom_range(hot_banks - 1);
          free_tag = -1;
          for (int tag = CONTRIB_LAND_SLOTS - 1; tag >= 0; tag--) begin
            if (!tag_busy[port][tag]) free_tag = tag;
          end
          if (free_tag >= 0 && entry_pool[bank].size() != 0) begin
            packet_c packet;
            packet       = new();
            packet.entry = entry_pool[bank].pop_front();
            packet.child = bank + NUM_BANKS * $urandom_range(ROWS - 1);
            packet.beats = $urandom_range(1, MAX_BEATS);
            packet.port  = port;
            packet.tag   = free_tag;
            for (int beat = 0; beat < packet.beats; beat++) begin
              packet.data.push_back(random_beat());
            end
            tag_busy[port][free_tag]  = 1'b1;
            tag_owner[port][free_tag] = packet;
            port_packet[port]         = packet;
            port_beat[port]           = 0;
            packets_out++;
          end
        end

        if (port_packet[port] != null) begin
          kin_wbeat_t beat;
          beat       = '0;
          beat.port  = PORT_W'(port);
          beat.vc    = 1'b0;
          beat.tag   = LAND_TAG_W'(port_packet[port].tag);
          beat.bank  = BANK_W'(port_packet[port].child % NUM_BANKS);
          beat.entry = ENTRY_W'(port_packet[port].entry);
          beat.child = CHILD_W'(port_packet[port].child);
          beat.beats = BEATS_W'(port_packet[port].beats);
          beat.beat  = BEAT_IDX_W'(port_beat[port]);
          beat.last  = (port_beat[port] == port_packet[port].beats - 1);
          beat.data  = port_packet[port].data[port_beat[port]];
          wr_valid[port][0] <= 1'b1;
          wr_beat[port][0]  <= beat;
        end else begin
          wr_valid[port][0] <= 1'b0;
        end
        wr_valid[port][1] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Landed events to the row readers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (landed_valid[port][1]) fail("landed event on an idle VC");
        if (landed_valid[port][0]) begin
          packet_c packet;
          if (!tag_busy[port][landed_tag[port][0]]) fail("landed event for an idle tag");
          packet = tag_owner[port][landed_tag[port][0]];
          if (port_packet[port] == packet) fail("landed before its last beat");
          tag_busy[port][landed_tag[port][0]] = 1'b0;
          ready_q[packet.child%NUM_BANKS].push_back(packet);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row readers, up to four requests queued ahead, slots freed as read
  // ---------------------------------------------------------------------------
  packet_c inflight   [NUM_BANKS] [$];
  int      read_beat  [NUM_BANKS];
  longint  beats_read;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_reader
    always @(posedge clk) begin
      if (!rst_n) begin
        row_req_valid[bank] <= 1'b0;
        row_req[bank]       <= '0;
        read_beat[bank] = 0;
      end else begin
        bit presenting;
        presenting = row_req_valid[bank] && !row_req_ready[bank];
        if (row_valid[bank] && row_ready[bank]) begin
          packet_c reading;
          if (inflight[bank].size() == 0) fail("row beat without a request");
          reading = inflight[bank][0];
          if (int'(row_beat[bank].beat) != read_beat[bank] ||
              row_beat[bank].data !== reading.data[read_beat[bank]] ||
              row_beat[bank].last != (read_beat[bank] == reading.beats - 1)) begin
            fail($sformatf(
                 "bank %0d row data, entry %0d beat %0d", bank, reading.entry, read_beat[bank]));
          end
          beats_read++;
          read_beat[bank]++;
          if (read_beat[bank] == reading.beats) begin
            entry_pool[bank].push_back(reading.entry);
            void'(inflight[bank].pop_front());
            read_beat[bank] = 0;
            packets_out--;
          end
        end
        if (!presenting) begin
          if (ready_q[bank].size() != 0 && inflight[bank].size() < 4) begin
            packet_c next;
            next = ready_q[bank].pop_front();
            inflight[bank].push_back(next);
            row_req[bank].entry <= ENTRY_W'(next.entry);
            row_req[bank].child <= CHILD_W'(next.child);
            row_req[bank].beats <= BEATS_W'(next.beats);
            row_req[bank].keep  <= 1'b0;
            row_req[bank].row   <= 2'(next.child / NUM_BANKS);
            row_req_valid[bank] <= 1'b1;
          end else begin
            row_req_valid[bank] <= 1'b0;
          end
        end
      end
    end
  end

  assign row_ready = '1;

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  longint stage_sum     [NUM_BANKS];
  int     stage_peak    [NUM_BANKS];
  longint access_sum    [NUM_BANKS] [QUARTERS];
  longint window_cycles;

  always @(posedge clk) begin
    if (rst_n && measuring) window_cycles++;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && measuring) begin
        int count;
        count = int'(u_dut.u_xbar.g_bank[bank].u_bank.u_stage.o_count);
        stage_sum[bank] += longint'(count);
        if (count > stage_peak[bank]) stage_peak[bank] = count;
      end
    end
    for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
      always @(posedge clk) begin
        if (rst_n && measuring && (u_dut.g_bank[bank].u_bank.q_data_en[q] ||
                                   u_dut.g_bank[bank].u_bank.q_link_en[q])) begin
          access_sum[bank][q]++;
        end
      end
    end
  end

  // Wait of every staged beat from its grant to its write, by the quarter it
  // lands in, which gives the mean staged beats per quarter (Little's law)
  longint wait_sum     [NUM_BANKS][         QUARTERS];
  longint grant_cycle_q[NUM_BANKS][NUM_PORTS*NUM_VCS] [$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          if (wr_valid[port][vc] && wr_ready[port][vc]) begin
            grant_cycle_q[wr_beat[port][vc].bank][port*NUM_VCS+vc].push_back(longint'(cycle));
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_wait
    always @(posedge clk) begin
      if (rst_n) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (u_dut.g_bank[bank].u_bank.u_write.taken[lane]) begin
            kin_wbeat_t beat;
            int         quarter;
            longint     granted;
            beat = (lane == 0) ? u_dut.g_bank[bank].u_bank.u_write.beat0 :
                u_dut.g_bank[bank].u_bank.u_write.beat1;
            if (grant_cycle_q[bank][{beat.port, beat.vc}].size() == 0) begin
              fail($sformatf("bank %0d wrote a beat it was never given", bank));
            end
            granted = grant_cycle_q[bank][{beat.port, beat.vc}].pop_front();
            quarter = int'(quarter_of(u_dut.g_bank[bank].u_bank.lane_slot[lane]));
            if (measuring) wait_sum[bank][quarter] += longint'(cycle) - granted;
          end
        end
      end
    end
  end

  // Why the payload lanes stood still, per bank
  longint lane0_idle_open   [NUM_BANKS];
  longint lane0_idle_grant  [NUM_BANKS];
  longint lane0_idle_other  [NUM_BANKS];
  longint lane1_idle_first  [NUM_BANKS];
  longint lane1_idle_same   [NUM_BANKS];
  longint lane1_idle_quarter[NUM_BANKS];
  longint lane1_idle_other  [NUM_BANKS];
  longint lane_two          [NUM_BANKS];
  longint lane_one          [NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_stalls
    always @(posedge clk) begin
      if (rst_n && measuring && u_dut.g_bank[bank].u_bank.u_write.lane0_valid) begin
        if (u_dut.g_bank[bank].u_bank.u_write.taken[1]) lane_two[bank]++;
        else if (u_dut.g_bank[bank].u_bank.u_write.taken[0]) lane_one[bank]++;
        if (!u_dut.g_bank[bank].u_bank.u_write.taken[0]) begin
          if (u_dut.g_bank[bank].u_bank.u_write.lane0_open &&
              !(u_dut.g_bank[bank].u_bank.alloc_got == 2'b11))
            lane0_idle_open[bank]++;
          else if (!u_dut.g_bank[bank].u_bank.lane_grant[0]) lane0_idle_grant[bank]++;
          else lane0_idle_other[bank]++;
        end else if (u_dut.g_bank[bank].u_bank.u_write.lane1_valid &&
                     !u_dut.g_bank[bank].u_bank.u_write.taken[1]) begin
          if (u_dut.g_bank[bank].u_bank.u_write.lane0_open) lane1_idle_first[bank]++;
          else if (!u_dut.g_bank[bank].u_bank.u_write.lane1_write) lane1_idle_same[bank]++;
          else if (!u_dut.g_bank[bank].u_bank.lane_grant[1]) lane1_idle_quarter[bank]++;
          else lane1_idle_other[bank]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("window=%d", window)) window = 20000;
    if (!$value$plusargs("hot_banks=%d", hot_banks)) hot_banks = NUM_BANKS;
    if (!$value$plusargs("accept_floor=%f", accept_floor)) accept_floor = 0.0;
    port_banks = $test$plusargs("port_banks");
    void'($urandom(seed));

    rst_n      = 1'b0;
    cycle      = 0;
    started    = 1'b0;
    measuring  = 1'b0;
    draining   = 1'b0;
    free_valid = '0;
    free_req   = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Clear the entries in use, as group install does
    for (int entry = 0; entry < ENTRIES_USED; entry++) begin
      @(negedge clk);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        free_req[bank].mode  = FREE_CLEAR;
        free_req[bank].entry = ENTRY_W'(entry * 8 + bank);
      end
      free_valid = '1;
      do @(posedge clk); while (free_ready != '1);
      @(negedge clk);
      free_valid = '0;
      do @(posedge clk); while (free_done_valid != '1);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        entry_pool[bank].push_back(entry * 8 + bank);
      end
    end

    started = 1'b1;
    repeat (warmup) @(posedge clk);
    measuring = 1'b1;
    repeat (window) @(posedge clk);
    measuring = 1'b0;
    draining  = 1'b1;
    while (packets_out != 0) @(posedge clk);
    repeat (40) @(posedge clk);

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (int'(free_count[bank]) != BANK_SLOTS)
        fail($sformatf("bank %0d holds slots at the end", bank));
    end

    // Report
    begin
      longint offered_total;
      longint accepted_total;
      real    quarter_total;
      offered_total  = 0;
      accepted_total = 0;
      quarter_total  = 0.0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        offered_total += offered[port];
        accepted_total += accepted[port];
      end
      $display("bank choice: %s", port_banks ? "bank = port" : "random per packet");
      $display("window %0d cycles, payload beats accepted %0d of %0d offered cycles (%0.3f)",
               window_cycles, accepted_total, offered_total,
               real'(accepted_total) / real'(offered_total));
      $display("accepted payload per port per cycle: %0.3f",
               real'(accepted_total) / real'(window_cycles) / NUM_PORTS);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        real rates[QUARTERS];
        real bank_total;
        bank_total = 0.0;
        for (int q = 0; q < QUARTERS; q++) begin
          rates[q] = real'(access_sum[bank][q]) / real'(window_cycles);
          bank_total += rates[q];
        end
        quarter_total += bank_total;
        $display(
            "bank %0d: staging peak %0d mean %0.2f, quarter accesses per cycle %0.3f %0.3f %0.3f %0.3f (sum %0.3f)",
            bank, stage_peak[bank], real'(stage_sum[bank]) / real'(window_cycles), rates[0],
            rates[1], rates[2], rates[3], bank_total);
      end
      $display("mean quarter accesses per bank per cycle: %0.3f", quarter_total / NUM_BANKS);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        $display("bank %0d: staged beats per quarter %0.2f %0.2f %0.2f %0.2f", bank,
                 real'(wait_sum[bank][0]) / real'(window_cycles),
                 real'(wait_sum[bank][1]) / real'(window_cycles),
                 real'(wait_sum[bank][2]) / real'(window_cycles),
                 real'(wait_sum[bank][3]) / real'(window_cycles));
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        $display(
            "bank %0d: cycles with two writes %0d, one %0d; lane 0 idle for slots %0d, quarter %0d, other %0d; lane 1 idle behind a first beat %0d, not writable %0d, quarter %0d, other %0d",
            bank, lane_two[bank], lane_one[bank], lane0_idle_open[bank], lane0_idle_grant[bank],
            lane0_idle_other[bank], lane1_idle_first[bank], lane1_idle_same[bank],
            lane1_idle_quarter[bank], lane1_idle_other[bank]);
      end
      if (real'(accepted_total) / real'(offered_total) < accept_floor) begin
        fail($sformatf(
             "accepted %0.3f of offered beats, below %0.3f",
             real'(accepted_total) / real'(offered_total),
             accept_floor
             ));
      end
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
