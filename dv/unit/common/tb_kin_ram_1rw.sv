// =============================================================================
// tb_kin_ram_1rw.sv : single-port RAM wrapper against an array model
// =============================================================================

module tb_kin_ram_1rw #(
    parameter int DEPTH = 48,
    parameter int WIDTH = 20
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CYCLES = 30000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic              clk;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model             [DEPTH];
  logic              known             [DEPTH];
  int                cycle;
  int                reads_checked = 0;

  kin_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int part = 0; part < WIDTH; part += 32) word[part+:32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  initial begin
    logic read_pending;
    int   read_addr;
    int   write_pct;
    for (int row = 0; row < DEPTH; row++) known[row] = 1'b0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    read_pending = 1'b0;
    read_addr    = 0;

    for (int step = 0; step < CYCLES; step++) begin
      if (step % 1000 == 0) write_pct = $urandom_range(10, 90);
      en    = ($urandom_range(0, 99) < 80);
      we    = ($urandom_range(0, 99) < write_pct);
      addr  = ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      #1;

      // Data of last cycle's read
      if (read_pending && known[read_addr]) begin
        if (rdata !== model[read_addr]) begin
          fail($sformatf("read of %0d returned %h, expected %h", read_addr, rdata, model[read_addr]
               ));
        end
        reads_checked++;
      end

      read_pending = en && !we;
      read_addr    = int'(addr);
      if (en && we) begin
        model[addr] = wdata;
        known[addr] = 1'b1;
      end
      @(posedge clk);
      #1;
    end

    if (reads_checked < CYCLES / 10) fail("too few reads checked");
    $display("%0d reads checked", reads_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
