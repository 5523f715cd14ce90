// =============================================================================
// kin_slot_totals.sv : per-bank pool totals of the slot allocator
// =============================================================================

module kin_slot_totals
  import kin_pkg::*;
#(
    parameter int LANES       = 2,
    parameter int FAIR_PROD_W = ACCOUNT_W + FAIR_W + 1
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // stage 3 registers of the allocator
    input  kin_slot_delta_t [NUM_BANKS-1:0]                  i_ev_charged,
    input  kin_slot_delta_t [NUM_BANKS-1:0]                  i_base_unfilled,
    input  kin_slot_delta_t [NUM_BANKS-1:0]                  i_step_free,
    input  logic            [    LANES-1:0][  NUM_BANKS-1:0] i_lane_hot,
    input  logic            [    LANES-1:0][    BEATS_W-1:0] i_lane_beats,
    input  logic            [    LANES-1:0]                  i_lane_ok,
    input  kin_slot_delta_t                                  i_lane0_unfilled,
    input  kin_slot_delta_t                                  i_taken_unfilled,
    input  kin_slot_delta_t                                  i_refused_unfilled,
    // fairness
    input  logic            [   FAIR_W-1:0]                  i_fair_num,
    // totals
    output kin_slot_delta_t [NUM_BANKS-1:0]                  o_free,
    output logic            [NUM_BANKS-1:0][FAIR_PROD_W-1:0] o_fair_limit,
    output logic            [NUM_BANKS-1:0][  ACCOUNT_W-1:0] o_avail,
    output logic            [NUM_BANKS-1:0][  ACCOUNT_W-1:0] o_unfilled
);

  typedef kin_slot_delta_t delta_t;

  delta_t [NUM_BANKS-1:0] charged_r;
  delta_t [NUM_BANKS-1:0] unfilled_r;
  delta_t [NUM_BANKS-1:0] free_r;
  delta_t [NUM_BANKS-1:0] step_charged;
  delta_t [NUM_BANKS-1:0] step_unfilled;
  logic   [     FAIR_W:0] fair_share;

  // The charged and unfilled deltas are summed here from the allocator's
  // stage 3 registers, which keeps them off the fanout of the decisions. Every
  // input comes from a register, so no path of the decisions enters here.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      step_charged[bank]  = i_ev_charged[bank];
      step_unfilled[bank] = i_base_unfilled[bank];
      if (i_lane_ok[0] && i_lane_hot[0][bank]) begin
        step_charged[bank]  = step_charged[bank] + slot_delta_beats(i_lane_beats[0]);
        step_unfilled[bank] = step_unfilled[bank] + i_lane0_unfilled;
      end
      if (i_lane_ok[1] && i_lane_hot[1][bank]) begin
        step_charged[bank] = step_charged[bank] + slot_delta_beats(i_lane_beats[1]);
        step_unfilled[bank] = step_unfilled[bank] +
            (i_lane_ok[0] ? i_taken_unfilled : i_refused_unfilled);
      end
    end
  end

  assign fair_share = (i_fair_num == '0) ? (FAIR_W + 1)'(16) : {1'b0, i_fair_num};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        charged_r[bank]    <= '0;
        unfilled_r[bank]   <= '0;
        free_r[bank]       <= delta_t'(BANK_SLOTS);
        o_fair_limit[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        charged_r[bank]    <= charged_r[bank] + step_charged[bank];
        unfilled_r[bank]   <= unfilled_r[bank] + step_unfilled[bank];
        free_r[bank]       <= free_r[bank] + i_step_free[bank];
        o_fair_limit[bank] <= FAIR_PROD_W'(fair_share) * FAIR_PROD_W'(free_r[bank]);
      end
    end
  end

  assign o_free = free_r;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_avail[bank]    = ACCOUNT_W'(delta_t'(BANK_SLOTS) - charged_r[bank]);
      o_unfilled[bank] = unfilled_r[bank][ACCOUNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_charged_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        charged_r[bank] >= 0 && charged_r[bank] <= delta_t'(BANK_SLOTS));

    a_free_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[bank] + i_step_free[bank] >= 0);

    a_pool_consistent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        unfilled_r[bank] >= 0 && charged_r[bank] + unfilled_r[bank] <= delta_t'(BANK_SLOTS));
  end
`endif

endmodule
