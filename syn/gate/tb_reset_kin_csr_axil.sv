// =============================================================================
// tb_reset_kin_csr_axil.sv : gate-level reset check of the AXI4-Lite slave
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_csr_axil;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        wr_en;
  logic [15:0] wr_addr;
  logic [31:0] wr_data;
  logic [ 3:0] wr_strb;
  logic [ 1:0] wr_resp;
  logic        rd_en;
  logic [15:0] rd_addr;
  logic [31:0] rd_data;
  logic [ 1:0] rd_resp;

  always #1.0 clk = !clk;

  kin_csr_axil u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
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
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_wr_en       (wr_en),
      .o_wr_addr     (wr_addr),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_resp     (wr_resp),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .i_rd_data     (rd_data),
      .i_rd_resp     (rd_resp)
  );

  // Idle master that takes responses, unknown addresses and data
  initial begin
    awvalid = 1'b0;
    awaddr  = 'x;
    wvalid  = 1'b0;
    wdata   = 'x;
    wstrb   = 'x;
    bready  = 1'b1;
    arvalid = 1'b0;
    araddr  = 'x;
    rready  = 1'b1;
    wr_resp = 'x;
    rd_data = 'x;
    rd_resp = 'x;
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
      check_known(cycle, "o_axil_awready", 64'(awready), 1);
      check_known(cycle, "o_axil_wready", 64'(wready), 1);
      check_known(cycle, "o_axil_arready", 64'(arready), 1);
      check_value(cycle, "o_axil_bvalid", 64'(bvalid), 1, '0);
      check_value(cycle, "o_axil_rvalid", 64'(rvalid), 1, '0);
      check_value(cycle, "o_wr_en", 64'(wr_en), 1, '0);
      check_value(cycle, "o_rd_en", 64'(rd_en), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_csr_axil control outputs known after reset");
    end else begin
      $display("FAIL kin_csr_axil: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
