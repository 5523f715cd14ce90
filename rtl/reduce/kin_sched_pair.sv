// =============================================================================
// kin_sched_pair.sv : lowest and highest set bits of a vector
// =============================================================================

module kin_sched_pair #(
    parameter int N     = 8,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_vec,
    output logic             o_found_lo,
    output logic [IDX_W-1:0] o_index_lo,
    output logic             o_found_hi,
    output logic [IDX_W-1:0] o_index_hi
);

  logic [    N-1:0] reversed;
  logic             found_top;
  logic [IDX_W-1:0] index_top;

  always_comb begin
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      reversed[bit_index] = i_vec[N-1-bit_index];
    end
  end

  kin_ffs #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_low (
      .i_vec  (i_vec),
      .o_found(o_found_lo),
      .o_index(o_index_lo)
  );

  kin_ffs #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_high (
      .i_vec  (reversed),
      .o_found(found_top),
      .o_index(index_top)
  );

  // The high search reports a second bit only when it lands on another one
  assign o_index_hi = IDX_W'(N - 1) - index_top;
  assign o_found_hi = found_top && (o_index_hi != o_index_lo);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (o_found_lo) begin
      a_low_set : assert (i_vec[o_index_lo]);
    end
    if (o_found_hi) begin
      a_high_set : assert (i_vec[o_index_hi] && o_index_hi > o_index_lo);
    end
    a_two_found : assert (o_found_hi == ($countones(i_vec) >= 2));
  end
`endif

endmodule
