// =============================================================================
// kin_fifo.sv : flop FIFO with show-ahead output
// =============================================================================

module kin_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] mem_r      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  assign o_ready = (count_r != FULL);
  assign o_valid = (count_r != '0);
  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;

  assign push    = i_valid && o_ready;
  assign pop     = i_ready && o_valid;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST) ? '0 : wr_ptr_r + PTR_W'(1);
    end

    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST) ? '0 : rd_ptr_r + PTR_W'(1);
    end

    if (push && !pop) begin
      count_nxt = count_r + COUNT_W'(1);
    end else if (pop && !push) begin
      count_nxt = count_r - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r != FULL);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r == FULL && wr_ptr_r == rd_ptr_r) || (count_r != FULL && wr_ptr_r >= rd_ptr_r &&
      int'(count_r) == int'(wr_ptr_r) - int'(rd_ptr_r)) || (count_r != FULL && wr_ptr_r < rd_ptr_r &&
      int'(count_r) == int'(wr_ptr_r) + DEPTH - int'(rd_ptr_r)));

  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
