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
    // deltas of stage 2
    input  kin_slot_delta_t [NUM_BANKS-1:0]                  i_ev_charged,
    input  kin_slot_delta_t [NUM_BANKS-1:0]                  i_base_unfilled,
    input  kin_slot_delta_t [NUM_BANKS-1:0]                  i_step_free,
    input  logic            [    LANES-1:0][  NUM_BANKS-1:0] i_lane_hot,
    input  logic            [    LANES-1:0][    BEATS_W-1:0] i_lane_beats,
    input  logic            [    LANES-1:0]                  i_lane_ok,
    input  kin_slot_delta_t                                  i_lane0_unfilled,
    input  kin_slot_delta_t                                  i_lane1_taken_unfilled,
    input  kin_slot_delta_t                                  i_lane1_refused_unfilled,
    // fairness
    input  logic            [   FAIR_W-1:0]                  i_fair_num,
    // totals
    output kin_slot_delta_t [NUM_BANKS-1:0]                  o_free,
    output kin_slot_delta_t [NUM_BANKS-1:0]                  o_step_free,
    output logic            [NUM_BANKS-1:0][FAIR_PROD_W-1:0] o_fair_limit,
    output logic            [    LANES-1:0]                  o_charge_ok,
    output logic            [NUM_BANKS-1:0][  ACCOUNT_W-1:0] o_avail,
    output logic            [NUM_BANKS-1:0][  ACCOUNT_W-1:0] o_unfilled
);

  typedef kin_slot_delta_t delta_t;

  function automatic delta_t beats_d(input logic [BEATS_W-1:0] beats);
    return delta_t'({{($bits(delta_t) - BEATS_W) {1'b0}}, beats});
  endfunction

  delta_t [NUM_BANKS-1:0]                charged_r;
  delta_t [NUM_BANKS-1:0]                unfilled_r;
  delta_t [NUM_BANKS-1:0]                free_r;
  delta_t [NUM_BANKS-1:0]                step_free_r;
  logic   [     FAIR_W:0]                fair_share;

  // Stage 3 holds this cycle's deltas, and the totals take them a cycle later.
  // The charged and unfilled deltas are summed here from registered parts,
  // which keeps them off the fanout of the decisions. Every input ends in a
  // register, so no path of the allocator crosses into this module.
  delta_t [NUM_BANKS-1:0]                step_charged;
  delta_t [NUM_BANKS-1:0]                step_unfilled;

  logic   [    LANES-1:0]                lane_ok_r;
  logic   [    LANES-1:0][NUM_BANKS-1:0] charge_hot_r;
  logic   [    LANES-1:0][  BEATS_W-1:0] charge_beats_r;
  delta_t [NUM_BANKS-1:0]                ev_charged_r;
  delta_t [NUM_BANKS-1:0]                base_unfilled_r;
  delta_t                                lane0_unfilled_r;
  delta_t                                taken_unfilled_r;
  delta_t                                refused_unfilled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ok_r          <= '0;
      charge_hot_r       <= '0;
      charge_beats_r     <= '0;
      ev_charged_r       <= '0;
      base_unfilled_r    <= '0;
      lane0_unfilled_r   <= '0;
      taken_unfilled_r   <= '0;
      refused_unfilled_r <= '0;
    end else begin
      lane_ok_r          <= i_lane_ok;
      charge_hot_r       <= i_lane_hot;
      charge_beats_r     <= i_lane_beats;
      ev_charged_r       <= i_ev_charged;
      base_unfilled_r    <= i_base_unfilled;
      lane0_unfilled_r   <= i_lane0_unfilled;
      taken_unfilled_r   <= i_lane1_taken_unfilled;
      refused_unfilled_r <= i_lane1_refused_unfilled;
    end
  end

  // The answer leaves from a register, a cycle after the decision, because the
  // chunk control block has most of a cycle of logic behind it
  assign o_charge_ok = lane_ok_r;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      step_charged[bank]  = ev_charged_r[bank];
      step_unfilled[bank] = base_unfilled_r[bank];
      if (lane_ok_r[0] && charge_hot_r[0][bank]) begin
        step_charged[bank]  = step_charged[bank] + beats_d(charge_beats_r[0]);
        step_unfilled[bank] = step_unfilled[bank] + lane0_unfilled_r;
      end
      if (lane_ok_r[1] && charge_hot_r[1][bank]) begin
        step_charged[bank] = step_charged[bank] + beats_d(charge_beats_r[1]);
        step_unfilled[bank] = step_unfilled[bank] +
            (lane_ok_r[0] ? taken_unfilled_r : refused_unfilled_r);
      end
    end
  end

  assign fair_share = (i_fair_num == '0) ? (FAIR_W + 1)'(16) : {1'b0, i_fair_num};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_free_r <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        charged_r[bank]    <= '0;
        unfilled_r[bank]   <= '0;
        free_r[bank]       <= delta_t'(BANK_SLOTS);
        o_fair_limit[bank] <= '0;
      end
    end else begin
      step_free_r <= i_step_free;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        charged_r[bank]    <= charged_r[bank] + step_charged[bank];
        unfilled_r[bank]   <= unfilled_r[bank] + step_unfilled[bank];
        free_r[bank]       <= free_r[bank] + step_free_r[bank];
        o_fair_limit[bank] <= FAIR_PROD_W'(fair_share) * FAIR_PROD_W'(free_r[bank]);
      end
    end
  end

  assign o_free      = free_r;
  assign o_step_free = step_free_r;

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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[bank] + step_free_r[bank] >= 0);

    a_pool_consistent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        unfilled_r[bank] >= 0 && charged_r[bank] + unfilled_r[bank] <= delta_t'(BANK_SLOTS));
  end
`endif

endmodule
