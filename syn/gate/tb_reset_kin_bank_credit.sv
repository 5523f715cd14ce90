// =============================================================================
// tb_reset_kin_bank_credit.sv : gate-level reset check of the credit merge
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_bank_credit;
  import kin_pkg::*;
  import kin_store_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic             [CREDITS-1:0] in_valid;
  logic             [CREDITS-1:0] in_ready;
  kin_credit_item_t [CREDITS-1:0] item;
  kin_credit_t                    credit;

  always #1.0 clk = !clk;

  kin_bank_credit u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .o_ready (in_ready),
      .i_item  (item),
      .o_credit(credit)
  );

  // Idle sources, unknown items
  initial begin
    in_valid = '0;
    item     = 'x;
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
      check_known(cycle, "o_ready", 64'(in_ready), CREDITS);
      check_value(cycle, "o_credit.valid", 64'(credit.valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_bank_credit control outputs known after reset");
    end else begin
      $display("FAIL kin_bank_credit: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
