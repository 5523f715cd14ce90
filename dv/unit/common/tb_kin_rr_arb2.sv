// =============================================================================
// tb_kin_rr_arb2.sv : two-level arbiter order, rate and fairness checks
// =============================================================================

module tb_kin_rr_arb2 #(
    parameter int BLOCKS    = 4,
    parameter int PER_BLOCK = 4
);

  localparam int N = BLOCKS * PER_BLOCK;
  localparam int IDX_W = $clog2(N);
  localparam int PHASE_CYCLES = 4000;
  localparam int WATCHDOG = 12 * PHASE_CYCLES + 1000;

  logic             clk;
  logic             rst_n;
  logic [    N-1:0] req;
  logic             take;
  logic             valid;
  logic [IDX_W-1:0] index;

  int               cycle;
  int               grants;
  int               bubbles;
  int               wait_takes [N];
  logic [    N-1:0] held;
  int               worst_wait;

  kin_rr_arb2 #(
      .BLOCKS   (BLOCKS),
      .PER_BLOCK(PER_BLOCK)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req),
      .i_take (take),
      .o_valid(valid),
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

  task automatic reset_dut();
    rst_n = 1'b0;
    take  = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Next set bit of the static request set after prev, wrapping
  function automatic int next_after(logic [N-1:0] set, int prev);
    for (int offset = 1; offset <= N; offset++) begin
      if (set[(prev+offset)%N]) return (prev + offset) % N;
    end
    return -1;
  endfunction

  // Static request set, take on every grant: grants must walk the set in
  // ascending order, wrapping, one per cycle once the summary has loaded.
  task automatic static_phase(int density_pct);
    int prev = -1;
    int expect_index;
    req = '0;
    while (req == '0) begin
      for (int bit_index = 0; bit_index < N; bit_index++) begin
        req[bit_index] = ($urandom_range(0, 999) < density_pct);
      end
    end
    #1;
    for (int step = 0; step < PHASE_CYCLES; step++) begin
      #1;
      if (step >= 3 && !valid) fail("static requests left a cycle without a grant");
      if (valid) begin
        if (!req[index]) fail("grant to an idle request");
        if (prev >= 0) begin
          expect_index = next_after(req, prev);
          if (int'(index) != expect_index) fail("grant out of round-robin order");
        end
        prev = int'(index);
        grants++;
      end
      take = valid;
      @(posedge clk);
      #1 take = 1'b0;
    end
  endtask

  // Requests rise and fall at random and are cleared a cycle after their
  // grant, which exercises the stale block summary.
  task automatic dynamic_phase(int raise_pct, int take_pct, logic check_rate);
    logic clear_next = 1'b0;
    int   clear_index = 0;
    for (int bit_index = 0; bit_index < N; bit_index++) wait_takes[bit_index] = 0;
    held = '0;
    for (int step = 0; step < PHASE_CYCLES; step++) begin
      if (clear_next) req[clear_index] = 1'b0;
      clear_next = 1'b0;
      for (int bit_index = 0; bit_index < N; bit_index++) begin
        if (!req[bit_index] && $urandom_range(0, 999) < raise_pct) req[bit_index] = 1'b1;
        else if (req[bit_index] && $urandom_range(0, 999) < 2) req[bit_index] = 1'b0;
      end
      #1;
      if (valid && !req[index]) fail("grant to an idle request");
      if (check_rate && step >= 3 && !valid) bubbles++;
      take = valid && ($urandom_range(0, 99) < take_pct);

      // Takes seen by requests held since the previous cycle
      if (take) begin
        for (int bit_index = 0; bit_index < N; bit_index++) begin
          if (bit_index != int'(index) && req[bit_index] && held[bit_index]) begin
            wait_takes[bit_index]++;
            if (wait_takes[bit_index] > worst_wait) worst_wait = wait_takes[bit_index];
          end
        end
        wait_takes[index] = 0;
        clear_next = 1'b1;
        clear_index = int'(index);
        grants++;
      end
      for (int bit_index = 0; bit_index < N; bit_index++) begin
        if (!req[bit_index]) wait_takes[bit_index] = 0;
      end
      held = req;
      @(posedge clk);
      #1 take = 1'b0;
    end
  endtask

  initial begin
    grants     = 0;
    bubbles    = 0;
    worst_wait = 0;
    req        = '0;
    reset_dut();

    static_phase(500);
    static_phase(50);
    static_phase(1);
    reset_dut();
    static_phase(200);

    // Rate is checked where a third of the requests are set most cycles
    dynamic_phase(300, 100, N >= 16);
    if (bubbles > PHASE_CYCLES / 100) fail("plentiful requests left too many idle cycles");
    dynamic_phase(20, 100, 1'b0);
    dynamic_phase(100, 40, 1'b0);
    dynamic_phase(2, 70, 1'b0);

    // Reset in mid-traffic, then go on
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    dynamic_phase(50, 90, 1'b0);

    if (worst_wait >= N) fail("a held request waited N takes");
    $display("grants %0d idle cycles under load %0d worst wait %0d of %0d", grants, bubbles,
             worst_wait, N);
    $display("TEST PASSED");
    $finish;
  end

endmodule
