// =============================================================================
// tb_reset_kin_release_queue.sv : gate-level reset check of the release queue
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_release_queue;
  import kin_pkg::*;
  import kin_track_pkg::*;

  localparam int QUERIES = 2;
  localparam int LEVEL_W = $clog2(RELEASE_DEPTH + 1);
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic                                   in_valid;
  logic                                   in_ready;
  kin_int_op_t                            in_data;
  logic                                   out_valid;
  logic                                   out_ready;
  kin_int_op_t                            out_data;
  logic        [LEVEL_W-1:0]              count;
  logic        [QUERIES-1:0][ENTRY_W-1:0] query_entry;
  logic        [QUERIES-1:0]              query_hit;

  always #1.0 clk = !clk;

  kin_release_queue u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_valid      (in_valid),
      .o_ready      (in_ready),
      .i_data       (in_data),
      .o_valid      (out_valid),
      .i_ready      (out_ready),
      .o_data       (out_data),
      .o_count      (count),
      .i_query_entry(query_entry),
      .o_query_hit  (query_hit)
  );

  // Idle requests and unknown data. The queries have no valid and are read in
  // every cycle, so they are held at entry 0.
  initial begin
    in_valid    = 1'b0;
    in_data     = 'x;
    out_ready   = 1'b0;
    query_entry = '0;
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
      check_known(cycle, "o_ready", 64'(in_ready), 1);
      check_value(cycle, "o_valid", 64'(out_valid), 1, '0);
      check_value(cycle, "o_count", 64'(count), LEVEL_W, '0);
      check_value(cycle, "o_query_hit", 64'(query_hit), QUERIES, '0);
    end

    // An empty queue takes a release
    check_value(CHECK_CYCLES, "o_ready", 64'(in_ready), 1, 64'(1));
    if (errors == 0) begin
      $display("PASS kin_release_queue control outputs known after reset");
    end else begin
      $display("FAIL kin_release_queue: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
