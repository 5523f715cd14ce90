// =============================================================================
// kin_ingress_buffer_props.sv : order and credit properties of the credit FIFO
// =============================================================================

module kin_ingress_buffer_props #(
    parameter int WIDTH     = 8,
    parameter int DEPTH     = 32,
    parameter int RAM_DEPTH = 32,
    parameter int FILL_W    = $clog2(DEPTH + 1),
    parameter int PTR_W     = $clog2(RAM_DEPTH),
    parameter int STORE_W   = $clog2(RAM_DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_valid,
    input logic [  WIDTH-1:0] o_data,
    input logic               i_pop,
    input logic               o_empty,
    input logic [ FILL_W-1:0] o_count,
    input logic [  PTR_W-1:0] wr_ptr_r,
    input logic [  PTR_W-1:0] rd_ptr_r,
    input logic [STORE_W-1:0] stored_r,
    input logic               inflight_r,
    input logic [        1:0] held_r,
    input logic [  WIDTH-1:0] head_r,
    input logic [  WIDTH-1:0] next_r,
    input logic [  WIDTH-1:0] ram_rdata,
    input logic               read,
    input logic               bypass,
    input logic [  WIDTH-1:0] ram_mem     [RAM_DEPTH]
);

  // ---------------------------------------------------------------------------
  // Free choice, reset and the sender's credits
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

  // The sender holds DEPTH credits, so it never sends into a full buffer
  m_credit_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) + int'(i_valid) <= DEPTH);

  // ---------------------------------------------------------------------------
  // Occupancy from the handshakes
  // ---------------------------------------------------------------------------
  logic pop;
  int   level_r;

  assign pop = o_valid && i_pop;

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

  a_empty_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (level_r == 0));

  a_valid_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || level_r > 0);

  // The head is shown in every cycle with an entry, so back-to-back pops
  // see no bubble
  a_head_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (level_r > 0));

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$past(i_rst_n) || !$past(o_valid && !i_pop) || (o_valid && o_data == $past(o_data)));

  // The RAM never sees a read and a write of one address together
  a_no_read_write_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(read && i_valid && !bypass && rd_ptr_r == wr_ptr_r));

  // ---------------------------------------------------------------------------
  // Watched entry
  // ---------------------------------------------------------------------------
  logic             watch_r;
  logic [WIDTH-1:0] watch_data_r;
  int               ahead_r;
  logic             watch_out;

  assign watch_out = watch_r && pop && ahead_r == 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r <= 1'b0;
      ahead_r <= 0;
    end else if (!watch_r && i_valid && pick) begin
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

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // Entries in line: the output registers, the read in flight, then the RAM
  logic [WIDTH-1:0] watch_place;

  always_comb begin
    if (ahead_r == 0 && held_r != '0) begin
      watch_place = head_r;
    end else if (ahead_r == 1 && held_r == 2'd2) begin
      watch_place = next_r;
    end else if (inflight_r && ahead_r == int'(held_r)) begin
      watch_place = ram_rdata;
    end else begin
      watch_place = ram_mem[(int'(rd_ptr_r) + ahead_r - int'(held_r) - int'(inflight_r)) % RAM_DEPTH];
    end
  end

  a_parts_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r <= 2'd2 && int'(stored_r) + int'(inflight_r) + int'(held_r) == level_r &&
      (int'(wr_ptr_r) - int'(rd_ptr_r) + RAM_DEPTH) % RAM_DEPTH == int'(stored_r) % RAM_DEPTH);

  a_read_ahead_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !inflight_r || int'(held_r) + 1 <= 2);

  // Entries in the RAM keep both output places filled or on their way
  a_ram_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stored_r == '0 || int'(held_r) + int'(inflight_r) >= 2);

  a_read_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inflight_r || held_r != '0);

  a_watch_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_r || watch_place == watch_data_r);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) level_r == DEPTH);

  c_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass && watch_out);

  c_watch_from_ram :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_out && $past(level_r) == DEPTH);

endmodule

bind kin_ingress_buffer kin_ingress_buffer_props #(
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH),
    .RAM_DEPTH(RAM_DEPTH),
    .FILL_W   (FILL_W)
) u_buffer_props (
    .*,
    .ram_mem(u_ram.mem_r)
);
