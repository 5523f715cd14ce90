// =============================================================================
// tb_reset_kin_resend_delay.sv : gate-level reset check of the resend delay
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_resend_delay;
  import kin_pkg::*;
  import kin_track_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic        [RESEND_DELAY_W-1:0] resend_delay;
  logic                             abort_active;
  logic        [       GROUP_W-1:0] abort_group;
  logic        [               1:0] mark_take;
  logic        [               1:0] mark_ok;
  logic        [               1:0] mark_valid;
  kin_int_op_t [               1:0] mark;
  logic        [               1:0] op_valid;
  kin_int_op_t [               1:0] op;
  logic        [               1:0] op_take;

  always #1.0 clk = !clk;

  kin_resend_delay u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_resend_delay(resend_delay),
      .i_abort_active(abort_active),
      .i_abort_group (abort_group),
      .i_mark_take   (mark_take),
      .o_mark_ok     (mark_ok),
      .i_mark_valid  (mark_valid),
      .i_mark        (mark),
      .o_op_valid    (op_valid),
      .o_op          (op),
      .i_op_take     (op_take)
  );

  // No marks and no abort, with RESEND_DELAY at its reset value of 16
  initial begin
    resend_delay = RESEND_DELAY_W'(16);
    abort_active = 1'b0;
    abort_group  = 'x;
    mark_take    = '0;
    mark_valid   = '0;
    mark         = 'x;
    op_take      = '0;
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
      check_known(cycle, "o_mark_ok", 64'(mark_ok), 2);
      check_value(cycle, "o_op_valid", 64'(op_valid), 2, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_resend_delay control outputs known after reset");
    end else begin
      $display("FAIL kin_resend_delay: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
