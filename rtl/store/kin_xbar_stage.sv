// =============================================================================
// kin_xbar_stage.sv : two-in two-out staging FIFO
// =============================================================================

module kin_xbar_stage #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 8,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [        1:0]            i_push,
    input  logic [        1:0][WIDTH-1:0] i_data,
    output logic [COUNT_W-1:0]            o_room,
    output logic [        1:0]            o_valid,
    output logic [        1:0][WIDTH-1:0] o_data,
    input  logic [        1:0]            i_pop,
    output logic [COUNT_W-1:0]            o_count
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [  WIDTH-1:0] mem_r    [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] pushes;
  logic [COUNT_W-1:0] pops;

  if ((1 << PTR_W) != DEPTH || DEPTH < 2) begin : g_depth_check
    $error("kin_xbar_stage needs a power-of-two DEPTH of at least 2");
  end

  assign pushes  = COUNT_W'(i_push[0]) + COUNT_W'(i_push[1]);
  assign pops    = COUNT_W'(i_pop[0]) + COUNT_W'(i_pop[1]);

  assign o_room  = COUNT_W'(DEPTH) - count_r;
  assign o_count = count_r;
  assign o_valid = {count_r >= COUNT_W'(2), count_r != '0};
  assign o_data[0] = mem_r[rd_ptr_r];
  assign o_data[1] = mem_r[rd_ptr_r+PTR_W'(1)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(pushes);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pops);
      count_r  <= count_r + pushes - pops;
    end
  end

  // Lane 1 lands behind lane 0, or in its place when lane 0 is idle
  always_ff @(posedge i_clk) begin
    if (i_push[0]) begin
      mem_r[wr_ptr_r] <= i_data[0];
    end
    if (i_push[1]) begin
      mem_r[wr_ptr_r+PTR_W'(i_push[0])] <= i_data[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pushes <= o_room);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop & ~o_valid) == '0);

  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[1] |-> i_pop[0]);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
`endif

endmodule
