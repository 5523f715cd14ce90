// =============================================================================
// kin_resend_delay.sv : partials marked by a notice, held for the delay
// =============================================================================

module kin_resend_delay
  import kin_pkg::*;
  import kin_track_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic        [RESEND_DELAY_W-1:0] i_resend_delay,
    // marks of a group under abort are dropped
    input  logic                             i_abort_active,
    input  logic        [       GROUP_W-1:0] i_abort_group,
    // places, taken at the lanes' decisions
    input  logic        [               1:0] i_mark_take,
    output logic        [               1:0] o_mark_ok,
    // marks from the lanes, one cycle after their write
    input  logic        [               1:0] i_mark_valid,
    input  kin_int_op_t [               1:0] i_mark,
    // resend operations to the lanes
    output logic        [               1:0] o_op_valid,
    output kin_int_op_t [               1:0] o_op,
    input  logic        [               1:0] i_op_take
);

  localparam int FIFO_W = ENTRY_W + SEQ_W + STAMP_W;

  // ---------------------------------------------------------------------------
  // Time base, in cycles
  // ---------------------------------------------------------------------------
  logic [STAMP_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + STAMP_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Places
  // ---------------------------------------------------------------------------
  // Marks decided and not yet pushed hold a place, so both lanes may take one
  // in a cycle without passing MARK_DEPTH.
  logic [       1:0][MARK_W-1:0] held;
  logic [MARK_W-1:0]             taken_r;
  logic [MARK_W+1:0]             used;

  assign used = (MARK_W + 2)'(held[0]) + (MARK_W + 2)'(held[1]) + (MARK_W + 2)'(taken_r);
  assign o_mark_ok[0] = (used + (MARK_W + 2)'(1) <= (MARK_W + 2)'(MARK_DEPTH));
  assign o_mark_ok[1] = (used + (MARK_W + 2)'(2) <= (MARK_W + 2)'(MARK_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else begin
      taken_r <= taken_r + MARK_W'(i_mark_take[0]) + MARK_W'(i_mark_take[1]) -
          MARK_W'(i_mark_valid[0]) - MARK_W'(i_mark_valid[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // One queue per lane, in order of the notices
  // ---------------------------------------------------------------------------
  // A mark of a group under abort is flagged dead, and a dead head leaves at
  // once without being offered. The abort of a group lasts longer than the
  // lanes' stages, so every mark it decided reaches the queue during it.
  localparam int PTR_W = $clog2(MARK_DEPTH);

  logic [1:0]             head_valid;
  logic [1:0][FIFO_W-1:0] head;
  logic [1:0]             head_dead;
  logic [1:0]             due_r;
  logic [1:0]             pop;

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic [MARK_DEPTH-1:0]             slot_valid_r;
    logic [MARK_DEPTH-1:0]             slot_dead_r;
    logic [MARK_DEPTH-1:0][FIFO_W-1:0] slot_r;
    logic [     PTR_W-1:0]             head_r;
    logic [     PTR_W-1:0]             tail_r;
    logic [    MARK_W-1:0]             count_r;
    logic [   ENTRY_W-1:0]             head_entry;
    logic [     SEQ_W-1:0]             head_seq;
    logic [   STAMP_W-1:0]             head_stamp;
    logic [   STAMP_W-1:0]             waited;
    logic                              fifo_ready;

    assign fifo_ready       = (count_r != MARK_W'(MARK_DEPTH));
    assign head_valid[lane] = slot_valid_r[head_r];
    assign head[lane]       = slot_r[head_r];
    assign head_dead[lane]  = slot_dead_r[head_r];
    assign held[lane]       = count_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_valid_r <= '0;
        head_r       <= '0;
        tail_r       <= '0;
        count_r      <= '0;
      end else begin
        if (pop[lane]) begin
          slot_valid_r[head_r] <= 1'b0;
          head_r               <= head_r + PTR_W'(1);
        end
        if (i_mark_valid[lane]) begin
          slot_valid_r[tail_r] <= 1'b1;
          tail_r               <= tail_r + PTR_W'(1);
        end
        count_r <= count_r + MARK_W'(i_mark_valid[lane]) - MARK_W'(pop[lane]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int slot = 0; slot < MARK_DEPTH; slot++) begin
        if (i_abort_active && slot_r[slot][FIFO_W-1-:GROUP_W] == i_abort_group) begin
          slot_dead_r[slot] <= 1'b1;
        end
      end
      if (i_mark_valid[lane]) begin
        slot_r[tail_r] <= {i_mark[lane].entry, i_mark[lane].seq, now_r};
        slot_dead_r[tail_r] <= i_abort_active &&
            (i_mark[lane].entry[ENTRY_W-1-:GROUP_W] == i_abort_group);
      end
    end

    assign {head_entry, head_seq, head_stamp} = head[lane];
    assign waited = now_r - head_stamp;

    // The due flag is registered and cleared by a pop, so the next head waits
    // a cycle before it is offered
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        due_r[lane] <= 1'b0;
      end else begin
        due_r[lane] <= head_valid[lane] && !pop[lane] &&
            (waited >= {1'b0, i_resend_delay, 4'b0000});
      end
    end

    assign o_op_valid[lane] = due_r[lane] && !head_dead[lane];
    assign pop[lane] = head_valid[lane] && (head_dead[lane] || (due_r[lane] && i_op_take[lane]));
    assign o_op[lane].op = LOP_RESEND;
    assign o_op[lane].entry = head_entry;
    assign o_op[lane].seq = head_seq;
    assign o_op[lane].epoch = '0;

`ifndef SYNTHESIS
    a_mark_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark_valid[lane] |-> fifo_ready);

    a_mark_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mark_valid[lane] |-> i_mark[lane].entry[0] == 1'(lane));

    // The flag is set a cycle into the abort
    a_none_aborted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_op_valid[lane] && i_abort_active && $past(
        i_abort_active
    ) |-> head_entry[ENTRY_W-1-:GROUP_W] != i_abort_group);
`endif
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_marks_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used) <= MARK_DEPTH);

  a_take_within_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_mark_take[0] || o_mark_ok[0]) && (!i_mark_take[1] || o_mark_ok[1]));
`endif

endmodule
