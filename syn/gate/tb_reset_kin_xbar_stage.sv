// =============================================================================
// tb_reset_kin_xbar_stage.sv : gate-level reset check of a crossbar staging queue
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_xbar_stage;
  import kin_pkg::*;

  // One bank's staging queue of the crossbar
  localparam int WIDTH = $bits(kin_wbeat_t);
  localparam int PUSHES = 3;
  localparam int COLUMNS = 4;
  localparam int COL_DEPTH = 32;
  localparam int CAPACITY = COLUMNS * COL_DEPTH;
  localparam int COUNT_W = $clog2(CAPACITY + 1);
  localparam int COLUMN_W = $clog2(COLUMNS);
  localparam int PUSH_W = $clog2(PUSHES + 1);
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic [COLUMN_W-1:0]            base;
  logic [ COUNT_W-1:0]            room;
  logic [  PUSH_W-1:0]            push_count;
  logic [ COLUMNS-1:0][WIDTH-1:0] data_in;
  logic [         1:0]            out_valid;
  logic [         1:0][WIDTH-1:0] data_out;
  logic [         1:0]            pop;
  logic [ COUNT_W-1:0]            count;

  always #1.0 clk = !clk;

  kin_xbar_stage u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_base (base),
      .o_room (room),
      .i_count(push_count),
      .i_data (data_in),
      .o_valid(out_valid),
      .o_data (data_out),
      .i_pop  (pop),
      .o_count(count)
  );

  // No pushes or pops, unknown beats
  initial begin
    push_count = '0;
    data_in    = 'x;
    pop        = '0;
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
      check_known(cycle, "o_base", 64'(base), COLUMN_W);
      check_known(cycle, "o_room", 64'(room), COUNT_W);
      check_value(cycle, "o_valid", 64'(out_valid), 2, '0);
      check_value(cycle, "o_count", 64'(count), COUNT_W, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_xbar_stage control outputs known after reset");
    end else begin
      $display("FAIL kin_xbar_stage: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
