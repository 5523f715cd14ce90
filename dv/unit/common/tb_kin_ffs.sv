// =============================================================================
// tb_kin_ffs.sv : find-first-set cells against a loop model
// =============================================================================

module tb_kin_ffs #(
    parameter int N = 13
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int RANDOM_VECTORS = 20000;

  logic [    N-1:0] vec;
  logic [IDX_W-1:0] start;
  logic             found;
  logic [IDX_W-1:0] index;
  logic             from_found;
  logic [IDX_W-1:0] from_index;
  int               checks = 0;

  kin_ffs #(
      .N(N)
  ) dut (
      .i_vec  (vec),
      .o_found(found),
      .o_index(index)
  );

  kin_ffs_from #(
      .N(N)
  ) dut_from (
      .i_vec  (vec),
      .i_start(start),
      .o_found(from_found),
      .o_index(from_index)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s (vec %b start %0d)", reason, vec, start);
    $fatal(1);
  endtask

  // Reference: plain scans
  task automatic check();
    int expect_low = -1;
    int expect_from = -1;
    #1;
    for (int bit_index = N - 1; bit_index >= 0; bit_index--) begin
      if (vec[bit_index]) expect_low = bit_index;
    end
    for (int offset = N - 1; offset >= 0; offset--) begin
      int bit_index = (int'(start) + offset) % N;
      if (vec[bit_index]) expect_from = bit_index;
    end
    if (found != (expect_low >= 0)) fail("kin_ffs o_found");
    if (found && int'(index) != expect_low) fail("kin_ffs o_index");
    if (from_found != (expect_from >= 0)) fail("kin_ffs_from o_found");
    if (from_found && int'(from_index) != expect_from) fail("kin_ffs_from o_index");
    checks++;
  endtask

  initial begin
    vec   = '0;
    start = '0;

    // Exhaustive for small N, random otherwise
    if (N <= 10) begin
      for (int value = 0; value < (1 << N); value++) begin
        for (int first = 0; first < N; first++) begin
          vec   = N'(value);
          start = IDX_W'(first);
          check();
        end
      end
    end

    for (int step = 0; step < RANDOM_VECTORS; step++) begin
      automatic int density = $urandom_range(1, 100);
      for (int bit_index = 0; bit_index < N; bit_index++) begin
        vec[bit_index] = ($urandom_range(1, 100) <= density / 4 + 1);
      end
      start = IDX_W'($urandom_range(0, N - 1));
      check();
    end

    // Single bits at every position, with starts around the bit and at the ends
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      for (int pick = 0; pick < 5; pick++) begin
        int first;
        case (pick)
          0:       first = 0;
          1:       first = N - 1;
          2:       first = bit_index;
          3:       first = (bit_index + 1) % N;
          default: first = $urandom_range(0, N - 1);
        endcase
        vec            = '0;
        vec[bit_index] = 1'b1;
        start          = IDX_W'(first);
        check();
      end
    end

    $display("%0d vectors checked", checks);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #100000000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
