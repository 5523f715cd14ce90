// =============================================================================
// tb_reset_kin_xbar_select.sv : idle-input check of the crossbar multiplexer
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_xbar_select;
  import kin_pkg::*;

  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int CHECK_CYCLES = 16;

  logic       [STREAMS-1:0] select;
  kin_wbeat_t [STREAMS-1:0] beat_in;
  kin_wbeat_t               beat;

  // The multiplexer has no clock, reset or valid. It is an AND-OR, so with no
  // stream selected every field of the beat must be known and zero, whatever
  // the unselected beats hold. The payload is not checked.
  kin_xbar_select u_dut (
      .i_select(select),
      .i_beat  (beat_in),
      .o_beat  (beat)
  );

  initial begin
    select  = '0;
    beat_in = 'x;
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
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      #2;
      check_value(cycle, "o_beat.port", 64'(beat.port), PORT_W, '0);
      check_value(cycle, "o_beat.vc", 64'(beat.vc), 1, '0);
      check_value(cycle, "o_beat.tag", 64'(beat.tag), LAND_TAG_W, '0);
      check_value(cycle, "o_beat.bank", 64'(beat.bank), BANK_W, '0);
      check_value(cycle, "o_beat.overwrite", 64'(beat.overwrite), 1, '0);
      check_value(cycle, "o_beat.stop", 64'(beat.stop), 1, '0);
      check_value(cycle, "o_beat.entry", 64'(beat.entry), ENTRY_W, '0);
      check_value(cycle, "o_beat.child", 64'(beat.child), CHILD_W, '0);
      check_value(cycle, "o_beat.beats", 64'(beat.beats), BEATS_W, '0);
      check_value(cycle, "o_beat.beat", 64'(beat.beat), BEAT_IDX_W, '0);
      check_value(cycle, "o_beat.last", 64'(beat.last), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_xbar_select control fields known with no stream selected");
    end else begin
      $display("FAIL kin_xbar_select: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
