// =============================================================================
// kin_rr_arb_props.sv : grant and service bound properties of kin_rr_arb
// =============================================================================

module kin_rr_arb_props #(
    parameter int N     = 4,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic             i_take,
    input logic             o_valid,
    input logic [    N-1:0] o_grant,
    input logic [IDX_W-1:0] o_index,
    input logic [IDX_W-1:0] ptr_r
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
  // Grant
  // ---------------------------------------------------------------------------
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 
      o_valid ? (o_grant != '0 && (o_grant & (o_grant - N'(1))) == '0) : o_grant == '0);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_valid_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == |i_req);

  a_index_is_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || o_grant[o_index]);

  // ---------------------------------------------------------------------------
  // Service bound
  // ---------------------------------------------------------------------------
  // A request held without a break is taken before N - 1 takes of others
  // have passed it
  for (genvar req = 0; req < N; req++) begin : g_bound
    int passed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[req] || (i_take && o_grant[req])) begin
        passed_r <= 0;
      end else if (i_take) begin
        passed_r <= passed_r + 1;
      end
    end

    a_served_within_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r <= N - 1);

    // Each take that passes a request moves the pointer closer to it
    a_pointer_closes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(ptr_r) < N && passed_r + (req - int'(ptr_r) + N) % N <= N - 1);

    c_passed_most :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_r == N - 1 && i_take && o_grant[req]);
  end

endmodule

bind kin_rr_arb kin_rr_arb_props #(
    .N    (N),
    .IDX_W(IDX_W)
) u_rr_arb_props (.*);
