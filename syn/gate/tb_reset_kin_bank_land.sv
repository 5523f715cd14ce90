// =============================================================================
// tb_reset_kin_bank_land.sv : gate-level reset check of the result landing
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_bank_land;
  import kin_pkg::*;
  import kin_store_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  logic                                      in_valid;
  kin_wbeat_t                                beat;
  logic                                      pop;
  logic                                      hreq_valid;
  kin_head_req_t                             hreq;
  logic                                      hreq_grant;
  logic                                      hrsp_valid;
  kin_head_t                                 hrsp_word;
  logic                                      plan_valid;
  logic          [QUARTER_W-1:0]             plan_quarter;
  logic                                      plan_grant;
  logic                                      reserved;
  logic          [QUARTER_W-1:0]             reserved_quarter;
  logic                                      write;
  logic          [  INDEX_W-1:0]             write_index;
  logic          [   BEAT_W-1:0]             write_data;
  logic          [ QUARTERS-1:0][LINK_W-1:0] rlink;
  logic                                      commit_valid;
  logic                                      commit_ready;
  kin_commit_t                               commit;

  always #1.0 clk = !clk;

  kin_bank_land u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_valid           (in_valid),
      .i_beat            (beat),
      .o_pop             (pop),
      .o_hreq_valid      (hreq_valid),
      .o_hreq            (hreq),
      .i_hreq_grant      (hreq_grant),
      .i_hrsp_valid      (hrsp_valid),
      .i_hrsp_word       (hrsp_word),
      .o_plan_valid      (plan_valid),
      .o_plan_quarter    (plan_quarter),
      .i_plan_grant      (plan_grant),
      .o_reserved        (reserved),
      .o_reserved_quarter(reserved_quarter),
      .o_write           (write),
      .o_write_index     (write_index),
      .o_write_data      (write_data),
      .i_rlink           (rlink),
      .o_commit_valid    (commit_valid),
      .i_commit_ready    (commit_ready),
      .o_commit          (commit)
  );

  // No staged beat and no grants, unknown link words, commit path ready
  initial begin
    in_valid     = 1'b0;
    beat         = 'x;
    hreq_grant   = 1'b0;
    hrsp_valid   = 1'b0;
    hrsp_word    = 'x;
    plan_grant   = 1'b0;
    rlink        = 'x;
    commit_ready = 1'b1;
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
      check_value(cycle, "o_pop", 64'(pop), 1, '0);
      check_value(cycle, "o_hreq_valid", 64'(hreq_valid), 1, '0);
      check_value(cycle, "o_plan_valid", 64'(plan_valid), 1, '0);
      check_value(cycle, "o_reserved", 64'(reserved), 1, '0);
      check_value(cycle, "o_write", 64'(write), 1, '0);
      check_value(cycle, "o_commit_valid", 64'(commit_valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_bank_land control outputs known after reset");
    end else begin
      $display("FAIL kin_bank_land: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
