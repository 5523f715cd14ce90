// =============================================================================
// tb_reset_kin_egress_port.sv : gate-level reset check of an egress port
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_egress_port;
  import kin_pkg::*;
  import kin_egress_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic                                 enable;
  logic                                 link_ready;
  logic           [NUM_VCS-1:0]         push;
  logic           [NUM_VCS-1:0]         ready;
  kin_lane_beat_t [NUM_VCS-1:0]         beat;
  logic                                 tx_tvalid;
  logic                                 tx_tready;
  logic           [ BEAT_W-1:0]         tx_tdata;
  logic           [ KEEP_W-1:0]         tx_tkeep;
  logic                                 tx_tlast;
  kin_tuser_t                           tx_tuser;
  logic           [NUM_VCS-1:0]         tx_credit;
  logic           [NUM_VCS-1:0]         tx_packet;

  always #1.0 clk = !clk;

  kin_egress_port u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_link_ready(link_ready),
      .i_push      (push),
      .o_ready     (ready),
      .i_beat      (beat),
      .o_tx_tvalid (tx_tvalid),
      .i_tx_tready (tx_tready),
      .o_tx_tdata  (tx_tdata),
      .o_tx_tkeep  (tx_tkeep),
      .o_tx_tlast  (tx_tlast),
      .o_tx_tuser  (tx_tuser),
      .i_tx_credit (tx_credit),
      .o_tx_packet (tx_packet)
  );

  // Idle requests, unknown data, link up
  initial begin
    enable     = 1'b1;
    link_ready = 1'b1;
    push       = '0;
    beat       = 'x;
    tx_tready  = 1'b1;
    tx_credit  = '0;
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
      check_known("o_ready", 64'(ready), NUM_VCS);
      check_known("o_tx_tvalid", 64'(tx_tvalid), 1);
      check_known("o_tx_packet", 64'(tx_packet), NUM_VCS);
    end
    if (errors == 0 && tx_tvalid === 1'b0 && tx_packet === '0) begin
      $display("PASS kin_egress_port control outputs known after reset");
    end else begin
      $display("FAIL kin_egress_port: %0d unknown control outputs, tvalid %b packet %b", errors,
               tx_tvalid, tx_packet);
      $fatal(1);
    end
    $finish;
  end

endmodule
