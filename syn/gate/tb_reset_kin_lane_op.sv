// =============================================================================
// tb_reset_kin_lane_op.sv : gate-level reset check of a lane operator
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_lane_op;
  import kin_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  logic           in_valid;
  kin_op_e        opcode;
  logic           int_lane;
  logic           a_present;
  logic           b_present;
  logic    [31:0] a;
  logic    [31:0] b;
  logic           out_valid;
  logic           present;
  logic    [31:0] y;

  always #1.0 clk = !clk;

  // The ports are the same in every kind, so the bench runs on each netlist
  kin_lane_op u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (in_valid),
      .i_opcode   (opcode),
      .i_int      (int_lane),
      .i_a_present(a_present),
      .i_b_present(b_present),
      .i_a        (a),
      .i_b        (b),
      .o_valid    (out_valid),
      .o_present  (present),
      .o_y        (y)
  );

  // No operation, unknown operands. The presence flags travel with the
  // operands, so o_present is read only with o_valid.
  initial begin
    in_valid  = 1'b0;
    opcode    = kin_op_e'('x);
    int_lane  = 1'bx;
    a_present = 1'bx;
    b_present = 1'bx;
    a         = 'x;
    b         = 'x;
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
      check_value(cycle, "o_valid", 64'(out_valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_lane_op control outputs known after reset");
    end else begin
      $display("FAIL kin_lane_op: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
