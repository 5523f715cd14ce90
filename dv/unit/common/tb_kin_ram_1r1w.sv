// =============================================================================
// tb_kin_ram_1r1w.sv : two-port masked RAM wrapper against an array model
// =============================================================================

module tb_kin_ram_1r1w #(
    parameter int DEPTH = 40,
    parameter int WIDTH = 36
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CYCLES = 30000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic              clk;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;

  logic [ WIDTH-1:0] model             [DEPTH];
  logic [ WIDTH-1:0] known             [DEPTH];
  int                cycle;
  int                reads_checked = 0;
  int                collisions = 0;

  kin_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask)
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
    for (int row = 0; row < DEPTH; row++) known[row] = '0;
    re           = 1'b0;
    we           = 1'b0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;
    wmask        = '0;
    read_pending = 1'b0;
    read_addr    = 0;

    for (int step = 0; step < CYCLES; step++) begin
      re    = ($urandom_range(0, 99) < 60);
      we    = ($urandom_range(0, 99) < 60);
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      waddr = ($urandom_range(0, 99) < 10) ? raddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      case ($urandom_range(
          0, 2
      ))
        0:       wmask = '1;
        1:       wmask = random_word();
        default: wmask = random_word() & random_word();
      endcase
      #1;

      // Data of last cycle's read, on the bits written so far
      if (read_pending) begin
        if (((rdata ^ model[read_addr]) & known[read_addr]) != '0 || $isunknown(
                rdata & known[read_addr]
            )) begin
          fail($sformatf(
               "read of %0d returned %h, expected %h under %h",
               read_addr,
               rdata,
               model[read_addr],
               known[read_addr]
               ));
        end
        reads_checked++;
      end

      // A read of the address written in the same cycle is undefined
      read_pending = re && !(we && waddr == raddr);
      if (re && we && waddr == raddr) collisions++;
      read_addr = int'(raddr);
      if (we) begin
        model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
        known[waddr] = known[waddr] | wmask;
      end
      @(posedge clk);
      #1;
    end

    if (reads_checked < CYCLES / 10) fail("too few reads checked");
    $display("%0d reads checked, %0d same-address cycles skipped", reads_checked, collisions);
    $display("TEST PASSED");
    $finish;
  end

endmodule
