// =============================================================================
// kin_sched_pending.sv : candidates waiting for their packets to land
// =============================================================================

module kin_sched_pending
  import kin_pkg::*;
  import kin_reduce_pkg::*;
#(
    parameter int SLOTS = NUM_LANDING + 8
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  kin_landing_t [NUM_LANDING-1:0]              i_landing,
    input  logic         [            1:0]              i_new_valid,
    input  logic         [            1:0][ENTRY_W-1:0] i_new_entry,
    input  logic                                        i_withdraw_valid,
    input  logic         [    ENTRY_W-1:0]              i_withdraw_entry,
    output logic         [            1:0]              o_ready_valid,
    output logic         [            1:0][ENTRY_W-1:0] o_ready_entry,
    output logic                                        o_early_valid,
    output logic         [    ENTRY_W-1:0]              o_early_entry
);

  localparam int SLOT_IDX_W = $clog2(SLOTS);

  // A candidate takes a slot with a mask of the landing registers that named its
  // entry when it arrived. A register leaves every mask once it stops naming that
  // packet, and a slot whose mask is empty is drained to the ready array. A
  // register sits in at most one mask, so at most NUM_LANDING slots are blocked
  // and the rest drain at two per cycle.

  // ---------------------------------------------------------------------------
  // Landing registers, this cycle and last
  // ---------------------------------------------------------------------------
  // The ports' landing registers are flops, so they are compared as they come
  // in and a register that clears leaves every mask in the same cycle.
  kin_landing_t [NUM_LANDING-1:0] land_r;
  logic         [NUM_LANDING-1:0] cleared;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= '0;
    end else begin
      land_r <= i_landing;
    end
  end

  always_comb begin
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      cleared[reg_index] = land_r[reg_index].valid &&
          (!i_landing[reg_index].valid || i_landing[reg_index].entry != land_r[reg_index].entry);
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot of the registers naming a new candidate
  // ---------------------------------------------------------------------------
  logic [1:0][NUM_LANDING-1:0] new_mask;
  logic [1:0]                  new_take;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
        new_mask[lane][reg_index] = i_landing[reg_index].valid &&
            (i_landing[reg_index].entry == i_new_entry[lane]);
      end
      new_take[lane] = i_new_valid[lane] &&
          !(i_withdraw_valid && i_withdraw_entry == i_new_entry[lane]);
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0]                  valid_r;
  logic [SLOTS-1:0]                  valid_nxt;
  logic [SLOTS-1:0][    ENTRY_W-1:0] entry_r;
  logic [SLOTS-1:0][NUM_LANDING-1:0] mask_r;
  logic [SLOTS-1:0]                  done;
  logic [SLOTS-1:0]                  killed;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      done[slot]   = valid_r[slot] && (mask_r[slot] == '0);
      killed[slot] = valid_r[slot] && i_withdraw_valid && (entry_r[slot] == i_withdraw_entry);
    end
  end

  // Two drains and two allocations per cycle, the second of each searched from
  // the top end so that the two searches run side by side
  logic                  drain_found_0;
  logic                  drain_found_1;
  logic [SLOT_IDX_W-1:0] drain_index_0;
  logic [SLOT_IDX_W-1:0] drain_index_1;
  logic                  alloc_found_0;
  logic                  alloc_found_1;
  logic [SLOT_IDX_W-1:0] alloc_index_0;
  logic [SLOT_IDX_W-1:0] alloc_index_1;

  kin_sched_pair #(
      .N    (SLOTS),
      .IDX_W(SLOT_IDX_W)
  ) u_drain (
      .i_vec     (done),
      .o_found_lo(drain_found_0),
      .o_index_lo(drain_index_0),
      .o_found_hi(drain_found_1),
      .o_index_hi(drain_index_1)
  );

  kin_sched_pair #(
      .N    (SLOTS),
      .IDX_W(SLOT_IDX_W)
  ) u_alloc (
      .i_vec     (~valid_r),
      .o_found_lo(alloc_found_0),
      .o_index_lo(alloc_index_0),
      .o_found_hi(alloc_found_1),
      .o_index_hi(alloc_index_1)
  );

  // Lane 0 takes the first free slot when it has a candidate
  logic                  place_valid_0;
  logic                  place_valid_1;
  logic [SLOT_IDX_W-1:0] place_index_0;
  logic [SLOT_IDX_W-1:0] place_index_1;

  always_comb begin
    place_valid_0 = new_take[0] && alloc_found_0;
    place_index_0 = alloc_index_0;
    if (new_take[0]) begin
      place_valid_1 = new_take[1] && alloc_found_1;
      place_index_1 = alloc_index_1;
    end else begin
      place_valid_1 = new_take[1] && alloc_found_0;
      place_index_1 = alloc_index_0;
    end
  end

  always_comb begin
    valid_nxt = valid_r & ~killed;
    if (drain_found_0) begin
      valid_nxt[drain_index_0] = 1'b0;
    end
    if (drain_found_1) begin
      valid_nxt[drain_index_1] = 1'b0;
    end
    if (place_valid_0) begin
      valid_nxt[place_index_0] = 1'b1;
    end
    if (place_valid_1) begin
      valid_nxt[place_index_1] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      mask_r[slot] <= mask_r[slot] & ~cleared;
    end
    if (place_valid_0) begin
      entry_r[place_index_0] <= i_new_entry[0];
      mask_r[place_index_0]  <= new_mask[0];
    end
    if (place_valid_1) begin
      entry_r[place_index_1] <= i_new_entry[1];
      mask_r[place_index_1]  <= new_mask[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Drained entries, registered
  // ---------------------------------------------------------------------------
  logic [1:0]              ready_valid_r;
  logic [1:0][ENTRY_W-1:0] ready_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_valid_r <= '0;
    end else begin
      ready_valid_r[0] <= drain_found_0 && !killed[drain_index_0];
      ready_valid_r[1] <= drain_found_1 && !killed[drain_index_1];
    end
  end

  always_ff @(posedge i_clk) begin
    ready_entry_r[0] <= entry_r[drain_index_0];
    ready_entry_r[1] <= entry_r[drain_index_1];
  end

  assign o_ready_valid = ready_valid_r;
  assign o_ready_entry = ready_entry_r;

  // Lane 0's drain a cycle before it is registered, for the descriptor read
  assign o_early_valid = drain_found_0;
  assign o_early_entry = entry_r[drain_index_0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((new_take[0] && !place_valid_0) || (new_take[1] && !place_valid_1)));

  // Masks of different slots never share a landing register
  logic [NUM_LANDING-1:0] mask_seen;
  logic                   mask_overlap;

  always_comb begin
    mask_seen    = '0;
    mask_overlap = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (valid_r[slot]) begin
        mask_overlap = mask_overlap || ((mask_seen & mask_r[slot]) != '0);
        mask_seen    = mask_seen | mask_r[slot];
      end
    end
  end

  a_masks_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mask_overlap);

  // One slot per entry
  logic entry_twice;

  always_comb begin
    entry_twice = 1'b0;
    for (int first = 0; first < SLOTS; first++) begin
      for (int second = first + 1; second < SLOTS; second++) begin
        if (valid_r[first] && valid_r[second] && entry_r[first] == entry_r[second]) begin
          entry_twice = 1'b1;
        end
      end
    end
  end

  a_entry_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !entry_twice);

  a_new_lanes_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &i_new_valid |-> i_new_entry[0] != i_new_entry[1]);

  // A drained entry had no landing register naming it
  for (genvar lane = 0; lane < 2; lane++) begin : g_drain_clear
    logic named;
    always_comb begin
      named = 1'b0;
      for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
        if (land_r[reg_index].valid && land_r[reg_index].entry == ready_entry_r[lane]) begin
          named = 1'b1;
        end
      end
    end

    a_drained_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_valid_r[lane] |-> !named);
  end
`endif

endmodule
