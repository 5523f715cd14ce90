// =============================================================================
// kin_fifo_props.sv : order, occupancy and flag properties of kin_fifo
// =============================================================================

module kin_fifo_props #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1),
    parameter int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic               o_ready,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_valid,
    input logic               i_ready,
    input logic [  WIDTH-1:0] o_data,
    input logic [COUNT_W-1:0] o_count,
    input logic [  WIDTH-1:0] mem_r   [DEPTH],
    input logic [  PTR_W-1:0] wr_ptr_r,
    input logic [  PTR_W-1:0] rd_ptr_r,
    input logic [COUNT_W-1:0] count_r
);

  // ---------------------------------------------------------------------------
  // Free choice and reset
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  (* anyseq *) logic pick;

  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`else
  logic pick;
  always_ff @(posedge i_clk) pick <= ($urandom_range(7) == 0);
`endif

  // ---------------------------------------------------------------------------
  // Occupancy from the handshakes
  // ---------------------------------------------------------------------------
  logic push;
  logic pop;
  int   level_r;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= 0;
    end else begin
      level_r <= level_r + int'(push) - int'(pop);
    end
  end

  a_count_is_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) == level_r);

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r >= 0 && level_r <= DEPTH);

  a_ready_unless_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (level_r < DEPTH));

  a_valid_unless_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (level_r > 0));

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  // One push, chosen freely, is followed through the queue. It must leave at
  // exactly the pop that its place in line gives, with its data, so every
  // entry leaves once and in order.
  logic             watch_r;
  logic [WIDTH-1:0] watch_data_r;
  int               ahead_r;
  logic             watch_out;

  assign watch_out = watch_r && pop && ahead_r == 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      ahead_r <= 0;
    end else if (!watch_r && push && pick) begin
      watch_r      <= 1'b1;
      watch_data_r <= i_data;
      ahead_r      <= level_r - int'(pop);
    end else if (watch_out) begin
      watch_r <= 1'b0;
    end else if (watch_r && pop) begin
      ahead_r <= ahead_r - 1;
    end
  end

  a_watch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_out || o_data == watch_data_r);

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !watch_r || (ahead_r >= 0 && ahead_r < level_r));

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n) || !$past(o_valid && !i_ready) || (o_valid && o_data == $past(o_data)));

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(wr_ptr_r) < DEPTH && int'(rd_ptr_r) < DEPTH &&
      (int'(wr_ptr_r) - int'(rd_ptr_r) + DEPTH) % DEPTH == int'(count_r) % DEPTH);

  a_watch_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !watch_r || mem_r[(int'(rd_ptr_r) + ahead_r) % DEPTH] == watch_data_r);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_r == DEPTH);

  c_push_and_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) push && pop);

  c_watch_deep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_r && ahead_r == DEPTH - 1);

  c_watch_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_out);

endmodule

bind kin_fifo kin_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (.*);
