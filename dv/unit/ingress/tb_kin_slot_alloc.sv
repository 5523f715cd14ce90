// =============================================================================
// tb_kin_slot_alloc.sv : slot allocator testbench with an account model
// =============================================================================

module tb_kin_slot_alloc;
  import kin_pkg::*;

  localparam int WATCHDOG = 300000;
  localparam int GROUPS = NUM_GROUPS;
  localparam int BANKS = NUM_BANKS;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic        [        1:0]                charge_valid;
  logic        [        1:0][   BANK_W-1:0] charge_bank;
  logic        [        1:0][  GROUP_W-1:0] charge_group;
  logic        [        1:0][  BEATS_W-1:0] charge_beats;
  logic        [        1:0][ACCOUNT_W-1:0] charge_reserve;
  logic        [        1:0]                charge_ok;
  kin_credit_t [  BANKS-1:0]                credit;
  logic                                     resv_valid;
  logic                                     resv_ready;
  kin_resv_t                                resv;
  logic                                     resv_done;
  logic                                     resv_ok;
  logic                                     acct_valid;
  logic        [GROUP_W-1:0]                acct_group;
  logic                                     acct_done;
  logic                                     acct_zero;
  logic        [ FAIR_W-1:0]                fair_num;
  logic        [  BANKS-1:0][ACCOUNT_W-1:0] avail;
  logic        [  BANKS-1:0][ACCOUNT_W-1:0] unfilled;

  kin_slot_alloc u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_charge_valid  (charge_valid),
      .i_charge_bank   (charge_bank),
      .i_charge_group  (charge_group),
      .i_charge_beats  (charge_beats),
      .i_charge_reserve(charge_reserve),
      .o_charge_ok     (charge_ok),
      .i_credit        (credit),
      .i_resv_valid    (resv_valid),
      .o_resv_ready    (resv_ready),
      .i_resv          (resv),
      .o_resv_done     (resv_done),
      .o_resv_ok       (resv_ok),
      .i_acct_valid    (acct_valid),
      .i_acct_group    (acct_group),
      .o_acct_done     (acct_done),
      .o_acct_zero     (acct_zero),
      .i_fair_num      (fair_num),
      .o_avail         (avail),
      .o_unfilled      (unfilled)
  );

  int cycle = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Account model
  // ---------------------------------------------------------------------------
  int account[BANKS][GROUPS];
  int reserve[GROUPS];
  int used_banks[GROUPS];
  bit installed[GROUPS];

  function automatic int resv_in(input int group, input int bank);
    return (installed[group] && bank < used_banks[group]) ? reserve[group] : 0;
  endfunction

  function automatic int max_i(input int left, input int right);
    return (left > right) ? left : right;
  endfunction

  // Free shared slots: the bank less every group's larger of use and reservation
  function automatic int shared_free(input int bank);
    int taken;
    taken = 0;
    for (int group = 0; group < GROUPS; group++) begin
      taken += max_i(account[bank][group], resv_in(group, bank));
    end
    return BANK_SLOTS - taken;
  endfunction

  function automatic int charged(input int bank);
    int total;
    total = 0;
    for (int group = 0; group < GROUPS; group++) total += account[bank][group];
    return total;
  endfunction

  function automatic int unfilled_of(input int bank);
    int total;
    total = 0;
    for (int group = 0; group < GROUPS; group++) begin
      total += max_i(resv_in(group, bank) - account[bank][group], 0);
    end
    return total;
  endfunction

  // The rule: within the reservation always; above it only if the shared slots
  // taken are free and the group's shared use after the charge is at most
  // fair/16 of the free shared slots (fair 0 counts as 16). The share is taken
  // from the free count before the other lane's charge of the same cycle.
  function automatic bit rule(input int bank, input int group, input int beats, input int free,
                              input int share_free);
    int after;
    int r;
    int inc;
    int share;
    r     = resv_in(group, bank);
    after = account[bank][group] + beats;
    if (after <= r) return 1'b1;
    inc   = max_i(after, r) - max_i(account[bank][group], r);
    share = (fair_num == 0) ? 16 : int'(fair_num);
    return (inc <= free) && (16 * (after - r) <= share * share_free);
  endfunction

  // ---------------------------------------------------------------------------
  // Charge bookkeeping: answers three edges after the request
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int bank;
    int group;
    int beats;
    int want;   // -1 unknown, else 0 or 1
  } charge_t;

  charge_t stage1             [2];
  charge_t stage2             [2];
  charge_t stage3             [2];
  kin_credit_t [BANKS-1:0] credit_last;
  kin_credit_t [BANKS-1:0] credit_before;
  bit      exact_mode;
  int      admitted;
  int      refused;
  int      refused_in_reserve;

  always @(posedge clk) begin
    if (rst_n) begin
      // An answer leaves a cycle after its decision, which counts the credits
      // given up to the cycle of the charge, so the credits of the last two
      // edges are taken out while the answers are checked
      for (int bank = 0; bank < BANKS; bank++) begin
        if (credit_last[bank].valid) begin
          account[bank][credit_last[bank].group] += int'(credit_last[bank].count);
        end
        if (credit_before[bank].valid) begin
          account[bank][credit_before[bank].group] += int'(credit_before[bank].count);
        end
      end

      // Answers for the charges three edges back
      for (int lane = 0; lane < 2; lane++) begin
        if (stage3[lane].valid) begin
          int r;
          int after;
          r     = resv_in(stage3[lane].group, stage3[lane].bank);
          after = account[stage3[lane].bank][stage3[lane].group] + stage3[lane].beats;
          if (after <= r && !charge_ok[lane]) begin
            fail($sformatf("charge within the reservation refused (lane %0d bank %0d group %0d)", lane,
                           stage3[lane].bank, stage3[lane].group));
          end
          if (charge_ok[lane]) begin
            int free;
            free = shared_free(stage3[lane].bank);
            if (max_i(after, r) - max_i(after - stage3[lane].beats, r) > free) begin
              fail("charge admitted beyond the free shared slots");
            end
          end
          if (stage3[lane].want >= 0 && charge_ok[lane] != stage3[lane].want[0]) begin
            fail($sformatf(
                 "lane %0d charge answered %0b, model %0d (bank %0d group %0d beats %0d)",
                 lane,
                 charge_ok[lane],
                 stage3[lane].want,
                 stage3[lane].bank,
                 stage3[lane].group,
                 stage3[lane].beats
                 ));
          end
          if (charge_ok[lane]) begin
            account[stage3[lane].bank][stage3[lane].group] += stage3[lane].beats;
            admitted++;
          end else begin
            refused++;
          end
        end else if (charge_ok[lane]) begin
          fail("answer without a charge");
        end
      end

      for (int bank = 0; bank < BANKS; bank++) begin
        if (credit_last[bank].valid) begin
          account[bank][credit_last[bank].group] -= int'(credit_last[bank].count);
        end
        if (credit_before[bank].valid) begin
          account[bank][credit_before[bank].group] -= int'(credit_before[bank].count);
        end
      end

      // Credits apply as they are given
      credit_before = credit_last;
      credit_last   = credit;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (credit[bank].valid) begin
          account[bank][credit[bank].group] -= int'(credit[bank].count);
          if (account[bank][credit[bank].group] < 0) fail("testbench credited below zero");
        end
      end

      stage3 = stage2;
      stage2 = stage1;
      for (int lane = 0; lane < 2; lane++) begin
        stage1[lane].valid = charge_valid[lane];
        stage1[lane].bank  = int'(charge_bank[lane]);
        stage1[lane].group = int'(charge_group[lane]);
        stage1[lane].beats = int'(charge_beats[lane]);
        stage1[lane].want  = -1;
      end

      // In exact mode the lanes are decided here, in lane order, on the model
      if (exact_mode) begin
        int hold_bank;
        int hold_group;
        int hold_beats;
        bit taken0;
        hold_beats = 0;
        for (int lane = 0; lane < 2; lane++) begin
          if (charge_valid[lane]) begin
            bit ok;
            int share_free;
            share_free = shared_free(int'(charge_bank[lane]));
            if (lane == 1 && taken0) account[hold_bank][hold_group] += hold_beats;
            ok = rule(
              int'(charge_bank[lane]),
              int'(charge_group[lane]),
              int'(charge_beats[lane]),
              shared_free(
                int'(charge_bank[lane])
              ),
              share_free
            );
            if (lane == 1 && taken0) account[hold_bank][hold_group] -= hold_beats;
            stage1[lane].want = int'(ok);
            if (lane == 0) begin
              taken0     = ok;
              hold_bank  = int'(charge_bank[0]);
              hold_group = int'(charge_group[0]);
              hold_beats = int'(charge_beats[0]);
            end
          end else if (lane == 0) begin
            taken0 = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    charge_valid = '0;
    for (int bank = 0; bank < BANKS; bank++) credit[bank] = '0;
  endtask

  task automatic quiet(input int cycles);
    @(negedge clk);
    idle_inputs();
    repeat (cycles) @(negedge clk);
  endtask

  task automatic charge(input int lane, input int bank, input int group, input int beats);
    charge_valid[lane]   = 1'b1;
    charge_bank[lane]    = BANK_W'(bank);
    charge_group[lane]   = GROUP_W'(group);
    charge_beats[lane]   = BEATS_W'(beats);
    charge_reserve[lane] = ACCOUNT_W'(resv_in(group, bank));
  endtask

  task automatic give_credit(input int bank, input int group, input int count);
    credit[bank].valid = 1'b1;
    credit[bank].group = GROUP_W'(group);
    credit[bank].count = BEATS_W'(count);
  endtask

  // One claim or release; the model is updated on success
  task automatic reservation(input bit claim, input int group, input int amount, input int children,
                             input int want_ok);
    int waited;
    int banks;
    bit fits;
    @(negedge clk);
    banks = (children >= 8) ? 8 : children;
    resv_valid = 1'b1;
    resv.claim = claim;
    resv.group = GROUP_W'(group);
    resv.amount = ACCOUNT_W'(amount);
    for (int bank = 0; bank < BANKS; bank++) resv.banks[bank] = (bank < banks);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 5000) fail("reservation not taken");
    end while (!resv_ready);
    fits = 1'b1;
    for (int bank = 0; bank < banks; bank++) begin
      if (shared_free(bank) < amount) fits = 1'b0;
    end
    @(negedge clk);
    resv_valid = 1'b0;
    waited = 0;
    while (!resv_done) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) fail("reservation not done");
    end
    if (claim) begin
      if (want_ok >= 0 && resv_ok != want_ok[0]) fail("claim answer differs from the test");
      if (resv_ok != fits) fail($sformatf("claim answered %0b, model %0b", resv_ok, fits));
      if (resv_ok) begin
        installed[group]  = 1'b1;
        reserve[group]    = amount;
        used_banks[group] = banks;
      end
    end else begin
      if (!resv_ok) fail("release refused");
      installed[group] = 1'b0;
    end
  endtask

  // Claim whose outcome under traffic only has to be a refusal
  task automatic reservation_unchecked(input int group, input int amount, output bit ok);
    int waited;
    @(negedge clk);
    resv_valid = 1'b1;
    resv.claim = 1'b1;
    resv.group = GROUP_W'(group);
    resv.amount = ACCOUNT_W'(amount);
    resv.banks = '1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 5000) fail("reservation not taken");
    end while (!resv_ready);
    @(negedge clk);
    resv_valid = 1'b0;
    while (!resv_done) @(posedge clk);
    ok = resv_ok;
  endtask

  int claims_under_traffic;
  int claims_taken;

  task automatic check_account(input int group, input bit want_zero);
    int waited;
    @(negedge clk);
    acct_valid = 1'b1;
    acct_group = GROUP_W'(group);
    @(negedge clk);
    acct_valid = 1'b0;
    waited = 0;
    while (!acct_done) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) fail("account check not done");
    end
    if (acct_zero != want_zero)
      fail($sformatf("account check of group %0d gave %0b", group, acct_zero));
  endtask

  task automatic check_pool(input string phase);
    quiet(8);
    for (int bank = 0; bank < BANKS; bank++) begin
      if (int'(avail[bank]) != BANK_SLOTS - charged(bank)) begin
        fail($sformatf(
             "%s: bank %0d avail %0d, model %0d",
             phase,
             bank,
             avail[bank],
             BANK_SLOTS - charged(
                 bank
             )
             ));
      end
      if (int'(unfilled[bank]) != unfilled_of(bank)) begin
        fail($sformatf(
             "%s: bank %0d unfilled %0d, model %0d", phase, bank, unfilled[bank], unfilled_of(bank)
             ));
      end
    end
    $display("%s: pool matches, admitted %0d refused %0d", phase, admitted, refused);
  endtask

  // Credits back everything a group holds, a few slots at a time
  task automatic drain_group(input int group);
    for (int bank = 0; bank < BANKS; bank++) begin
      while (account[bank][group] > 0) begin
        @(negedge clk);
        idle_inputs();
        give_credit(bank, group, (account[bank][group] > 5) ? $urandom_range(1, 5
                    ) : account[bank][group]);
        @(negedge clk);
        idle_inputs();
      end
    end
    quiet(4);
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  int hot;

  initial begin
    charge_valid         = '0;
    charge_bank          = '0;
    charge_group         = '0;
    charge_beats         = '0;
    charge_reserve       = '0;
    resv_valid           = 1'b0;
    resv                 = '0;
    acct_valid           = 1'b0;
    acct_group           = '0;
    fair_num             = 4'd0;
    exact_mode           = 1'b1;
    admitted             = 0;
    refused              = 0;
    claims_under_traffic = 0;
    claims_taken         = 0;
    for (int group = 0; group < GROUPS; group++) begin
      installed[group] = 1'b0;
      reserve[group]   = 0;
      for (int bank = 0; bank < BANKS; bank++) account[bank][group] = 0;
    end
    idle_inputs();
    stage1[0].valid = 0;
    stage1[1].valid = 0;
    stage2 = stage1;
    stage3 = stage1;
    credit_last   = '0;
    credit_before = '0;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reservations for 40 groups of assorted sizes
    for (int group = 0; group < 40; group++) begin
      reservation(1'b1, group, $urandom_range(0, 20), $urandom_range(1, 32), -1);
    end
    check_pool("install");

    // Sparse charges and credits: every answer is exact
    fair_num = 4'd8;
    for (int step = 0; step < 600; step++) begin
      int group;
      int bank;
      group = $urandom_range(0, 39);
      bank  = $urandom_range(0, used_banks[group] - 1);
      @(negedge clk);
      idle_inputs();
      if ($urandom_range(0, 3) != 0 || account[bank][group] == 0) begin
        charge($urandom_range(0, 1), bank, group, $urandom_range(1, 32));
      end else begin
        give_credit(bank, group, $urandom_range(
                    1, account[bank][group] > 32 ? 32 : account[bank][group]));
      end
      quiet(3);
    end
    check_pool("sparse");

    // Two charges in one cycle, to one bank and group, lane 0 first
    for (int step = 0; step < 300; step++) begin
      int group;
      int bank;
      int other;
      group = $urandom_range(0, 39);
      bank  = $urandom_range(0, used_banks[group] - 1);
      other = ($urandom_range(0, 1) == 0) ? group : $urandom_range(0, 39);
      @(negedge clk);
      idle_inputs();
      charge(0, bank, group, $urandom_range(1, 32));
      if (bank < used_banks[other]) charge(1, bank, other, $urandom_range(1, 32));
      else charge(1, bank, group, $urandom_range(1, 32));
      quiet(3);
      if (step % 3 == 0) drain_group(group);
    end
    check_pool("same cycle");

    // Fairness: one hot group takes the shared pool of bank 0 until its share
    for (int group = 0; group < 40; group++) drain_group(group);
    hot = 5;
    fair_num = 4'd4;
    for (int step = 0; step < 60; step++) begin
      @(negedge clk);
      idle_inputs();
      charge(0, 0, hot, 16);
      quiet(3);
    end
    begin
      int share;
      share = account[0][hot] - resv_in(hot, 0);
      $display("fairness: hot group holds %0d shared slots, %0d shared free, fair 4/16", share,
               shared_free(0));
      if (16 * share > 4 * (shared_free(0) + share)) fail("hot group above its share");
      if (16 * (share + 16) <= 4 * shared_free(0)) fail("hot group stopped below its share");
    end
    check_pool("fairness");

    // Install under traffic refused for space, then accepted after credits
    fair_num = 4'd0;
    for (int step = 0; step < 400 && shared_free(0) > 40; step++) begin
      @(negedge clk);
      idle_inputs();
      charge(0, 0, step % 40, 32);
      charge(1, 0, (step + 17) % 40, 16);
      quiet(3);
    end
    $display("space: bank 0 has %0d shared slots free", shared_free(0));
    reservation(1'b1, 100, shared_free(0) + 1, 8, 0);
    for (int group = 0; group < 40; group++) drain_group(group);
    reservation(1'b1, 100, 64, 8, 1);
    check_pool("space");

    // Dense random traffic on both lanes with credits every cycle, and claims
    // beside it that clearly fit or clearly do not
    exact_mode = 1'b0;
    fair_num   = 4'd6;
    fork
      begin
        for (int step = 0; step < 20000; step++) begin
          @(negedge clk);
          idle_inputs();
          for (int lane = 0; lane < 2; lane++) begin
            if ($urandom_range(0, 99) < 80) begin
              int group;
              group = $urandom_range(0, 39);
              charge(lane, $urandom_range(0, used_banks[group] - 1), group, $urandom_range(1, 32));
            end
          end
          for (int bank = 0; bank < BANKS; bank++) begin
            int group;
            group = $urandom_range(0, 39);
            if ($urandom_range(0, 99) < 70 && account[bank][group] > 0) begin
              give_credit(bank, group, $urandom_range(
                          1, account[bank][group] > 32 ? 32 : account[bank][group]));
            end
          end
        end
      end
      begin
        for (int round = 0; round < 16; round++) begin
          int low;
          repeat (900) @(negedge clk);
          low = BANK_SLOTS;
          for (int bank = 0; bank < BANKS; bank++)
          low = (shared_free(bank) < low) ? shared_free(bank) : low;
          $display("round %0d: lowest free shared count %0d", round, low);
          for (int bank = 0; bank < BANKS; bank++)
          low = (shared_free(bank) < low) ? shared_free(bank) : low;
          if (round % 2 == 0 && low > 150) begin
            reservation(1'b1, 200 + round, (low - 150) / 2 + 1, 32, 1);
            reservation(1'b0, 200 + round, 0, 32, -1);
            claims_under_traffic++;
            claims_taken++;
          end else if (round % 2 == 1) begin
            bit refused_ok;
            reservation_unchecked(200 + round, low + 300, refused_ok);
            if (refused_ok) fail("claim far above the free shared slots accepted");
            claims_under_traffic++;
          end
        end
      end
    join
    quiet(6);
    exact_mode = 1'b1;
    check_pool("dense");
    $display("dense: %0d claims checked under traffic, %0d taken", claims_under_traffic,
             claims_taken);
    if (claims_under_traffic - claims_taken < 8 || claims_taken < 3) begin
      fail("too few claims under traffic");
    end

    // Account check and release
    for (int group = 0; group < 40; group++) begin
      bit zero;
      zero = 1'b1;
      for (int bank = 0; bank < BANKS; bank++) if (account[bank][group] != 0) zero = 1'b0;
      if (group % 4 == 0) check_account(group, zero);
      drain_group(group);
      check_account(group, 1'b1);
      reservation(1'b0, group, 0, used_banks[group], -1);
    end
    reservation(1'b0, 100, 0, 8, -1);
    check_pool("release");
    for (int bank = 0; bank < BANKS; bank++) begin
      if (avail[bank] != ACCOUNT_W'(BANK_SLOTS) || unfilled[bank] != '0) fail("pool not empty");
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
