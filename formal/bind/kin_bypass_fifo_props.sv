// =============================================================================
// kin_bypass_fifo_props.sv : order and occupancy properties of kin_bypass_fifo
// =============================================================================

module kin_bypass_fifo_props #(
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
    input logic               through,
    input logic [  WIDTH-1:0] fifo_mem     [DEPTH],
    input logic [  PTR_W-1:0] fifo_rd_ptr
);

  // ---------------------------------------------------------------------------
  // Free choice, reset and the writer's promise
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

  // The writer presents a beat only when it is taken, as the owning block's
  // own assertion requires, so every valid input is accepted
  m_no_push_full :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || o_ready || through);

  // ---------------------------------------------------------------------------
  // Occupancy from the handshakes
  // ---------------------------------------------------------------------------
  logic pop;
  int   level_r;

  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= 0;
    end else begin
      level_r <= level_r + int'(i_valid) - int'(pop);
    end
  end

  a_count_is_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) == level_r);

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r >= 0 && level_r <= DEPTH);

  a_valid_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (level_r > 0 || i_valid));

  a_ready_unless_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (level_r < DEPTH));

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  // A watched input that meets an empty queue and a ready reader must leave in
  // the same cycle. Any other leaves at the pop its place in line gives.
  logic             watch_r;
  logic [WIDTH-1:0] watch_data_r;
  int               ahead_r;
  logic             watch_now;
  logic             watch_out;

  assign watch_now = !watch_r && i_valid && pick && level_r == 0 && pop;
  assign watch_out = watch_r && pop && ahead_r == 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      ahead_r <= 0;
    end else if (!watch_r && i_valid && pick && !watch_now) begin
      watch_r      <= 1'b1;
      watch_data_r <= i_data;
      ahead_r      <= level_r - int'(pop);
    end else if (watch_out) begin
      watch_r <= 1'b0;
    end else if (watch_r && pop) begin
      ahead_r <= ahead_r - 1;
    end
  end

  a_through_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_now || o_data == i_data);

  a_watch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_out || o_data == watch_data_r);

  a_watch_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !watch_r || (ahead_r >= 0 && ahead_r < level_r));

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  a_watch_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !watch_r || fifo_mem[(int'(fifo_rd_ptr) + ahead_r) % DEPTH] == watch_data_r);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_through :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_now);

  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_r == DEPTH);

  c_watch_deep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_out && $past(level_r) == DEPTH);

endmodule

bind kin_bypass_fifo kin_bypass_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  ((DEPTH > 1) ? $clog2(DEPTH) : 1)
) u_bypass_props (
    .*,
    .fifo_mem   (u_fifo.mem_r),
    .fifo_rd_ptr(u_fifo.rd_ptr_r)
);
