// =============================================================================
// kin_ingress_buffer.sv : credit FIFO in RAM, show-ahead output
// =============================================================================

module kin_ingress_buffer #(
    parameter int WIDTH     = 8,
    parameter int DEPTH     = 32,
    parameter int RAM_DEPTH = 32,
    parameter int FILL_W    = $clog2(DEPTH + 1)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [ WIDTH-1:0] i_data,
    output logic              o_valid,
    output logic [ WIDTH-1:0] o_data,
    input  logic              i_pop,
    output logic              o_empty,
    output logic [FILL_W-1:0] o_count
);

  localparam int PTR_W = $clog2(RAM_DEPTH);
  localparam int STORE_W = $clog2(RAM_DEPTH + 1);

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [STORE_W-1:0] stored_r;
  logic [STORE_W-1:0] stored_nxt;
  logic               inflight_r;
  logic [        1:0] held_r;
  logic [        1:0] held_nxt;
  logic [  WIDTH-1:0] head_r;
  logic [  WIDTH-1:0] head_nxt;
  logic [  WIDTH-1:0] next_r;
  logic [  WIDTH-1:0] next_nxt;
  logic [  WIDTH-1:0] ram_rdata;
  logic               pop;
  logic               read;
  logic               bypass;
  logic [        1:0] after_pop;
  logic [        1:0] after_read;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  kin_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (i_valid && !bypass),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_wmask('1)
  );

  // ---------------------------------------------------------------------------
  // Read ahead into two output registers
  // ---------------------------------------------------------------------------
  assign pop        = i_pop && o_valid;
  assign after_pop  = held_r - 2'(pop);
  assign after_read = after_pop + 2'(inflight_r);

  // Only entries written in an earlier cycle are read, so the RAM never sees a
  // read and a write of one address together.
  assign read       = (stored_r != '0) && (after_read <= 2'd1);

  // A beat that finds the RAM empty and an output register free goes straight
  // to the output, behind a read that returns in this cycle. Sending it
  // through the RAM instead would leave the head empty for a cycle when the
  // reader pops back to back.
  assign bypass     = i_valid && (stored_r == '0) && (after_read <= 2'd1);

  always_comb begin
    head_nxt = head_r;
    next_nxt = next_r;
    held_nxt = after_pop;
    if (pop) begin
      head_nxt = next_r;
    end
    if (inflight_r) begin
      held_nxt = after_pop + 2'd1;
      if (after_pop == 2'd0) begin
        head_nxt = ram_rdata;
      end else begin
        next_nxt = ram_rdata;
      end
    end
    if (bypass) begin
      held_nxt = after_read + 2'd1;
      if (after_read == 2'd0) begin
        head_nxt = i_data;
      end else begin
        next_nxt = i_data;
      end
    end
  end

  always_comb begin
    stored_nxt = stored_r + STORE_W'(i_valid && !bypass) - STORE_W'(read);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      stored_r   <= '0;
      inflight_r <= 1'b0;
      held_r     <= '0;
    end else begin
      wr_ptr_r   <= wr_ptr_r + PTR_W'(i_valid && !bypass);
      rd_ptr_r   <= rd_ptr_r + PTR_W'(read);
      stored_r   <= stored_nxt;
      inflight_r <= read;
      held_r     <= held_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    next_r <= next_nxt;
  end

  assign o_valid = (held_r != '0);
  assign o_data  = head_r;
  assign o_empty = (stored_r == '0) && !inflight_r && (held_r == '0);
  assign o_count = FILL_W'(int'(stored_r) + int'(inflight_r) + int'(held_r));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) + int'(i_valid) <= DEPTH);

  a_held_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= 2'd2);

  a_head_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_count != '0));

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
      o_data
  ));

  a_depth_fits :
  assert property (@(posedge i_clk) DEPTH <= RAM_DEPTH);
`endif

endmodule
