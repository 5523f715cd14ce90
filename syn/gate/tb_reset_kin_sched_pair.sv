// =============================================================================
// tb_reset_kin_sched_pair.sv : idle-input check of the pair search
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_sched_pair;

  // Pending slots of the scheduler: NUM_LANDING + 8
  localparam int N = 88;
  localparam int IDX_W = $clog2(N);
  localparam int CHECK_CYCLES = 16;

  logic [    N-1:0] vec;
  logic             found_lo;
  logic [IDX_W-1:0] index_lo;
  logic             found_hi;
  logic [IDX_W-1:0] index_hi;

  // The search has no clock or reset. With no slot set, the found flags must
  // be known and low, and the indexes are read only with them.
  kin_sched_pair u_dut (
      .i_vec     (vec),
      .o_found_lo(found_lo),
      .o_index_lo(index_lo),
      .o_found_hi(found_hi),
      .o_index_hi(index_hi)
  );

  initial vec = '0;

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
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      #2;
      check_value(cycle, "o_found_lo", 64'(found_lo), 1, '0);
      check_value(cycle, "o_found_hi", 64'(found_hi), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_sched_pair control outputs known with no slot set");
    end else begin
      $display("FAIL kin_sched_pair: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
