// =============================================================================
// kin_ffs_from.sv : find-first-set from a start index, wrapping
// =============================================================================

module kin_ffs_from #(
    parameter int N     = 8,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    input  logic [IDX_W-1:0] i_start,
    output logic             o_found,
    output logic [IDX_W-1:0] o_index
);

  logic [    N-1:0] upper_mask;
  logic [    N-1:0] upper_vec;
  logic             upper_found;
  logic [IDX_W-1:0] upper_index;
  logic [IDX_W-1:0] any_index;

  // Bits at or above the start
  always_comb begin
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      upper_mask[bit_index] = (bit_index >= int'(i_start));
    end
  end

  assign upper_vec = i_vec & upper_mask;

  kin_ffs #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_upper (
      .i_vec  (upper_vec),
      .o_found(upper_found),
      .o_index(upper_index)
  );

  kin_ffs #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_any (
      .i_vec  (i_vec),
      .o_found(o_found),
      .o_index(any_index)
  );

  assign o_index = upper_found ? upper_index : any_index;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_vec, i_start}) && o_found) begin
      assert (i_vec[o_index]);
      assert ((o_index >= i_start) || ((i_vec & upper_mask) == '0));
    end
  end
`endif

endmodule
