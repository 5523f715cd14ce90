// =============================================================================
// kin_egress_port_props.sv : per-VC credit properties of kin_egress_port
// =============================================================================

module kin_egress_port_props
  import kin_pkg::*;
  import kin_egress_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_link_ready,
    input logic [NUM_VCS-1:0]                i_push,
    input logic [NUM_VCS-1:0]                o_ready,
    input logic                              o_tx_tvalid,
    input logic                              i_tx_tready,
    input kin_tuser_t                        o_tx_tuser,
    input logic [NUM_VCS-1:0]                i_tx_credit,
    input logic [NUM_VCS-1:0][CREDIT_W-1:0]  credit_r,
    input logic [NUM_VCS-1:0]                spend,
    input logic                              tvalid_r,
    input logic                              last_vc_r,
    input kin_tuser_t                        out_tuser,
    input logic [$bits(kin_tx_beat_t)-1:0]   fifo0_mem    [PORT_FIFO_DEPTH],
    input logic                              fifo0_rd_ptr,
    input logic                              fifo0_wr_ptr,
    input logic [1:0]                        fifo0_count,
    input logic [$bits(kin_tx_beat_t)-1:0]   fifo1_mem    [PORT_FIFO_DEPTH],
    input logic                              fifo1_rd_ptr,
    input logic                              fifo1_wr_ptr,
    input logic [1:0]                        fifo1_count
);

  localparam int CREDIT_MAX = (1 << CREDIT_W) - 1;

  // ---------------------------------------------------------------------------
  // Reset and the lanes' promise
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif

  m_push_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_push & ~o_ready) == '0);

  // ---------------------------------------------------------------------------
  // The receiver's view
  // ---------------------------------------------------------------------------
  // The balance is the credits the receiver has granted since link-ready rose,
  // less the beats it has received. The receiver grants no more than its
  // buffer, which an 8-bit counter holds.
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    logic received;
    logic held;
    int   balance_r;

    assign received = o_tx_tvalid && i_tx_tready && o_tx_tuser.vc == 1'(vc);
    assign held     = tvalid_r && last_vc_r == 1'(vc);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_link_ready) begin
        balance_r <= 0;
      end else begin
        balance_r <= balance_r + int'(i_tx_credit[vc]) - int'(received);
      end
    end

    m_receiver_buffer :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_link_ready || balance_r + int'(i_tx_credit[vc]) <= CREDIT_MAX);

    // Nothing is sent without a credit
    a_sent_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_ready || balance_r >= 0);

    a_spend_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !spend[vc] || credit_r[vc] != '0);

    // The counter holds the balance less a loaded beat not yet sent
    a_counter_is_balance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_link_ready || int'(credit_r[vc]) == balance_r - int'(held));

    a_zero_after_link_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !$past(i_rst_n) || $past(i_link_ready) || credit_r[vc] == '0);

    c_credit_used_up :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_link_ready && $past(credit_r[vc]) == CREDIT_W'(1) && credit_r[vc] == '0 && held);

    c_sent :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) received);
  end

  // ---------------------------------------------------------------------------
  // Beats carry the VC whose credit they took
  // ---------------------------------------------------------------------------
  a_held_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tvalid_r || out_tuser.vc == last_vc_r);

  for (genvar entry = 0; entry < PORT_FIFO_DEPTH; entry++) begin : g_entry
    kin_tx_beat_t beat0;
    kin_tx_beat_t beat1;

    assign beat0 = kin_tx_beat_t'(fifo0_mem[(int'(fifo0_rd_ptr) + entry) % PORT_FIFO_DEPTH]);
    assign beat1 = kin_tx_beat_t'(fifo1_mem[(int'(fifo1_rd_ptr) + entry) % PORT_FIFO_DEPTH]);

    a_fifo_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(fifo0_count) <= PORT_FIFO_DEPTH && int'(fifo1_count) <= PORT_FIFO_DEPTH &&
        (int'(fifo0_wr_ptr) - int'(fifo0_rd_ptr) + PORT_FIFO_DEPTH) % PORT_FIFO_DEPTH ==
        int'(fifo0_count) % PORT_FIFO_DEPTH &&
        (int'(fifo1_wr_ptr) - int'(fifo1_rd_ptr) + PORT_FIFO_DEPTH) % PORT_FIFO_DEPTH ==
        int'(fifo1_count) % PORT_FIFO_DEPTH);

    a_queued_vc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (entry >= int'(fifo0_count) || beat0.tuser.vc == 1'b0) &&
        (entry >= int'(fifo1_count) || beat1.tuser.vc == 1'b1));
  end

endmodule

bind kin_egress_port kin_egress_port_props u_port_props (
    .*,
    .out_tuser   (out_r.tuser),
    .fifo0_mem   (g_vc[0].u_fifo.mem_r),
    .fifo0_rd_ptr(g_vc[0].u_fifo.rd_ptr_r),
    .fifo0_wr_ptr(g_vc[0].u_fifo.wr_ptr_r),
    .fifo0_count (g_vc[0].u_fifo.count_r),
    .fifo1_mem   (g_vc[1].u_fifo.mem_r),
    .fifo1_rd_ptr(g_vc[1].u_fifo.rd_ptr_r),
    .fifo1_wr_ptr(g_vc[1].u_fifo.wr_ptr_r),
    .fifo1_count (g_vc[1].u_fifo.count_r)
);
