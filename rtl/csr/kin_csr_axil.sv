// =============================================================================
// kin_csr_axil.sv : AXI4-Lite slave handshakes for the register block
// =============================================================================

module kin_csr_axil (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [15:0] i_axil_awaddr,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [15:0] i_axil_araddr,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // register file side
    output logic        o_wr_en,
    output logic [15:0] o_wr_addr,
    output logic [31:0] o_wr_data,
    output logic [ 3:0] o_wr_strb,
    input  logic [ 1:0] i_wr_resp,
    output logic        o_rd_en,
    output logic [15:0] o_rd_addr,
    input  logic [31:0] i_rd_data,
    input  logic [ 1:0] i_rd_resp
);

  logic        aw_held_r;
  logic [15:0] aw_addr_r;
  logic        w_held_r;
  logic [31:0] w_data_r;
  logic [ 3:0] w_strb_r;
  logic        bvalid_r;
  logic [ 1:0] bresp_r;
  logic        rd_pend_r;
  logic [15:0] ar_addr_r;
  logic        rvalid_r;
  logic [31:0] rdata_r;
  logic [ 1:0] rresp_r;

  logic        aw_take;
  logic        w_take;
  logic        ar_take;
  logic        wr_fire;

  // Ready outputs are gated by the reset input itself, so that no transfer is
  // accepted in reset and one is accepted in the first cycle after it.
  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready = i_rst_n && !w_held_r;
  assign o_axil_arready = i_rst_n && !rd_pend_r && !rvalid_r;

  assign aw_take = i_axil_awvalid && o_axil_awready;
  assign w_take = i_axil_wvalid && o_axil_wready;
  assign ar_take = i_axil_arvalid && o_axil_arready;
  assign wr_fire = aw_held_r && w_held_r && !bvalid_r;

  assign o_wr_en = wr_fire;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;
  assign o_rd_en = rd_pend_r;
  assign o_rd_addr = ar_addr_r;

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= 2'b00;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end else if (wr_fire) begin
        aw_held_r <= 1'b0;
      end

      if (w_take) begin
        w_held_r <= 1'b1;
      end else if (wr_fire) begin
        w_held_r <= 1'b0;
      end

      if (wr_fire) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_resp;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
      rvalid_r  <= 1'b0;
      rresp_r   <= 2'b00;
      rdata_r   <= '0;
    end else begin
      rd_pend_r <= ar_take;
      if (rd_pend_r) begin
        rvalid_r <= 1'b1;
        rdata_r  <= i_rd_data;
        rresp_r  <= i_rd_resp;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r <= i_axil_araddr;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_pend_r && rvalid_r));
`endif

endmodule
