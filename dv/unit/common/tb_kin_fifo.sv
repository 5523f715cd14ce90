// =============================================================================
// tb_kin_fifo.sv : random push and pop against a queue model
// =============================================================================

module tb_kin_fifo #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 5
);

  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               clk = 1'b0;
  logic               rst_n;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] model         [$];
  int                 cycle = 0;
  int                 pushes = 0;
  int                 pops = 0;
  int                 full_seen = 0;

  always #5 clk = ~clk;

  kin_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  initial begin
    int   push_pct;
    int   pop_pct;
    logic do_pop;
    logic do_push;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      // Rates change every 500 cycles so the FIFO also sits full and empty
      if (step % 500 == 0) begin
        push_pct = 10 + $urandom_range(0, 80);
        pop_pct  = 10 + $urandom_range(0, 80);
      end

      // Reset in mid-traffic
      if (step == CYCLES / 2) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        model.delete();
      end

      in_valid  = ($urandom_range(0, 99) < push_pct);
      in_data   = WIDTH'($urandom());
      out_ready = ($urandom_range(0, 99) < pop_pct);
      #1;

      if (count != COUNT_W'(model.size())) fail("count differs from model");
      if (out_valid != (model.size() != 0)) fail("o_valid differs from model");
      if (in_ready != (model.size() != DEPTH)) fail("o_ready differs from model");
      if (out_valid && out_data != model[0]) fail("o_data differs from model");
      if (model.size() == DEPTH) full_seen++;

      do_pop  = out_valid && out_ready;
      do_push = in_valid && in_ready;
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

    if (pops < CYCLES / 10) fail("too few pops");
    if (full_seen == 0) fail("never full");
    $display("pushes %0d pops %0d cycles full %0d", pushes, pops, full_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
