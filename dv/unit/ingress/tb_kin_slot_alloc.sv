// =============================================================================
// tb_kin_slot_alloc.sv : slot allocator testbench with a chunk charge model
// =============================================================================

module tb_kin_slot_alloc;
  import kin_pkg::*;

  localparam int WATCHDOG = 600000;
  localparam int GROUPS = NUM_GROUPS;
  localparam int BANKS = NUM_BANKS;
  localparam int LANES = 2;

  // Pipeline timing of the allocator, in clock edges from the edge that
  // samples a request to the edge whose decisions it takes part in
  localparam int CHARGE_EDGES = 2;
  localparam int CREDIT_EDGES = 2;
  localparam int CLAIM_EDGES = 1;
  localparam int MAINT_EDGES = 3;
  localparam int CHECK_EDGES = 4;
  localparam int SWEEP_EDGES = NUM_GROUPS / 4;

  // Maintenance bounds stated by the specification, from the request edge
  localparam int CHECK_BOUND = 6;
  localparam int RELEASE_BOUND = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic        [       LANES-1:0]                charge_valid;
  kin_charge_t [       LANES-1:0]                charge;
  logic        [       LANES-1:0]                charge_ok;
  kin_credit_t [       BANKS-1:0]                credit;
  logic                                          return_valid;
  logic                                          return_ready;
  kin_return_t                                   return_item;
  logic                                          resv_valid;
  logic                                          resv_ready;
  kin_resv_t                                     resv;
  logic                                          resv_done;
  logic                                          resv_ok;
  logic                                          acct_valid;
  logic        [     GROUP_W-1:0]                acct_group;
  logic                                          acct_done;
  logic                                          acct_zero;
  logic        [      FAIR_W-1:0]                fair_num;
  logic        [CLAIM_TIME_W-1:0]                claim_time;
  logic        [       BANKS-1:0][ACCOUNT_W-1:0] avail;
  logic        [       BANKS-1:0][ACCOUNT_W-1:0] unfilled;

  kin_slot_alloc u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_charge_valid(charge_valid),
      .i_charge      (charge),
      .o_charge_ok   (charge_ok),
      .i_credit      (credit),
      .i_return_valid(return_valid),
      .o_return_ready(return_ready),
      .i_return      (return_item),
      .i_resv_valid  (resv_valid),
      .o_resv_ready  (resv_ready),
      .i_resv        (resv),
      .o_resv_done   (resv_done),
      .o_resv_ok     (resv_ok),
      .i_acct_valid  (acct_valid),
      .i_acct_group  (acct_group),
      .o_acct_done   (acct_done),
      .o_acct_zero   (acct_zero),
      .i_fair_num    (fair_num),
      .i_claim_time  (claim_time),
      .o_avail       (avail),
      .o_unfilled    (unfilled)
  );

  int edge_count = 0;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (edge %0d)", reason, edge_count);
    $fatal(1, reason);
  endfunction

  // ---------------------------------------------------------------------------
  // Account model
  // ---------------------------------------------------------------------------
  int acct          [ BANKS] [GROUPS];
  int pending       [ BANKS] [GROUPS];
  int reserve       [GROUPS];
  int children      [GROUPS];
  bit installed     [GROUPS];
  int charged_total [ BANKS];
  int unfilled_total[ BANKS];

  function automatic int max_i(input int left, input int right);
    return (left > right) ? left : right;
  endfunction

  function automatic int used_banks(input int group);
    return (children[group] >= BANKS) ? BANKS : children[group];
  endfunction

  function automatic int resv_in(input int group, input int bank);
    return (installed[group] && bank < used_banks(group)) ? reserve[group] : 0;
  endfunction

  // Children of a group of n in bank b, counted child by child
  function automatic int in_bank(input int n, input int bank);
    int count;
    count = 0;
    for (int child = 0; child < n; child++) if (child % BANKS == bank) count++;
    return count;
  endfunction

  function automatic int free_of(input int bank);
    return BANK_SLOTS - charged_total[bank] - unfilled_total[bank];
  endfunction

  function automatic void set_account(input int bank, input int group, input int value);
    int r;
    r = resv_in(group, bank);
    if (value < 0) fail("model account below zero");
    charged_total[bank] += value - acct[bank][group];
    unfilled_total[bank] += max_i(r - value, 0) - max_i(r - acct[bank][group], 0);
    acct[bank][group] = value;
  endfunction

  function automatic void set_reserve(input int group, input bit on, input int amount);
    for (int bank = 0; bank < BANKS; bank++) begin
      unfilled_total[bank] -= max_i(resv_in(group, bank) - acct[bank][group], 0);
    end
    installed[group] = on;
    reserve[group]   = amount;
    for (int bank = 0; bank < BANKS; bank++) begin
      unfilled_total[bank] += max_i(resv_in(group, bank) - acct[bank][group], 0);
    end
  endfunction

  // Claims
  bit claim_on [BANKS];
  int claim_grp[BANKS];
  int claim_amt[BANKS];
  int claim_age[BANKS];
  bit claim_new[BANKS];

  // ---------------------------------------------------------------------------
  // Scheduled requests
  // ---------------------------------------------------------------------------
  typedef enum int {
    EV_CREDIT,
    EV_RETURN,
    EV_RELEASE,
    EV_CHECK,
    EV_INSTALL,
    EV_APPLY
  } ev_kind_e;

  typedef struct {
    int       due;
    ev_kind_e kind;
    int       bank;
    int       group;
    int       count[BANKS];
    int       amount;
    int       n;
  } ev_t;

  typedef struct {
    int due;
    int lane;
    int group;
    int n;
    int beats;
    int reserve;
    bit refuse;
  } chg_t;

  ev_t events[$];
  chg_t charges[$];

  int answer_prev[LANES];  // -1 none, else the model's answer
  int install_result;
  int hold_now[BANKS];
  int hold_next[BANKS];
  int check_result;
  int charged_hist[2][BANKS];
  int unfilled_hist[2][BANKS];
  int hist_valid;
  int sweep_left;

  // Counts of the cases the rules distinguish
  int n_ok;
  int n_refused;
  int n_same_group;
  int n_overdraw;
  int n_fair_refused;
  int n_claim_refused;
  int n_claims_taken;
  int n_claims_lapsed;
  int n_no_share_ok;
  int n_multi_bank_refused;
  int n_returns;
  int n_install_over_lanes;
  int ok_by_group[GROUPS];

  // A lane charge in every bank against the given free counts and claims,
  // all or nothing; returns the answer and each bank's shared part
  function automatic bit decide(input chg_t c, input int free[BANKS], input int limit_share,
                                output int inc[BANKS], output bit short_bank[BANKS],
                                output bit fair_only);
    bit ok;
    int banks_short;
    bit fair_fail;
    ok          = 1'b1;
    fair_fail   = 1'b0;
    banks_short = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      int part;
      int a;
      int r;
      int shared_use;
      bit fit;
      bit fair;
      bit covered;
      part = in_bank(c.n, bank) * c.beats;
      a = acct[bank][c.group];
      r = (part != 0) ? c.reserve : 0;
      inc[bank] = max_i(a + part, r) - max_i(a, r);
      short_bank[bank] = 1'b0;
      if (inc[bank] == 0) continue;
      shared_use = max_i(a - r, 0);
      fit = (inc[bank] <= free[bank]);
      fair = (shared_use == 0) || (16 * shared_use < limit_share * free[bank]);
      covered = !claim_on[bank] || claim_grp[bank] == c.group ||
          (free[bank] - inc[bank] >= claim_amt[bank]);
      short_bank[bank] = !fit;
      if (!fit) banks_short++;
      if (fit && !fair) fair_fail = 1'b1;
      if (!(fit && fair && covered)) ok = 1'b0;
    end
    fair_only = !ok && fair_fail && banks_short == 0;
    return ok;
  endfunction

  function automatic void apply_charge(input chg_t c, input bit ok, input int inc[BANKS],
                                       input bit short_bank[BANKS], input bit claims_enabled);
    for (int bank = 0; bank < BANKS; bank++) begin
      int part;
      part = in_bank(c.n, bank) * c.beats;
      if (ok && part != 0) begin
        set_account(bank, c.group, acct[bank][c.group] + part);
        if (claim_on[bank] && claim_grp[bank] == c.group) claim_on[bank] = 1'b0;
      end else if (!ok && short_bank[bank] && !claim_on[bank] && claims_enabled) begin
        claim_on[bank]  = 1'b1;
        claim_grp[bank] = c.group;
        claim_amt[bank] = inc[bank];
        claim_age[bank] = 0;
        claim_new[bank] = 1'b1;
        n_claims_taken++;
      end
    end
  endfunction

  int share;
  int claim_limit;

  // Decisions of one clock edge: the credit slot, the maintenance slot, then
  // lane 0 and lane 1, the free counts of the lanes taken before the edge
  function automatic void model_edge();
    int free_before[BANKS];
    chg_t lane_chg[LANES];
    bit lane_has[LANES];
    ev_t install_ev;
    bit install_due;
    ev_t apply_ev;
    bit apply_due;

    for (int bank = 0; bank < BANKS; bank++) begin
      free_before[bank] = free_of(bank);
      claim_new[bank]   = 1'b0;
    end
    install_due = 1'b0;
    apply_due   = 1'b0;

    // Credit slot first, then the maintenance slot
    for (int pass = 0; pass < 2; pass++) begin
      for (int index = 0; index < events.size(); index++) begin
        ev_t ev;
        ev = events[index];
        if (ev.due != edge_count) continue;
        if ((pass == 0) != (ev.kind == EV_CREDIT)) continue;
        case (ev.kind)
          EV_CREDIT: begin
            set_account(ev.bank, ev.group, acct[ev.bank][ev.group] - ev.count[0]);
            pending[ev.bank][ev.group] -= ev.count[0];
          end
          EV_RETURN: begin
            for (int bank = 0; bank < BANKS; bank++) begin
              set_account(bank, ev.group, acct[bank][ev.group] - ev.count[bank]);
              pending[bank][ev.group] -= ev.count[bank];
            end
            n_returns++;
          end
          EV_RELEASE: set_reserve(ev.group, 1'b0, 0);
          EV_CHECK: begin
            check_result = 1;
            for (int bank = 0; bank < BANKS; bank++) begin
              if (acct[bank][ev.group] != 0) check_result = 0;
            end
          end
          EV_INSTALL: begin
            install_ev  = ev;
            install_due = 1'b1;
          end
          EV_APPLY: begin
            apply_ev  = ev;
            apply_due = 1'b1;
          end
          default: ;
        endcase
      end
    end
    for (int index = events.size() - 1; index >= 0; index--) begin
      if (events[index].due == edge_count) events.delete(index);
    end

    lane_has[0] = 1'b0;
    lane_has[1] = 1'b0;
    for (int index = 0; index < charges.size(); index++) begin
      if (charges[index].due == edge_count) begin
        lane_chg[charges[index].lane] = charges[index];
        lane_has[charges[index].lane] = 1'b1;
      end
    end
    for (int index = charges.size() - 1; index >= 0; index--) begin
      if (charges[index].due == edge_count) charges.delete(index);
    end

    // Reservation claim against the slots charged before it, and the lanes
    // decided after it. The lanes of this edge see the claim whatever its
    // outcome, and those of the next edge see it if it fits. Its slots are
    // taken at the next edge.
    for (int bank = 0; bank < BANKS; bank++) begin
      hold_now[bank]  = hold_next[bank];
      hold_next[bank] = 0;
    end
    if (install_due) begin
      bit fits;
      fits = 1'b1;
      for (int bank = 0; bank < install_ev.n && bank < BANKS; bank++) begin
        if (free_before[bank] < install_ev.amount) fits = 1'b0;
        hold_now[bank] = install_ev.amount;
      end
      // Installs that fit only because the charges in the lanes are not
      // counted before their decisions
      if (fits) begin
        bit over;
        over = 1'b0;
        for (int bank = 0; bank < install_ev.n && bank < BANKS; bank++) begin
          int take;
          take = 0;
          foreach (charges[index]) begin
            if (charges[index].due <= edge_count + 1 && !charges[index].refuse) begin
              take += in_bank(charges[index].n, bank) * charges[index].beats;
            end
          end
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane_has[lane] && !lane_chg[lane].refuse) begin
              take += in_bank(lane_chg[lane].n, bank) * lane_chg[lane].beats;
            end
          end
          if (free_before[bank] - take < install_ev.amount) over = 1'b1;
        end
        if (over) n_install_over_lanes++;
      end
      for (int bank = 0; bank < install_ev.n && bank < BANKS; bank++) begin
        if (fits) hold_next[bank] = install_ev.amount;
      end
      install_result = int'(fits);
      if (fits) begin
        ev_t ev;
        ev      = install_ev;
        ev.due  = edge_count + 1;
        ev.kind = EV_APPLY;
        events.push_back(ev);
      end
    end

    // Lanes
    begin
      int free[BANKS];
      int free_held[BANKS];
      bit ok0;
      ok0  = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) free[bank] = free_before[bank] - hold_now[bank];
      free_held = free;
      for (int lane = 0; lane < LANES; lane++) begin
        answer_prev[lane] = -1;
        if (!lane_has[lane]) continue;
        if (lane_chg[lane].refuse) begin
          answer_prev[lane] = 0;
          continue;
        end
        begin
          int inc[BANKS];
          bit short_bank[BANKS];
          bit fair_only;
          bit ok;
          bit alone;
          bit no_share;
          no_share = 1'b1;
          for (int bank = 0; bank < BANKS; bank++) begin
            if (acct[bank][lane_chg[lane].group] > lane_chg[lane].reserve) no_share = 1'b0;
          end
          ok = decide(lane_chg[lane], free, share, inc, short_bank, fair_only);
          if (lane == 1 && ok0 && lane_chg[0].group == lane_chg[1].group) n_same_group++;
          if (lane == 1 && ok0 && !ok) begin
            int inc_alone[BANKS];
            bit short_alone[BANKS];
            bit fair_alone;
            int save[BANKS];
            // Would lane 1 have fitted before lane 0 took its slots?
            for (int bank = 0; bank < BANKS; bank++) begin
              save[bank] = acct[bank][lane_chg[0].group];
            end
            for (int bank = 0; bank < BANKS; bank++) begin
              acct[bank][lane_chg[0].group] -= in_bank(lane_chg[0].n, bank) * lane_chg[0].beats;
            end
            alone = decide(lane_chg[1], free_held, share, inc_alone, short_alone, fair_alone);
            for (int bank = 0; bank < BANKS; bank++) begin
              acct[bank][lane_chg[0].group] = save[bank];
            end
            if (alone) n_overdraw++;
          end
          if (fair_only) n_fair_refused++;
          if (!ok) begin
            int short_count;
            short_count = 0;
            for (int bank = 0; bank < BANKS; bank++) if (short_bank[bank]) short_count++;
            if (!fair_only && short_count == 0) n_claim_refused++;
            if (used_banks(lane_chg[lane].group) > 1) n_multi_bank_refused++;
          end else begin
            bit takes_shared;
            takes_shared = 1'b0;
            for (int bank = 0; bank < BANKS; bank++) if (inc[bank] != 0) takes_shared = 1'b1;
            if (no_share && takes_shared) n_no_share_ok++;
            ok_by_group[lane_chg[lane].group]++;
          end
          apply_charge(lane_chg[lane], ok, inc, short_bank, claim_limit != 0);
          answer_prev[lane] = int'(ok);
          if (ok) n_ok++;
          else n_refused++;
          if (lane == 0) begin
            ok0 = ok;
            if (ok) for (int bank = 0; bank < BANKS; bank++) free[bank] -= inc[bank];
          end
        end
      end
    end

    if (apply_due) set_reserve(apply_ev.group, 1'b1, apply_ev.amount);

    // Claims lapse after their lifetime, or at once without claims
    for (int bank = 0; bank < BANKS; bank++) begin
      if (claim_on[bank] && !claim_new[bank]) begin
        if (claim_age[bank] + 1 >= claim_limit || claim_limit == 0) begin
          claim_on[bank] = 1'b0;
          n_claims_lapsed++;
        end else begin
          claim_age[bank]++;
        end
      end
    end
  endfunction

  function automatic void model_reset();
    for (int group = 0; group < GROUPS; group++) begin
      installed[group] = 1'b0;
      reserve[group]   = 0;
      children[group]  = 1;
      for (int bank = 0; bank < BANKS; bank++) begin
        acct[bank][group]    = 0;
        pending[bank][group] = 0;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      charged_total[bank]  = 0;
      unfilled_total[bank] = 0;
      claim_on[bank]       = 1'b0;
      hold_now[bank]       = 0;
      hold_next[bank]      = 0;
    end
    events.delete();
    charges.delete();
    answer_prev[0] = -1;
    answer_prev[1] = -1;
    hist_valid     = 0;
    sweep_left     = SWEEP_EDGES;
    share          = 16;
    claim_limit    = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor: checks at every edge, then the model's decisions of the edge
  // ---------------------------------------------------------------------------
  int check_started;
  int check_seen_done;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > WATCHDOG) fail("watchdog");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // Answers of the decisions at the last edge
      for (int lane = 0; lane < LANES; lane++) begin
        if (answer_prev[lane] < 0 && charge_ok[lane]) fail("answer without a charge");
        if (answer_prev[lane] >= 0 && charge_ok[lane] != answer_prev[lane][0]) begin
          fail($sformatf(
               "lane %0d answered %0b, model %0d", lane, charge_ok[lane], answer_prev[lane]));
        end
      end

      // Pool status two edges behind the decisions, and reservations honoured
      for (int bank = 0; bank < BANKS; bank++) begin
        if (unfilled[bank] > avail[bank]) fail($sformatf("bank %0d unfilled above avail", bank));
        if (hist_valid >= 2) begin
          if (int'(avail[bank]) != BANK_SLOTS - charged_hist[1][bank]) begin
            fail($sformatf(
                 "bank %0d avail %0d, model %0d",
                 bank,
                 avail[bank],
                 BANK_SLOTS - charged_hist[1][bank]
                 ));
          end
          if (int'(unfilled[bank]) != unfilled_hist[1][bank]) begin
            fail($sformatf(
                 "bank %0d unfilled %0d, model %0d", bank, unfilled[bank], unfilled_hist[1][bank]));
          end
        end
      end

      model_edge();

      for (int bank = 0; bank < BANKS; bank++) begin
        charged_hist[1][bank]  = charged_hist[0][bank];
        unfilled_hist[1][bank] = unfilled_hist[0][bank];
        charged_hist[0][bank]  = charged_total[bank];
        unfilled_hist[0][bank] = unfilled_total[bank];
      end
      if (hist_valid < 2) hist_valid++;

      // Fair share and claim lifetime as registered at this edge
      share       = (fair_num == '0) ? 16 : int'(fair_num);
      claim_limit = 16 * int'(claim_time);

      // Requests sampled at this edge
      for (int lane = 0; lane < LANES; lane++) begin
        if (charge_valid[lane]) begin
          chg_t c;
          c.due     = edge_count + CHARGE_EDGES;
          c.lane    = lane;
          c.group   = int'(charge[lane].group);
          c.n       = int'(charge[lane].children);
          c.beats   = int'(charge[lane].beats);
          c.reserve = int'(charge[lane].reserve);
          c.refuse  = (sweep_left > 0);
          charges.push_back(c);
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (credit[bank].valid) begin
          ev_t ev;
          ev.due      = edge_count + CREDIT_EDGES;
          ev.kind     = EV_CREDIT;
          ev.bank     = bank;
          ev.group    = int'(credit[bank].group);
          ev.count[0] = int'(credit[bank].count);
          events.push_back(ev);
        end
      end
      if (return_valid && return_ready) begin
        ev_t ev;
        ev.due   = edge_count + MAINT_EDGES;
        ev.kind  = EV_RETURN;
        ev.group = int'(return_item.group);
        for (int bank = 0; bank < BANKS; bank++) begin
          ev.count[bank] = 0;
          for (int child = bank; child < MAX_CHILDREN; child += BANKS) begin
            if (return_item.missing[child]) ev.count[bank] += int'(return_item.beats);
          end
        end
        events.push_back(ev);
      end
      if (resv_valid && resv_ready) begin
        ev_t ev;
        ev.group  = int'(resv.group);
        ev.amount = int'(resv.amount);
        ev.n      = 0;
        for (int bank = 0; bank < BANKS; bank++) if (resv.banks[bank]) ev.n = bank + 1;
        if (resv.claim) begin
          ev.due  = edge_count + CLAIM_EDGES;
          ev.kind = EV_INSTALL;
        end else begin
          ev.due  = edge_count + MAINT_EDGES;
          ev.kind = EV_RELEASE;
        end
        events.push_back(ev);
      end
      if (acct_valid) begin
        ev_t ev;
        ev.due   = edge_count + CHECK_EDGES;
        ev.kind  = EV_CHECK;
        ev.group = int'(acct_group);
        events.push_back(ev);
        check_started = edge_count;
      end
      if (acct_done) check_seen_done = edge_count;
      if (sweep_left > 0) sweep_left--;
    end
  end

  // ---------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------
  task automatic idle_traffic();
    charge_valid = '0;
    for (int bank = 0; bank < BANKS; bank++) credit[bank] = '0;
  endtask

  task automatic quiet(input int cycles);
    @(negedge clk);
    idle_traffic();
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drive_charge(input int lane, input int group, input int beats);
    charge_valid[lane]    = 1'b1;
    charge[lane].group    = GROUP_W'(group);
    charge[lane].children = NCHILD_W'(children[group]);
    charge[lane].beats    = BEATS_W'(beats);
    charge[lane].reserve  = ACCOUNT_W'(installed[group] ? reserve[group] : 0);
  endtask

  // Credit of up to the slots the model holds and no credit is already taking
  function automatic bit drive_credit(input int bank, input int group, input int most);
    int room;
    int count;
    if (credit[bank].valid) return 1'b0;
    room = acct[bank][group] - pending[bank][group];
    if (room <= 0) return 1'b0;
    count = $urandom_range(1, (room < most) ? room : most);
    credit[bank].valid = 1'b1;
    credit[bank].group = GROUP_W'(group);
    credit[bank].count = BEATS_W'(count);
    pending[bank][group] += count;
    return 1'b1;
  endfunction

  task automatic wait_edges(input int limit, ref logic flag, input string what);
    int waited;
    waited = 0;
    while (!flag) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail({what, " not done"});
    end
  endtask

  task automatic install(input int group, input int n, input int amount, input int want);
    int banks;
    int waited;
    @(negedge clk);
    banks = (n >= BANKS) ? BANKS : n;
    resv_valid = 1'b1;
    resv.claim = 1'b1;
    resv.group = GROUP_W'(group);
    resv.amount = ACCOUNT_W'(amount);
    for (int bank = 0; bank < BANKS; bank++) resv.banks[bank] = (bank < banks);
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > 5000) fail("reservation not taken");
    end while (!resv_ready);
    @(negedge clk);
    resv_valid = 1'b0;
    children[group] = n;
    wait_edges(100, resv_done, "install");
    if (resv_ok != install_result[0]) begin
      fail($sformatf("install of group %0d answered %0b, model %0d", group, resv_ok, install_result
           ));
    end
    if (want >= 0 && resv_ok != want[0]) fail("install answer differs from the test");
  endtask

  task automatic release_group(input int group, input bit bounded);
    int waited;
    int taken_at;
    @(negedge clk);
    resv_valid  = 1'b1;
    resv.claim  = 1'b0;
    resv.group  = GROUP_W'(group);
    resv.amount = '0;
    for (int bank = 0; bank < BANKS; bank++) resv.banks[bank] = (bank < used_banks(group));
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > 5000) fail("release not taken");
    end while (!resv_ready);
    taken_at = edge_count;
    @(negedge clk);
    resv_valid = 1'b0;
    wait_edges(100, resv_done, "release");
    if (!resv_ok) fail("release refused");
    if (bounded && edge_count - taken_at > RELEASE_BOUND) begin
      fail($sformatf("release took %0d edges", edge_count - taken_at));
    end
  endtask

  task automatic check_account(input int group, input int want, input bit bounded);
    @(negedge clk);
    acct_valid = 1'b1;
    acct_group = GROUP_W'(group);
    @(negedge clk);
    acct_valid = 1'b0;
    wait_edges(200, acct_done, "account check");
    if (acct_zero != check_result[0]) begin
      fail($sformatf(
           "account check of group %0d gave %0b, model %0d", group, acct_zero, check_result));
    end
    if (want >= 0 && acct_zero != want[0]) fail("account check differs from the test");
    @(negedge clk);
    if (bounded && check_seen_done - check_started != CHECK_BOUND) begin
      fail($sformatf("account check took %0d edges", check_seen_done - check_started));
    end
  endtask

  // Return of the given missing children, from a falling edge; each bank's
  // share must be held
  task automatic give_return(input int group, input logic [MAX_CHILDREN-1:0] missing,
                             input int beats);
    int waited;
    for (int bank = 0; bank < BANKS; bank++) begin
      int count;
      count = 0;
      for (int child = bank; child < MAX_CHILDREN; child += BANKS) begin
        if (missing[child]) count += beats;
      end
      if (acct[bank][group] - pending[bank][group] < count) fail("test returns slots not held");
      pending[bank][group] += count;
    end
    return_valid        = 1'b1;
    return_item.group   = GROUP_W'(group);
    return_item.missing = missing;
    return_item.beats   = BEATS_W'(beats);
    waited              = 0;
    do begin
      @(posedge clk);
      if (++waited > 5000) fail("return not taken");
    end while (!return_ready);
    @(negedge clk);
    return_valid = 1'b0;
    // The return holds the maintenance slot for MAINT_EDGES after it is taken
    repeat (MAINT_EDGES - 1) @(negedge clk);
  endtask

  // Random return within what the group holds
  task automatic random_return(input int group);
    logic [MAX_CHILDREN-1:0] missing;
    int beats;
    beats   = $urandom_range(1, 4);
    missing = '0;
    for (int child = 0; child < children[group]; child++) begin
      int bank;
      int count;
      bank  = child % BANKS;
      count = 0;
      for (int other = bank; other < child; other += BANKS) if (missing[other]) count += beats;
      if ($urandom_range(
              0, 1
          ) == 1 && acct[bank][group] - pending[bank][group] - 4 >= count + beats) begin
        missing[child] = 1'b1;
      end
    end
    if (missing != '0) give_return(group, missing, beats);
  endtask

  // Credits back everything the listed groups hold
  task automatic drain(input int first, input int last);
    bit busy;
    do begin
      @(negedge clk);
      idle_traffic();
      busy = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int group = first; group <= last; group++) begin
          if (acct[bank][group] - pending[bank][group] > 0) begin
            void'(drive_credit(bank, group, 32));
            busy = 1'b1;
            break;
          end
        end
      end
    end while (busy);
    quiet(6);
  endtask

  // Drain groups 0 to 9, check and release them, and expect an empty pool
  task automatic drain_and_release();
    quiet(6);
    drain(0, 9);
    for (int group = 0; group < 10; group++) begin
      check_account(group, 1, 1'b0);
      release_group(group, 1'b0);
    end
    quiet(6);
    for (int bank = 0; bank < BANKS; bank++) begin
      if (avail[bank] != ACCOUNT_W'(BANK_SLOTS) || unfilled[bank] != '0) fail("pool not empty");
    end
  endtask

  function automatic int lowest_free();
    int low;
    low = BANK_SLOTS;
    for (int bank = 0; bank < BANKS; bank++) low = (free_of(bank) < low) ? free_of(bank) : low;
    return low;
  endfunction

  // Random traffic on both lanes over a group range, with credits
  task automatic traffic(input int cycles, input int first, input int last, input int rate,
                         input int credit_rate, input int most_beats);
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      idle_traffic();
      for (int lane = 0; lane < LANES; lane++) begin
        if ($urandom_range(0, 99) < rate) begin
          drive_charge(lane, $urandom_range(first, last), $urandom_range(1, most_beats));
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if ($urandom_range(0, 99) < credit_rate) begin
          void'(drive_credit(bank, $urandom_range(first, last), 32));
        end
      end
    end
    @(negedge clk);
    idle_traffic();
  endtask

  // ---------------------------------------------------------------------------
  // Large charges against a stream of small ones
  // ---------------------------------------------------------------------------
  // The small groups ask for more slots than their credits give back, so the
  // pool stays near full while the stream runs
  task automatic small_stream(input int cycles, input int big, input int big_every,
                              output int big_ok);
    int start_ok;
    start_ok = ok_by_group[big];
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      idle_traffic();
      if (step % big_every == 0) begin
        drive_charge(0, big, 32);
      end else begin
        drive_charge(0, 300 + $urandom_range(0, 15), $urandom_range(4, 8));
      end
      drive_charge(1, 300 + $urandom_range(0, 15), $urandom_range(4, 8));
      for (int bank = 0; bank < BANKS; bank++) begin
        if (!drive_credit(bank, big, 32)) begin
          void'(drive_credit(bank, 300 + $urandom_range(0, 15), 8));
        end
      end
    end
    @(negedge clk);
    idle_traffic();
    big_ok = ok_by_group[big] - start_ok;
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic reset_pulse(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_traffic();
    resv_valid   = 1'b0;
    return_valid = 1'b0;
    acct_valid   = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_sweep();
    int waited;
    waited = 0;
    while (!resv_ready) begin
      @(posedge clk);
      if (++waited > SWEEP_EDGES + 10) fail("sweep did not end");
    end
  endtask

  task automatic install_groups(input int first, input int last, input int most_reserve);
    for (int group = first; group <= last; group++) begin
      install(group, $urandom_range(1, 32), $urandom_range(0, most_reserve), 1);
    end
  endtask

  task automatic report(input string phase);
    $display(
        "%s: ok %0d refused %0d, same group %0d, overdraw %0d, fair %0d, claim %0d, claims %0d/%0d lapsed, no share %0d, multi-bank refused %0d, returns %0d",
        phase, n_ok, n_refused, n_same_group, n_overdraw, n_fair_refused, n_claim_refused,
        n_claims_taken, n_claims_lapsed, n_no_share_ok, n_multi_bank_refused, n_returns);
  endtask

  // ---------------------------------------------------------------------------
  // Reset of one cycle
  // ---------------------------------------------------------------------------
  // Charges run with a fair share other than 16/16, then reset is low at
  // exactly one rising edge. The allocator must sweep, install and charge as
  // after a longer reset.
  task automatic one_cycle_reset();
    fair_num = 4'd5;
    quiet(4);
    install_groups(0, 9, 20);
    traffic(400, 0, 9, 80, 60, 32);
    reset_pulse(1);
    rst_n = 1'b1;
    wait_sweep();
    install_groups(0, 9, 20);
    traffic(1500, 0, 9, 70, 60, 32);
    drain_and_release();
    report("one-cycle reset");
  endtask

  // ---------------------------------------------------------------------------
  // Installs beside charges
  // ---------------------------------------------------------------------------
  // Both lanes charge large chunks at full rate and credits lag, so the pool
  // stays near full and the charges in the lanes often exceed the free count.
  // A reserve of 0 must always fit, and every answer must follow the model,
  // which counts only the slots charged before the install.
  task automatic install_busy();
    int reserve_zero;
    fair_num = 4'd0;
    quiet(4);
    for (int group = 100; group < 116; group++) install(group, 32, 0, 1);
    traffic(300, 100, 115, 100, 20, 32);
    reserve_zero = 0;
    fork
      traffic(12000, 100, 115, 100, 25, 32);
      begin
        for (int index = 0; index < 96; index++) begin
          int group;
          group = 120 + index;
          repeat ($urandom_range(20, 100)) @(negedge clk);
          if (index % 3 == 2) begin
            install(group, $urandom_range(1, 32), $urandom_range(1, 60), -1);
          end else begin
            install(group, $urandom_range(1, 32), 0, 1);
            reserve_zero++;
          end
        end
      end
    join
    quiet(6);
    report("installs beside charges");
    $display("installs: %0d of reserve 0, %0d fitted only with the lanes' charges undecided",
             reserve_zero, n_install_over_lanes);
    if (n_install_over_lanes < 10) fail("too few installs met charges above the free count");
    drain(100, 115);
  endtask

  initial begin
    int big_ok;
    int got;

    charge_valid         = '0;
    charge               = '0;
    credit               = '0;
    return_valid         = 1'b0;
    return_item          = '0;
    resv_valid           = 1'b0;
    resv                 = '0;
    acct_valid           = 1'b0;
    acct_group           = '0;
    fair_num             = 4'd0;
    claim_time           = CLAIM_TIME_W'(64);
    n_ok                 = 0;
    n_refused            = 0;
    n_same_group         = 0;
    n_overdraw           = 0;
    n_fair_refused       = 0;
    n_claim_refused      = 0;
    n_claims_taken       = 0;
    n_claims_lapsed      = 0;
    n_no_share_ok        = 0;
    n_multi_bank_refused = 0;
    n_returns            = 0;
    n_install_over_lanes = 0;
    for (int group = 0; group < GROUPS; group++) ok_by_group[group] = 0;
    model_reset();

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_sweep();

    if ($test$plusargs("one_cycle_reset")) begin
      one_cycle_reset();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("install_busy")) begin
      install_busy();
      $display("TEST PASSED");
      $finish;
    end

    // -------------------------------------------------------------------------
    // Multi-bank charges of 1 to 32 children, one at a time, then in pairs
    // -------------------------------------------------------------------------
    install_groups(0, 39, 20);
    fair_num = 4'd8;
    quiet(4);
    for (int step = 0; step < 1500; step++) begin
      int group;
      group = $urandom_range(0, 39);
      @(negedge clk);
      idle_traffic();
      if ($urandom_range(0, 3) != 0) begin
        drive_charge($urandom_range(0, 1), group, $urandom_range(1, 32));
      end else begin
        for (int bank = 0; bank < BANKS; bank++) void'(drive_credit(bank, group, 32));
      end
      if (step % 7 == 0) quiet(3);
    end
    quiet(4);
    report("sparse");
    if (n_ok < 100 || n_refused < 50) fail("sparse charges did not reach both outcomes");

    // Two charges in one cycle, of one group and of two groups
    for (int step = 0; step < 3000; step++) begin
      int group;
      group = $urandom_range(0, 39);
      @(negedge clk);
      idle_traffic();
      drive_charge(0, group, $urandom_range(1, 32));
      drive_charge(1, ($urandom_range(0, 2) == 0) ? group : $urandom_range(0, 39), $urandom_range(
                   1, 32));
      for (int bank = 0; bank < BANKS; bank++) begin
        void'(drive_credit(bank, $urandom_range(0, 39), 32));
      end
    end
    quiet(4);
    report("pairs");
    if (n_same_group < 50) fail("too few same-group pairs charged");
    if (n_overdraw < 5) fail("too few pairs that overdraw a bank together");
    if (n_multi_bank_refused < 20) fail("too few multi-bank refusals");
    drain(0, 39);

    // -------------------------------------------------------------------------
    // Fair share before the charge, and a group with no shared use
    // -------------------------------------------------------------------------
    fair_num = 4'd2;
    quiet(4);
    install(50, 8, 0, 1);
    install(51, 8, 0, 1);
    begin
      int refused_fair;
      refused_fair = n_fair_refused;
      for (int step = 0; step < 200; step++) begin
        @(negedge clk);
        idle_traffic();
        drive_charge(0, 50, 16);
        quiet(3);
      end
      $display("fair: hot group holds %0d shared slots of bank 0, %0d free", acct[0][50], free_of(0
               ));
      if (n_fair_refused == refused_fair) fail("hot group never refused by the share");
      // A group without shared use is charged while slots are free
      got = n_no_share_ok;
      @(negedge clk);
      drive_charge(1, 51, 32);
      quiet(4);
      if (n_no_share_ok != got + 1) fail("group with no shared use refused");
    end
    drain(50, 51);
    fair_num = 4'd0;
    quiet(4);

    // -------------------------------------------------------------------------
    // Claims: a 32-child chunk against a stream of small charges
    // -------------------------------------------------------------------------
    install(60, 32, 0, 1);
    for (int group = 300; group < 316; group++) install(group, 8, 0, 1);
    small_stream(6000, 60, 40, big_ok);
    report("claim stream");
    $display("claims: 32-child chunk charged %0d times", big_ok);
    if (big_ok == 0) fail("32-child chunk never charged through the claim");
    if (n_claims_taken == 0) fail("no claim taken");
    quiet(4);
    drain(300, 315);
    drain(60, 60);

    // Without claims the same stream keeps the large chunk out
    claim_time = '0;
    quiet(4);
    got = n_claims_taken;
    small_stream(3000, 60, 40, big_ok);
    $display("no claims: 32-child chunk charged %0d times", big_ok);
    if (n_claims_taken != got) fail("claim taken with CLAIM_TIME 0");
    quiet(4);
    drain(300, 315);
    drain(60, 60);

    // Claim lifetime: a short lifetime lapses under the model's eye
    claim_time = CLAIM_TIME_W'(1);
    quiet(4);
    got = n_claims_lapsed;
    small_stream(3000, 60, 40, big_ok);
    report("short claims");
    if (n_claims_lapsed == got) fail("no claim lapsed");
    quiet(4);
    drain(300, 315);
    drain(60, 60);
    claim_time = CLAIM_TIME_W'(64);
    quiet(4);

    // -------------------------------------------------------------------------
    // Returns, then an account check that reads zero
    // -------------------------------------------------------------------------
    install(70, 16, 10, 1);
    @(negedge clk);
    drive_charge(0, 70, 5);
    quiet(4);
    if (acct[0][70] != 10) fail("return set-up charge refused");
    check_account(70, 0, 1'b1);
    // Children 0 to 3 were stored and freed, the other twelve never written
    @(negedge clk);
    for (int bank = 0; bank < 4; bank++) begin
      credit[bank] = '{valid: 1'b1, group: GROUP_W'(70), count: BEATS_W'(5)};
      pending[bank][70] += 5;
    end
    quiet(2);
    give_return(70, 32'h0000_FFF0, 5);
    check_account(70, 1, 1'b1);

    // -------------------------------------------------------------------------
    // Maintenance bound with a credit in every bank every cycle
    // -------------------------------------------------------------------------
    @(negedge clk);
    drive_charge(0, 70, 6);
    quiet(4);
    if (acct[0][70] != 12) fail("bound set-up charge refused");
    for (int group = 80; group < 88; group++) install(group, 8, 0, 1);
    for (int step = 0; step < 60; step++) begin
      @(negedge clk);
      idle_traffic();
      drive_charge(0, 80 + (step % 8), 32);
      drive_charge(1, 80 + ((step + 3) % 8), 32);
    end
    quiet(4);
    fork
      begin : credits_every_cycle
        for (int step = 0; step < 400; step++) begin
          @(negedge clk);
          idle_traffic();
          for (int bank = 0; bank < BANKS; bank++) begin
            if (!drive_credit(bank, 80 + (step + bank) % 8, 1)) fail("credit stream ran dry");
          end
        end
        @(negedge clk);
        idle_traffic();
      end
      begin
        repeat (20) @(negedge clk);
        check_account(70, 0, 1'b1);
        give_return(70, 32'h0000_FFFF, 6);
        check_account(70, 1, 1'b1);
        release_group(70, 1'b1);
        check_account(81, -1, 1'b1);
      end
    join
    quiet(6);
    drain(80, 87);
    for (int group = 80; group < 88; group++) begin
      check_account(group, 1, 1'b1);
      release_group(group, 1'b1);
    end
    $display("maintenance: checks took %0d edges and releases at most %0d with credits every cycle",
             CHECK_BOUND, RELEASE_BOUND);

    // -------------------------------------------------------------------------
    // Dense random traffic with returns, checks and installs beside it
    // -------------------------------------------------------------------------
    fair_num = 4'd6;
    quiet(4);
    fork
      traffic(20000, 0, 39, 80, 70, 32);
      begin
        for (int round = 0; round < 60; round++) begin
          repeat ($urandom_range(100, 400)) @(negedge clk);
          random_return($urandom_range(0, 39));
          if (round % 6 == 0) begin
            install(200 + round, $urandom_range(1, 32), $urandom_range(0, 40), -1);
          end
        end
      end
    join
    quiet(6);
    report("dense");

    // -------------------------------------------------------------------------
    // Reset in mid-traffic, and a charge in the first cycle after it
    // -------------------------------------------------------------------------
    traffic(150, 0, 39, 90, 70, 32);
    reset_pulse(3);
    rst_n = 1'b1;
    drive_charge(0, 5, 4);
    drive_charge(1, 6, 4);
    @(negedge clk);
    idle_traffic();
    quiet(4);
    if (resv_ready) fail("reservations taken during the sweep");
    wait_sweep();
    install_groups(0, 9, 30);
    traffic(2000, 0, 9, 70, 60, 32);
    drain_and_release();
    report("final");

    $display("TEST PASSED");
    $finish;
  end

endmodule
