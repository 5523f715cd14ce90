// =============================================================================
// kin_slot_alloc.sv : per-bank slot accounts, reservations and fairness
// =============================================================================

module kin_slot_alloc
  import kin_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic        [          1:0]                i_charge_valid,
    input  logic        [          1:0][   BANK_W-1:0] i_charge_bank,
    input  logic        [          1:0][  GROUP_W-1:0] i_charge_group,
    input  logic        [          1:0][  BEATS_W-1:0] i_charge_beats,
    input  logic        [          1:0][ACCOUNT_W-1:0] i_charge_reserve,
    output logic        [          1:0]                o_charge_ok,
    // slots returned by the banks
    input  kin_credit_t [NUM_BANKS-1:0]                i_credit,
    // reservations
    input  logic                                       i_resv_valid,
    output logic                                       o_resv_ready,
    input  kin_resv_t                                  i_resv,
    output logic                                       o_resv_done,
    output logic                                       o_resv_ok,
    // account check
    input  logic                                       i_acct_valid,
    input  logic        [  GROUP_W-1:0]                i_acct_group,
    output logic                                       o_acct_done,
    output logic                                       o_acct_zero,
    // fairness
    input  logic        [   FAIR_W-1:0]                i_fair_num,
    // pool status per bank
    output logic        [NUM_BANKS-1:0][ACCOUNT_W-1:0] o_avail,
    output logic        [NUM_BANKS-1:0][ACCOUNT_W-1:0] o_unfilled
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Accounts are held modulo 2^ACCOUNT_W as three counters, one per writer:
  // lane 0 charges, lane 1 charges and bank credits. The account of a group is
  // C0 + C1 - D. Four groups share a RAM row so the arrays map onto macros.
  localparam int LANES = 2;
  localparam int PACK = 4;
  localparam int PACK_W = $clog2(PACK);
  localparam int ACCT_ROWS = NUM_GROUPS / PACK;
  localparam int ROW_ADDR_W = $clog2(ACCT_ROWS);
  localparam int ROW_W = PACK * ACCOUNT_W;
  localparam int RESV_W = 32;
  localparam int COUNTERS = 3;
  localparam int COPIES = 3;
  localparam int CREDIT_COPY = 2;
  localparam int DELTA_W = ACCOUNT_W + 2;
  localparam int FAIR_PROD_W = ACCOUNT_W + FAIR_W + 1;

  localparam int C0 = 0;
  localparam int C1 = 1;
  localparam int DC = 2;

  typedef logic [ROW_W-1:0] row_t;
  typedef kin_slot_delta_t delta_t;

  function automatic logic [ACCOUNT_W-1:0] field(input row_t row, input logic [PACK_W-1:0] slot);
    return row[slot*ACCOUNT_W+:ACCOUNT_W];
  endfunction

  function automatic row_t replace(input row_t row, input logic [PACK_W-1:0] slot,
                                   input logic [ACCOUNT_W-1:0] value);
    row_t result;
    result = row;
    result[slot*ACCOUNT_W+:ACCOUNT_W] = value;
    return result;
  endfunction

  function automatic delta_t max_d(input delta_t left, input delta_t right);
    return (left > right) ? left : right;
  endfunction

  // ---------------------------------------------------------------------------
  // Lane decision
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic   ok;
    delta_t inc;
    delta_t unfilled;
  } decision_t;

  // Within the reservation a charge always fits. Above it, the shared slots it
  // takes must be free and the group's shared use after the charge must stay
  // within the fairness share of the shared slots still free. The decision
  // takes the account less the reservation before (below) and after (excess)
  // the charge, so the shared slots taken and the reservation filled follow
  // from their signs without a comparator.
  function automatic decision_t decide(input delta_t below, input delta_t excess,
                                       input delta_t beats, input delta_t shared_free,
                                       input logic [FAIR_PROD_W-1:0] fair_limit);
    decision_t                   result;
    logic                        below_neg;
    logic                        excess_neg;
    logic      [FAIR_PROD_W+1:0] scaled;
    below_neg = below[DELTA_W-1];
    excess_neg = excess[DELTA_W-1];
    scaled = (FAIR_PROD_W + 2)'(excess) << 4;
    result.inc = !below_neg ? beats : !excess_neg ? excess : '0;
    result.unfilled = !below_neg ? '0 : !excess_neg ? below : -beats;
    result.ok       = excess_neg || (excess == '0) ||
        ((result.inc <= shared_free) && (scaled <= (FAIR_PROD_W + 2)'(fair_limit)));
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Events and maintenance
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EVENT_CREDIT  = 2'd0,
    EVENT_RELEASE = 2'd1,
    EVENT_CHECK   = 2'd2
  } event_e;

  logic                                                                sweep_r;
  logic [NUM_BANKS-1:0]                                                maint_inject;
  logic                                                                maint_check_r;
  logic [  GROUP_W-1:0]                                                maint_group_r;
  logic [ACCOUNT_W-1:0]                                                maint_amount_r;
  logic [NUM_BANKS-1:0]                                                maint_banks_r;
  logic                                                                claim_go;
  logic                                                                claim_ok;
  logic [NUM_BANKS-1:0]                                                release_valid;
  logic [NUM_BANKS-1:0]                                                credit_valid;
  logic [NUM_BANKS-1:0]                                                bank_done;
  logic [NUM_BANKS-1:0]                                                bank_zero;

  // The counter RAMs hold four groups per row, so the sweep's top bits go unused
  // verilator lint_off UNUSEDSIGNAL
  logic [  GROUP_W-1:0]                                                sweep_addr_r;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Account RAMs: three counters, each with a lane 0, lane 1 and credit copy
  // ---------------------------------------------------------------------------
  logic [ COUNTERS-1:0][NUM_BANKS-1:0][    COPIES-1:0]                 ram_re;
  logic [ COUNTERS-1:0][NUM_BANKS-1:0][    COPIES-1:0][ROW_ADDR_W-1:0] ram_raddr;
  row_t [ COUNTERS-1:0][NUM_BANKS-1:0][    COPIES-1:0]                 ram_rdata;
  logic [ COUNTERS-1:0][NUM_BANKS-1:0]                                 ram_we;
  logic [ COUNTERS-1:0][NUM_BANKS-1:0][ROW_ADDR_W-1:0]                 ram_waddr;
  row_t [ COUNTERS-1:0][NUM_BANKS-1:0]                                 ram_wdata;

  // Write of the previous cycle, forwarded to reads that could not see it
  logic [ COUNTERS-1:0][NUM_BANKS-1:0]                                 hist_we_r;
  logic [ COUNTERS-1:0][NUM_BANKS-1:0][ROW_ADDR_W-1:0]                 hist_addr_r;
  row_t [ COUNTERS-1:0][NUM_BANKS-1:0]                                 hist_data_r;

  kin_slot_ram #(
      .COUNTERS(COUNTERS),
      .BANKS   (NUM_BANKS),
      .COPIES  (COPIES),
      .ROWS    (ACCT_ROWS),
      .WIDTH   (ROW_W)
  ) u_counters (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_re       (ram_re),
      .i_raddr    (ram_raddr),
      .o_rdata    (ram_rdata),
      .i_we       (ram_we),
      .i_waddr    (ram_waddr),
      .i_wdata    (ram_wdata),
      .o_last_we  (hist_we_r),
      .o_last_addr(hist_addr_r),
      .o_last_data(hist_data_r)
  );

  // Reservation per bank and group, the group's r in the banks it uses
  logic   [NUM_BANKS-1:0][   RESV_W-1:0] resv_rdata;
  logic   [NUM_BANKS-1:0]                resv_we;
  logic   [NUM_BANKS-1:0][  GROUP_W-1:0] resv_waddr;
  logic   [NUM_BANKS-1:0][   RESV_W-1:0] resv_wdata;
  logic   [NUM_BANKS-1:0]                resv_hist_we_r;
  logic   [NUM_BANKS-1:0][  GROUP_W-1:0] resv_hist_addr_r;
  logic   [NUM_BANKS-1:0][   RESV_W-1:0] resv_hist_data_r;

  // ---------------------------------------------------------------------------
  // Credit pipelines, one per bank
  // ---------------------------------------------------------------------------
  logic   [NUM_BANKS-1:0]                ev0_valid;
  event_e                                ev0_type         [NUM_BANKS];
  logic   [NUM_BANKS-1:0][  GROUP_W-1:0] ev0_group;
  logic   [NUM_BANKS-1:0][  BEATS_W-1:0] ev0_count;

  logic   [NUM_BANKS-1:0]                ev1_valid_r;
  event_e                                ev1_type_r       [NUM_BANKS];
  logic   [NUM_BANKS-1:0][  GROUP_W-1:0] ev1_group_r;
  logic   [NUM_BANKS-1:0][  BEATS_W-1:0] ev1_count_r;
  row_t   [NUM_BANKS-1:0][ COUNTERS-1:0] ev2_row_nxt;
  logic   [NUM_BANKS-1:0][   RESV_W-1:0] ev2_resv_nxt;

  logic   [NUM_BANKS-1:0]                ev2_valid_r;
  event_e                                ev2_type_r       [NUM_BANKS];
  logic   [NUM_BANKS-1:0][  GROUP_W-1:0] ev2_group_r;
  logic   [NUM_BANKS-1:0][  BEATS_W-1:0] ev2_count_r;
  row_t   [NUM_BANKS-1:0][ COUNTERS-1:0] ev2_row_r;
  logic   [NUM_BANKS-1:0][   RESV_W-1:0] ev2_resv_r;

  row_t   [NUM_BANKS-1:0][ COUNTERS-1:0] ev_row;
  logic   [NUM_BANKS-1:0][ACCOUNT_W-1:0] ev_account;
  logic   [NUM_BANKS-1:0][ACCOUNT_W-1:0] ev_reserve;
  delta_t [NUM_BANKS-1:0]                ev_unfilled;
  delta_t [NUM_BANKS-1:0]                ev_free;
  delta_t [NUM_BANKS-1:0]                ev_charged;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ev0_valid[bank] = i_credit[bank].valid || maint_inject[bank];
      ev0_type[bank]  = i_credit[bank].valid ? EVENT_CREDIT :
          maint_check_r ? EVENT_CHECK : EVENT_RELEASE;
      ev0_group[bank] = i_credit[bank].valid ? i_credit[bank].group : maint_group_r;
      ev0_count[bank] = i_credit[bank].valid ? i_credit[bank].count : '0;
    end
  end

  // Stage 1: read data, forwarded from the write of the read cycle
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        ev2_row_nxt[bank][counter] = ram_rdata[counter][bank][CREDIT_COPY];
        if (hist_we_r[counter][bank] &&
            hist_addr_r[counter][bank] == ev1_group_r[bank][GROUP_W-1:PACK_W]) begin
          ev2_row_nxt[bank][counter] = hist_data_r[counter][bank];
        end
      end
      ev2_resv_nxt[bank] = resv_rdata[bank];
      if (resv_hist_we_r[bank] && resv_hist_addr_r[bank] == ev1_group_r[bank]) begin
        ev2_resv_nxt[bank] = resv_hist_data_r[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev1_valid_r <= '0;
      ev2_valid_r <= '0;
    end else begin
      ev1_valid_r <= ev0_valid;
      ev2_valid_r <= ev1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ev1_type_r[bank] <= ev0_type[bank];
      ev2_type_r[bank] <= ev1_type_r[bank];
    end
    ev1_group_r <= ev0_group;
    ev1_count_r <= ev0_count;
    ev2_group_r <= ev1_group_r;
    ev2_count_r <= ev1_count_r;
    ev2_row_r   <= ev2_row_nxt;
    ev2_resv_r  <= ev2_resv_nxt;
  end

  // Stage 2 rows. The DC row feeds the credit write, and the account from the
  // rows is the reference that the stage 1 variants are checked against.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      // verilator lint_off UNUSEDSIGNAL
      // The reservation word is padded to the macro width, and only its low bits hold r
      logic [RESV_W-1:0] reserve_word;
      // verilator lint_on UNUSEDSIGNAL
      for (int counter = 0; counter < COUNTERS; counter++) begin
        ev_row[bank][counter] = ev2_row_r[bank][counter];
        if (hist_we_r[counter][bank] &&
            hist_addr_r[counter][bank] == ev2_group_r[bank][GROUP_W-1:PACK_W]) begin
          ev_row[bank][counter] = hist_data_r[counter][bank];
        end
      end
      reserve_word = ev2_resv_r[bank];
      if (resv_hist_we_r[bank] && resv_hist_addr_r[bank] == ev2_group_r[bank]) begin
        reserve_word = resv_hist_data_r[bank];
      end
      ev_reserve[bank] = reserve_word[ACCOUNT_W-1:0];
      ev_account[bank] = field(ev_row[bank][C0], ev2_group_r[bank][PACK_W-1:0]) +
          field(ev_row[bank][C1], ev2_group_r[bank][PACK_W-1:0]) -
          field(ev_row[bank][DC], ev2_group_r[bank][PACK_W-1:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Charge lanes
  // ---------------------------------------------------------------------------
  logic      [    LANES-1:0]                  ch1_valid_r;
  logic      [    LANES-1:0][     BANK_W-1:0] ch1_bank_r;
  logic      [    LANES-1:0][    GROUP_W-1:0] ch1_group_r;
  logic      [    LANES-1:0][    BEATS_W-1:0] ch1_beats_r;
  logic      [    LANES-1:0][  ACCOUNT_W-1:0] ch1_reserve_r;
  row_t      [    LANES-1:0][   COUNTERS-1:0] ch2_row_nxt;

  logic      [    LANES-1:0]                  ch2_valid_r;
  logic      [    LANES-1:0][     BANK_W-1:0] ch2_bank_r;
  logic      [    LANES-1:0][    GROUP_W-1:0] ch2_group_r;
  logic      [    LANES-1:0][    BEATS_W-1:0] ch2_beats_r;
  logic      [    LANES-1:0][  ACCOUNT_W-1:0] ch2_reserve_r;
  row_t      [    LANES-1:0][   COUNTERS-1:0] ch2_row_r;

  row_t      [    LANES-1:0][   COUNTERS-1:0] ch_row;
  logic      [    LANES-1:0][  ACCOUNT_W-1:0] ch_field            [COUNTERS];
  logic      [    LANES-1:0]                  credit_same;
  logic      [    LANES-1:0][  ACCOUNT_W-1:0] lane_account;
  logic                                       lane_same_group;
  logic                                       lane_same_bank;
  decision_t                                  lane0;
  decision_t                                  lane1_after_taken;
  decision_t                                  lane1_after_refused;
  logic      [    LANES-1:0]                  lane_ok;

  // Per-bank totals: free shared slots and the fairness limit
  delta_t    [NUM_BANKS-1:0]                  free_r;
  delta_t    [NUM_BANKS-1:0]                  step_free_r;
  delta_t    [NUM_BANKS-1:0]                  free_now;
  logic      [NUM_BANKS-1:0][FAIR_PROD_W-1:0] fair_limit_r;

  // Account variants, one per outcome of the two decisions still being written
  localparam int VARIANTS = 4;

  typedef delta_t [VARIANTS-1:0] variants_t;

  variants_t [LANES-1:0]                below_nxt;
  variants_t [LANES-1:0]                above_nxt;
  variants_t                            taken_below_nxt;
  variants_t                            taken_above_nxt;
  variants_t [LANES-1:0]                below_r;
  variants_t [LANES-1:0]                above_r;
  variants_t                            taken_below_r;
  variants_t                            taken_above_r;
  logic      [LANES-1:0][NUM_BANKS-1:0] ch2_bank_hot_r;
  logic                                 same_group_nxt;
  logic                                 same_group_r;
  delta_t    [LANES-1:0]                lane_below;
  delta_t    [LANES-1:0]                lane_above;
  delta_t                               taken_below;
  delta_t                               taken_above;

  // Stage 1 reads of the lane copies
  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          ram_re[counter][bank][lane]    = i_charge_valid[lane] && (i_charge_bank[lane] == BANK_W'(bank));
          ram_raddr[counter][bank][lane] = i_charge_group[lane][GROUP_W-1:PACK_W];
        end
        ram_re[counter][bank][CREDIT_COPY]    = ev0_valid[bank];
        ram_raddr[counter][bank][CREDIT_COPY] = ev0_group[bank][GROUP_W-1:PACK_W];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        ch2_row_nxt[lane][counter] = ram_rdata[counter][ch1_bank_r[lane]][lane];
        if (hist_we_r[counter][ch1_bank_r[lane]] &&
            hist_addr_r[counter][ch1_bank_r[lane]] == ch1_group_r[lane][GROUP_W-1:PACK_W]) begin
          ch2_row_nxt[lane][counter] = hist_data_r[counter][ch1_bank_r[lane]];
        end
      end
    end
  end

  // Stage 1 account. The credits written in this cycle and the next are taken
  // here, because both are known a cycle ahead. The two lane decisions of this
  // cycle arrive too late, so the account is registered for each of their four
  // outcomes and stage 2 selects one with the registered decisions.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic   [   BANK_W-1:0]                bank;
      logic   [ACCOUNT_W-1:0]                credits;
      logic   [    LANES-1:0][ACCOUNT_W-1:0] writes;
      logic   [ VARIANTS-1:0][ACCOUNT_W-1:0] adjust;
      logic   [ VARIANTS-1:0][ACCOUNT_W-1:0] adjust_taken;
      delta_t                                below_offset;
      delta_t                                above_offset;
      bank    = ch1_bank_r[lane];
      credits = '0;
      if (ev2_valid_r[bank] && ev2_type_r[bank] == EVENT_CREDIT &&
          ev2_group_r[bank] == ch1_group_r[lane]) begin
        credits = ACCOUNT_W'(ev2_count_r[bank]);
      end
      if (ev1_valid_r[bank] && ev1_type_r[bank] == EVENT_CREDIT &&
          ev1_group_r[bank] == ch1_group_r[lane]) begin
        credits = credits + ACCOUNT_W'(ev1_count_r[bank]);
      end
      for (int writer = 0; writer < LANES; writer++) begin
        writes[writer] = '0;
        if (ch2_valid_r[writer] && ch2_bank_r[writer] == bank &&
            ch2_group_r[writer] == ch1_group_r[lane]) begin
          writes[writer] = ACCOUNT_W'(ch2_beats_r[writer]);
        end
      end
      // Register-only terms first, so the RAM data meets one modular sum and
      // one offset
      below_offset = -slot_delta(ch1_reserve_r[lane]);
      above_offset = slot_delta_beats(ch1_beats_r[lane]) - slot_delta(ch1_reserve_r[lane]);
      for (int variant = 0; variant < VARIANTS; variant++) begin
        logic [ACCOUNT_W-1:0] account;
        logic [ACCOUNT_W-1:0] taken;
        adjust[variant] = (variant[0] ? writes[0] : '0) + (variant[1] ? writes[1] : '0) - credits;
        adjust_taken[variant] = adjust[variant] +
            (same_group_nxt ? ACCOUNT_W'(ch1_beats_r[0]) : '0);
        account = field(ch2_row_nxt[lane][C0], ch1_group_r[lane][PACK_W-1:0]) +
            field(ch2_row_nxt[lane][C1], ch1_group_r[lane][PACK_W-1:0]) -
            field(ch2_row_nxt[lane][DC], ch1_group_r[lane][PACK_W-1:0]) + adjust[variant];
        below_nxt[lane][variant] = slot_delta(account) + below_offset;
        above_nxt[lane][variant] = slot_delta(account) + above_offset;
        if (lane == 1) begin
          taken = field(ch2_row_nxt[lane][C0], ch1_group_r[lane][PACK_W-1:0]) +
              field(ch2_row_nxt[lane][C1], ch1_group_r[lane][PACK_W-1:0]) -
              field(ch2_row_nxt[lane][DC], ch1_group_r[lane][PACK_W-1:0]) + adjust_taken[variant];
          taken_below_nxt[variant] = slot_delta(taken) + below_offset;
          taken_above_nxt[variant] = slot_delta(taken) + above_offset;
        end
      end
    end
  end

  // Stage 1 credit account, registered for each outcome of the lane decisions
  variants_t [NUM_BANKS-1:0]               ev_below_r;
  variants_t [NUM_BANKS-1:0]               ev_above_r;
  logic      [NUM_BANKS-1:0][VARIANTS-1:0] ev_zero_r;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_event_acct
    logic             event_credit;
    logic [LANES-1:0] lane_hot;

    assign event_credit = ev2_valid_r[bank] && (ev2_type_r[bank] == EVENT_CREDIT);

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign lane_hot[lane] = ch2_bank_hot_r[lane][bank];
    end

    kin_slot_event_acct #(
        .LANES   (LANES),
        .PACK    (PACK),
        .COUNTERS(COUNTERS),
        .RESV_W  (RESV_W),
        .VARIANTS(VARIANTS)
    ) u_acct (
        .i_clk         (i_clk),
        .i_group       (ev1_group_r[bank]),
        .i_count       (ev1_count_r[bank]),
        .i_rows        (ev2_row_nxt[bank]),
        .i_reserve     (ev2_resv_nxt[bank]),
        .i_credit_valid(event_credit),
        .i_credit_group(ev2_group_r[bank]),
        .i_credit_count(ev2_count_r[bank]),
        .i_resv_we     (resv_we[bank]),
        .i_resv_waddr  (resv_waddr[bank]),
        .i_resv_wdata  (resv_wdata[bank]),
        .i_lane_hot    (lane_hot),
        .i_lane_group  (ch2_group_r),
        .i_lane_beats  (ch2_beats_r),
        .o_below       (ev_below_r[bank]),
        .o_above       (ev_above_r[bank]),
        .o_zero        (ev_zero_r[bank])
    );
  end

  // Each bank selects its variant with its own copy of the lane decisions, to
  // keep their fanout small. A copy is cleared without an event in stage 1,
  // which also keeps synthesis from merging the copies.
  logic [NUM_BANKS-1:0][LANES-1:0] ev_lane_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_lane_ok_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        ev_lane_ok_r[bank] <= ev1_valid_r[bank] ? lane_ok : '0;
      end
    end
  end

  // Stage 2 credit deltas, from the account variant of the lane writes made
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      delta_t below;
      delta_t above;
      below = ev_below_r[bank][ev_lane_ok_r[bank]];
      above = ev_above_r[bank][ev_lane_ok_r[bank]];
      ev_charged[bank] = '0;
      ev_unfilled[bank] = '0;
      ev_free[bank] = '0;
      if (ev2_valid_r[bank]) begin
        case (ev2_type_r[bank])
          EVENT_CREDIT: begin
            ev_charged[bank] = -slot_delta_beats(ev2_count_r[bank]);
            ev_unfilled[bank] = below[DELTA_W-1] ? slot_delta_beats(ev2_count_r[bank]) :
                above[DELTA_W-1] ? -above : '0;
            ev_free[bank] = below[DELTA_W-1] ? '0 :
                above[DELTA_W-1] ? below : slot_delta_beats(ev2_count_r[bank]);
          end
          EVENT_RELEASE: begin
            ev_unfilled[bank] = below[DELTA_W-1] ? below : '0;
            ev_free[bank]     = below[DELTA_W-1] ? -below : '0;
          end
          default: ;
        endcase
      end
      bank_done[bank] = ev2_valid_r[bank] && (ev2_type_r[bank] != EVENT_CREDIT);
      bank_zero[bank] = ev_zero_r[bank][ev_lane_ok_r[bank]];
    end
  end

  assign same_group_nxt = ch1_valid_r[0] && (ch1_bank_r[0] == ch1_bank_r[1]) &&
      (ch1_group_r[0] == ch1_group_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch1_valid_r <= '0;
      ch2_valid_r <= '0;
    end else begin
      ch1_valid_r <= i_charge_valid;
      ch2_valid_r <= ch1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ch1_bank_r    <= i_charge_bank;
    ch1_group_r   <= i_charge_group;
    ch1_beats_r   <= i_charge_beats;
    ch1_reserve_r <= i_charge_reserve;
    ch2_bank_r    <= ch1_bank_r;
    ch2_group_r   <= ch1_group_r;
    ch2_beats_r   <= ch1_beats_r;
    ch2_reserve_r <= ch1_reserve_r;
    ch2_row_r     <= ch2_row_nxt;
    below_r       <= below_nxt;
    above_r       <= above_nxt;
    taken_below_r <= taken_below_nxt;
    taken_above_r <= taken_above_nxt;
    same_group_r  <= same_group_nxt;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        ch2_bank_hot_r[lane][bank] <= (ch1_bank_r[lane] == BANK_W'(bank));
      end
    end
  end

  // Stage 2 rows, forwarded from the writes of the last cycle for the new row
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        ch_row[lane][counter] = ch2_row_r[lane][counter];
        if (hist_we_r[counter][ch2_bank_r[lane]] &&
            hist_addr_r[counter][ch2_bank_r[lane]] == ch2_group_r[lane][GROUP_W-1:PACK_W]) begin
          ch_row[lane][counter] = hist_data_r[counter][ch2_bank_r[lane]];
        end
        ch_field[counter][lane] = field(ch_row[lane][counter], ch2_group_r[lane][PACK_W-1:0]);
      end
      credit_same[lane] = ev2_valid_r[ch2_bank_r[lane]] &&
          (ev2_type_r[ch2_bank_r[lane]] == EVENT_CREDIT) &&
          (ev2_group_r[ch2_bank_r[lane]] == ch2_group_r[lane]);
      lane_account[lane] = ch_field[C0][lane] + ch_field[C1][lane] - ch_field[DC][lane] -
          (credit_same[lane] ? ACCOUNT_W'(ev2_count_r[ch2_bank_r[lane]]) : '0);
    end
  end

  // Deltas still in the stage 3 registers belong to the free count already
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_now[bank] = free_r[bank] + step_free_r[bank];
    end
  end

  assign lane_same_bank  = ch2_valid_r[0] && (ch2_bank_r[0] == ch2_bank_r[1]);
  assign lane_same_group = same_group_r;

  // Each lane selects its variant with its own copy of the decisions, cleared
  // while the lane is idle so that synthesis keeps the copies apart
  logic [LANES-1:0][LANES-1:0] select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        select_r[lane] <= ch1_valid_r[lane] ? lane_ok : '0;
      end
    end
  end

  // Free count and fairness limit of each lane's bank, picked by a one-hot
  // bank that is clear while the lane is idle. ch2_bank_r drives the row
  // forwarding as well, and its fanout would sit at the head of the decision.
  logic   [LANES-1:0][  NUM_BANKS-1:0] pick_hot_r;
  delta_t [LANES-1:0]                  pick_free;
  logic   [LANES-1:0][FAIR_PROD_W-1:0] pick_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_hot_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          pick_hot_r[lane][bank] <= ch1_valid_r[lane] && (ch1_bank_r[lane] == BANK_W'(bank));
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pick_free[lane]  = '0;
      pick_limit[lane] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (pick_hot_r[lane][bank]) begin
          pick_free[lane]  = pick_free[lane] | free_now[bank];
          pick_limit[lane] = pick_limit[lane] | fair_limit_r[bank];
        end
      end
    end
  end

  // Stage 2: the credit of this cycle comes first, then lane 0, then lane 1
  always_comb begin
    delta_t free1;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_below[lane] = below_r[lane][select_r[lane]];
      lane_above[lane] = above_r[lane][select_r[lane]];
    end
    taken_below = taken_below_r[select_r[1]];
    taken_above = taken_above_r[select_r[1]];

    lane0 = decide(lane_below[0], lane_above[0], slot_delta_beats(ch2_beats_r[0]), pick_free[0],
                   pick_limit[0]);
    lane_ok[0] = ch2_valid_r[0] && lane0.ok;

    free1 = pick_free[1] - (lane_same_bank ? lane0.inc : '0);
    lane1_after_taken =
        decide(taken_below, taken_above, slot_delta_beats(ch2_beats_r[1]), free1, pick_limit[1]);
    lane1_after_refused = decide(lane_below[1], lane_above[1], slot_delta_beats(ch2_beats_r[1]),
                                 pick_free[1], pick_limit[1]);
    lane_ok[1] = ch2_valid_r[1] && (lane_ok[0] ? lane1_after_taken.ok : lane1_after_refused.ok);
  end

  // ---------------------------------------------------------------------------
  // Counter writes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ram_we[C0][bank] = lane_ok[0] && ch2_bank_hot_r[0][bank];
      ram_waddr[C0][bank] = ch2_group_r[0][GROUP_W-1:PACK_W];
      ram_wdata[C0][bank] = replace(ch_row[0][C0], ch2_group_r[0][PACK_W-1:0],
                                    ch_field[C0][0] + ACCOUNT_W'(ch2_beats_r[0]));

      ram_we[C1][bank] = lane_ok[1] && ch2_bank_hot_r[1][bank];
      ram_waddr[C1][bank] = ch2_group_r[1][GROUP_W-1:PACK_W];
      ram_wdata[C1][bank] = replace(ch_row[1][C1], ch2_group_r[1][PACK_W-1:0],
                                    ch_field[C1][1] + ACCOUNT_W'(ch2_beats_r[1]));

      ram_we[DC][bank] = ev2_valid_r[bank] && (ev2_type_r[bank] == EVENT_CREDIT);
      ram_waddr[DC][bank] = ev2_group_r[bank][GROUP_W-1:PACK_W];
      ram_wdata[DC][bank] = replace(
        ev_row[bank][DC],
        ev2_group_r[bank][PACK_W-1:0],
        field(
          ev_row[bank][DC], ev2_group_r[bank][PACK_W-1:0]) + ACCOUNT_W'(ev2_count_r[bank])
      );

      if (sweep_r) begin
        for (int counter = 0; counter < COUNTERS; counter++) begin
          ram_we[counter][bank]    = 1'b1;
          ram_waddr[counter][bank] = sweep_addr_r[ROW_ADDR_W-1:0];
          ram_wdata[counter][bank] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      credit_valid[bank]  = i_credit[bank].valid;
      release_valid[bank] = ev2_valid_r[bank] && (ev2_type_r[bank] == EVENT_RELEASE);
    end
  end

  kin_slot_maint #(
      .RESV_W(RESV_W)
  ) u_maint (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_resv_valid    (i_resv_valid),
      .o_resv_ready    (o_resv_ready),
      .i_resv          (i_resv),
      .o_resv_done     (o_resv_done),
      .o_resv_ok       (o_resv_ok),
      .i_acct_valid    (i_acct_valid),
      .i_acct_group    (i_acct_group),
      .o_acct_done     (o_acct_done),
      .o_acct_zero     (o_acct_zero),
      .i_credit_valid  (credit_valid),
      .i_bank_done     (bank_done),
      .i_bank_zero     (bank_zero),
      .i_claim_ok      (claim_ok),
      .i_resv_re       (ev0_valid),
      .i_resv_raddr    (ev0_group),
      .i_release       (release_valid),
      .i_release_group (ev2_group_r),
      .o_resv_rdata    (resv_rdata),
      .o_resv_hist_we  (resv_hist_we_r),
      .o_resv_hist_addr(resv_hist_addr_r),
      .o_resv_hist_data(resv_hist_data_r),
      .o_resv_we       (resv_we),
      .o_resv_waddr    (resv_waddr),
      .o_resv_wdata    (resv_wdata),
      .o_sweep         (sweep_r),
      .o_sweep_addr    (sweep_addr_r),
      .o_inject        (maint_inject),
      .o_check         (maint_check_r),
      .o_group         (maint_group_r),
      .o_amount        (maint_amount_r),
      .o_banks         (maint_banks_r),
      .o_claim_go      (claim_go)
  );

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------
  // A claim assumes both lanes of its cycle are taken in full, so it is safe
  // against them without waiting for their decisions.
  logic [NUM_BANKS-1:0] claim_fits;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      delta_t lane_take;
      delta_t room;
      lane_take = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (ch2_valid_r[lane] && ch2_bank_hot_r[lane][bank]) begin
          lane_take = lane_take + slot_delta_beats(ch2_beats_r[lane]);
        end
      end
      room             = free_now[bank] - lane_take;
      claim_fits[bank] = !maint_banks_r[bank] || (room >= slot_delta(maint_amount_r));
    end
  end

  assign claim_ok = &claim_fits;

  // Stage 2 deltas of the totals. The free deltas are formed for each outcome
  // of the two lane decisions, which arrive last and only select one.
  delta_t [NUM_BANKS-1:0] step_free;
  delta_t [NUM_BANKS-1:0] base_unfilled;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      delta_t [VARIANTS-1:0] free;
      delta_t                base_free;
      base_unfilled[bank] = ev_unfilled[bank];
      base_free           = ev_free[bank];
      if (claim_go && claim_ok && maint_banks_r[bank]) begin
        base_unfilled[bank] = base_unfilled[bank] + slot_delta(maint_amount_r);
        base_free           = base_free - slot_delta(maint_amount_r);
      end
      for (int variant = 0; variant < VARIANTS; variant++) begin
        free[variant] = base_free;
        if (variant[0] && ch2_bank_hot_r[0][bank]) begin
          free[variant] = free[variant] - lane0.inc;
        end
        if (variant[1] && ch2_bank_hot_r[1][bank]) begin
          free[variant] = free[variant] -
              (variant[0] ? lane1_after_taken.inc : lane1_after_refused.inc);
        end
      end
      step_free[bank] = free[lane_ok];
    end
  end

  // Stage 3 registers. The totals take them a cycle later, and the free count,
  // which feeds the next decisions, also takes its delta from here.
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
      step_free_r        <= '0;
    end else begin
      lane_ok_r          <= lane_ok;
      charge_hot_r       <= ch2_bank_hot_r;
      charge_beats_r     <= ch2_beats_r;
      ev_charged_r       <= ev_charged;
      base_unfilled_r    <= base_unfilled;
      lane0_unfilled_r   <= lane0.unfilled;
      taken_unfilled_r   <= lane1_after_taken.unfilled;
      refused_unfilled_r <= lane1_after_refused.unfilled;
      step_free_r        <= step_free;
    end
  end

  // The answer leaves from a register, a cycle after the decision, because the
  // chunk control block has most of a cycle of logic behind it
  assign o_charge_ok = lane_ok_r;

  kin_slot_totals #(
      .LANES      (LANES),
      .FAIR_PROD_W(FAIR_PROD_W)
  ) u_totals (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ev_charged      (ev_charged_r),
      .i_base_unfilled   (base_unfilled_r),
      .i_step_free       (step_free_r),
      .i_lane_hot        (charge_hot_r),
      .i_lane_beats      (charge_beats_r),
      .i_lane_ok         (lane_ok_r),
      .i_lane0_unfilled  (lane0_unfilled_r),
      .i_taken_unfilled  (taken_unfilled_r),
      .i_refused_unfilled(refused_unfilled_r),
      .i_fair_num        (i_fair_num),
      .o_free            (free_r),
      .o_fair_limit      (fair_limit_r),
      .o_avail           (o_avail),
      .o_unfilled        (o_unfilled)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The stage 1 credit account leaves the sweep writes out
  a_no_event_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_r |-> ev1_valid_r == '0 && ev2_valid_r == '0);

  a_no_charge_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> i_charge_valid == '0);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_no_credit_in_sweep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_credit[bank].valid);

    a_credit_covered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev2_valid_r[bank] && ev2_type_r[bank] == EVENT_CREDIT |->
        ACCOUNT_W'(ev2_count_r[bank]) <= ev_account[bank]);

    a_credit_account :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ev2_valid_r[bank] |-> ev_below_r[bank][ev_lane_ok_r[bank]] ==
        slot_delta(
        ev_account[bank]
    ) - slot_delta(
        ev_reserve[bank]
    ) && bank_zero[bank] == (ev_account[bank] == '0));

  end

  // The account variant selected in stage 2 must equal the account read back
  // from the forwarded rows
  a_lane0_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ch2_valid_r[0] |-> lane_below[0] == slot_delta(
      lane_account[0]
  ) - slot_delta(
      ch2_reserve_r[0]
  ));

  a_lane1_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ch2_valid_r[1] |-> lane_below[1] == slot_delta(
      lane_account[1]
  ) - slot_delta(
      ch2_reserve_r[1]
  ));

  a_lane1_taken_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ch2_valid_r[1] |-> taken_below == slot_delta(
      lane_account[1] + (lane_same_group ? ACCOUNT_W'(ch2_beats_r[0]) : '0)
  ) - slot_delta(
      ch2_reserve_r[1]
  ));

`endif

endmodule
