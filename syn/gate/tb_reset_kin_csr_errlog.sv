// =============================================================================
// tb_reset_kin_csr_errlog.sv : gate-level reset check of the error log
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_csr_errlog;
  import kin_pkg::*;

  localparam int DEPTH = 16;
  localparam int COUNT_W = $clog2(DEPTH) + 1;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  kin_error_t               idle_error;
  kin_error_t [        1:0] error_in;
  logic                     pop;
  kin_error_t [  DEPTH-1:0] entry;
  logic       [COUNT_W-1:0] count;
  logic                     overflow;
  logic                     logged;
  logic                     lost;

  always #1.0 clk = !clk;

  kin_csr_errlog u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_error   (error_in),
      .i_pop     (pop),
      .o_entry   (entry),
      .o_count   (count),
      .o_overflow(overflow),
      .o_logged  (logged),
      .o_lost    (lost)
  );

  // No errors, unknown error fields. The entries are data, read only below
  // the count.
  initial begin
    idle_error       = 'x;
    idle_error.valid = 1'b0;
    error_in         = {2{idle_error}};
    pop              = 1'b0;
  end

  int    errors = 0;
  string bad_outputs[$];

  task automatic note_bad(input string name);
    errors++;
    foreach (bad_outputs[index]) if (bad_outputs[index] == name) return;
    bad_outputs.push_back(name);
  endtask

  task automatic check_known(input int cycle, input string name, input logic [63:0] value,
                             input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        $display("ERROR cycle %0d after reset: %s bit %0d unknown", cycle, name, bit_index);
        note_bad(name);
        return;
      end
    end
  endtask

  task automatic check_value(input int cycle, input string name, input logic [63:0] value,
                             input int width, input logic [63:0] expected);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== expected[bit_index]) begin
        $display("ERROR cycle %0d after reset: %s bit %0d is %b, expected %b", cycle, name,
                 bit_index, value[bit_index], expected[bit_index]);
        note_bad(name);
        return;
      end
    end
  endtask

  function automatic string bad_list();
    string text = "";
    foreach (bad_outputs[index]) text = {text, " ", bad_outputs[index]};
    return text;
  endfunction

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_value(cycle, "o_count", 64'(count), COUNT_W, '0);
      check_value(cycle, "o_overflow", 64'(overflow), 1, '0);
      check_value(cycle, "o_logged", 64'(logged), 1, '0);
      check_value(cycle, "o_lost", 64'(lost), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_csr_errlog control outputs known after reset");
    end else begin
      $display("FAIL kin_csr_errlog: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
