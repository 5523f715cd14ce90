// =============================================================================
// tb_reset_kin_sched_pending.sv : gate-level reset check of the pending chunks
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_sched_pending;
  import kin_pkg::*;
  import kin_reduce_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                        clk = 1'b0;
  logic                                        rst_n = 1'b0;
  kin_landing_t                                idle_landing;
  kin_landing_t [NUM_LANDING-1:0]              landing;
  logic         [            1:0]              new_valid;
  logic         [            1:0][ENTRY_W-1:0] new_entry;
  logic                                        withdraw_valid;
  logic         [    ENTRY_W-1:0]              withdraw_entry;
  logic         [            1:0]              ready_valid;
  logic         [            1:0][ENTRY_W-1:0] ready_entry;
  logic                                        early_valid;
  logic         [    ENTRY_W-1:0]              early_entry;

  always #1.0 clk = !clk;

  kin_sched_pending u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_landing       (landing),
      .i_new_valid     (new_valid),
      .i_new_entry     (new_entry),
      .i_withdraw_valid(withdraw_valid),
      .i_withdraw_entry(withdraw_entry),
      .o_ready_valid   (ready_valid),
      .o_ready_entry   (ready_entry),
      .o_early_valid   (early_valid),
      .o_early_entry   (early_entry)
  );

  // Every landing register empty, no new chunk and no withdrawal
  initial begin
    idle_landing       = 'x;
    idle_landing.valid = 1'b0;
    landing            = {NUM_LANDING{idle_landing}};
    new_valid          = '0;
    new_entry          = 'x;
    withdraw_valid     = 1'b0;
    withdraw_entry     = 'x;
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
      check_value(cycle, "o_ready_valid", 64'(ready_valid), 2, '0);
      check_value(cycle, "o_early_valid", 64'(early_valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_sched_pending control outputs known after reset");
    end else begin
      $display("FAIL kin_sched_pending: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
