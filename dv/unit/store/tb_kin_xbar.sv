// =============================================================================
// tb_kin_xbar.sv : write crossbar reset in mid-traffic
// =============================================================================

module tb_kin_xbar;

  import kin_pkg::*;
  import kin_store_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int WATCHDOG = 100000;
  localparam int RESETS = 6;
  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_LIMIT = 4000;

  int unsigned seed;
  int          traffic_cycles;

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
  logic        [NUM_PORTS-1:0][  NUM_VCS-1:0]                 wr_valid;
  logic        [NUM_PORTS-1:0][  NUM_VCS-1:0]                 wr_ready;
  kin_wbeat_t  [NUM_PORTS-1:0][  NUM_VCS-1:0]                 wr_beat;
  logic        [NUM_PORTS-1:0][  NUM_VCS-1:0]                 landed_valid;
  logic        [NUM_PORTS-1:0][  NUM_VCS-1:0][LAND_TAG_W-1:0] landed_tag;
  logic        [NUM_BANKS-1:0][          1:0]                 bank_valid;
  kin_wbeat_t  [NUM_BANKS-1:0][          1:0]                 bank_beat;
  logic        [NUM_BANKS-1:0][          1:0]                 bank_pop;
  logic        [NUM_BANKS-1:0]                                land_valid;
  kin_wbeat_t  [NUM_BANKS-1:0]                                land_beat;
  logic        [NUM_BANKS-1:0]                                land_pop;
  logic        [NUM_BANKS-1:0]                                bank_landed_valid;
  logic        [NUM_BANKS-1:0]                                bank_landed_ready;
  kin_landed_t [NUM_BANKS-1:0]                                bank_landed;

  kin_xbar u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr_valid    (wr_valid),
      .o_wr_ready    (wr_ready),
      .i_wr_beat     (wr_beat),
      .o_landed_valid(landed_valid),
      .o_landed_tag  (landed_tag),
      .o_bank_valid  (bank_valid),
      .o_bank_beat   (bank_beat),
      .i_bank_pop    (bank_pop),
      .o_land_valid  (land_valid),
      .o_land_beat   (land_beat),
      .i_land_pop    (land_pop),
      .i_landed_valid(bank_landed_valid),
      .o_landed_ready(bank_landed_ready),
      .i_landed      (bank_landed)
  );

  assign bank_landed_valid = '0;
  assign bank_landed       = '0;

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  // Every stream offers beats to random banks, a tenth of them parent's
  // results, and holds each beat until it is taken. The streams are not
  // reset with the crossbar, so they go on offering through every reset.
  kin_wbeat_t payload_q[NUM_BANKS][STREAMS][$];
  kin_wbeat_t land_q   [NUM_BANKS][STREAMS][$];
  int         next_index[STREAMS];
  bit         offering;
  int         hot_bank;
  int         accepted;
  int         delivered;
  int         dropped;
  int         reset_offers;

  function automatic kin_wbeat_t new_beat(input int stream, input int bank, input bit overwrite);
    kin_wbeat_t beat;
    beat           = '0;
    beat.port      = PORT_W'(stream / NUM_VCS);
    beat.vc        = 1'(stream % NUM_VCS);
    beat.bank      = BANK_W'(bank);
    beat.overwrite = overwrite;
    beat.tag       = LAND_TAG_W'($urandom);
    beat.entry     = ENTRY_W'($urandom);
    beat.beat      = BEAT_IDX_W'(next_index[stream]);
    for (int word = 0; word < BEAT_W / 32; word++) begin
      beat.data[word*32+:32] = $urandom;
    end
    beat.data[31:0] = 32'(next_index[stream]);
    next_index[stream]++;
    return beat;
  endfunction

  function automatic kin_wbeat_t random_beat(input int stream);
    int bank;
    bank = (hot_bank >= 0 && $urandom_range(99) < 70) ? hot_bank : $urandom_range(NUM_BANKS - 1);
    return new_beat(stream, bank, $urandom_range(99) < 10);
  endfunction

  // Offers of the next cycle, set from the handshakes of the cycle that ends
  logic       [STREAMS-1:0] offer_valid;
  kin_wbeat_t [STREAMS-1:0] offer_beat;
  int                       forced_stream;
  int                       forced_bank;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      wr_valid[stream/NUM_VCS][stream%NUM_VCS] = offer_valid[stream];
      wr_beat[stream/NUM_VCS][stream%NUM_VCS]  = offer_beat[stream];
    end
  end

  function automatic bit stream_ready(input int stream);
    return wr_ready[stream/NUM_VCS][stream%NUM_VCS];
  endfunction

  // ---------------------------------------------------------------------------
  // Handshakes and checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    // No port may be taken while the crossbar is in reset
    if (!rst_n) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (offer_valid[stream]) reset_offers++;
        if (stream_ready(stream)) begin
          fail($sformatf("cycle %0d: stream %0d taken in reset", cycle, stream));
        end
      end
    end

    // Taken beats are expected at their bank, in stream order
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (offer_valid[stream] && stream_ready(stream)) begin
        kin_wbeat_t beat;
        beat = offer_beat[stream];
        if (beat.overwrite) land_q[beat.bank][stream].push_back(beat);
        else payload_q[beat.bank][stream].push_back(beat);
        accepted++;
      end else if (!offer_valid[stream] && stream_ready(stream)) begin
        fail($sformatf("cycle %0d: stream %0d ready without a beat", cycle, stream));
      end
    end

    // Bank side pops, checked against the expected beats
    if (rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int lane = 0; lane < 2; lane++) begin
          if (bank_pop[bank][lane]) begin
            if (!bank_valid[bank][lane]) fail($sformatf("bank %0d popped lane %0d empty", bank, lane));
            check_beat(bank_beat[bank][lane], bank, 1'b0);
          end
        end
        if (land_pop[bank]) begin
          if (!land_valid[bank]) fail($sformatf("bank %0d popped an empty result staging", bank));
          check_beat(land_beat[bank], bank, 1'b1);
        end
      end
    end

    // Next offers: a taken beat is replaced, a waiting one is held
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (offer_valid[stream] && !stream_ready(stream)) begin
        continue;
      end
      if (forced_stream == stream) begin
        offer_valid[stream] <= 1'b1;
        offer_beat[stream]  <= new_beat(stream, forced_bank, 1'b0);
      end else if (offering && $urandom_range(99) < 60) begin
        offer_valid[stream] <= 1'b1;
        offer_beat[stream]  <= random_beat(stream);
      end else begin
        offer_valid[stream] <= 1'b0;
        offer_beat[stream]  <= '0;
      end
    end

    // Pops of the next cycle, lane 1 only beside lane 0
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pop_want[bank]      <= $urandom_range(99) < 70;
      pop_pair[bank]      <= $urandom_range(99) < 50;
      land_pop_want[bank] <= $urandom_range(99) < 70;
    end
  end

  // The bank pops only what the staging shows, and nothing in reset
  logic [NUM_BANKS-1:0] pop_want;
  logic [NUM_BANKS-1:0] pop_pair;
  logic [NUM_BANKS-1:0] land_pop_want;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_pop[bank][0] = rst_n && pop_want[bank] && bank_valid[bank][0];
      bank_pop[bank][1] = bank_pop[bank][0] && pop_pair[bank] && bank_valid[bank][1];
      land_pop[bank]    = rst_n && land_pop_want[bank] && land_valid[bank];
    end
  end

  task automatic check_beat(input kin_wbeat_t beat, input int bank, input bit overwrite);
    int stream;
    stream = int'({beat.port, beat.vc});
    if (overwrite) begin
      if (land_q[bank][stream].size() == 0) begin
        fail($sformatf("bank %0d: result beat of stream %0d not expected", bank, stream));
      end
      if (beat !== land_q[bank][stream][0]) begin
        fail($sformatf("bank %0d: result beat of stream %0d differs", bank, stream));
      end
      void'(land_q[bank][stream].pop_front());
    end else begin
      if (payload_q[bank][stream].size() == 0) begin
        fail($sformatf("bank %0d: payload beat of stream %0d not expected", bank, stream));
      end
      if (beat !== payload_q[bank][stream][0]) begin
        fail($sformatf("bank %0d: payload beat of stream %0d differs, sequence %0d, expected %0d",
                       bank, stream, beat.data[31:0], payload_q[bank][stream][0].data[31:0]));
      end
      void'(payload_q[bank][stream].pop_front());
    end
    delivered++;
  endtask

  function automatic int expected_beats();
    int total;
    total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        total += payload_q[bank][stream].size() + land_q[bank][stream].size();
      end
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset gate of the grants
  // ---------------------------------------------------------------------------
  // The reset input may only gate a bank's grant outputs. In reset, with beats
  // offered, the bank's own grants must still form from the requests, which
  // shows that the reset input stays out of the ranks.
  int reset_grant_cycles[NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_cone
    always @(posedge clk) begin
      if (!rst_n && u_dut.g_bank[bank].u_bank.grant != '0) reset_grant_cycles[bank]++;
    end
  end

  function automatic int reset_grants();
    int total;
    total = 0;
    foreach (reset_grant_cycles[bank]) total += reset_grant_cycles[bank];
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // A reset drops every staged beat, so the expected beats are cleared with
  // it. In the first cycle after each reset one stream offers a fresh beat,
  // which must be taken in that cycle and reach its bank.
  task automatic cut_traffic(input int index);
    int stream;
    int bank;
    @(negedge clk);
    dropped += expected_beats();
    rst_n = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank++) begin
      for (stream = 0; stream < STREAMS; stream++) begin
        payload_q[bank][stream] = {};
        land_q[bank][stream]    = {};
      end
    end
    repeat (RESET_CYCLES) @(posedge clk);

    // Only the chosen stream offers in the first cycle after reset
    stream   = $urandom_range(STREAMS - 1);
    bank     = $urandom_range(NUM_BANKS - 1);
    offering = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int other = 0; other < STREAMS; other++) begin
      offer_valid[other] = (other == stream);
      offer_beat[other]  = (other == stream) ? new_beat(stream, bank, 1'b0) : '0;
    end
    @(posedge clk);
    if (!stream_ready(stream)) begin
      fail($sformatf("reset %0d: stream %0d not taken in the first cycle after reset", index,
                     stream));
    end
    @(negedge clk);
    offering = 1'b1;
    $display("reset %0d at cycle %0d: %0d beats dropped so far, first beat after reset to bank %0d",
             index, cycle, dropped, bank);
  endtask

  task automatic drain(input string what);
    int start;
    offering = 1'b0;
    start    = cycle;
    while (expected_beats() != 0 || offer_valid != '0) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail($sformatf("%s: %0d beats not delivered after %0d cycles", what, expected_beats(),
                       DRAIN_LIMIT));
      end
    end
    repeat (20) @(posedge clk);
    if (bank_valid != '0 || land_valid != '0) fail($sformatf("%s: beats left in staging", what));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("traffic=%d", traffic_cycles)) traffic_cycles = 600;
    void'($urandom(seed));

    rst_n         = 1'b0;
    cycle         = 0;
    offering      = 1'b0;
    hot_bank      = -1;
    forced_stream = -1;
    forced_bank   = 0;
    offer_valid   = '0;
    foreach (offer_beat[stream]) offer_beat[stream] = '0;
    pop_want      = '0;
    pop_pair      = '0;
    land_pop_want = '0;
    accepted      = 0;
    delivered     = 0;
    dropped       = 0;
    reset_offers  = 0;
    foreach (next_index[stream]) next_index[stream] = 0;
    foreach (reset_grant_cycles[bank]) reset_grant_cycles[bank] = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    offering = 1'b1;

    // Traffic cut by resets, half of the rounds with most beats to one bank
    // so that its staging is full when the reset comes
    for (int index = 0; index < RESETS; index++) begin
      hot_bank = (index % 2 == 1) ? $urandom_range(NUM_BANKS - 1) : -1;
      repeat ($urandom_range(traffic_cycles / 2, traffic_cycles)) @(posedge clk);
      cut_traffic(index);
    end

    hot_bank = -1;
    repeat (traffic_cycles) @(posedge clk);
    drain("final drain");

    $display("%0d beats taken, %0d delivered, %0d dropped by %0d resets, %0d offers held in reset",
             accepted, delivered, dropped, RESETS, reset_offers);
    if (reset_offers == 0) fail("no beat was offered while in reset");
    if (dropped == 0) fail("no reset found beats in staging");
    if (accepted != delivered + dropped) fail("beats taken do not match beats delivered and dropped");
    if ($test$plusargs("reset_cone")) begin
      $display("%0d bank cycles in reset with the ranks granting and the outputs gated",
               reset_grants());
      if (reset_grants() == 0) fail("no bank formed a grant in reset, so reset reaches the ranks");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
