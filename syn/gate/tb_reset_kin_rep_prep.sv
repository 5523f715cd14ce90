// =============================================================================
// tb_reset_kin_rep_prep.sv : gate-level reset check of the prepared jobs
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_rep_prep;
  import kin_pkg::*;
  import kin_egress_pkg::*;

  localparam int IDX_W = $clog2(PREP_DEPTH);
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       prep_valid;
  kin_prep_t                  prep;
  logic                       lookup_req;
  logic         [GROUP_W-1:0] lookup_group;
  logic                       lookup_take;
  kin_ctx_t                   ctx;
  logic                       arm_valid;
  logic         [ENTRY_W-1:0] arm_entry;
  logic                       start_valid;
  logic         [  IDX_W-1:0] start_slot;
  kin_rep_job_t               start_job;
  logic                       start_take;
  logic                       end_valid;
  logic         [  IDX_W-1:0] end_slot;
  logic                       end_done;
  kin_served_t                served;
  logic                       job_valid;
  kin_job_t                   job;
  logic                       absorb;
  logic                       done_valid;
  logic         [ENTRY_W-1:0] done_entry;
  logic                       done_take;
  logic                       cancel_valid;
  logic                       cancel_group;
  logic         [ENTRY_W-1:0] cancel_entry;
  logic         [GROUP_W-1:0] query_group;
  logic                       query_match;

  always #1.0 clk = !clk;

  kin_rep_prep u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_prep_valid  (prep_valid),
      .i_prep        (prep),
      .o_lookup_req  (lookup_req),
      .o_lookup_group(lookup_group),
      .i_lookup_take (lookup_take),
      .i_ctx         (ctx),
      .i_arm_valid   (arm_valid),
      .i_arm_entry   (arm_entry),
      .o_start_valid (start_valid),
      .o_start_slot  (start_slot),
      .o_start_job   (start_job),
      .i_start_take  (start_take),
      .i_end_valid   (end_valid),
      .i_end_slot    (end_slot),
      .o_end_done    (end_done),
      .o_served      (served),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .o_absorb      (absorb),
      .o_done_valid  (done_valid),
      .o_done_entry  (done_entry),
      .i_done_take   (done_take),
      .i_cancel_valid(cancel_valid),
      .i_cancel_group(cancel_group),
      .i_cancel_entry(cancel_entry),
      .i_query_group (query_group),
      .o_query_match (query_match)
  );

  // Idle requests and unknown data. The busy query has no valid and is read
  // in every cycle, so it is held at group 0.
  initial begin
    prep_valid   = 1'b0;
    prep         = 'x;
    lookup_take  = 1'b0;
    ctx          = 'x;
    arm_valid    = 1'b0;
    arm_entry    = 'x;
    start_take   = 1'b0;
    end_valid    = 1'b0;
    end_slot     = 'x;
    job_valid    = 1'b0;
    job          = 'x;
    done_take    = 1'b0;
    cancel_valid = 1'b0;
    cancel_group = 1'bx;
    cancel_entry = 'x;
    query_group  = '0;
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
      check_value(cycle, "o_lookup_req", 64'(lookup_req), 1, '0);
      check_value(cycle, "o_start_valid", 64'(start_valid), 1, '0);
      check_value(cycle, "o_end_done", 64'(end_done), 1, '0);
      check_value(cycle, "o_served.valid", 64'(served.valid), PREP_DEPTH, '0);
      check_value(cycle, "o_absorb", 64'(absorb), 1, '0);
      check_value(cycle, "o_done_valid", 64'(done_valid), 1, '0);
      check_value(cycle, "o_query_match", 64'(query_match), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_rep_prep control outputs known after reset");
    end else begin
      $display("FAIL kin_rep_prep: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
