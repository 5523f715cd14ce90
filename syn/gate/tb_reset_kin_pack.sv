// =============================================================================
// tb_reset_kin_pack.sv : gate-level reset check of the beat packer
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_pack;
  import kin_pkg::*;

  localparam int LANES = BEAT_W / 8;
  localparam int TAG_W = kin_reduce_pkg::TAG_W;
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          in_valid;
  kin_dtype_e                    dtype;
  logic                          present;
  logic       [       7:0]       bytes;
  logic       [ TAG_W-1:0]       tag_in;
  logic       [ LANES-1:0][31:0] lane;
  logic                          out_valid;
  logic       [ TAG_W-1:0]       tag_out;
  logic       [BEAT_W-1:0]       beat;

  always #1.0 clk = !clk;

  kin_pack u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_dtype  (dtype),
      .i_present(present),
      .i_bytes  (bytes),
      .i_tag    (tag_in),
      .i_lane   (lane),
      .o_valid  (out_valid),
      .o_tag    (tag_out),
      .o_beat   (beat)
  );

  // No beat, unknown type, tag and lanes. The tag and beat are read only with
  // o_valid.
  initial begin
    in_valid = 1'b0;
    dtype    = kin_dtype_e'('x);
    present  = 1'bx;
    bytes    = 'x;
    tag_in   = 'x;
    lane     = 'x;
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
      $display("PASS kin_pack control outputs known after reset");
    end else begin
      $display("FAIL kin_pack: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
