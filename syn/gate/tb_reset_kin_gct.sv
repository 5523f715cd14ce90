// =============================================================================
// tb_reset_kin_gct.sv : gate-level reset check of the context table
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_gct;
  import kin_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;

  logic            [        1:0]              lookup_valid;
  logic            [        1:0][GROUP_W-1:0] lookup_group;
  kin_ctx_t        [        1:0]              lookup_ctx;
  logic                                       rep_valid;
  logic            [GROUP_W-1:0]              rep_group;
  kin_ctx_t                                   rep_ctx;
  logic                                       cmd_valid;
  logic                                       cmd_ready;
  kin_cmd_t                                   cmd;
  logic                                       cmd_done;
  kin_cmd_status_e                            cmd_status;
  kin_ctx_t                                   cmd_ctx;
  logic                                       grp_valid;
  logic                                       grp_ready;
  kin_grp_op_t                                grp_op;
  logic                                       grp_done;
  kin_cmd_status_e                            grp_status;
  logic                                       resv_valid;
  logic                                       resv_ready;
  kin_resv_t                                  resv;
  logic                                       resv_done;
  logic                                       resv_ok;

  always #1.0 clk = !clk;

  kin_gct u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lookup_valid(lookup_valid),
      .i_lookup_group(lookup_group),
      .o_lookup_ctx  (lookup_ctx),
      .i_rep_valid   (rep_valid),
      .i_rep_group   (rep_group),
      .o_rep_ctx     (rep_ctx),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .o_cmd_done    (cmd_done),
      .o_cmd_status  (cmd_status),
      .o_cmd_ctx     (cmd_ctx),
      .o_grp_valid   (grp_valid),
      .i_grp_ready   (grp_ready),
      .o_grp_op      (grp_op),
      .i_grp_done    (grp_done),
      .i_grp_status  (grp_status),
      .o_resv_valid  (resv_valid),
      .i_resv_ready  (resv_ready),
      .o_resv        (resv),
      .i_resv_done   (resv_done),
      .i_resv_ok     (resv_ok)
  );

  // Idle requests, unknown data
  initial begin
    lookup_valid = '0;
    lookup_group = 'x;
    rep_valid    = 1'b0;
    rep_group    = 'x;
    cmd_valid    = 1'b0;
    cmd          = 'x;
    grp_ready    = 1'b0;
    grp_done     = 1'b0;
    grp_status   = kin_cmd_status_e'('x);
    resv_ready   = 1'b0;
    resv_done    = 1'b0;
    resv_ok      = 1'bx;
  end

  int errors = 0;

  task automatic check_known(input string name, input logic [63:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        $display("ERROR cycle after reset: %s bit %0d unknown", name, bit_index);
        errors++;
        return;
      end
    end
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_known("o_cmd_ready", 64'(cmd_ready), 1);
      check_known("o_cmd_done", 64'(cmd_done), 1);
      check_known("o_cmd_status", 64'(cmd_status), $bits(cmd_status));
      check_known("o_grp_valid", 64'(grp_valid), 1);
      check_known("o_resv_valid", 64'(resv_valid), 1);
      check_known("o_resv.claim", 64'(resv.claim), 1);
    end
    if (errors == 0 && cmd_ready === 1'b1 && grp_valid === 1'b0 && resv_valid === 1'b0) begin
      $display("PASS kin_gct control outputs known after reset");
    end else begin
      $display("FAIL kin_gct: %0d unknown control outputs, cmd_ready %b", errors, cmd_ready);
      $fatal(1);
    end
    $finish;
  end

endmodule
