// =============================================================================
// tb_reset_kin_fifo.sv : gate-level reset check of the FIFO
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_fifo;

  localparam int WIDTH        = 16;
  localparam int DEPTH        = 5;
  localparam int COUNT_W      = $clog2(DEPTH + 1);
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  always #1.0 clk = !clk;

  kin_fifo u_dut (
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

  // Idle requests, unknown data
  initial begin
    in_valid  = 1'b0;
    in_data   = 'x;
    out_ready = 1'b0;
  end

  int errors = 0;

  task automatic check_known(input string name, input logic [63:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        $display("ERROR cycle after reset: %s bit %0d unknown", name, bit_index);
        errors++;
        return;
      end
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_known("o_ready", 64'(in_ready), 1);
      check_known("o_valid", 64'(out_valid), 1);
      check_known("o_count", 64'(count), COUNT_W);
    end
    if (errors == 0 && in_ready === 1'b1 && out_valid === 1'b0 && count === '0) begin
      $display("PASS kin_fifo control outputs known after reset");
    end else begin
      $display("FAIL kin_fifo: %0d unknown control outputs, ready %b valid %b count %b", errors,
               in_ready, out_valid, count);
      $fatal(1);
    end
    $finish;
  end

endmodule
