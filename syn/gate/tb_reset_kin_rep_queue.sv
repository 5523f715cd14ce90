// =============================================================================
// tb_reset_kin_rep_queue.sv : gate-level reset check of the replicator job queue
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_rep_queue;
  import kin_pkg::*;
  import kin_egress_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   push_valid;
  logic                   push_ready;
  kin_job_t               push_job;
  logic                   push_cancelled;
  logic                   cancel_valid;
  logic                   cancel_group;
  logic     [ENTRY_W-1:0] cancel_entry;
  logic                   head_valid;
  logic                   head_cancelled;
  kin_job_t               head_job;
  logic                   pop;
  logic                   drop_valid;
  logic     [ENTRY_W-1:0] drop_entry;
  logic                   drop_take;

  always #1.0 clk = !clk;

  kin_rep_queue u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_push_valid    (push_valid),
      .o_push_ready    (push_ready),
      .i_push_job      (push_job),
      .i_push_cancelled(push_cancelled),
      .i_cancel_valid  (cancel_valid),
      .i_cancel_group  (cancel_group),
      .i_cancel_entry  (cancel_entry),
      .o_head_valid    (head_valid),
      .o_head_cancelled(head_cancelled),
      .o_head_job      (head_job),
      .i_pop           (pop),
      .o_drop_valid    (drop_valid),
      .o_drop_entry    (drop_entry),
      .i_drop_take     (drop_take)
  );

  // Idle requests, unknown jobs. o_head_cancelled describes the head job, so
  // it is read only with o_head_valid.
  initial begin
    push_valid     = 1'b0;
    push_job       = 'x;
    push_cancelled = 1'bx;
    cancel_valid   = 1'b0;
    cancel_group   = 1'bx;
    cancel_entry   = 'x;
    pop            = 1'b0;
    drop_take      = 1'b0;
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
      check_known(cycle, "o_push_ready", 64'(push_ready), 1);
      check_value(cycle, "o_head_valid", 64'(head_valid), 1, '0);
      check_value(cycle, "o_drop_valid", 64'(drop_valid), 1, '0);
    end

    // An empty queue takes a job
    check_value(CHECK_CYCLES, "o_push_ready", 64'(push_ready), 1, 64'(1));
    if (errors == 0) begin
      $display("PASS kin_rep_queue control outputs known after reset");
    end else begin
      $display("FAIL kin_rep_queue: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
