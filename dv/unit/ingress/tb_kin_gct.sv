// =============================================================================
// tb_kin_gct.sv : group context table command testbench
// =============================================================================

module tb_kin_gct;
  import kin_pkg::*;

  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic            [        1:0]              lookup_valid;
  logic            [        1:0][GROUP_W-1:0] lookup_group;
  kin_ctx_t        [        1:0]              lookup_ctx;
  logic                                       rep_valid;
  logic            [GROUP_W-1:0]              rep_group;
  kin_ctx_t                                   rep_ctx;
  logic                                       cmd_valid;
  logic                                       cmd_ready;
  kin_cmd_t                                   cmd;
  logic                                       cmd_done;
  kin_cmd_status_e                            cmd_status;
  kin_ctx_t                                   cmd_ctx;
  logic                                       grp_valid;
  logic                                       grp_ready;
  kin_grp_op_t                                grp_op;
  logic                                       grp_done;
  kin_cmd_status_e                            grp_status;
  logic                                       grp_refused;
  logic                                       resv_valid;
  logic                                       resv_ready;
  kin_resv_t                                  resv;
  logic                                       resv_done;
  logic                                       resv_ok;

  kin_gct u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_lookup_valid(lookup_valid),
      .i_lookup_group(lookup_group),
      .o_lookup_ctx  (lookup_ctx),
      .i_rep_valid   (rep_valid),
      .i_rep_group   (rep_group),
      .o_rep_ctx     (rep_ctx),
      .i_cmd_valid   (cmd_valid),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         (cmd),
      .o_cmd_done    (cmd_done),
      .o_cmd_status  (cmd_status),
      .o_cmd_ctx     (cmd_ctx),
      .o_grp_valid   (grp_valid),
      .i_grp_ready   (grp_ready),
      .o_grp_op      (grp_op),
      .i_grp_done    (grp_done),
      .i_grp_status  (grp_status),
      .i_grp_refused (grp_refused),
      .o_resv_valid  (resv_valid),
      .i_resv_ready  (resv_ready),
      .o_resv        (resv),
      .i_resv_done   (resv_done),
      .i_resv_ok     (resv_ok)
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
  // Context model
  // ---------------------------------------------------------------------------
  kin_ctx_t model     [NUM_GROUPS];
  bit       busy_group[NUM_GROUPS];
  bit       written   [NUM_GROUPS];

  function automatic kin_ctx_t random_ctx();
    kin_ctx_t ctx;
    ctx = '0;
    for (int child = 0; child < MAX_CHILDREN; child++) begin
      ctx.child_port[child] = EXT_PORT_W'($urandom_range(0, 63));
    end
    ctx.timeout      = TIMEOUT_W'($urandom_range(0, 4095));
    ctx.reserve      = ACCOUNT_W'($urandom_range(0, 64));
    ctx.parent_child = CHILD_W'($urandom_range(0, 31));
    ctx.parent_port  = EXT_PORT_W'($urandom_range(0, 63));
    ctx.root         = 1'($urandom_range(0, 1));
    ctx.dtype        = kin_dtype_e'($urandom_range(0, 5));
    ctx.opcode       = kin_op_e'($urandom_range(0, 2));
    ctx.children     = NCHILD_W'($urandom_range(1, 32));
    ctx.start_seq    = SEQ_W'($urandom_range(0, 65535));
    ctx.epoch        = EPOCH_W'($urandom_range(0, 255));
    ctx.state        = GS_INVALID;
    return ctx;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookups every cycle on all three ports, checked two cycles later
  // ---------------------------------------------------------------------------
  int look_group[3][$];
  bit lookups_on;
  bit probe_on;
  int probe_group;
  int lookups_checked;

  bit manual;

  always @(negedge clk) begin
    if (!manual) begin
      lookup_valid = '0;
      rep_valid    = 1'b0;
    end
    if (rst_n && lookups_on) begin
      for (int port = 0; port < 2; port++) begin
        lookup_valid[port] = ($urandom_range(0, 3) != 0);
        lookup_group[port] = GROUP_W'($urandom_range(0, 63));
      end
      rep_valid = ($urandom_range(0, 3) != 0);
      rep_group = GROUP_W'($urandom_range(0, 63));
    end
    if (probe_on) begin
      lookup_valid[0] = 1'b1;
      lookup_group[0] = GROUP_W'(probe_group);
      probe_on        = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < 3; port++) look_group[port].delete();
    end else begin
      for (int port = 0; port < 3; port++) begin
        kin_ctx_t got;
        if (look_group[port].size() == 2) begin
          int group;
          group = look_group[port].pop_front();
          got   = (port == 2) ? rep_ctx : lookup_ctx[port];
          // Groups under a command are checked by the command sequences
          if (group >= 0 && !busy_group[group]) begin
            if (got.state != model[group].state) begin
              fail($sformatf(
                   "lookup port %0d group %0d state %0d, model %0d",
                   port,
                   group,
                   got.state,
                   model[group].state
                   ));
            end
            if (got.state != GS_INVALID && got != model[group]) begin
              fail($sformatf("lookup port %0d group %0d context differs", port, group));
            end
            lookups_checked++;
          end
        end
        if (port < 2)
          look_group[port].push_back(lookup_valid[port] ? int'(lookup_group[port]) : -1);
        else look_group[port].push_back(rep_valid ? int'(rep_group) : -1);
        // A request sampled at this edge is answered in the cycle before the second edge after it
        while (look_group[port].size() < 2) look_group[port].push_front(-1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk control and slot allocator models
  // ---------------------------------------------------------------------------
  kin_cmd_status_e next_grp_status;
  bit              next_grp_refused;
  bit              next_resv_ok;
  int              grp_seen;
  kin_grp_op_t     last_grp_op;
  int              resv_seen;
  kin_resv_t       last_resv;
  int              grp_delay;
  int              resv_delay;
  int              grp_first_cycle;

  always @(negedge clk) begin
    grp_done   = 1'b0;
    resv_done  = 1'b0;
    grp_ready  = rst_n && ($urandom_range(0, 2) == 0);
    resv_ready = rst_n && ($urandom_range(0, 2) == 0);
    if (grp_delay == 0) begin
      grp_done   = 1'b1;
      grp_status  = next_grp_status;
      grp_refused = next_grp_refused;
    end
    if (resv_delay == 0) begin
      resv_done = 1'b1;
      resv_ok   = next_resv_ok;
    end
  end

  always @(posedge clk) begin
    if (grp_delay >= 0) grp_delay--;
    if (resv_delay >= 0) resv_delay--;
    if (rst_n && grp_valid && grp_first_cycle < 0) grp_first_cycle = cycle;
    if (rst_n && grp_valid && grp_ready) begin
      grp_seen++;
      last_grp_op = grp_op;
      grp_delay   = $urandom_range(1, 30);
    end
    if (rst_n && resv_valid && resv_ready) begin
      resv_seen++;
      last_resv  = resv;
      resv_delay = $urandom_range(1, 10);
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic run(input kin_cmd_e op, input int group, input kin_ctx_t arg,
                     output kin_cmd_status_e status, output kin_ctx_t ctx_out);
    int waited;
    busy_group[group] = 1'b1;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd.op    = op;
    cmd.group = GROUP_W'(group);
    cmd.ctx   = arg;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 100) fail("command not taken");
    end while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    waited = 0;
    while (!cmd_done) begin
      @(posedge clk);
      waited++;
      if (waited > 1000) fail("command not done");
    end
    status  = cmd_status;
    ctx_out = cmd_ctx;
    @(posedge clk);
    if (cmd_done) fail("done held for more than one cycle");
    repeat (3) @(posedge clk);
    busy_group[group] = 1'b0;
  endtask

  function automatic logic [NUM_BANKS-1:0] banks_of(input kin_ctx_t ctx);
    logic [NUM_BANKS-1:0] banks;
    for (int bank = 0; bank < NUM_BANKS; bank++) banks[bank] = (bank < int'(ctx.children));
    return banks;
  endfunction

  task automatic install(input int group, input kin_ctx_t arg, input kin_cmd_status_e want);
    kin_cmd_status_e status;
    kin_ctx_t        ctx_out;
    int              grp_before;
    int              resv_before;
    grp_before  = grp_seen;
    resv_before = resv_seen;
    run(CMD_INSTALL, group, arg, status, ctx_out);
    if (status != want)
      fail($sformatf("install of %0d gave %0d, expected %0d", group, status, want));
    if (want == CST_OK || want == CST_NO_SPACE) begin
      if (resv_seen != resv_before + 1 || !last_resv.claim || last_resv.group != GROUP_W'(group) ||
          last_resv.amount != arg.reserve || last_resv.banks != banks_of(
              arg
          )) begin
        fail("reservation claim fields wrong");
      end
    end else if (resv_seen != resv_before) begin
      fail("refused install claimed a reservation");
    end
    if (want == CST_OK) begin
      if (grp_seen != grp_before + 1 || last_grp_op.op != GOP_INSTALL ||
          last_grp_op.group != GROUP_W'(group) || last_grp_op.start_seq != arg.start_seq ||
          last_grp_op.children != arg.children || last_grp_op.epoch != arg.epoch) begin
        fail("install group operation fields wrong");
      end
      model[group]       = arg;
      model[group].state = GS_ACTIVE;
      written[group]     = 1'b1;
    end else if (grp_seen != grp_before) begin
      fail("refused install sent a group operation");
    end
  endtask

  task automatic close(input kin_cmd_e op, input int group, input int epoch,
                       input kin_cmd_status_e want, input bit refused = 1'b0);
    kin_cmd_status_e status;
    kin_ctx_t        ctx_out;
    kin_ctx_t        arg;
    int              grp_before;
    int              resv_before;
    logic [7:0]      epoch_after;
    arg              = model[group];
    arg.epoch        = EPOCH_W'(epoch);
    epoch_after      = model[group].epoch + ((op == CMD_ABORT) ? 8'd1 : 8'd0);
    grp_before       = grp_seen;
    resv_before      = resv_seen;
    grp_first_cycle  = -1;
    next_grp_status  = refused ? CST_BUSY : CST_OK;
    next_grp_refused = refused;
    fork
      run(op, group, arg, status, ctx_out);
      begin
        // From the cycle the group operation is offered, lookups see the group closed
        if (want == CST_OK || refused) begin
          wait (grp_first_cycle >= 0);
          probe_group = group;
          probe_on    = 1'b1;
          @(negedge clk);
          repeat (2) @(posedge clk);
          @(negedge clk);
          if (lookup_ctx[0].epoch != epoch_after || lookup_ctx[0].state != GS_CLOSING) begin
            fail("group not closed before the group operation");
          end
        end
      end
    join
    next_grp_status  = CST_OK;
    next_grp_refused = 1'b0;
    if (status != want) fail($sformatf("close of %0d gave %0d, expected %0d", group, status, want));
    if (want == CST_OK || refused) begin
      if (grp_seen != grp_before + 1 || last_grp_op.group != GROUP_W'(group) ||
          last_grp_op.op != ((op == CMD_ABORT) ? GOP_ABORT : GOP_RETIRE) ||
          last_grp_op.epoch != epoch_after) begin
        fail("close group operation fields wrong");
      end
    end
    if (refused) begin
      // A retire refused as busy returns nothing and leaves the group active
      if (resv_seen != resv_before) fail("refused retire released the reservation");
      if (ctx_out != model[group]) fail("context after a refused retire differs");
    end else if (want == CST_OK) begin
      if (resv_seen != resv_before + 1 || last_resv.claim || last_resv.group != GROUP_W'(group) ||
          last_resv.amount != model[group].reserve || last_resv.banks != banks_of(
              model[group]
          )) begin
        fail("reservation release fields wrong");
      end
      model[group].epoch = epoch_after;
      model[group].state = GS_INVALID;
      if (ctx_out != model[group]) fail("context after close differs");
    end else if (grp_seen != grp_before || resv_seen != resv_before) begin
      fail("refused close touched the chunk control or the allocator");
    end
  endtask

  task automatic read_back(input int group);
    kin_cmd_status_e status;
    kin_ctx_t        ctx_out;
    run(CMD_READ, group, '0, status, ctx_out);
    // A group that is not installed reads back with INVALID and its last context
    if (status != ((model[group].state == GS_INVALID) ? CST_INVALID : CST_OK)) fail("read status");
    if (ctx_out.state != model[group].state) fail($sformatf("read of %0d state differs", group));
    // A closed group keeps its context with its last epoch
    if (written[group] && ctx_out != model[group]) fail($sformatf("read of %0d differs", group));
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  initial begin
    kin_ctx_t arg;
    int       reads;
    cmd_valid       = 1'b0;
    cmd             = '0;
    grp_status      = CST_OK;
    grp_refused     = 1'b0;
    resv_ok         = 1'b1;
    next_grp_status  = CST_OK;
    next_grp_refused = 1'b0;
    next_resv_ok    = 1'b1;
    grp_seen        = 0;
    resv_seen       = 0;
    grp_delay       = -1;
    resv_delay      = -1;
    lookups_on      = 1'b0;
    probe_on        = 1'b0;
    manual          = 1'b0;
    lookups_checked = 0;
    lookup_group    = '0;
    rep_group       = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      model[group]      = '0;
      busy_group[group] = 1'b0;
      written[group]    = 1'b0;
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Ready from the first cycle after reset, and every group invalid
    #0;
    if (!cmd_ready) fail("command port not ready after reset");
    manual = 1'b1;
    for (int group = 0; group < NUM_GROUPS; group += 2) begin
      @(negedge clk);
      lookup_valid = 2'b11;
      lookup_group = {GROUP_W'(group + 1), GROUP_W'(group)};
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      if (lookup_ctx[0].state != GS_INVALID || lookup_ctx[1].state != GS_INVALID) begin
        fail("group valid after reset");
      end
    end
    @(negedge clk);
    lookup_valid = '0;
    manual = 1'b0;
    $display("reset: all %0d groups invalid", NUM_GROUPS);
    lookups_on = 1'b1;

    // Argument checks and no space
    arg = random_ctx();
    arg.children = 0;
    install(3, arg, CST_BAD_ARG);
    arg.children = 33;
    install(3, arg, CST_BAD_ARG);
    arg = random_ctx();
    arg.opcode = kin_op_e'(3);
    install(3, arg, CST_BAD_ARG);
    arg = random_ctx();
    arg.dtype = kin_dtype_e'(6);
    install(3, arg, CST_BAD_ARG);
    arg = random_ctx();
    arg.reserve = ACCOUNT_W'(BANK_SLOTS + 1);
    install(3, arg, CST_BAD_ARG);
    next_resv_ok = 1'b0;
    install(3, random_ctx(), CST_NO_SPACE);
    next_resv_ok = 1'b1;
    read_back(3);
    $display("install: argument checks and no-space refusal");

    // Installs, busy, read back
    for (int group = 0; group < 64; group++) begin
      if (group % 3 != 0) install(group, random_ctx(), CST_OK);
    end
    install(4, random_ctx(), CST_BUSY);
    reads = 0;
    for (int group = 0; group < 64; group += 5) begin
      read_back(group);
      reads++;
    end
    $display("install: 42 groups active, %0d read back", reads);

    // Retire by epoch, abort, and commands on invalid groups
    close(CMD_RETIRE, 4, int'(model[4].epoch) + 1, CST_EPOCH);
    close(CMD_RETIRE, 4, int'(model[4].epoch), CST_BUSY, 1'b1);
    read_back(4);
    close(CMD_RETIRE, 4, int'(model[4].epoch), CST_OK);
    close(CMD_RETIRE, 4, int'(model[4].epoch), CST_INVALID);
    close(CMD_ABORT, 5, 0, CST_OK);
    close(CMD_ABORT, 5, 0, CST_INVALID);
    close(CMD_ABORT, 6, 0, CST_INVALID);
    read_back(5);
    install(5, random_ctx(), CST_OK);
    for (int step = 0; step < 60; step++) begin
      int group;
      group = $urandom_range(0, 63);
      case ($urandom_range(
          0, 3
      ))
        0: install(group, random_ctx(), (model[group].state == GS_INVALID) ? CST_OK : CST_BUSY);
        1: close(CMD_ABORT, group, 0, (model[group].state == GS_ACTIVE) ? CST_OK : CST_INVALID);
        2:
        if (model[group].state == GS_ACTIVE && $urandom_range(0, 3) == 0) begin
          close(CMD_RETIRE, group, int'(model[group].epoch), CST_BUSY, 1'b1);
        end else begin
          close(CMD_RETIRE, group, int'(model[group].epoch),
                (model[group].state == GS_ACTIVE) ? CST_OK : CST_INVALID);
        end
        default: read_back(group);
      endcase
    end
    $display("commands: %0d group operations, %0d reservation steps, %0d lookups checked",
             grp_seen, resv_seen, lookups_checked);
    if (lookups_checked < 1000) fail("too few lookups checked");

    // Reset in mid-traffic: every group invalid again, commands taken at once
    lookups_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int group = 0; group < NUM_GROUPS; group++) begin
      model[group].state = GS_INVALID;
      written[group]     = 1'b0;
    end
    @(negedge clk);
    rst_n = 1'b1;
    lookups_on = 1'b1;
    install(7, random_ctx(), CST_OK);
    read_back(8);
    repeat (50) @(posedge clk);

    $display("TEST PASSED");
    $finish;
  end

endmodule
