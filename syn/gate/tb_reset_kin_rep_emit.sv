// =============================================================================
// tb_reset_kin_rep_emit.sv : gate-level reset check of a replicator emit stage
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_rep_emit;
  import kin_pkg::*;
  import kin_egress_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            job_valid;
  kin_rep_job_t                    job;
  logic                            job_pop;
  logic            [NUM_BANKS-1:0] rbeat_valid;
  logic            [NUM_BANKS-1:0] rbeat_ready;
  kin_rread_beat_t [NUM_BANKS-1:0] rbeat;
  logic            [NUM_BANKS-1:0] rbeat_soon;
  logic                            emit_end;
  logic            [NUM_PORTS-1:0] push;
  logic            [NUM_PORTS-1:0] port_ready;
  kin_lane_beat_t                  beat;

  always #1.0 clk = !clk;

  kin_rep_emit u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_valid  (job_valid),
      .i_job        (job),
      .o_job_pop    (job_pop),
      .i_rbeat_valid(rbeat_valid),
      .o_rbeat_ready(rbeat_ready),
      .i_rbeat      (rbeat),
      .i_rbeat_soon (rbeat_soon),
      .o_end        (emit_end),
      .o_push       (push),
      .i_port_ready (port_ready),
      .o_beat       (beat)
  );

  // No job and no result beat, unknown job and beats, every port ready
  initial begin
    job_valid   = 1'b0;
    job         = 'x;
    rbeat_valid = '0;
    rbeat       = 'x;
    rbeat_soon  = '0;
    port_ready  = '1;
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
      check_value(cycle, "o_job_pop", 64'(job_pop), 1, '0);
      check_known(cycle, "o_rbeat_ready", 64'(rbeat_ready), NUM_BANKS);
      check_value(cycle, "o_end", 64'(emit_end), 1, '0);
      check_value(cycle, "o_push", 64'(push), NUM_PORTS, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_rep_emit control outputs known after reset");
    end else begin
      $display("FAIL kin_rep_emit: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
