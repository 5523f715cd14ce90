// =============================================================================
// kin_ingress_port_props.sv : credit return properties of kin_ingress_port
// =============================================================================

module kin_ingress_port_props
  import kin_pkg::*;
#(
    parameter int CREDIT_W = $clog2(CONTRIB_FIFO_DEPTH + 1),
    parameter int FILL_W   = $clog2(CONTRIB_FIFO_DEPTH + 1),
    parameter int RFILL_W  = $clog2(RESULT_FIFO_DEPTH + 1)
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_rx_tvalid,
    input logic                o_rx_tready,
    input kin_tuser_t          i_rx_tuser,
    input logic [ NUM_VCS-1:0] o_rx_credit,
    input logic                o_link_ready,
    input logic [CREDIT_W-1:0] credit_r     [NUM_VCS],
    input logic [ NUM_VCS-1:0] accept,
    input logic [ NUM_VCS-1:0] pop,
    input logic                rx_valid_r,
    input logic                rx_vc_r,
    input logic [  FILL_W-1:0] contrib_count,
    input logic [ RFILL_W-1:0] result_count
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif

  function automatic int allotment(input int vc);
    return (vc == int'(VC_CONTRIB)) ? CONTRIB_FIFO_DEPTH : RESULT_FIFO_DEPTH;
  endfunction

  // ---------------------------------------------------------------------------
  // The sender's view
  // ---------------------------------------------------------------------------
  // The switch core is given the full allotment when link-ready rises, spends
  // one credit per beat it sends and regains one per credit pulse. The port
  // refuses a beat sent without credit, so no sender behaviour is assumed.
  logic link_up_r;

  always_ff @(posedge i_clk) begin
    link_up_r <= i_rst_n && o_link_ready;
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    logic sent;
    logic taken;
    int   sender_r;
    int   outstanding_r;
    int   occupancy;

    assign sent      = i_rx_tvalid && o_rx_tready && i_rx_tuser.vc == 1'(vc);
    assign taken     = accept[vc];
    assign occupancy = (vc == int'(VC_CONTRIB)) ? int'(contrib_count) : int'(result_count);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !o_link_ready) begin
        sender_r      <= allotment(vc);
        outstanding_r <= 0;
      end else begin
        sender_r      <= sender_r - int'(sent && sender_r > 0) + int'(o_rx_credit[vc]);
        outstanding_r <= outstanding_r + int'(taken) - int'(o_rx_credit[vc]);
      end
    end

    // A beat is taken exactly when the sender had credit for it
    a_taken_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_link_ready || !link_up_r || taken == (sent && sender_r > 0));

    a_sender_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_link_ready || !link_up_r || int'(credit_r[vc]) == sender_r);

    // Credits returned never pass the beats taken, and never more than the
    // depth is outstanding
    a_outstanding_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_link_ready || (outstanding_r >= 0 && outstanding_r <= allotment(vc)));

    // Every credit comes back: what is outstanding is in the FIFO, on its way
    // in, or on its way back
    a_outstanding_is_spent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_link_ready || int'(credit_r[vc]) + outstanding_r == allotment(vc));

    a_credit_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_link_ready || !link_up_r ||
        int'(credit_r[vc]) + occupancy + int'(rx_valid_r && rx_vc_r == 1'(vc)) +
        int'(o_rx_credit[vc]) == allotment(vc));

    a_depth_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= allotment(vc));

    c_all_spent :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) o_link_ready && sender_r == 0);

    // A credit comes back after the sender has spent them all
    logic spent_all_r;

    always_ff @(posedge i_clk) begin
      spent_all_r <= i_rst_n && o_link_ready && (spent_all_r || sender_r == 0);
    end

    c_returned :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) spent_all_r && sender_r > 0);
  end

  a_no_credit_while_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_ready || o_rx_credit == '0);

endmodule

bind kin_ingress_port kin_ingress_port_props u_port_props (
    .*,
    .contrib_count(g_vc[VC_CONTRIB].u_vc.buffer_count),
    .result_count (g_vc[VC_RESULT].u_vc.buffer_count)
);
