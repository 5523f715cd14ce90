// =============================================================================
// kin_bank_credit.sv : one credit per cycle from the bank sources
// =============================================================================

module kin_bank_credit
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic             [CREDITS-1:0] i_valid,
    output logic             [CREDITS-1:0] o_ready,
    input  kin_credit_item_t [CREDITS-1:0] i_item,
    output kin_credit_t                    o_credit
);

  localparam int SOURCE_W = $clog2(CREDITS);
  localparam int SUM_W = BEATS_W + 2;

  logic                       winner_valid;
  logic        [ CREDITS-1:0] winner_grant;
  logic        [SOURCE_W-1:0] winner;
  logic        [ CREDITS-1:0] taken;
  logic        [   SUM_W-1:0] total;
  kin_credit_t                credit_r;
  kin_credit_t                credit_nxt;

  kin_rr_arb #(
      .N(CREDITS)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_valid),
      .i_take (winner_valid),
      .o_valid(winner_valid),
      .o_grant(winner_grant),
      .o_index(winner)
  );

  // Other sources of the same group ride along while the sum still fits
  always_comb begin
    taken = winner_grant;
    total = SUM_W'(i_item[winner].count);
    for (int source = 0; source < CREDITS; source++) begin
      if (winner_valid && i_valid[source] && !winner_grant[source] &&
          i_item[source].group == i_item[winner].group &&
          total + SUM_W'(i_item[source].count) < SUM_W'(1 << BEATS_W)) begin
        taken[source] = 1'b1;
        total         = total + SUM_W'(i_item[source].count);
      end
    end

    credit_nxt.valid = winner_valid;
    credit_nxt.group = i_item[winner].group;
    credit_nxt.count = BEATS_W'(total);
  end

  assign o_ready = winner_valid ? taken : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_nxt;
    end
  end

  assign o_credit = credit_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0);

  a_credit_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit.valid |-> o_credit.count != '0);
`endif

endmodule
