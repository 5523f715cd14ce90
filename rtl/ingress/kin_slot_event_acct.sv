// =============================================================================
// kin_slot_event_acct.sv : account of a bank event, one per lane outcome
// =============================================================================

module kin_slot_event_acct
  import kin_pkg::*;
#(
    parameter int LANES    = 2,
    parameter int PACK     = 4,
    parameter int COUNTERS = 3,
    parameter int RESV_W   = 32,
    parameter int VARIANTS = 4
) (
    input  logic                                               i_clk,
    // event in stage 1
    input  logic            [ GROUP_W-1:0]                     i_group,
    input  logic            [ BEATS_W-1:0]                     i_count,
    input  logic            [COUNTERS-1:0][PACK*ACCOUNT_W-1:0] i_rows,
    input  logic            [  RESV_W-1:0]                     i_reserve,
    // credit in stage 2
    input  logic                                               i_credit_valid,
    input  logic            [ GROUP_W-1:0]                     i_credit_group,
    input  logic            [ BEATS_W-1:0]                     i_credit_count,
    // reservation write of this cycle
    input  logic                                               i_resv_we,
    input  logic            [ GROUP_W-1:0]                     i_resv_waddr,
    input  logic            [  RESV_W-1:0]                     i_resv_wdata,
    // lane charges in stage 2, to this bank
    input  logic            [   LANES-1:0]                     i_lane_hot,
    input  logic            [   LANES-1:0][       GROUP_W-1:0] i_lane_group,
    input  logic            [   LANES-1:0][       BEATS_W-1:0] i_lane_beats,
    // account less the reservation before and after the event, and zero
    output kin_slot_delta_t [VARIANTS-1:0]                     o_below,
    output kin_slot_delta_t [VARIANTS-1:0]                     o_above,
    output logic            [VARIANTS-1:0]                     o_zero
);

  localparam int PACK_W = $clog2(PACK);

  localparam int C0 = 0;
  localparam int C1 = 1;
  localparam int DC = 2;

  typedef kin_slot_delta_t delta_t;

  function automatic logic [ACCOUNT_W-1:0] field(input logic [PACK*ACCOUNT_W-1:0] row,
                                                 input logic [PACK_W-1:0] slot);
    return row[slot*ACCOUNT_W+:ACCOUNT_W];
  endfunction

  // The writes of this cycle to the event's row are folded in here instead of
  // being forwarded in stage 2. The credit and reservation writes are known
  // from registers, and the lane charges are added for each outcome of their
  // decisions, selected in stage 2.
  delta_t [VARIANTS-1:0] below_nxt;
  delta_t [VARIANTS-1:0] above_nxt;
  logic   [VARIANTS-1:0] zero_nxt;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // The reservation word is padded to the macro width, and only its low bits hold r
    logic   [   RESV_W-1:0]                reserve_word;
    // verilator lint_on UNUSEDSIGNAL
    logic   [   PACK_W-1:0]                slot;
    logic   [ACCOUNT_W-1:0]                credit;
    logic   [    LANES-1:0][ACCOUNT_W-1:0] writes;
    logic   [ACCOUNT_W-1:0]                rows;
    delta_t                                below_offset;
    delta_t                                above_offset;
    slot   = i_group[PACK_W-1:0];
    credit = '0;
    if (i_credit_valid && i_credit_group == i_group) begin
      credit = ACCOUNT_W'(i_credit_count);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      writes[lane] = '0;
      if (i_lane_hot[lane] && i_lane_group[lane] == i_group) begin
        writes[lane] = ACCOUNT_W'(i_lane_beats[lane]);
      end
    end
    reserve_word = i_reserve;
    if (i_resv_we && i_resv_waddr == i_group) begin
      reserve_word = i_resv_wdata;
    end
    below_offset = -slot_delta(reserve_word[ACCOUNT_W-1:0]);
    above_offset = below_offset - slot_delta_beats(i_count);
    rows = field(i_rows[C0], slot) + field(i_rows[C1], slot) - field(i_rows[DC], slot);
    for (int variant = 0; variant < VARIANTS; variant++) begin
      logic [ACCOUNT_W-1:0] adjust;
      logic [ACCOUNT_W-1:0] account;
      adjust = (variant[0] ? writes[0] : '0) + (variant[1] ? writes[1] : '0) - credit;
      account = rows + adjust;
      below_nxt[variant] = slot_delta(account) + below_offset;
      above_nxt[variant] = slot_delta(account) + above_offset;
      zero_nxt[variant] = (account == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    o_below <= below_nxt;
    o_above <= above_nxt;
    o_zero  <= zero_nxt;
  end

endmodule
