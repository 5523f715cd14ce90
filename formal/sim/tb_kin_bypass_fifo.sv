// =============================================================================
// tb_kin_bypass_fifo.sv : random traffic for the bound bypass FIFO properties
// =============================================================================

module tb_kin_bypass_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 3
);

  localparam int CYCLES = 20000;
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

  logic [  WIDTH-1:0] model     [$];
  int                 cycle = 0;
  int                 passes = 0;
  int                 fulls = 0;

  always #5 clk = ~clk;

  kin_bypass_fifo #(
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

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The writer offers a beat only where it is taken: with room in the queue,
  // or with the queue empty and the reader ready.
  initial begin
    int push_pct;
    int pop_pct;
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      if (step % 400 == 0) begin
        push_pct = 10 + $urandom_range(0, 80);
        pop_pct  = 10 + $urandom_range(0, 80);
      end
      out_ready = ($urandom_range(0, 99) < pop_pct);
      in_data   = WIDTH'($urandom);
      #0;
      in_valid = ($urandom_range(0, 99) < push_pct) && (in_ready || (count == '0 && out_ready));
      @(posedge clk);
      #1;
    end

    if (passes == 0 || fulls == 0) fail($sformatf("traffic too thin: %0d passes, %0d full cycles", passes, fulls));
    $display("bypass fifo: %0d cycles, %0d beats passed through, %0d full cycles", CYCLES, passes, fulls);
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (in_valid) model.push_back(in_data);
      if (out_valid && out_ready) begin
        if (model.size() == 0) fail("pop from an empty model");
        if (out_data !== model[0]) fail($sformatf("data %h, expected %h", out_data, model[0]));
        void'(model.pop_front());
        if (count == '0 && in_valid) passes <= passes + 1;
      end
      if (int'(count) == DEPTH) fulls <= fulls + 1;
    end
  end

endmodule
