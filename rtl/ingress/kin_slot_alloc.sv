// =============================================================================
// kin_slot_alloc.sv : chunk charges over the banks, claims and fairness
// =============================================================================

module kin_slot_alloc
  import kin_pkg::*;
  import kin_slot_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // chunk charges
    input  logic        [       LANES-1:0]                i_charge_valid,
    input  kin_charge_t [       LANES-1:0]                i_charge,
    output logic        [       LANES-1:0]                o_charge_ok,
    // slots returned by the banks
    input  kin_credit_t [   NUM_BANKS-1:0]                i_credit,
    // never-written returns
    input  logic                                          i_return_valid,
    output logic                                          o_return_ready,
    input  kin_return_t                                   i_return,
    // reservations
    input  logic                                          i_resv_valid,
    output logic                                          o_resv_ready,
    input  kin_resv_t                                     i_resv,
    output logic                                          o_resv_done,
    output logic                                          o_resv_ok,
    // account check
    input  logic                                          i_acct_valid,
    input  logic        [     GROUP_W-1:0]                i_acct_group,
    output logic                                          o_acct_done,
    output logic                                          o_acct_zero,
    // fairness and claims
    input  logic        [      FAIR_W-1:0]                i_fair_num,
    input  logic        [CLAIM_TIME_W-1:0]                i_claim_time,
    // pool status per bank
    output logic        [   NUM_BANKS-1:0][ACCOUNT_W-1:0] o_avail,
    output logic        [   NUM_BANKS-1:0][ACCOUNT_W-1:0] o_unfilled
);

  typedef kin_slot_delta_t delta_t;

  localparam int SLOTS = 2;
  localparam int SLOT_CREDIT = 0;
  localparam int SLOT_MAINT = 1;

  function automatic fair_t fair_of(input delta_t value);
    return fair_t'(value);
  endfunction

  // Share times a small count, as shifts of the count
  function automatic fair_t scaled(input logic [FAIR_W:0] share, input fair_t value);
    fair_t result;
    result = '0;
    for (int bit_index = 0; bit_index <= FAIR_W; bit_index++) begin
      if (share[bit_index]) result = result + (value <<< bit_index);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Account RAMs: four counters, each with a copy per reader
  // ---------------------------------------------------------------------------
  logic [COUNTERS-1:0][NUM_BANKS-1:0][    COPIES-1:0]                 ram_re;
  logic [COUNTERS-1:0][NUM_BANKS-1:0][    COPIES-1:0][ROW_ADDR_W-1:0] ram_raddr;
  row_t [COUNTERS-1:0][NUM_BANKS-1:0][    COPIES-1:0]                 ram_rdata;
  logic [COUNTERS-1:0][NUM_BANKS-1:0]                                 ram_we;
  logic [COUNTERS-1:0][NUM_BANKS-1:0][ROW_ADDR_W-1:0]                 ram_waddr;
  row_t [COUNTERS-1:0][NUM_BANKS-1:0]                                 ram_wdata;
  logic [COUNTERS-1:0][NUM_BANKS-1:0]                                 hist_we_r;
  logic [COUNTERS-1:0][NUM_BANKS-1:0][ROW_ADDR_W-1:0]                 hist_addr_r;
  row_t [COUNTERS-1:0][NUM_BANKS-1:0]                                 hist_data_r;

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

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------
  logic                                                       sweep_r;
  logic            [ROW_ADDR_W-1:0]                           sweep_addr_r;
  logic            [ NUM_BANKS-1:0]                           maint_inject;
  kin_slot_event_e                                            maint_kind;
  logic            [   GROUP_W-1:0]                           maint_group;
  part_t           [ NUM_BANKS-1:0]                           maint_count;
  logic            [ ACCOUNT_W-1:0]                           maint_amount;
  logic            [ NUM_BANKS-1:0]                           maint_banks;
  logic                                                       claim_start;
  logic                                                       claim_check;
  logic                                                       claim_apply;
  logic                                                       claim_ok;
  logic            [ NUM_BANKS-1:0]                           bank_zero;
  logic            [ NUM_BANKS-1:0]                           release_valid;
  logic            [ NUM_BANKS-1:0][GROUP_W-1:0]              release_group;
  logic            [ NUM_BANKS-1:0][        1:0]              resv_re;
  logic            [ NUM_BANKS-1:0][        1:0][GROUP_W-1:0] resv_raddr;
  logic            [ NUM_BANKS-1:0][        1:0][ RESV_W-1:0] resv_rdata;
  logic            [ NUM_BANKS-1:0]                           resv_hist_we;
  logic            [ NUM_BANKS-1:0][GROUP_W-1:0]              resv_hist_addr;
  logic            [ NUM_BANKS-1:0][ RESV_W-1:0]              resv_hist_data;
  logic            [ NUM_BANKS-1:0]                           resv_we;
  logic            [ NUM_BANKS-1:0][GROUP_W-1:0]              resv_waddr;
  logic            [ NUM_BANKS-1:0][ RESV_W-1:0]              resv_wdata;

  kin_slot_maint u_maint (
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
      .i_return_valid  (i_return_valid),
      .o_return_ready  (o_return_ready),
      .i_return        (i_return),
      .i_bank_zero     (bank_zero),
      .i_release       (release_valid),
      .i_release_group (release_group),
      .i_claim_ok      (claim_ok),
      .i_resv_re       (resv_re),
      .i_resv_raddr    (resv_raddr),
      .o_resv_rdata    (resv_rdata),
      .o_resv_hist_we  (resv_hist_we),
      .o_resv_hist_addr(resv_hist_addr),
      .o_resv_hist_data(resv_hist_data),
      .o_resv_we       (resv_we),
      .o_resv_waddr    (resv_waddr),
      .o_resv_wdata    (resv_wdata),
      .o_sweep         (sweep_r),
      .o_sweep_addr    (sweep_addr_r),
      .o_inject        (maint_inject),
      .o_kind          (maint_kind),
      .o_group         (maint_group),
      .o_count         (maint_count),
      .o_amount        (maint_amount),
      .o_banks         (maint_banks),
      .o_claim_start   (claim_start),
      .o_claim_check   (claim_check),
      .o_claim_apply   (claim_apply)
  );

  // ---------------------------------------------------------------------------
  // Charge lanes, stages 0 and 1
  // ---------------------------------------------------------------------------
  logic        [LANES-1:0]                lane_ok;
  logic        [LANES-1:0]                ch1_valid_r;
  kin_charge_t [LANES-1:0]                ch1_r;
  part_t       [LANES-1:0][NUM_BANKS-1:0] ch1_part_r;
  logic        [LANES-1:0]                ch2_valid_r;
  kin_charge_t [LANES-1:0]                ch2_r;
  part_t       [LANES-1:0][NUM_BANKS-1:0] ch2_part_r;
  row_t        [LANES-1:0][NUM_BANKS-1:0] ch2_row_r;

  // A charge that meets the reset sweep is refused, because no group can be
  // installed before the sweep ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch1_valid_r <= '0;
      ch2_valid_r <= '0;
    end else begin
      ch1_valid_r <= i_charge_valid & ~{LANES{sweep_r}};
      ch2_valid_r <= ch1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      ch1_r[lane] <= i_charge[lane];
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        ch1_part_r[lane][bank] <=
            bank_charge(i_charge[lane].children, BANK_W'(bank), i_charge[lane].beats);
      end
    end
    ch2_r      <= ch1_r;
    ch2_part_r <= ch1_part_r;
  end

  // Event slots seen by the stage 1 readers
  logic            [NUM_BANKS-1:0][    SLOTS-1:0]              e1_take;
  logic            [NUM_BANKS-1:0][    SLOTS-1:0][GROUP_W-1:0] e1_group;
  part_t           [NUM_BANKS-1:0][    SLOTS-1:0]              e1_count;
  logic            [NUM_BANKS-1:0][    SLOTS-1:0]              e2_valid;
  kin_slot_event_e                                             e2_kind    [NUM_BANKS][SLOTS];
  logic            [NUM_BANKS-1:0][    SLOTS-1:0][GROUP_W-1:0] e2_group;
  part_t           [NUM_BANKS-1:0][    SLOTS-1:0]              e2_count;

  // Group matches of stage 1, compared a cycle ahead so that stage 1 starts
  // from single bits rather than from the widely loaded group registers
  logic            [NUM_BANKS-1:0][    SLOTS-1:0][GROUP_W-1:0] ev_group;
  logic            [    LANES-1:0][    LANES-1:0]              same_r;
  logic                                                        pair_r;
  logic            [    LANES-1:0][NUM_BANKS-1:0][  SLOTS-1:0] e1_match_r;
  logic            [    LANES-1:0][NUM_BANKS-1:0][  SLOTS-1:0] e2_match_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int writer = 0; writer < LANES; writer++) begin
        same_r[lane][writer] <= ch1_r[writer].group == i_charge[lane].group;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          e1_match_r[lane][bank][slot] <= ev_group[bank][slot] == i_charge[lane].group;
          e2_match_r[lane][bank][slot] <= e1_group[bank][slot] == i_charge[lane].group;
        end
      end
    end
    pair_r <= i_charge[0].group == i_charge[1].group;
  end

  function automatic field_t take_of(input logic valid, input logic [GROUP_W-1:0] group,
                                     input logic [GROUP_W-1:0] reader, input part_t count);
    return (valid && group == reader) ? field_of_part(count) : '0;
  endfunction

  // Slots the event slots take off a reader's account ahead of its decision:
  // their writes of this cycle, and the events of the next cycle that come
  // before the charge
  function automatic field_t lane_adjust(input int bank, input int lane);
    field_t taken;
    taken = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (e1_take[bank][slot] && e1_match_r[lane][bank][slot]) begin
        taken = taken + field_of_part(e1_count[bank][slot]);
      end
      if (e2_valid[bank][slot] && e2_kind[bank][slot] == EVENT_TAKE &&
          e2_match_r[lane][bank][slot]) begin
        taken = taken + field_of_part(e2_count[bank][slot]);
      end
    end
    return -taken;
  endfunction

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          ram_re[counter][bank][lane]    = i_charge_valid[lane] && !sweep_r;
          ram_raddr[counter][bank][lane] = row_of(i_charge[lane].group);
        end
        ram_re[counter][bank][COPY_CREDIT]    = i_credit[bank].valid;
        ram_raddr[counter][bank][COPY_CREDIT] = row_of(i_credit[bank].group);
        ram_re[counter][bank][COPY_MAINT]     = maint_inject[bank];
        ram_raddr[counter][bank][COPY_MAINT]  = row_of(maint_group);
      end
    end
  end

  // Stage 1 accounts per lane and bank
  delta_t [LANES-1:0][NUM_BANKS-1:0][VARIANTS-1:0] below_r;
  part_t  [LANES-1:0][NUM_BANKS-1:0][VARIANTS-1:0] shared_r;
  // Only lane 1 is decided after another charge of its cycle
  // verilator lint_off UNUSEDSIGNAL
  delta_t [LANES-1:0][NUM_BANKS-1:0][VARIANTS-1:0] taken_below_r;
  part_t  [LANES-1:0][NUM_BANKS-1:0][VARIANTS-1:0] taken_shared_r;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      row_t   [COUNTERS-1:0] rows;
      field_t [   LANES-1:0] writes;
      field_t                adjust;
      field_t                taken;

      always_comb begin
        for (int counter = 0; counter < COUNTERS; counter++) begin
          rows[counter] = ram_rdata[counter][bank][lane];
          if (hist_we_r[counter][bank] && hist_addr_r[counter][bank] == row_of(
                  ch1_r[lane].group
              )) begin
            rows[counter] = hist_data_r[counter][bank];
          end
        end
        for (int writer = 0; writer < LANES; writer++) begin
          writes[writer] = (ch2_valid_r[writer] && same_r[lane][writer]) ?
              field_of_part(ch2_part_r[writer][bank]) : '0;
        end
        adjust = lane_adjust(bank, lane);
        taken  = '0;
        if (lane == 1 && ch1_valid_r[0] && pair_r) begin
          taken = field_of_part(ch1_part_r[0][bank]);
        end
      end

      kin_slot_lane_acct #(
          .TAKEN(lane == 1)
      ) u_acct (
          .i_clk         (i_clk),
          .i_group       (ch1_r[lane].group),
          .i_reserve     (ch1_r[lane].reserve),
          .i_part        (ch1_part_r[lane][bank]),
          .i_rows        (rows),
          .i_adjust      (adjust),
          .i_lane_write  (writes),
          .i_taken       (taken),
          .o_below       (below_r[lane][bank]),
          .o_shared      (shared_r[lane][bank]),
          .o_taken_below (taken_below_r[lane][bank]),
          .o_taken_shared(taken_shared_r[lane][bank])
      );

      always_ff @(posedge i_clk) begin
        ch2_row_r[lane][bank] <= rows[lane];
      end
    end
  end

  // Each lane selects its account variant with its own copy of the decisions,
  // cleared while the lane is idle so that synthesis keeps the copies apart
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

  // ---------------------------------------------------------------------------
  // Bank event slots: credits and maintenance
  // ---------------------------------------------------------------------------
  delta_t [NUM_BANKS-1:0][SLOTS-1:0] ev_charged;
  delta_t [NUM_BANKS-1:0][SLOTS-1:0] ev_unfilled;
  delta_t [NUM_BANKS-1:0][SLOTS-1:0] ev_free;
  logic   [NUM_BANKS-1:0][SLOTS-1:0] ev_zero;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_events
    logic            [LANES-1:0]                 lane_hot;
    logic            [LANES-1:0][   GROUP_W-1:0] lane_group;
    part_t           [LANES-1:0]                 lane_part;
    logic            [SLOTS-1:0]                 valid;
    kin_slot_event_e                             kind       [SLOTS];
    logic            [SLOTS-1:0][   GROUP_W-1:0] group;
    part_t           [SLOTS-1:0]                 count;
    field_t          [SLOTS-1:0]                 adjust;
    logic            [SLOTS-1:0]                 we;
    logic            [SLOTS-1:0][ROW_ADDR_W-1:0] waddr;
    row_t            [SLOTS-1:0]                 wdata;
    // The account output feeds an assertion of the event slot only
    // verilator lint_off UNUSEDSIGNAL
    field_t          [SLOTS-1:0]                 account;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_hot[lane]   = ch2_valid_r[lane] && (ch2_part_r[lane][bank] != '0);
        lane_group[lane] = ch2_r[lane].group;
        lane_part[lane]  = ch2_part_r[lane][bank];
      end
      valid[SLOT_CREDIT] = i_credit[bank].valid;
      kind[SLOT_CREDIT]  = EVENT_TAKE;
      group[SLOT_CREDIT] = i_credit[bank].group;
      count[SLOT_CREDIT] = part_t'(i_credit[bank].count);
      valid[SLOT_MAINT]  = maint_inject[bank];
      kind[SLOT_MAINT]   = maint_kind;
      group[SLOT_MAINT]  = maint_group;
      count[SLOT_MAINT]  = maint_count[bank];

      // The credit slot comes before the maintenance slot in a cycle, so the
      // maintenance account also takes the credit of its stage 2 cycle
      for (int slot = 0; slot < SLOTS; slot++) begin
        adjust[slot] = '0;
        for (int writer = 0; writer < SLOTS; writer++) begin
          adjust[slot] = adjust[slot] - take_of(
            e2_valid[bank][writer] && e2_kind[bank][writer] == EVENT_TAKE,
            e2_group[bank][writer],
            e1_group[bank][slot],
            e2_count[bank][writer]
          );
        end
      end
      adjust[SLOT_MAINT] = adjust[SLOT_MAINT] - take_of(
        e1_take[bank][SLOT_CREDIT],
        e1_group[bank][SLOT_CREDIT],
        e1_group[bank][SLOT_MAINT],
        e1_count[bank][SLOT_CREDIT]
      );
    end

    assign ev_group[bank] = group;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      row_t [COUNTERS-1:0] rdata;

      always_comb begin
        for (int counter = 0; counter < COUNTERS; counter++) begin
          rdata[counter] = ram_rdata[counter][bank][COPY_CREDIT+slot];
        end
      end

      assign resv_re[bank][slot]    = valid[slot];
      assign resv_raddr[bank][slot] = group[slot];

      kin_slot_event_acct #(
          .OWN((slot == SLOT_CREDIT) ? DC : RC)
      ) u_slot (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid[slot]),
          .i_kind(kind[slot]),
          .i_group(group[slot]),
          .i_count(count[slot]),
          .i_rdata(rdata),
          .i_hist_we({
            hist_we_r[RC][bank], hist_we_r[DC][bank], hist_we_r[C1][bank], hist_we_r[C0][bank]
          }),
          .i_hist_addr({
            hist_addr_r[RC][bank],
            hist_addr_r[DC][bank],
            hist_addr_r[C1][bank],
            hist_addr_r[C0][bank]
          }),
          .i_hist_data({
            hist_data_r[RC][bank],
            hist_data_r[DC][bank],
            hist_data_r[C1][bank],
            hist_data_r[C0][bank]
          }),
          .i_resv_rdata(resv_rdata[bank][slot]),
          .i_resv_hist_we(resv_hist_we[bank]),
          .i_resv_hist_addr(resv_hist_addr[bank]),
          .i_resv_hist_data(resv_hist_data[bank]),
          .i_resv_we(resv_we[bank]),
          .i_resv_waddr(resv_waddr[bank]),
          .i_resv_wdata(resv_wdata[bank]),
          .i_adjust(adjust[slot]),
          .i_lane_hot(lane_hot),
          .i_lane_group(lane_group),
          .i_lane_part(lane_part),
          .i_lane_ok(lane_ok),
          .o_e1_take(e1_take[bank][slot]),
          .o_e1_group(e1_group[bank][slot]),
          .o_e1_count(e1_count[bank][slot]),
          .o_e2_valid(e2_valid[bank][slot]),
          .o_e2_kind(e2_kind[bank][slot]),
          .o_e2_group(e2_group[bank][slot]),
          .o_e2_count(e2_count[bank][slot]),
          .o_charged(ev_charged[bank][slot]),
          .o_unfilled(ev_unfilled[bank][slot]),
          .o_free(ev_free[bank][slot]),
          .o_zero(ev_zero[bank][slot]),
          .o_account(account[slot]),
          .o_we(we[slot]),
          .o_waddr(waddr[slot]),
          .o_wdata(wdata[slot])
      );
    end

    always_comb begin
      ram_we[DC][bank]    = we[SLOT_CREDIT];
      ram_waddr[DC][bank] = waddr[SLOT_CREDIT];
      ram_wdata[DC][bank] = wdata[SLOT_CREDIT];
      ram_we[RC][bank]    = we[SLOT_MAINT];
      ram_waddr[RC][bank] = waddr[SLOT_MAINT];
      ram_wdata[RC][bank] = wdata[SLOT_MAINT];
      if (sweep_r) begin
        for (int counter = DC; counter <= RC; counter++) begin
          ram_we[counter][bank]    = 1'b1;
          ram_waddr[counter][bank] = sweep_addr_r;
          ram_wdata[counter][bank] = '0;
        end
      end
    end

    assign bank_zero[bank] = ev_zero[bank][SLOT_MAINT];
    assign release_valid[bank] = e2_valid[bank][SLOT_MAINT] &&
        (e2_kind[bank][SLOT_MAINT] == EVENT_RELEASE);
    assign release_group[bank] = e2_group[bank][SLOT_MAINT];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: decisions
  // ---------------------------------------------------------------------------
  delta_t [NUM_BANKS-1:0]                free_r;
  delta_t [NUM_BANKS-1:0]                free_less_r;
  delta_t [NUM_BANKS-1:0]                step_free_r;
  fair_t  [NUM_BANKS-1:0]                limit_base_r;
  fair_t  [NUM_BANKS-1:0]                limit_step_r;
  logic   [     FAIR_W:0]                share_r;
  logic                                  claims_on_r;
  logic   [NUM_BANKS-1:0]                claim_valid_r;
  logic   [NUM_BANKS-1:0][  GROUP_W-1:0] claim_group_r;
  part_t  [NUM_BANKS-1:0]                claim_amount_r;

  delta_t [NUM_BANKS-1:0]                free_now;
  part_t  [    LANES-1:0][NUM_BANKS-1:0] shared;
  part_t  [NUM_BANKS-1:0]                taken_shared;
  logic   [NUM_BANKS-1:0]                refused_bank_ok;
  logic   [NUM_BANKS-1:0]                taken_short;
  logic   [NUM_BANKS-1:0]                refused_short;
  logic   [NUM_BANKS-1:0]                lane0_ends;
  logic   [NUM_BANKS-1:0]                lane0_claims;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        shared[lane][bank] = shared_r[lane][bank][select_r[lane]];
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      taken_shared[bank] = taken_shared_r[1][bank][select_r[1]];
      free_now[bank]     = free_r[bank] + step_free_r[bank];
    end
  end

  // Each bank decides its part of both lanes. Lane 1 is decided twice, after
  // lane 0 is charged and after it is refused, and lane 0's answer selects one.
  // Every test is one sum from registers, made for each account variant, so
  // the last decisions select single bits rather than the accounts.
  logic [VARIANTS-1:0][NUM_BANKS-1:0] lane0_ok_v;
  logic [VARIANTS-1:0][NUM_BANKS-1:0] taken_ok_v;
  logic [VARIANTS-1:0][NUM_BANKS-1:0] refused_ok_v;
  logic [VARIANTS-1:0][NUM_BANKS-1:0] lane0_short_v;
  logic [VARIANTS-1:0][NUM_BANKS-1:0] taken_short_v;
  logic [VARIANTS-1:0][NUM_BANKS-1:0] refused_short_v;
  logic [VARIANTS-1:0][NUM_BANKS-1:0] lane0_claims_v;
  logic [VARIANTS-1:0]                lane0_all_v;
  logic [VARIANTS-1:0]                taken_all_v;
  logic [VARIANTS-1:0]                refused_all_v;

  always_comb begin
    for (int variant = 0; variant < VARIANTS; variant++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        delta_t free;
        delta_t step;
        delta_t claim;
        fair_t  limit_base;
        fair_t  limit_step;
        delta_t inc0;
        delta_t inc1_taken;
        delta_t inc1_refused;
        logic   other0;
        logic   other_taken;
        logic   other_refused;
        logic   ends0;
        logic   fit;
        logic   fair;
        logic   covered;

        free = free_less_r[bank];
        step = step_free_r[bank];
        claim = delta_of_part(claim_amount_r[bank]);
        limit_base = limit_base_r[bank];
        limit_step = limit_step_r[bank];
        inc0 = delta_of_part(shared_r[0][bank][variant]);
        inc1_taken = delta_of_part(taken_shared_r[1][bank][variant]);
        inc1_refused = delta_of_part(shared_r[1][bank][variant]);

        // Lane 0
        other0 = claim_valid_r[bank] && claim_group_r[bank] != ch2_r[0].group;
        fit = (free + step - inc0 >= 0);
        fair = ((fair_of(below_r[0][bank][variant]) <<< 4) - limit_base - limit_step < 0);
        covered = !other0 || (free + step - claim - inc0 >= 0);
        lane0_short_v[variant][bank] = (inc0 != '0) && !fit;
        lane0_ok_v[variant][bank] = (inc0 == '0) || (fit && fair && covered);
        lane0_claims_v[variant][bank] = ch2_valid_r[0] && claims_on_r && !claim_valid_r[bank] &&
            lane0_short_v[variant][bank];

        // Lane 1 after lane 0 was charged. Both lanes are valid here, so they
        // hold the same variant.
        ends0 = claim_valid_r[bank] && claim_group_r[bank] == ch2_r[0].group &&
            ch2_part_r[0][bank] != '0;
        other_taken = claim_valid_r[bank] && !ends0 && claim_group_r[bank] != ch2_r[1].group;
        fit = (free + step - inc0 - inc1_taken >= 0);
        fair = ((fair_of(taken_below_r[1][bank][variant]) <<< 4) + scaled(share_r, fair_of(inc0)) -
                limit_base - limit_step < 0);
        covered = !other_taken || (free + step - claim - inc0 - inc1_taken >= 0);
        taken_short_v[variant][bank] = (inc1_taken != '0) && !fit;
        taken_ok_v[variant][bank] = (inc1_taken == '0) || (fit && fair && covered);

        // Lane 1 after lane 0 was refused, which can leave a new claim of lane 0
        other_refused = claim_valid_r[bank] && claim_group_r[bank] != ch2_r[1].group;
        fit = (free + step - inc1_refused >= 0);
        fair = ((fair_of(below_r[1][bank][variant]) <<< 4) - limit_base - limit_step < 0);
        covered = (!other_refused || (free + step - claim - inc1_refused >= 0)) &&
            !(lane0_claims_v[variant][bank] && ch2_r[0].group != ch2_r[1].group);
        refused_short_v[variant][bank] = (inc1_refused != '0) && !fit;
        refused_ok_v[variant][bank] = (inc1_refused == '0) || (fit && fair && covered);
      end
      lane0_all_v[variant]   = (lane0_ok_v[variant] == '1);
      taken_all_v[variant]   = (taken_ok_v[variant] == '1);
      refused_all_v[variant] = (refused_ok_v[variant] == '1);
    end

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lane0_ends[bank] = claim_valid_r[bank] && claim_group_r[bank] == ch2_r[0].group &&
          ch2_part_r[0][bank] != '0;
    end
    lane0_claims = lane0_claims_v[select_r[0]];
    taken_short = taken_short_v[select_r[1]];
    refused_short = refused_short_v[select_r[1]];
    refused_bank_ok = refused_ok_v[select_r[1]];

    lane_ok[0] = ch2_valid_r[0] && lane0_all_v[select_r[0]];
    lane_ok[1] = ch2_valid_r[1] &&
        (lane_ok[0] ? taken_all_v[select_r[1]] : refused_all_v[select_r[1]]);
  end

  // ---------------------------------------------------------------------------
  // Claims and the fair share
  // ---------------------------------------------------------------------------
  kin_slot_claims u_claims (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_claim_time    (i_claim_time),
      .i_lane1_valid   (ch2_valid_r[1]),
      .i_lane_group    ({ch2_r[1].group, ch2_r[0].group}),
      .i_lane1_part    (ch2_part_r[1]),
      .i_lane_ok       (lane_ok),
      .i_lane0_ends    (lane0_ends),
      .i_lane0_claims  (lane0_claims),
      .i_taken_short   (taken_short),
      .i_refused_short (refused_short),
      .i_lane0_shared  (shared[0]),
      .i_taken_shared  (taken_shared),
      .i_refused_shared(shared[1]),
      .o_claims_on     (claims_on_r),
      .o_valid         (claim_valid_r),
      .o_group         (claim_group_r),
      .o_amount        (claim_amount_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r <= (FAIR_W + 1)'(16);
    end else begin
      share_r <= (i_fair_num == '0) ? (FAIR_W + 1)'(16) : {1'b0, i_fair_num};
    end
  end

  // ---------------------------------------------------------------------------
  // Totals: the free count and fairness limit of the next cycle
  // ---------------------------------------------------------------------------
  // A reservation claim is checked against the slots charged so far, and the
  // charges still in the lanes are decided after it. Its slots reach the free
  // count two cycles after the check, so until then the lanes decide against
  // a copy of the free count less the claim. In the cycle of the check the
  // outcome is not known yet and the claim is taken off in any case.
  logic   [NUM_BANKS-1:0] claim_fits;
  delta_t [NUM_BANKS-1:0] claim_left;
  delta_t                 hold_amount;
  fair_t                  hold_share;
  logic   [NUM_BANKS-1:0] hold_on;
  delta_t [NUM_BANKS-1:0] claim_hold;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      claim_left[bank] = free_now[bank] - slot_delta(maint_amount);
      claim_fits[bank] = !maint_banks[bank] || !claim_left[bank][$bits(delta_t)-1];
    end
  end

  assign claim_ok = (claim_fits == '1);

  // The share of the claim is formed apart from the free count and taken off
  // the fairness limit last, which keeps the check off the limit's path
  always_comb begin
    hold_amount = claim_start ? slot_delta(i_resv.amount) : slot_delta(maint_amount);
    hold_share  = scaled(share_r, fair_of(hold_amount));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      hold_on[bank] = (claim_start && i_resv.banks[bank]) ||
          (claim_check && claim_ok && maint_banks[bank]);
      claim_hold[bank] = hold_on[bank] ? hold_amount : '0;
    end
  end

  // The deltas are formed for each outcome of the two decisions, which arrive
  // last and only select one. The fairness limit of the next cycle is kept as
  // the share of this cycle's free count less a claim in progress, and the
  // share of the selected delta.
  delta_t [NUM_BANKS-1:0] step_free;
  fair_t  [NUM_BANKS-1:0] limit_base_nxt;
  fair_t  [NUM_BANKS-1:0] limit_step_nxt;
  delta_t [NUM_BANKS-1:0] base_unfilled;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      delta_t [VARIANTS-1:0] free;
      fair_t  [VARIANTS-1:0] limit;
      delta_t                base_free;
      fair_t                 base_limit;
      fair_t                 limit0;
      fair_t                 limit_taken;
      fair_t                 limit_refused;
      base_unfilled[bank] = ev_unfilled[bank][SLOT_CREDIT] + ev_unfilled[bank][SLOT_MAINT];
      base_free = ev_free[bank][SLOT_CREDIT] + ev_free[bank][SLOT_MAINT];
      base_limit = scaled(share_r, fair_of(ev_free[bank][SLOT_CREDIT])) +
          scaled(share_r, fair_of(ev_free[bank][SLOT_MAINT]));
      if (claim_apply && maint_banks[bank]) begin
        base_unfilled[bank] = base_unfilled[bank] + slot_delta(maint_amount);
        base_free           = base_free - slot_delta(maint_amount);
        base_limit          = base_limit - scaled(share_r, fair_of(slot_delta(maint_amount)));
      end
      limit0 = scaled(share_r, fair_of(delta_of_part(shared[0][bank])));
      limit_taken = scaled(share_r, fair_of(delta_of_part(taken_shared[bank])));
      limit_refused = scaled(share_r, fair_of(delta_of_part(shared[1][bank])));
      free[0] = base_free;
      free[1] = base_free - delta_of_part(shared[0][bank]);
      free[2] = base_free - delta_of_part(shared[1][bank]);
      free[3] = base_free - delta_of_part(shared[0][bank]) - delta_of_part(taken_shared[bank]);
      limit[0] = base_limit;
      limit[1] = base_limit - limit0;
      limit[2] = base_limit - limit_refused;
      limit[3] = base_limit - limit0 - limit_taken;
      step_free[bank] = free[lane_ok];
      limit_step_nxt[bank] = limit[lane_ok];
      limit_base_nxt[bank] = scaled(share_r, fair_of(free_now[bank])) -
          (hold_on[bank] ? hold_share : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane counter writes
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        row_t row;
        row = ch2_row_r[lane][bank];
        if (hist_we_r[lane][bank] && hist_addr_r[lane][bank] == row_of(ch2_r[lane].group)) begin
          row = hist_data_r[lane][bank];
        end
        ram_we[lane][bank] = lane_ok[lane] && (ch2_part_r[lane][bank] != '0);
        ram_waddr[lane][bank] = row_of(ch2_r[lane].group);
        ram_wdata[lane][bank] = replace(
          row,
          slot_of(
            ch2_r[lane].group
          ),
          field(
            row, slot_of(ch2_r[lane].group)
          ) + field_of_part(
            ch2_part_r[lane][bank])
        );
        if (sweep_r) begin
          ram_we[lane][bank]    = 1'b1;
          ram_waddr[lane][bank] = sweep_addr_r;
          ram_wdata[lane][bank] = '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3 registers
  // ---------------------------------------------------------------------------
  logic   [    LANES-1:0]                lane_ok_r;
  part_t  [    LANES-1:0][NUM_BANKS-1:0] part_r;
  delta_t [NUM_BANKS-1:0]                ev_charged_r;
  delta_t [NUM_BANKS-1:0]                base_unfilled_r;
  delta_t [NUM_BANKS-1:0]                lane0_unfilled_r;
  delta_t [NUM_BANKS-1:0]                taken_unfilled_r;
  delta_t [NUM_BANKS-1:0]                refused_unfilled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ok_r          <= '0;
      part_r             <= '0;
      ev_charged_r       <= '0;
      base_unfilled_r    <= '0;
      lane0_unfilled_r   <= '0;
      taken_unfilled_r   <= '0;
      refused_unfilled_r <= '0;
      step_free_r        <= '0;
      limit_step_r       <= '0;
      free_less_r        <= '{default: delta_t'(BANK_SLOTS)};
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        limit_base_r[bank] <= fair_t'(16 * BANK_SLOTS);
      end
    end else begin
      lane_ok_r       <= lane_ok;
      part_r          <= ch2_part_r;
      base_unfilled_r <= base_unfilled;
      step_free_r     <= step_free;
      limit_base_r    <= limit_base_nxt;
      limit_step_r    <= limit_step_nxt;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        free_less_r[bank] <= free_now[bank] - claim_hold[bank];
        ev_charged_r[bank] <= ev_charged[bank][SLOT_CREDIT] + ev_charged[bank][SLOT_MAINT];
        lane0_unfilled_r[bank] <= delta_of_part(
            shared[0][bank]
        ) - delta_of_part(
            ch2_part_r[0][bank]
        );
        taken_unfilled_r[bank] <= delta_of_part(
            taken_shared[bank]
        ) - delta_of_part(
            ch2_part_r[1][bank]
        );
        refused_unfilled_r[bank] <= delta_of_part(
            shared[1][bank]
        ) - delta_of_part(
            ch2_part_r[1][bank]
        );
      end
    end
  end

  // The answer leaves from a register, a cycle after the decision, because the
  // chunk control block has most of a cycle of logic behind it
  assign o_charge_ok = lane_ok_r;

  kin_slot_totals u_totals (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ev_charged      (ev_charged_r),
      .i_ev_unfilled     (base_unfilled_r),
      .i_step_free       (step_free_r),
      .i_part            (part_r),
      .i_lane_ok         (lane_ok_r),
      .i_lane0_unfilled  (lane0_unfilled_r),
      .i_taken_unfilled  (taken_unfilled_r),
      .i_refused_unfilled(refused_unfilled_r),
      .o_free            (free_r),
      .o_avail           (o_avail),
      .o_unfilled        (o_unfilled)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Share and claim behind the registers of stage 3. A reset edge loads the
  // limit with the reset share's value, also after a reset of one cycle.
  logic   [     FAIR_W:0] limit_share_r;
  delta_t [NUM_BANKS-1:0] claim_hold_r;

  always_ff @(posedge i_clk) begin
    limit_share_r <= i_rst_n ? share_r : (FAIR_W + 1)'(16);
    claim_hold_r  <= i_rst_n ? claim_hold : '0;
  end

  a_no_charge_decided_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(sweep_r, 2) |-> ch2_valid_r == '0);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_no_credit_in_sweep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_credit[bank].valid);

    // The two parts of the fairness limit add up to the share of the lanes'
    // free count
    a_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        limit_base_r[bank] + limit_step_r[bank] == scaled(
        limit_share_r, fair_of(free_less_r[bank] + step_free_r[bank])
    ));

    // The lanes' copy of the free count differs only by a claim in progress
    a_free_less :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_less_r[bank] == free_r[bank] - claim_hold_r[bank]);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    for (genvar writer = 0; writer < LANES; writer++) begin : g_writer
      a_same_group :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          same_r[lane][writer] == (ch2_r[writer].group == ch1_r[lane].group));
    end
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
        a_event_groups :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            e1_match_r[lane][bank][slot] == (e1_group[bank][slot] == ch1_r[lane].group) &&
            e2_match_r[lane][bank][slot] == (e2_group[bank][slot] == ch1_r[lane].group));
      end
    end
  end

  a_pair_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_r == (ch1_r[0].group == ch1_r[1].group));

  a_lane1_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ch2_valid_r[0] |-> lane_ok[1] == (ch2_valid_r[1] && refused_bank_ok == '1));
`endif

endmodule
