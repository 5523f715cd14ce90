// =============================================================================
// kin_rr_arb.sv : round-robin arbiter
// =============================================================================

module kin_rr_arb #(
    parameter int N     = 4,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_index
);

  localparam logic [IDX_W-1:0] LAST = IDX_W'(N - 1);

  logic [IDX_W-1:0] ptr_r;
  logic [IDX_W-1:0] ptr_nxt;

  kin_ffs_from #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_pick (
      .i_vec  (i_req),
      .i_start(ptr_r),
      .o_found(o_valid),
      .o_index(o_index)
  );

  always_comb begin
    o_grant = '0;
    if (o_valid) begin
      o_grant[o_index] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer moves past the taken grant
  // ---------------------------------------------------------------------------
  always_comb begin
    ptr_nxt = ptr_r;
    if (i_take && o_valid) begin
      ptr_nxt = (o_index == LAST) ? '0 : o_index + IDX_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      ptr_r <= ptr_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int WAIT_W = $clog2(N + 1);

  logic [WAIT_W-1:0] wait_r[N];

  // Takes seen by each held request that was not granted
  always_ff @(posedge i_clk) begin
    for (int req = 0; req < N; req++) begin
      if (!i_rst_n || !i_req[req] || (i_take && o_grant[req])) begin
        wait_r[req] <= '0;
      end else if (i_take && wait_r[req] != WAIT_W'(N)) begin
        wait_r[req] <= wait_r[req] + WAIT_W'(1);
      end
    end
  end

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_valid_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == |i_req);

  for (genvar req = 0; req < N; req++) begin : g_starve
    a_no_starvation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[req]) < N);
  end
`endif

endmodule
