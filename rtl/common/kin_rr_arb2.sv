// =============================================================================
// kin_rr_arb2.sv : two-level round-robin arbiter for wide request sets
// =============================================================================

module kin_rr_arb2 #(
    parameter int BLOCKS    = 32,
    parameter int PER_BLOCK = 32,
    parameter int N         = BLOCKS * PER_BLOCK,
    parameter int IDX_W     = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_index
);

  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int SUB_W = $clog2(PER_BLOCK);
  localparam logic [BLOCK_W-1:0] LAST_BLOCK = BLOCK_W'(BLOCKS - 1);
  localparam logic [BLOCKS-1:0] BLOCK_ONE = 1;
  localparam logic [PER_BLOCK-1:0] SUB_ONE = 1;

  if (BLOCKS < 2 || PER_BLOCK < 2 || (1 << SUB_W) != PER_BLOCK || BLOCK_W + SUB_W != IDX_W) begin : g_bad_shape
    $error("kin_rr_arb2 needs BLOCKS >= 2 and a power-of-two PER_BLOCK >= 2");
  end

  // The grant is a global round-robin order walked one block at a time. The
  // block stays selected while it has requests at or above the in-block mask,
  // and a take of its last one moves to the next block whose registered summary
  // is set. Block choice and mask come from flops, so the grant path is the row
  // select and one find-first-set.

  logic [   BLOCKS-1:0] summary_r;
  logic [   BLOCKS-1:0] summary_nxt;
  logic [  BLOCK_W-1:0] block_r;
  logic [  BLOCK_W-1:0] block_nxt;
  logic [   BLOCKS-1:0] block_onehot_r;
  logic [   BLOCKS-1:0] block_onehot_nxt;
  logic [PER_BLOCK-1:0] mask_r;
  logic [PER_BLOCK-1:0] mask_nxt;
  logic                 pending_r;
  logic                 pending_nxt;
  logic [PER_BLOCK-1:0] taken_r;
  logic [PER_BLOCK-1:0] taken_nxt;

  logic [PER_BLOCK-1:0] row;
  logic [PER_BLOCK-1:0] above_taken;
  logic [PER_BLOCK-1:0] mask_eff;
  logic [PER_BLOCK-1:0] masked;
  logic                 found;
  logic [    SUB_W-1:0] sub_index;
  logic                 several;
  logic [  BLOCK_W-1:0] next_start;
  logic                 next_found;
  logic [  BLOCK_W-1:0] next_block;
  logic                 move;

  // ---------------------------------------------------------------------------
  // Grant within the selected block
  // ---------------------------------------------------------------------------
  always_comb begin
    row = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      row |= i_req[block*PER_BLOCK+:PER_BLOCK] & {PER_BLOCK{block_onehot_r[block]}};
    end
  end

  // A take last cycle left the block selected: its mask is every bit above the
  // taken one, rebuilt here from flops to keep the prefix off the grant path.
  always_comb begin
    for (int bit_index = 0; bit_index < PER_BLOCK; bit_index++) begin
      above_taken[bit_index] = |(taken_r & ((SUB_ONE << bit_index) - SUB_ONE));
    end
  end

  assign mask_eff = pending_r ? above_taken : mask_r;
  assign masked   = row & mask_eff;

  kin_ffs #(
      .N    (PER_BLOCK),
      .IDX_W(SUB_W)
  ) u_sub (
      .i_vec  (masked),
      .o_found(found),
      .o_index(sub_index)
  );

  // More than one bit in masked
  always_comb begin
    logic [PER_BLOCK-1:0] any_lvl;
    logic [PER_BLOCK-1:0] several_lvl;
    any_lvl     = masked;
    several_lvl = '0;
    for (int level = 0; level < SUB_W; level++) begin
      for (int node = 0; node < (PER_BLOCK >> (level + 1)); node++) begin
        several_lvl[node] = several_lvl[2*node] | several_lvl[2*node+1] |
            (any_lvl[2*node] & any_lvl[2*node+1]);
        any_lvl[node] = any_lvl[2*node] | any_lvl[2*node+1];
      end
    end
    several = several_lvl[0];
  end

  assign o_valid = found;
  assign o_index = {block_r, sub_index};

  // ---------------------------------------------------------------------------
  // Next block from the registered summary
  // ---------------------------------------------------------------------------
  assign next_start = (block_r == LAST_BLOCK) ? '0 : block_r + BLOCK_W'(1);

  kin_ffs_from #(
      .N    (BLOCKS),
      .IDX_W(BLOCK_W)
  ) u_block (
      .i_vec  (summary_r),
      .i_start(next_start),
      .o_found(next_found),
      .o_index(next_block)
  );

  assign move = !found || (i_take && !several);

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      summary_nxt[block] = |i_req[block*PER_BLOCK+:PER_BLOCK];
    end

    block_nxt        = block_r;
    block_onehot_nxt = block_onehot_r;
    mask_nxt         = mask_eff;
    pending_nxt      = 1'b0;
    taken_nxt        = '0;

    // With no summary bit set yet, a take stays in the block above the taken
    // request, which keeps the order when requests have just arrived.
    if (move && next_found) begin
      block_nxt                    = next_block;
      block_onehot_nxt             = '0;
      block_onehot_nxt[next_block] = 1'b1;
      mask_nxt                     = '1;
    end else if (i_take) begin
      pending_nxt          = 1'b1;
      taken_nxt[sub_index] = 1'b1;
    end else if (move) begin
      mask_nxt = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summary_r      <= '0;
      block_r        <= '0;
      block_onehot_r <= BLOCK_ONE;
      mask_r         <= '1;
      pending_r      <= 1'b0;
      taken_r        <= '0;
    end else begin
      summary_r      <= summary_nxt;
      block_r        <= block_nxt;
      block_onehot_r <= block_onehot_nxt;
      mask_r         <= mask_nxt;
      pending_r      <= pending_nxt;
      taken_r        <= taken_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int WAIT_W = $clog2(N + 1);

  logic [     N-1:0] held_r;
  logic [WAIT_W-1:0] wait_r [N];

  // Takes seen by each request held since the previous cycle and not granted.
  // A request in its first cycle is not yet in the block summary.
  always_ff @(posedge i_clk) begin
    for (int req = 0; req < N; req++) begin
      if (!i_rst_n || !i_req[req] || (i_take && o_valid && int'(o_index) == req)) begin
        wait_r[req] <= '0;
      end else if (i_take && held_r[req] && wait_r[req] != WAIT_W'(N)) begin
        wait_r[req] <= wait_r[req] + WAIT_W'(1);
      end
    end
    held_r <= i_rst_n ? i_req : '0;
  end

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_req[o_index]);

  a_block_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_onehot_r == (BLOCK_ONE << block_r));

  for (genvar req = 0; req < N; req++) begin : g_starve
    a_no_starvation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[req]) < N);
  end
`endif

endmodule
