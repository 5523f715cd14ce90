// =============================================================================
// tb_reset_kin_rr_arb2.sv : gate-level reset check of the two-level arbiter
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_rr_arb2;

  // Scheduler's group arbiter, 32 blocks of 32
  localparam int BLOCKS = 32;
  localparam int PER_BLOCK = 32;
  localparam int N = BLOCKS * PER_BLOCK;
  localparam int IDX_W = $clog2(N);
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic [    N-1:0] req;
  logic             take;
  logic             valid;
  logic [IDX_W-1:0] index;

  always #1.0 clk = !clk;

  kin_rr_arb2 u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req),
      .i_take (take),
      .o_valid(valid),
      .o_index(index)
  );

  // No requests. The index is read only with o_valid.
  initial begin
    req  = '0;
    take = 1'b0;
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
      check_value(cycle, "o_valid", 64'(valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_rr_arb2 control outputs known after reset");
    end else begin
      $display("FAIL kin_rr_arb2: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
