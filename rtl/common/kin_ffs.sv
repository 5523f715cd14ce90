// =============================================================================
// kin_ffs.sv : find-first-set, lowest index wins
// =============================================================================

module kin_ffs #(
    parameter int N     = 8,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_found,
    output logic [IDX_W-1:0] o_index
);

  // Balanced tree, one 2:1 select per level, so depth grows with log2(N)
  localparam int LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam int SPAN = 1 << LEVELS;
  localparam logic [IDX_W-1:0] INDEX_ONE = 1;
  localparam logic [N-1:0] VEC_ONE = 1;

  logic [ SPAN-1:0] found_lvl[LEVELS+1];
  logic [IDX_W-1:0] index_lvl[LEVELS+1] [SPAN];

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      found_lvl[level] = '0;
      for (int node = 0; node < SPAN; node++) begin
        index_lvl[level][node] = '0;
      end
    end

    // Leaves
    for (int node = 0; node < SPAN; node++) begin
      found_lvl[0][node] = (node < N) ? i_vec[node] : 1'b0;
    end

    // Merge pairs, lower half first
    for (int level = 0; level < LEVELS; level++) begin
      for (int node = 0; node < (SPAN >> (level + 1)); node++) begin
        found_lvl[level+1][node] = found_lvl[level][2*node] | found_lvl[level][2*node+1];
        if (found_lvl[level][2*node]) begin
          index_lvl[level+1][node] = index_lvl[level][2*node];
        end else begin
          index_lvl[level+1][node] = index_lvl[level][2*node+1] | (INDEX_ONE << level);
        end
      end
    end
  end

  assign o_found = found_lvl[LEVELS][0];
  assign o_index = index_lvl[LEVELS][0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_vec)) begin
      assert (o_found == |i_vec);
      if (o_found) begin
        assert (i_vec[o_index]);
        assert ((i_vec & ((VEC_ONE << o_index) - VEC_ONE)) == '0);
      end
    end
  end
`endif

endmodule
