// =============================================================================
// tb_kin_ingress_buffer.sv : credit FIFO order, bypass and read-ahead
// =============================================================================

module tb_kin_ingress_buffer #(
    parameter int WIDTH     = 40,
    parameter int DEPTH     = 32,
    parameter int RAM_DEPTH = 32
);

  localparam int CYCLES = 40000;
  localparam int STREAM_CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + STREAM_CYCLES + 2000;
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam int MIN_HAZARDS = 200;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              in_valid;
  logic [ WIDTH-1:0] in_data;
  logic              out_valid;
  logic [ WIDTH-1:0] out_data;
  logic              pop;
  logic              empty;
  logic [FILL_W-1:0] count;

  logic [ WIDTH-1:0] model      [$];
  int                cycle = 0;
  int                pushes = 0;
  int                pops = 0;
  int                bypasses = 0;
  int                hazards = 0;
  int                idle_pushes = 0;
  int                held_cycles = 0;
  int                missing_heads = 0;
  int                stream_wants = 0;
  int                stream_pops = 0;
  int                stream_bubbles = 0;

  always #5 clk = ~clk;

  kin_ingress_buffer #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .RAM_DEPTH(RAM_DEPTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_data (out_data),
      .i_pop  (pop),
      .o_empty(empty),
      .o_count(count)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Coverage of the bypass and of a push that meets a read in flight
  // ---------------------------------------------------------------------------
  // A hazard cycle is a push that finds the RAM drained by a read still in
  // flight, with an output register free. The read's beat is older, so the push
  // must land in the register behind it.
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.bypass) bypasses++;
      if (in_valid && dut.stored_r == '0 && dut.inflight_r && dut.after_pop <= 2'd1) hazards++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  initial begin
    int   push_pct;
    int   pop_pct;
    logic do_pop;
    logic do_push;
    logic was_empty;
    logic [WIDTH-1:0] idle_beat;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_data  = '0;
    pop      = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    was_empty = 1'b0;

    for (int step = 0; step < CYCLES; step++) begin
      // Rates change every 200 cycles, from bursts into a full FIFO to a
      // trickle through an idle one. The pattern in the second quarter pops
      // and pushes in step, which keeps one beat in the RAM with its read
      // in flight.
      if (step % 200 == 0) begin
        push_pct = 5 + $urandom_range(0, 90);
        pop_pct  = 5 + $urandom_range(0, 90);
      end
      if (step >= CYCLES / 4 && step < CYCLES / 2) begin
        push_pct = (step % 3 == 0) ? 100 : 40;
        pop_pct  = (step % 3 == 1) ? 100 : 60;
      end

      in_valid = ($urandom_range(0, 99) < push_pct) && (int'(count) < DEPTH);
      in_data  = WIDTH'({$urandom(), $urandom()});
      pop      = ($urandom_range(0, 99) < pop_pct);
      #1;

      if (int'(count) != model.size()) fail("count differs from model");
      if (empty != (model.size() == 0)) fail("empty differs from model");
      if (out_valid && model.size() == 0) fail("valid with nothing pushed");
      if (out_valid && out_data != model[0]) fail("head differs from the oldest beat");
      if (model.size() != 0) begin
        held_cycles++;
        if (!out_valid) missing_heads++;
      end

      // A beat pushed into an idle FIFO is at the head in the next cycle
      if (was_empty) begin
        if (!out_valid || out_data != idle_beat) fail("beat into an idle FIFO not at the head next cycle");
        idle_pushes++;
      end

      do_pop    = out_valid && pop;
      do_push   = in_valid;
      was_empty = do_push && empty;
      idle_beat = in_data;
      @(posedge clk);
      if (do_pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (do_push) begin
        model.push_back(in_data);
        pushes++;
      end
      #1;
    end

    // -------------------------------------------------------------------------
    // Back-to-back packets with beats held
    // -------------------------------------------------------------------------
    // Packets of 3 to 8 beats follow each other at full rate or after a short
    // gap, and the reader takes a beat in every cycle outside short stalls,
    // so the FIFO moves between holding beats and passing them straight on.
    begin
      int   beats_left;
      int   gap;
      int   stall;
      logic do_pop;
      logic do_push;
      beats_left = 0;
      gap        = 0;
      stall      = 0;
      for (int step = 0; step < STREAM_CYCLES; step++) begin
        if (beats_left == 0 && gap == 0) begin
          beats_left = $urandom_range(3, 8);
          gap        = ($urandom_range(0, 9) < 7) ? 0 : $urandom_range(1, 3);
        end
        if (step % 64 == 0) stall = $urandom_range(1, 8);

        in_valid = (beats_left != 0) && (int'(count) < DEPTH);
        in_data  = WIDTH'({$urandom(), $urandom()});
        pop      = (stall == 0);
        #1;

        if (int'(count) != model.size()) fail("count differs from model while streaming");
        if (out_valid && out_data != model[0]) fail("head differs from the oldest beat while streaming");
        if (pop && model.size() != 0) begin
          stream_wants++;
          if (!out_valid) stream_bubbles++;
        end

        do_pop  = out_valid && pop;
        do_push = in_valid;
        @(posedge clk);
        if (do_pop) begin
          void'(model.pop_front());
          pops++;
          stream_pops++;
        end
        if (do_push) begin
          model.push_back(in_data);
          pushes++;
          beats_left--;
        end else if (beats_left == 0 && gap != 0) begin
          gap--;
        end
        if (stall != 0) stall--;
        #1;
      end
    end

    // Drain, with every beat reaching the head in order
    in_valid = 1'b0;
    pop      = 1'b1;
    for (int step = 0; step < 4 * DEPTH && model.size() != 0; step++) begin
      #1;
      if (out_valid) begin
        if (out_data != model[0]) fail("head differs from the oldest beat while draining");
        @(posedge clk);
        void'(model.pop_front());
        pops++;
      end else begin
        @(posedge clk);
      end
      #1;
    end
    if (model.size() != 0) fail("beats left after the drain");
    if (!empty || count != '0) fail("not empty after the drain");

    if (pops < CYCLES / 10) fail("too few pops");
    if (bypasses < 100) fail("too few bypass pushes");
    if (hazards < MIN_HAZARDS) fail($sformatf("only %0d pushes met a read in flight", hazards));
    $display("pushes %0d pops %0d bypasses %0d pushes meeting a read in flight %0d idle pushes %0d",
             pushes, pops, bypasses, hazards, idle_pushes);
    $display("random phase: %0d of %0d cycles with beats held show no head", missing_heads, held_cycles);
    $display("streaming: %0d beats taken in %0d cycles of a ready reader with beats held, %0d without a head",
             stream_pops, stream_wants, stream_bubbles);
    if (missing_heads != 0) fail($sformatf("%0d cycles with beats held and no head", missing_heads));
    if (stream_bubbles != 0) fail($sformatf("%0d bubbles in back-to-back packets", stream_bubbles));
    $display("TEST PASSED");
    $finish;
  end

endmodule
