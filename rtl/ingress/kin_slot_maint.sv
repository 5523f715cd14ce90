// =============================================================================
// kin_slot_maint.sv : reservations, account checks, returns and reset sweep
// =============================================================================

module kin_slot_maint
  import kin_pkg::*;
  import kin_slot_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // reservations
    input  logic                                                       i_resv_valid,
    output logic                                                       o_resv_ready,
    input  kin_resv_t                                                  i_resv,
    output logic                                                       o_resv_done,
    output logic                                                       o_resv_ok,
    // account check
    input  logic                                                       i_acct_valid,
    input  logic            [   GROUP_W-1:0]                           i_acct_group,
    output logic                                                       o_acct_done,
    output logic                                                       o_acct_zero,
    // never-written returns
    input  logic                                                       i_return_valid,
    output logic                                                       o_return_ready,
    input  kin_return_t                                                i_return,
    // maintenance slot of every bank
    input  logic            [ NUM_BANKS-1:0]                           i_bank_zero,
    input  logic            [ NUM_BANKS-1:0]                           i_release,
    input  logic            [ NUM_BANKS-1:0][GROUP_W-1:0]              i_release_group,
    input  logic                                                       i_claim_ok,
    // reservation RAMs, one read copy per event slot
    input  logic            [ NUM_BANKS-1:0][        1:0]              i_resv_re,
    input  logic            [ NUM_BANKS-1:0][        1:0][GROUP_W-1:0] i_resv_raddr,
    output logic            [ NUM_BANKS-1:0][        1:0][ RESV_W-1:0] o_resv_rdata,
    output logic            [ NUM_BANKS-1:0]                           o_resv_hist_we,
    output logic            [ NUM_BANKS-1:0][GROUP_W-1:0]              o_resv_hist_addr,
    output logic            [ NUM_BANKS-1:0][ RESV_W-1:0]              o_resv_hist_data,
    output logic            [ NUM_BANKS-1:0]                           o_resv_we,
    output logic            [ NUM_BANKS-1:0][GROUP_W-1:0]              o_resv_waddr,
    output logic            [ NUM_BANKS-1:0][ RESV_W-1:0]              o_resv_wdata,
    // reset sweep of the counter RAMs
    output logic                                                       o_sweep,
    output logic            [ROW_ADDR_W-1:0]                           o_sweep_addr,
    // operation in progress
    output logic            [ NUM_BANKS-1:0]                           o_inject,
    output kin_slot_event_e                                            o_kind,
    output logic            [   GROUP_W-1:0]                           o_group,
    output part_t           [ NUM_BANKS-1:0]                           o_count,
    output logic            [ ACCOUNT_W-1:0]                           o_amount,
    output logic            [ NUM_BANKS-1:0]                           o_banks,
    output logic                                                       o_claim_start,
    output logic                                                       o_claim_check,
    output logic                                                       o_claim_apply
);

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------
  // Counter RAM contents are random after reset, so every row is zeroed before
  // the first reservation is taken. Reservation words are written by install
  // before anything reads them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sweep      <= 1'b1;
      o_sweep_addr <= '0;
    end else if (o_sweep) begin
      o_sweep_addr <= o_sweep_addr + ROW_ADDR_W'(1);
      if (o_sweep_addr == ROW_ADDR_W'(ACCT_ROWS - 1)) begin
        o_sweep <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operation state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MAINT_IDLE    = 3'd0,
    MAINT_CLAIM   = 3'd1,
    MAINT_CLAIMED = 3'd2,
    MAINT_INJECT  = 3'd3,
    MAINT_STAGE1  = 3'd4,
    MAINT_STAGE2  = 3'd5,
    MAINT_DONE    = 3'd6
  } maint_state_e;

  maint_state_e               state_r;
  logic                       check_r;
  logic                       return_r;
  logic                       zero_r;
  logic                       acct_pending_r;
  logic         [GROUP_W-1:0] acct_group_r;
  logic                       idle;
  logic                       resv_take;
  logic                       return_take;
  logic                       acct_start;
  logic                       claim_write;

  // A check waits for the operation in progress, and returns accepted before
  // it are applied first. Returns go ahead of reservations.
  assign idle           = !o_sweep && (state_r == MAINT_IDLE);
  assign acct_start     = idle && acct_pending_r;
  assign o_return_ready = idle && !acct_pending_r;
  assign return_take    = i_return_valid && o_return_ready;
  assign o_resv_ready   = idle && !acct_pending_r && !i_return_valid;
  assign resv_take      = i_resv_valid && o_resv_ready;
  assign claim_write    = (state_r == MAINT_CLAIMED) && o_resv_ok;
  assign o_claim_start  = resv_take && i_resv.claim;
  assign o_claim_check  = (state_r == MAINT_CLAIM);
  assign o_claim_apply  = claim_write;
  assign o_inject       = (state_r == MAINT_INJECT) ? o_banks : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= MAINT_IDLE;
      check_r        <= 1'b0;
      return_r       <= 1'b0;
      zero_r         <= 1'b1;
      acct_pending_r <= 1'b0;
      o_resv_done    <= 1'b0;
      o_resv_ok      <= 1'b0;
      o_acct_done    <= 1'b0;
      o_acct_zero    <= 1'b0;
    end else begin
      o_resv_done <= 1'b0;
      o_acct_done <= 1'b0;
      if (i_acct_valid) begin
        acct_pending_r <= 1'b1;
      end
      case (state_r)
        MAINT_IDLE: begin
          if (acct_start) begin
            state_r        <= MAINT_INJECT;
            check_r        <= 1'b1;
            return_r       <= 1'b0;
            acct_pending_r <= i_acct_valid;
          end else if (return_take) begin
            state_r  <= MAINT_INJECT;
            check_r  <= 1'b0;
            return_r <= 1'b1;
          end else if (resv_take && i_resv.claim) begin
            state_r <= MAINT_CLAIM;
          end else if (resv_take) begin
            state_r  <= MAINT_INJECT;
            check_r  <= 1'b0;
            return_r <= 1'b0;
          end
        end
        MAINT_CLAIM: begin
          state_r   <= MAINT_CLAIMED;
          o_resv_ok <= i_claim_ok;
        end
        MAINT_CLAIMED: begin
          o_resv_done <= 1'b1;
          state_r     <= MAINT_IDLE;
        end
        MAINT_INJECT: state_r <= MAINT_STAGE1;
        MAINT_STAGE1: state_r <= MAINT_STAGE2;
        MAINT_STAGE2: begin
          zero_r  <= ((i_bank_zero | ~o_banks) == '1);
          state_r <= return_r ? MAINT_IDLE : MAINT_DONE;
        end
        MAINT_DONE: begin
          state_r <= MAINT_IDLE;
          if (check_r) begin
            o_acct_done <= 1'b1;
            o_acct_zero <= zero_r;
          end else begin
            o_resv_done <= 1'b1;
            o_resv_ok   <= 1'b1;
          end
        end
        default: state_r <= MAINT_IDLE;
      endcase
    end
  end

  // Slots of a return in bank b: the missing children of the bank times beats
  function automatic part_t return_count(input logic [MAX_CHILDREN-1:0] children,
                                         input logic [BEATS_W-1:0] beats, input int bank);
    logic [BANK_CHILDREN_W-1:0] missing;
    missing = '0;
    for (int row = 0; row < ROWS; row++) begin
      missing = missing + BANK_CHILDREN_W'(children[row*NUM_BANKS+bank]);
    end
    return part_t'(missing) * part_t'(beats);
  endfunction

  always_ff @(posedge i_clk) begin
    if (acct_start) begin
      o_group <= acct_group_r;
      o_kind  <= EVENT_CHECK;
      o_banks <= '1;
      o_count <= '0;
    end else if (return_take) begin
      o_group <= i_return.group;
      o_kind  <= EVENT_TAKE;
      o_banks <= '1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        o_count[bank] <= return_count(i_return.missing, i_return.beats, bank);
      end
    end else if (resv_take) begin
      o_group  <= i_resv.group;
      o_kind   <= EVENT_RELEASE;
      o_amount <= i_resv.amount;
      o_banks  <= i_resv.banks;
      o_count  <= '0;
    end
    if (i_acct_valid) begin
      acct_group_r <= i_acct_group;
    end
  end

  // ---------------------------------------------------------------------------
  // Reservation RAMs
  // ---------------------------------------------------------------------------
  kin_slot_ram #(
      .COUNTERS(1),
      .BANKS   (NUM_BANKS),
      .COPIES  (2),
      .ROWS    (NUM_GROUPS),
      .WIDTH   (RESV_W)
  ) u_reserve (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_re       (i_resv_re),
      .i_raddr    (i_resv_raddr),
      .o_rdata    (o_resv_rdata),
      .i_we       (o_resv_we),
      .i_waddr    (o_resv_waddr),
      .i_wdata    (o_resv_wdata),
      .o_last_we  (o_resv_hist_we),
      .o_last_addr(o_resv_hist_addr),
      .o_last_data(o_resv_hist_data)
  );

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_resv_we[bank]    = 1'b0;
      o_resv_waddr[bank] = o_group;
      o_resv_wdata[bank] = '0;
      if (claim_write) begin
        // Written a cycle after the check, which stays off the check's path.
        // Nothing reads the group's reservation until the claim is done.
        o_resv_we[bank]    = 1'b1;
        o_resv_wdata[bank] = o_banks[bank] ? RESV_W'(o_amount) : '0;
      end else if (i_release[bank]) begin
        o_resv_we[bank]    = 1'b1;
        o_resv_waddr[bank] = i_release_group[bank];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_acct_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acct_valid |-> !acct_pending_r);

  a_resv_stable_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resv_done |=> !o_resv_done);

  a_return_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_return_valid && !o_return_ready |=> i_return_valid && $stable(
      i_return
  ));

  a_release_in_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release != '0 |-> state_r == MAINT_STAGE2 && !check_r && !return_r);
`endif

endmodule
