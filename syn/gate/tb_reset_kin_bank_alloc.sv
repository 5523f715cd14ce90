// =============================================================================
// tb_reset_kin_bank_alloc.sv : gate-level reset check of the slot allocator
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_bank_alloc;
  import kin_pkg::*;
  import kin_store_pkg::*;

  localparam int SLOT_BITS = $clog2(BANK_SLOTS);
  localparam int COUNT_BITS = SLOT_BITS + 1;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic [           1:0]                want;
  logic [           1:0][QUARTER_W-1:0] pref;
  logic [           1:0]                got;
  logic [           1:0][SLOT_BITS-1:0] slot;
  logic [           1:0]                take;
  logic [     FREES-1:0]                free_valid;
  logic [     FREES-1:0][SLOT_BITS-1:0] free_slot;
  logic [COUNT_BITS-1:0]                free_count;

  always #1.0 clk = !clk;

  kin_bank_alloc u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_want      (want),
      .i_pref      (pref),
      .o_got       (got),
      .o_slot      (slot),
      .i_take      (take),
      .i_free_valid(free_valid),
      .i_free_slot (free_slot),
      .o_free_count(free_count)
  );

  // No lane wants a slot and none is returned. The slots are read only with
  // o_got.
  initial begin
    want       = '0;
    pref       = 'x;
    take       = '0;
    free_valid = '0;
    free_slot  = 'x;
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
      check_known(cycle, "o_got", 64'(got), 2);
      check_known(cycle, "o_free_count", 64'(free_count), COUNT_BITS);
    end
    if (errors == 0) begin
      $display("PASS kin_bank_alloc control outputs known after reset");
    end else begin
      $display("FAIL kin_bank_alloc: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
