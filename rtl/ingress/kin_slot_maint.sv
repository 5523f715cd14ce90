// =============================================================================
// kin_slot_maint.sv : reservation claim, release and account check
// =============================================================================

module kin_slot_maint
  import kin_pkg::*;
#(
    parameter int RESV_W = 32
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // reservations
    input  logic                                   i_resv_valid,
    output logic                                   o_resv_ready,
    input  kin_resv_t                              i_resv,
    output logic                                   o_resv_done,
    output logic                                   o_resv_ok,
    // account check
    input  logic                                   i_acct_valid,
    input  logic      [  GROUP_W-1:0]              i_acct_group,
    output logic                                   o_acct_done,
    output logic                                   o_acct_zero,
    // bank event pipelines
    input  logic      [NUM_BANKS-1:0]              i_credit_valid,
    input  logic      [NUM_BANKS-1:0]              i_bank_done,
    input  logic      [NUM_BANKS-1:0]              i_bank_zero,
    input  logic      [NUM_BANKS-1:0]              i_release,
    input  logic      [NUM_BANKS-1:0][GROUP_W-1:0] i_release_group,
    input  logic                                   i_claim_ok,
    // reservation RAMs
    input  logic      [NUM_BANKS-1:0]              i_resv_re,
    input  logic      [NUM_BANKS-1:0][GROUP_W-1:0] i_resv_raddr,
    output logic      [NUM_BANKS-1:0][ RESV_W-1:0] o_resv_rdata,
    output logic      [NUM_BANKS-1:0]              o_resv_hist_we,
    output logic      [NUM_BANKS-1:0][GROUP_W-1:0] o_resv_hist_addr,
    output logic      [NUM_BANKS-1:0][ RESV_W-1:0] o_resv_hist_data,
    output logic      [NUM_BANKS-1:0]              o_resv_we,
    output logic      [NUM_BANKS-1:0][GROUP_W-1:0] o_resv_waddr,
    output logic      [NUM_BANKS-1:0][ RESV_W-1:0] o_resv_wdata,
    // reset sweep
    output logic                                   o_sweep,
    output logic      [  GROUP_W-1:0]              o_sweep_addr,
    // operation in progress
    output logic      [NUM_BANKS-1:0]              o_inject,
    output logic                                   o_check,
    output logic      [  GROUP_W-1:0]              o_group,
    output logic      [ACCOUNT_W-1:0]              o_amount,
    output logic      [NUM_BANKS-1:0]              o_banks,
    output logic                                   o_claim_go
);

  // ---------------------------------------------------------------------------
  // Reset sweep
  // ---------------------------------------------------------------------------
  // RAM contents are random after reset, so every row is zeroed before the
  // first reservation is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sweep      <= 1'b1;
      o_sweep_addr <= '0;
    end else if (o_sweep) begin
      o_sweep_addr <= o_sweep_addr + GROUP_W'(1);
      if (o_sweep_addr == GROUP_W'(NUM_GROUPS - 1)) begin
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
    MAINT_BANKS   = 3'd3,
    MAINT_DONE    = 3'd4
  } maint_state_e;

  maint_state_e                 state_r;
  logic         [NUM_BANKS-1:0] todo_r;
  logic         [NUM_BANKS-1:0] todo_nxt;
  logic         [NUM_BANKS-1:0] sent_r;
  logic                         zero_r;
  logic                         acct_pending_r;
  logic         [  GROUP_W-1:0] acct_group_r;
  logic                         resv_take;
  logic                         claim_write;

  assign o_resv_ready = !o_sweep && (state_r == MAINT_IDLE) && !acct_pending_r;
  assign resv_take    = i_resv_valid && o_resv_ready;
  assign o_claim_go   = (state_r == MAINT_CLAIM);
  assign claim_write  = (state_r == MAINT_CLAIMED) && o_resv_ok;

  // A release or check goes into a bank's event pipeline in a cycle without a
  // returned slot
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_inject[bank] = (state_r == MAINT_BANKS) && todo_r[bank] && !sent_r[bank] &&
          !i_credit_valid[bank];
    end
  end

  always_comb begin
    todo_nxt = todo_r & ~i_bank_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= MAINT_IDLE;
      o_check        <= 1'b0;
      todo_r         <= '0;
      sent_r         <= '0;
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
          if (resv_take && i_resv.claim) begin
            state_r <= MAINT_CLAIM;
            o_check <= 1'b0;
          end else if (resv_take) begin
            state_r <= MAINT_BANKS;
            o_check <= 1'b0;
            todo_r  <= i_resv.banks;
            sent_r  <= '0;
            zero_r  <= 1'b1;
          end else if (acct_pending_r && !o_sweep) begin
            state_r        <= MAINT_BANKS;
            o_check        <= 1'b1;
            todo_r         <= '1;
            sent_r         <= '0;
            zero_r         <= 1'b1;
            acct_pending_r <= i_acct_valid;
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
        MAINT_BANKS: begin
          todo_r <= todo_nxt;
          sent_r <= (sent_r | o_inject) & todo_nxt;
          zero_r <= zero_r && ((i_bank_done & ~i_bank_zero) == '0);
          if (todo_nxt == '0) begin
            state_r <= MAINT_DONE;
          end
        end
        MAINT_DONE: begin
          state_r <= MAINT_IDLE;
          if (o_check) begin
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

  always_ff @(posedge i_clk) begin
    if (resv_take) begin
      o_group  <= i_resv.group;
      o_amount <= i_resv.amount;
      o_banks  <= i_resv.banks;
    end else if (state_r == MAINT_IDLE && acct_pending_r && !o_sweep) begin
      o_group <= acct_group_r;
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
      .COPIES  (1),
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
      if (o_sweep) begin
        o_resv_we[bank]    = 1'b1;
        o_resv_waddr[bank] = o_sweep_addr;
      end else if (claim_write) begin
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
`endif

endmodule
