// =============================================================================
// tb_kin_rr_arb.sv : round-robin arbiter against a pointer model
// =============================================================================

module tb_kin_rr_arb #(
    parameter int N = 5
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic             clk;
  logic             rst_n;
  logic [    N-1:0] req;
  logic             take;
  logic             valid;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] index;

  int               cycle;
  int               model_ptr;
  int               takes = 0;
  int               wait_takes     [N];
  int               worst_wait = 0;

  kin_rr_arb #(
      .N(N)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req),
      .i_take (take),
      .o_valid(valid),
      .o_grant(grant),
      .o_index(index)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG) fail("watchdog");
    end
  end

  initial begin
    int expect_index;
    int take_pct;
    int drop_pct;
    rst_n = 1'b0;
    req   = '0;
    take  = 1'b0;
    for (int index_r = 0; index_r < N; index_r++) wait_takes[index_r] = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    model_ptr = 0;

    for (int step = 0; step < CYCLES; step++) begin
      if (step % 1000 == 0) begin
        take_pct = $urandom_range(20, 100);
        drop_pct = $urandom_range(0, 5);
      end

      // Requests are held until taken, apart from a few withdrawals
      for (int index_r = 0; index_r < N; index_r++) begin
        if (!req[index_r] && $urandom_range(0, 99) < 30) req[index_r] = 1'b1;
        else if (req[index_r] && $urandom_range(0, 99) < drop_pct) req[index_r] = 1'b0;
      end
      #1;

      // Model: first request at or after the pointer
      expect_index = -1;
      for (int offset = N - 1; offset >= 0; offset--) begin
        if (req[(model_ptr+offset)%N]) expect_index = (model_ptr + offset) % N;
      end
      if (valid != (expect_index >= 0)) fail("o_valid differs from model");
      if (valid && int'(index) != expect_index) fail("o_index differs from model");
      if (valid && grant != (N'(1) << index)) fail("o_grant differs from o_index");
      if (!valid && grant != '0) fail("o_grant without o_valid");

      take = valid && ($urandom_range(0, 99) < take_pct);
      #1;
      @(posedge clk);
      #1;
      if (take) begin
        for (int index_r = 0; index_r < N; index_r++) begin
          if (index_r == expect_index || !req[index_r]) wait_takes[index_r] = 0;
          else begin
            wait_takes[index_r]++;
            if (wait_takes[index_r] > worst_wait) worst_wait = wait_takes[index_r];
          end
        end
        model_ptr = (expect_index + 1) % N;
        req[expect_index] = 1'b0;
        takes++;
      end else begin
        for (int index_r = 0; index_r < N; index_r++) if (!req[index_r]) wait_takes[index_r] = 0;
      end
      take = 1'b0;
    end

    if (worst_wait >= N) fail("a request waited N takes");
    if (takes < CYCLES / 5) fail("too few takes");
    $display("takes %0d worst wait %0d", takes, worst_wait);
    $display("TEST PASSED");
    $finish;
  end

endmodule
