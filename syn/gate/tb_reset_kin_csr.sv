// =============================================================================
// tb_reset_kin_csr.sv : gate-level reset check of the register block
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_csr;
  import kin_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                                clk = 1'b0;
  logic                                                rst_n = 1'b0;
  logic                                                awvalid;
  logic                                                awready;
  logic            [              15:0]                awaddr;
  logic            [               2:0]                awprot;
  logic                                                wvalid;
  logic                                                wready;
  logic            [              31:0]                wdata;
  logic            [               3:0]                wstrb;
  logic                                                bvalid;
  logic                                                bready;
  logic            [               1:0]                bresp;
  logic                                                arvalid;
  logic                                                arready;
  logic            [              15:0]                araddr;
  logic            [               2:0]                arprot;
  logic                                                rvalid;
  logic                                                rready;
  logic            [              31:0]                rdata;
  logic            [               1:0]                rresp;
  logic                                                irq;
  logic                                                enable;
  logic            [        FAIR_W-1:0]                fair_num;
  logic            [  CLAIM_TIME_W-1:0]                claim_time;
  logic            [RESEND_DELAY_W-1:0]                resend_delay;
  logic            [     NUM_PORTS-1:0]                link_ready;
  logic                                                cmd_valid;
  logic                                                cmd_ready;
  kin_cmd_t                                            cmd;
  logic                                                cmd_done;
  kin_cmd_status_e                                     cmd_status;
  kin_ctx_t                                            cmd_ctx;
  logic            [     NUM_BANKS-1:0][ACCOUNT_W-1:0] avail;
  logic            [     NUM_BANKS-1:0][ACCOUNT_W-1:0] unfilled;
  logic            [     NUM_BANKS-1:0][ACCOUNT_W-1:0] free_count;
  kin_drop_event_t                                     idle_drop;
  kin_drop_event_t [     NUM_PORTS-1:0][          1:0] port_drop;
  kin_drop_event_t [               1:0]                adm_event;
  kin_error_t                                          idle_error;
  kin_error_t      [               1:0]                error_in;
  logic                                                result_final;
  logic                                                timeout;
  logic            [     NUM_PORTS-1:0][  NUM_VCS-1:0] tx_packet;

  always #1.0 clk = !clk;

  kin_csr u_dut (
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_awprot (awprot),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .i_axil_arprot (arprot),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq),
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_enable      (enable),
      .o_fair_num    (fair_num),
      .o_claim_time  (claim_time),
      .o_resend_delay(resend_delay),
      .i_link_ready  (link_ready),
      .o_cmd_valid   (cmd_valid),
      .i_cmd_ready   (cmd_ready),
      .o_cmd         (cmd),
      .i_cmd_done    (cmd_done),
      .i_cmd_status  (cmd_status),
      .i_cmd_ctx     (cmd_ctx),
      .i_avail       (avail),
      .i_unfilled    (unfilled),
      .i_free_count  (free_count),
      .i_port_drop   (port_drop),
      .i_adm_event   (adm_event),
      .i_error       (error_in),
      .i_result_final(result_final),
      .i_timeout     (timeout),
      .i_tx_packet   (tx_packet)
  );

  // Idle bus master that takes responses, no events, links down, the context
  // table ready, unknown addresses, data and status words
  initial begin
    awvalid          = 1'b0;
    awaddr           = 'x;
    awprot           = 'x;
    wvalid           = 1'b0;
    wdata            = 'x;
    wstrb            = 'x;
    bready           = 1'b1;
    arvalid          = 1'b0;
    araddr           = 'x;
    arprot           = 'x;
    rready           = 1'b1;
    link_ready       = '0;
    cmd_ready        = 1'b1;
    cmd_done         = 1'b0;
    cmd_status       = kin_cmd_status_e'('x);
    cmd_ctx          = 'x;
    avail            = 'x;
    unfilled         = 'x;
    free_count       = 'x;
    idle_drop        = 'x;
    idle_drop.valid  = 1'b0;
    port_drop        = {(NUM_PORTS * 2) {idle_drop}};
    adm_event        = {2{idle_drop}};
    idle_error       = 'x;
    idle_error.valid = 1'b0;
    error_in         = {2{idle_error}};
    result_final     = 1'b0;
    timeout          = 1'b0;
    tx_packet        = '0;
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

  // The control outputs are checked against the reset values of CTRL,
  // CLAIM_TIME and RESEND_DELAY
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle, "o_axil_awready", 64'(awready), 1);
      check_known(cycle, "o_axil_wready", 64'(wready), 1);
      check_known(cycle, "o_axil_arready", 64'(arready), 1);
      check_value(cycle, "o_axil_bvalid", 64'(bvalid), 1, '0);
      check_value(cycle, "o_axil_rvalid", 64'(rvalid), 1, '0);
      check_value(cycle, "o_irq", 64'(irq), 1, '0);
      check_value(cycle, "o_enable", 64'(enable), 1, '0);
      check_value(cycle, "o_fair_num", 64'(fair_num), FAIR_W, 64'(8));
      check_value(cycle, "o_claim_time", 64'(claim_time), CLAIM_TIME_W, 64'(64));
      check_value(cycle, "o_resend_delay", 64'(resend_delay), RESEND_DELAY_W, 64'(16));
      check_value(cycle, "o_cmd_valid", 64'(cmd_valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_csr control outputs known after reset");
    end else begin
      $display("FAIL kin_csr: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
