// =============================================================================
// tb_kin_seq_queue.sv : RAM write-back queue against the flop bypass FIFO
// =============================================================================

module tb_kin_seq_queue #(
    parameter int WIDTH = 100,
    parameter int DEPTH = 20
);

  localparam int CYCLES = 40000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               clk = 1'b0;
  logic               rst_n;
  logic               in_valid;
  logic [  WIDTH-1:0] in_data;
  logic               out_ready;

  logic               dut_in_ready;
  logic               dut_out_valid;
  logic [  WIDTH-1:0] dut_out_data;
  logic [COUNT_W-1:0] dut_count;
  logic               ref_in_ready;
  logic               ref_out_valid;
  logic [  WIDTH-1:0] ref_out_data;
  logic [COUNT_W-1:0] ref_count;

  logic [  WIDTH-1:0] model        [$];
  int                 cycle = 0;
  int                 pushes = 0;
  int                 pops = 0;
  int                 passes = 0;
  int                 full_seen = 0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Queue under test and the flop FIFO it replaces
  // ---------------------------------------------------------------------------
  kin_seq_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(dut_in_ready),
      .i_data (in_data),
      .o_valid(dut_out_valid),
      .i_ready(out_ready),
      .o_data (dut_out_data),
      .o_count(dut_count)
  );

  kin_bypass_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_reference (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(ref_in_ready),
      .i_data (in_data),
      .o_valid(ref_out_valid),
      .i_ready(out_ready),
      .o_data (ref_out_data),
      .o_count(ref_count)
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
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  initial begin
    int   push_pct;
    int   pop_pct;
    logic do_pop;
    logic do_push;
    logic was_empty;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      // Rates change every 400 cycles so that the queue also sits full, empty
      // and at one beat per cycle in both directions
      if (step % 400 == 0) begin
        case ($urandom_range(0, 3))
          0: begin
            push_pct = 100;
            pop_pct  = 100;
          end
          1: begin
            push_pct = 100;
            pop_pct  = $urandom_range(20, 95);
          end
          default: begin
            push_pct = 10 + $urandom_range(0, 90);
            pop_pct  = 10 + $urandom_range(0, 90);
          end
        endcase
      end

      if (step == CYCLES / 2) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        model.delete();
      end

      // The sequencer reserves a place before it sends, so a beat is offered
      // only while there is room
      in_valid  = ($urandom_range(0, 99) < push_pct) && dut_in_ready;
      for (int word = 0; word < (WIDTH + 31) / 32; word++) begin
        in_data[word*32+:32] = $urandom();
      end
      out_ready = ($urandom_range(0, 99) < pop_pct);
      #1;

      // Same handshake and data as the flop FIFO, cycle by cycle
      if (dut_count != ref_count) fail("count differs from the flop FIFO");
      if (dut_in_ready != ref_in_ready) fail("o_ready differs from the flop FIFO");
      if (dut_out_valid != ref_out_valid) fail("o_valid differs from the flop FIFO");
      if (dut_out_valid && dut_out_data !== ref_out_data) fail("o_data differs from the flop FIFO");

      // Both against the queue model
      if (dut_count != COUNT_W'(model.size())) fail("count differs from model");
      if (dut_out_valid != (model.size() != 0 || in_valid)) fail("o_valid differs from model");
      if (dut_out_valid && dut_out_data !== (model.size() != 0 ? model[0] : in_data)) begin
        fail("o_data differs from model");
      end
      if (model.size() == DEPTH) full_seen++;

      do_pop  = dut_out_valid && out_ready;
      do_push   = in_valid;
      was_empty = (model.size() == 0);
      @(posedge clk);
      if (do_push) begin
        model.push_back(in_data);
        pushes++;
      end
      if (do_pop) begin
        void'(model.pop_front());
        pops++;
        if (was_empty && do_push) passes++;
      end
      #1;
    end

    if (pops < CYCLES / 4) fail("too few pops");
    if (full_seen == 0) fail("never full");
    if (passes == 0) fail("never passed through");
    $display("pushes %0d pops %0d passed through %0d cycles full %0d", pushes, pops, passes,
             full_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
