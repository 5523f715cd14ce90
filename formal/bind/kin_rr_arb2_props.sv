// =============================================================================
// kin_rr_arb2_props.sv : grant, progress and service bound of kin_rr_arb2
// =============================================================================

module kin_rr_arb2_props #(
    parameter int BLOCKS    = 2,
    parameter int PER_BLOCK = 2,
    parameter int N         = BLOCKS * PER_BLOCK,
    parameter int IDX_W     = $clog2(N)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic             i_take,
    input logic             o_valid,
    input logic [IDX_W-1:0] o_index,
    input logic [BLOCKS-1:0] block_onehot_r,
    input logic [$clog2(BLOCKS)-1:0] block_r,
    input logic [PER_BLOCK-1:0] mask_r,
    input logic pending_r,
    input logic [PER_BLOCK-1:0] taken_r
);

  // ---------------------------------------------------------------------------
  // Reset and the caller's promise
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif

  m_take_valid :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_take || o_valid);

  // ---------------------------------------------------------------------------
  // Grant and progress
  // ---------------------------------------------------------------------------
  logic [N-1:0] held_r;

  always_ff @(posedge i_clk) begin
    held_r <= i_rst_n ? i_req : '0;
  end

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || i_req[o_index]);

  // ---------------------------------------------------------------------------
  // Service bound
  // ---------------------------------------------------------------------------
  // A request held since the previous cycle is taken before N - 1 takes of
  // others have passed it. In its first cycle it is not yet in the block
  // summary, so takes then do not count.
  // The walk's place in the global order: the selected block, at the lowest
  // bit of its mask
  logic [PER_BLOCK-1:0] above_taken;
  logic [PER_BLOCK-1:0] mask_eff;
  int                   place;

  always_comb begin
    for (int bit_index = 0; bit_index < PER_BLOCK; bit_index++) begin
      above_taken[bit_index] = |(taken_r & ((PER_BLOCK'(1) << bit_index) - PER_BLOCK'(1)));
    end
    mask_eff = pending_r ? above_taken : mask_r;
    place = PER_BLOCK;
    for (int bit_index = PER_BLOCK - 1; bit_index >= 0; bit_index--) begin
      if (mask_eff[bit_index]) begin
        place = bit_index;
      end
    end
    place = (int'(block_r) * PER_BLOCK + place) % N;
  end

  for (genvar req = 0; req < N; req++) begin : g_bound
    int passed_r;
    int idle_r;

    // Cycles in a row without any grant while this request is held from the
    // cycle before. A block picked from the registered summary can lose its
    // requests in the meantime, so the arbiter may hop over blocks, but each
    // hop moves toward the held request.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || o_valid || !held_r[req] || !i_req[req]) begin
        idle_r <= 0;
      end else begin
        idle_r <= idle_r + 1;
      end
    end

    a_grant_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_r <= BLOCKS);

    c_idle_most :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) idle_r == BLOCKS);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[req] || (i_take && o_valid && int'(o_index) == req)) begin
        passed_r <= 0;
      end else if (i_take && held_r[req]) begin
        passed_r <= passed_r + 1;
      end
    end

    a_served_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r <= N - 1);

    a_place_closes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !held_r[req] || passed_r + (req - place + N) % N <= N - 1);

    c_passed_most :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_r == N - 1 && i_take && int'(o_index) == req);
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  a_block_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(block_r) < BLOCKS && block_onehot_r == (BLOCKS'(1) << block_r));

  a_taken_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r ? (taken_r != '0 && (taken_r & (taken_r - PER_BLOCK'(1))) == '0) : taken_r == '0);

  a_mask_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((~mask_r) & ((~mask_r) + PER_BLOCK'(1))) == '0);

endmodule

bind kin_rr_arb2 kin_rr_arb2_props #(
    .BLOCKS   (BLOCKS),
    .PER_BLOCK(PER_BLOCK),
    .N        (N),
    .IDX_W    (IDX_W)
) u_rr_arb2_props (.*);
