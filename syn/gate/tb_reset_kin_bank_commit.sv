// =============================================================================
// tb_reset_kin_bank_commit.sv : gate-level reset check of the packet commit
// =============================================================================

`timescale 1ns / 1ps

module tb_reset_kin_bank_commit;
  import kin_pkg::*;
  import kin_store_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 16;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          in_valid;
  logic                          in_ready;
  kin_commit_t                   commit;
  logic                          hreq_valid;
  kin_head_req_t                 hreq;
  logic                          hreq_clear;
  logic                          hrsp_valid;
  kin_head_t                     hrsp_word;
  logic                          dwrite_valid;
  logic             [SLOT_W-1:0] dwrite_slot;
  kin_desc_t                     dwrite;
  logic                          landed_valid;
  logic                          landed_ready;
  kin_landed_t                   landed;
  logic                          credit_valid;
  logic                          credit_ready;
  kin_credit_item_t              credit;

  always #1.0 clk = !clk;

  kin_bank_commit u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (in_valid),
      .o_ready       (in_ready),
      .i_commit      (commit),
      .o_hreq_valid  (hreq_valid),
      .o_hreq        (hreq),
      .i_hreq_clear  (hreq_clear),
      .i_hrsp_valid  (hrsp_valid),
      .i_hrsp_word   (hrsp_word),
      .o_dwrite_valid(dwrite_valid),
      .o_dwrite_slot (dwrite_slot),
      .o_dwrite      (dwrite),
      .o_landed_valid(landed_valid),
      .i_landed_ready(landed_ready),
      .o_landed      (landed),
      .o_credit_valid(credit_valid),
      .i_credit_ready(credit_ready),
      .o_credit      (credit)
  );

  // No closed packet and no head table answer, with the event and credit
  // paths ready. o_landed is read only with o_landed_valid.
  initial begin
    in_valid     = 1'b0;
    commit       = 'x;
    hreq_clear   = 1'b0;
    hrsp_valid   = 1'b0;
    hrsp_word    = 'x;
    landed_ready = 1'b1;
    credit_ready = 1'b1;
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
      check_known(cycle, "o_ready", 64'(in_ready), 1);
      check_value(cycle, "o_hreq_valid", 64'(hreq_valid), 1, '0);
      check_value(cycle, "o_dwrite_valid", 64'(dwrite_valid), 1, '0);
      check_value(cycle, "o_landed_valid", 64'(landed_valid), 1, '0);
      check_value(cycle, "o_credit_valid", 64'(credit_valid), 1, '0);
    end
    if (errors == 0) begin
      $display("PASS kin_bank_commit control outputs known after reset");
    end else begin
      $display("FAIL kin_bank_commit: %0d errors on%s", errors, bad_list());
      $fatal(1);
    end
    $finish;
  end

endmodule
