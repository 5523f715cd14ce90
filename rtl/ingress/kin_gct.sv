// =============================================================================
// kin_gct.sv : group context table and group commands
// =============================================================================

module kin_gct
  import kin_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // lookups for the two admission lanes
    input  logic            [        1:0]              i_lookup_valid,
    input  logic            [        1:0][GROUP_W-1:0] i_lookup_group,
    output kin_ctx_t        [        1:0]              o_lookup_ctx,
    // lookup for the replicator
    input  logic                                       i_rep_valid,
    input  logic            [GROUP_W-1:0]              i_rep_group,
    output kin_ctx_t                                   o_rep_ctx,
    // commands from the register block
    input  logic                                       i_cmd_valid,
    output logic                                       o_cmd_ready,
    input  kin_cmd_t                                   i_cmd,
    output logic                                       o_cmd_done,
    output kin_cmd_status_e                            o_cmd_status,
    output kin_ctx_t                                   o_cmd_ctx,
    // group operations to the chunk control block
    output logic                                       o_grp_valid,
    input  logic                                       i_grp_ready,
    output kin_grp_op_t                                o_grp_op,
    input  logic                                       i_grp_done,
    input  kin_cmd_status_e                            i_grp_status,
    input  logic                                       i_grp_refused,
    // reservation claim and release
    output logic                                       o_resv_valid,
    input  logic                                       i_resv_ready,
    output kin_resv_t                                  o_resv,
    input  logic                                       i_resv_done,
    input  logic                                       i_resv_ok
);

  localparam int GCT_LATENCY = 2;
  localparam int CTX_W = $bits(kin_ctx_t);
  localparam int READERS = 4;
  localparam int REP = 2;
  localparam int CMD = 3;

  // ---------------------------------------------------------------------------
  // Context copies, one per reader, written together
  // ---------------------------------------------------------------------------
  logic     [READERS-1:0]              read_valid;
  logic     [READERS-1:0][GROUP_W-1:0] read_group;
  logic     [READERS-1:0][  CTX_W-1:0] read_data;

  logic                                ctx_we;
  logic     [GROUP_W-1:0]              ctx_waddr;
  kin_ctx_t                            ctx_wdata;
  logic                                cmd_read;
  logic     [GROUP_W-1:0]              cmd_group_r;

  assign read_valid = {1'b0, i_rep_valid, i_lookup_valid};
  assign read_group = {cmd_group_r, i_rep_group, i_lookup_group};

  for (genvar reader = 0; reader < READERS; reader++) begin : g_copy
    kin_ram_1r1w #(
        .DEPTH(NUM_GROUPS),
        .WIDTH(CTX_W)
    ) u_ctx (
        .i_clk  (i_clk),
        .i_re   ((reader == CMD) ? cmd_read : read_valid[reader]),
        .i_raddr(read_group[reader]),
        .o_rdata(read_data[reader]),
        .i_we   (ctx_we),
        .i_waddr(ctx_waddr),
        .i_wdata(ctx_wdata),
        .i_wmask('1)
    );
  end

  // A group never written since reset reads as INVALID. Reset therefore needs no
  // sweep of the RAM, and o_cmd_ready is high from the first cycle.
  logic [NUM_GROUPS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (ctx_we) begin
      written_r[ctx_waddr] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup pipelines with write forwarding
  // ---------------------------------------------------------------------------
  logic                                last_we_r;
  logic     [GROUP_W-1:0]              last_waddr_r;
  kin_ctx_t                            last_wdata_r;

  logic     [READERS-2:0]              stage_valid_r;
  logic     [READERS-2:0][GROUP_W-1:0] stage_group_r;
  kin_ctx_t [READERS-2:0]              result_r;
  kin_ctx_t [READERS-2:0]              result_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_we_r     <= 1'b0;
      stage_valid_r <= '0;
    end else begin
      last_we_r     <= ctx_we;
      stage_valid_r <= read_valid[READERS-2:0];
    end
  end

  always_ff @(posedge i_clk) begin
    last_waddr_r  <= ctx_waddr;
    last_wdata_r  <= ctx_wdata;
    stage_group_r <= read_group[READERS-2:0];
  end

  // A write in the read cycle is newer than the RAM data, and a write in the
  // cycle after it newer still.
  always_comb begin
    for (int reader = 0; reader < READERS - 1; reader++) begin
      result_nxt[reader] = kin_ctx_t'(read_data[reader]);
      if (!written_r[stage_group_r[reader]]) begin
        result_nxt[reader].state = GS_INVALID;
      end
      if (last_we_r && last_waddr_r == stage_group_r[reader]) begin
        result_nxt[reader] = last_wdata_r;
      end
      if (ctx_we && ctx_waddr == stage_group_r[reader]) begin
        result_nxt[reader] = ctx_wdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int reader = 0; reader < READERS - 1; reader++) begin
      if (stage_valid_r[reader]) begin
        result_r[reader] <= result_nxt[reader];
      end
    end
  end

  assign o_lookup_ctx = {result_r[1], result_r[0]};
  assign o_rep_ctx    = result_r[REP];

  // ---------------------------------------------------------------------------
  // Command sequencing
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    CS_IDLE      = 4'd0,
    CS_READ      = 4'd1,
    CS_CHECK     = 4'd2,
    CS_CLAIM     = 4'd3,
    CS_CLAIM_END = 4'd4,
    CS_GROUP     = 4'd5,
    CS_GROUP_END = 4'd6,
    CS_RELEASE   = 4'd7,
    CS_FREE_END  = 4'd8,
    CS_DONE      = 4'd9
  } cmd_state_e;

  cmd_state_e                      cmd_state_r;
  cmd_state_e                      cmd_state_nxt;
  kin_cmd_e                        cmd_op_r;
  kin_ctx_t                        cmd_arg_r;
  kin_ctx_t                        cmd_ctx_r;
  kin_ctx_t                        cmd_ctx_nxt;
  kin_cmd_status_e                 cmd_status_r;
  kin_cmd_status_e                 cmd_status_nxt;
  logic                            cmd_accept;
  kin_ctx_t                        stored_ctx;
  logic                            arg_bad;
  logic            [NUM_BANKS-1:0] bank_mask;

  assign o_cmd_ready = (cmd_state_r == CS_IDLE);
  assign cmd_accept  = i_cmd_valid && o_cmd_ready;
  assign cmd_read    = (cmd_state_r == CS_READ);

  always_comb begin
    stored_ctx = kin_ctx_t'(read_data[CMD]);
    if (!written_r[cmd_group_r]) begin
      stored_ctx.state = GS_INVALID;
    end
  end

  always_comb begin
    arg_bad = (cmd_arg_r.children == '0) || (cmd_arg_r.children > NCHILD_W'(MAX_CHILDREN)) ||
        (2'(cmd_arg_r.opcode) > 2'd2) || (3'(cmd_arg_r.dtype) > 3'd5) ||
        (cmd_arg_r.reserve > ACCOUNT_W'(BANK_SLOTS));
  end

  // Banks 0 to min(n, 8) - 1
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_mask[bank] = (NCHILD_W'(bank) < cmd_ctx_r.children);
    end
  end

  always_comb begin
    cmd_state_nxt  = cmd_state_r;
    cmd_ctx_nxt    = cmd_ctx_r;
    cmd_status_nxt = cmd_status_r;
    ctx_we         = 1'b0;
    ctx_waddr      = cmd_group_r;
    ctx_wdata      = cmd_ctx_r;

    case (cmd_state_r)
      CS_IDLE: begin
        if (cmd_accept) begin
          cmd_state_nxt = CS_READ;
        end
      end

      CS_READ: cmd_state_nxt = CS_CHECK;

      CS_CHECK: begin
        cmd_ctx_nxt    = stored_ctx;
        cmd_status_nxt = CST_OK;
        cmd_state_nxt  = CS_DONE;
        case (cmd_op_r)
          CMD_INSTALL: begin
            if (stored_ctx.state != GS_INVALID) begin
              cmd_status_nxt = CST_BUSY;
            end else if (arg_bad) begin
              cmd_status_nxt = CST_BAD_ARG;
            end else begin
              cmd_ctx_nxt       = cmd_arg_r;
              cmd_ctx_nxt.state = GS_ACTIVE;
              cmd_state_nxt     = CS_CLAIM;
            end
          end
          CMD_RETIRE, CMD_ABORT: begin
            if (stored_ctx.state != GS_ACTIVE) begin
              cmd_status_nxt = CST_INVALID;
            end else if (cmd_op_r == CMD_RETIRE && cmd_arg_r.epoch != stored_ctx.epoch) begin
              cmd_status_nxt = CST_EPOCH;
            end else begin
              // Closed first, so packets of the group are refused at once. An
              // abort also bumps the epoch, and a retire keeps it.
              if (cmd_op_r == CMD_ABORT) begin
                cmd_ctx_nxt.epoch = stored_ctx.epoch + EPOCH_W'(1);
              end
              cmd_ctx_nxt.state = GS_CLOSING;
              ctx_we            = 1'b1;
              ctx_wdata         = cmd_ctx_nxt;
              cmd_state_nxt     = CS_GROUP;
            end
          end
          default: begin
            if (stored_ctx.state == GS_INVALID) begin
              cmd_status_nxt = CST_INVALID;
            end
          end
        endcase
      end

      CS_CLAIM: begin
        if (i_resv_ready) begin
          cmd_state_nxt = CS_CLAIM_END;
        end
      end

      CS_CLAIM_END: begin
        if (i_resv_done) begin
          if (i_resv_ok) begin
            cmd_state_nxt = CS_GROUP;
          end else begin
            cmd_status_nxt    = CST_NO_SPACE;
            cmd_ctx_nxt.state = GS_INVALID;
            cmd_state_nxt     = CS_DONE;
          end
        end
      end

      CS_GROUP: begin
        if (i_grp_ready) begin
          cmd_state_nxt = CS_GROUP_END;
        end
      end

      CS_GROUP_END: begin
        if (i_grp_done) begin
          cmd_status_nxt = i_grp_status;
          if (cmd_op_r == CMD_INSTALL && i_grp_status == CST_OK) begin
            ctx_we        = 1'b1;
            cmd_state_nxt = CS_DONE;
          end else if (i_grp_refused) begin
            // A retire refused as busy leaves the group as it was
            cmd_ctx_nxt.state = GS_ACTIVE;
            ctx_we            = 1'b1;
            ctx_wdata         = cmd_ctx_nxt;
            cmd_state_nxt     = CS_DONE;
          end else begin
            cmd_state_nxt = CS_RELEASE;
          end
        end
      end

      CS_RELEASE: begin
        if (i_resv_ready) begin
          cmd_state_nxt = CS_FREE_END;
        end
      end

      CS_FREE_END: begin
        if (i_resv_done) begin
          cmd_ctx_nxt.state = GS_INVALID;
          ctx_we            = (cmd_op_r != CMD_INSTALL);
          ctx_wdata         = cmd_ctx_nxt;
          cmd_state_nxt     = CS_DONE;
        end
      end

      CS_DONE: cmd_state_nxt = CS_IDLE;

      default: cmd_state_nxt = CS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r  <= CS_IDLE;
      cmd_status_r <= CST_OK;
    end else begin
      cmd_state_r  <= cmd_state_nxt;
      cmd_status_r <= cmd_status_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_accept) begin
      cmd_op_r    <= i_cmd.op;
      cmd_group_r <= i_cmd.group;
      cmd_arg_r   <= i_cmd.ctx;
    end
    cmd_ctx_r <= cmd_ctx_nxt;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_cmd_done   = (cmd_state_r == CS_DONE);
  assign o_cmd_status = cmd_status_r;
  assign o_cmd_ctx    = cmd_ctx_r;

  assign o_resv_valid = (cmd_state_r == CS_CLAIM) || (cmd_state_r == CS_RELEASE);

  always_comb begin
    o_resv.claim  = (cmd_state_r == CS_CLAIM);
    o_resv.group  = cmd_group_r;
    o_resv.amount = cmd_ctx_r.reserve;
    o_resv.banks  = bank_mask;
  end

  assign o_grp_valid = (cmd_state_r == CS_GROUP);

  always_comb begin
    o_grp_op.op        = (cmd_op_r == CMD_INSTALL) ? GOP_INSTALL :
        (cmd_op_r == CMD_RETIRE) ? GOP_RETIRE : GOP_ABORT;
    o_grp_op.group = cmd_group_r;
    o_grp_op.start_seq = cmd_ctx_r.start_seq;
    o_grp_op.children = cmd_ctx_r.children;
    o_grp_op.epoch = cmd_ctx_r.epoch;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) GCT_LATENCY == 2);

  a_grp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp_op
  ));

  a_resv_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_resv_valid && !i_resv_ready |=> o_resv_valid && $stable(
      o_resv
  ));

  a_grp_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grp_done |-> cmd_state_r == CS_GROUP_END);

  a_resv_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resv_done |-> cmd_state_r == CS_CLAIM_END || cmd_state_r == CS_FREE_END);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |=> !o_cmd_done);

  a_active_has_reserve_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_we && ctx_wdata.state == GS_ACTIVE |-> ctx_wdata.reserve <= ACCOUNT_W'(BANK_SLOTS));
`endif

endmodule
