// =============================================================================
// kin_bank_alloc_props.sv : free-slot accounting properties of kin_bank_alloc
// =============================================================================

module kin_bank_alloc_props
  import kin_pkg::*;
  import kin_store_pkg::*;
#(
    parameter int POOL_CNT_W = $clog2(POOL_DEPTH + 1)
) (
    input logic                                                  i_clk,
    input logic                                                  i_rst_n,
    input logic [          1:0]                                  o_got,
    input logic [          1:0][   SLOT_W-1:0]                   o_slot,
    input logic [          1:0]                                  i_take,
    input logic [    FREES-1:0]                                  i_free_valid,
    input logic [    FREES-1:0][   SLOT_W-1:0]                   i_free_slot,
    input logic [ACCOUNT_W-1:0]                                  o_free_count,
    input logic [ QUARTERS-1:0][QUARTER_SLOTS-1:0]               map_r,
    input logic [ QUARTERS-1:0][   POOL_DEPTH-1:0][INDEX_W-1:0]  pool_r,
    input logic [ QUARTERS-1:0][   POOL_CNT_W-1:0]               pool_count_r
);

  // ---------------------------------------------------------------------------
  // Free choice and reset
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The watched slot is taken from a free input in the first cycle and held.
  // An anyconst slot gave counterexamples that the same slot in Verilator
  // does not show.
  (* anyseq *) logic [SLOT_W-1:0] watch_choice;

  logic              started_r = 1'b0;
  logic [SLOT_W-1:0] watch;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch     <= started_r ? watch : watch_choice;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`else
  logic [SLOT_W-1:0] watch;
  initial watch = SLOT_W'($urandom);
`endif

  // Pool membership, one compare per pool entry. Each index is a constant,
  // because a function over the pools gave wrong membership in Yosys.
  logic [QUARTERS-1:0][POOL_DEPTH-1:0] entry_valid;

  for (genvar q = 0; q < QUARTERS; q++) begin : g_valid
    for (genvar entry = 0; entry < POOL_DEPTH; entry++) begin : g_entry
      assign entry_valid[q][entry] = int'(pool_count_r[q]) > entry;
    end
  end

  function automatic logic in_pool(input logic [SLOT_W-1:0] slot,
                                   input logic [QUARTERS-1:0][POOL_DEPTH-1:0] valid,
                                   input logic [QUARTERS-1:0][POOL_DEPTH-1:0][INDEX_W-1:0] pool);
    logic found;
    found = 1'b0;
    for (int q = 0; q < QUARTERS; q++) begin
      for (int entry = 0; entry < POOL_DEPTH; entry++) begin
        found |= valid[q][entry] && {QUARTER_W'(q), pool[q][entry]} == slot;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // The callers' promises
  // ---------------------------------------------------------------------------
  m_take_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_take & ~o_got) == '0);

  for (genvar port = 0; port < FREES; port++) begin : g_free
    m_free_allocated :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_free_valid[port] || !(map_r[quarter_of(i_free_slot[port])][index_of(i_free_slot[port])] ||
        in_pool(i_free_slot[port], entry_valid, pool_r)));

    for (genvar other = port + 1; other < FREES; other++) begin : g_pair
      m_free_distinct :
      assume property (@(posedge i_clk) disable iff (!i_rst_n)
          !(i_free_valid[port] && i_free_valid[other]) || i_free_slot[port] != i_free_slot[other]);
    end
  end

  // ---------------------------------------------------------------------------
  // Free plus allocated equals the bank
  // ---------------------------------------------------------------------------
  // The sums are ACCOUNT_W bits wide, which holds the bank, to keep the
  // popcount of the map small in the solver
  int                   allocated_r;
  int                   takes;
  int                   frees;
  logic [ACCOUNT_W-1:0] map_ones;
  logic [ACCOUNT_W-1:0] pooled;

  always_comb begin
    takes = int'(i_take[0]) + int'(i_take[1]);
    frees = 0;
    for (int port = 0; port < FREES; port++) begin
      frees += int'(i_free_valid[port]);
    end
    map_ones = 0;
    pooled   = 0;
    for (int q = 0; q < QUARTERS; q++) begin
      for (int index = 0; index < QUARTER_SLOTS; index++) begin
        map_ones += ACCOUNT_W'(map_r[q][index]);
      end
      pooled += ACCOUNT_W'(pool_count_r[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= 0;
    end else begin
      allocated_r <= allocated_r + takes - frees;
    end
  end

  // The proof takes the counts and the watched slot as two tasks, each with
  // the other's assertions left out
`ifndef FORMAL_SLOTS
  a_free_plus_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_free_count) + allocated_r == BANK_SLOTS);

  a_count_matches_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count == map_ones + pooled);
`endif

  // ---------------------------------------------------------------------------
  // Watched slot
  // ---------------------------------------------------------------------------
  // The watched slot is in exactly one place: the map, a pool, or handed out
  logic watch_out_r;
  logic watch_taken;
  logic watch_freed;

  always_comb begin
    watch_taken = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      watch_taken |= i_take[lane] && o_slot[lane] == watch;
    end
    watch_freed = 1'b0;
    for (int port = 0; port < FREES; port++) begin
      watch_freed |= i_free_valid[port] && i_free_slot[port] == watch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_out_r <= 1'b0;
    end else if (watch_taken) begin
      watch_out_r <= 1'b1;
    end else if (watch_freed) begin
      watch_out_r <= 1'b0;
    end
  end

`ifndef FORMAL_COUNTS
  // A slot is never handed out twice
  a_take_not_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_taken || !watch_out_r);

  a_take_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take != 2'b11 || o_slot[0] != o_slot[1]);

  logic watch_mapped;
  logic watch_pooled;

  assign watch_mapped = map_r[quarter_of(watch)][index_of(watch)];
  assign watch_pooled = in_pool(watch, entry_valid, pool_r);

  a_watch_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(watch_mapped) + int'(watch_pooled) + int'(watch_out_r) == 1);
`endif

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUARTERS; q++) begin : g_pool
    a_pool_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pool_count_r[q]) <= POOL_DEPTH);

    a_pool_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pool_count_r[q] != POOL_CNT_W'(2) || pool_r[q][0] != pool_r[q][1]);

    for (genvar entry = 0; entry < POOL_DEPTH; entry++) begin : g_entry
      a_pool_not_mapped :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          int'(pool_count_r[q]) <= entry || !map_r[q][pool_r[q][entry]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_watch_returned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_out_r && watch_freed);

  c_two_takes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_take == 2'b11);

endmodule

bind kin_bank_alloc kin_bank_alloc_props u_alloc_props (.*);
