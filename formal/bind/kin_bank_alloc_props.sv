// =============================================================================
// kin_bank_alloc_props.sv : free-slot accounting properties of kin_bank_alloc
// =============================================================================

module kin_bank_alloc_props
  import kin_pkg::*;
  import kin_store_pkg::*;
#(
    parameter  int SLOTS        = BANK_SLOTS,
    localparam int SLOT_BITS    = $clog2(SLOTS),
    localparam int COUNT_BITS   = SLOT_BITS + 1,
    localparam int QUARTER_SIZE = SLOTS / QUARTERS,
    localparam int INDEX_BITS   = $clog2(QUARTER_SIZE),
    localparam int POOL_CNT_W   = $clog2(POOL_DEPTH + 1)
) (
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic [           1:0]                                  o_got,
    input logic [           1:0][   SLOT_BITS-1:0]                o_slot,
    input logic [           1:0]                                  i_take,
    input logic [     FREES-1:0]                                  i_free_valid,
    input logic [     FREES-1:0][   SLOT_BITS-1:0]                i_free_slot,
    input logic [COUNT_BITS-1:0]                                  o_free_count,
    input logic [  QUARTERS-1:0][QUARTER_SIZE-1:0]                map_r,
    input logic [  QUARTERS-1:0][  POOL_DEPTH-1:0][INDEX_BITS-1:0] pool_r,
    input logic [  QUARTERS-1:0][  POOL_CNT_W-1:0]                pool_count_r
);

  function automatic logic [QUARTER_W-1:0] slot_quarter(input logic [SLOT_BITS-1:0] slot);
    return slot[SLOT_BITS-1-:QUARTER_W];
  endfunction

  function automatic logic [INDEX_BITS-1:0] slot_index(input logic [SLOT_BITS-1:0] slot);
    return slot[INDEX_BITS-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Free choice and reset
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  // The watched slot is taken from a free input in the first cycle and held.
  // read_slang drives an anyconst net with x, which the SymbiYosys prep turns
  // into a new free value every cycle, so an anyconst slot would move.
  (* anyseq *) logic [SLOT_BITS-1:0] watch_choice;

  logic                 started_r = 1'b0;
  logic [SLOT_BITS-1:0] watch;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch     <= started_r ? watch : watch_choice;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`else
  logic [SLOT_BITS-1:0] watch;
  initial watch = SLOT_BITS'($urandom);
`endif

  // Pool membership, one compare per pool entry. Each index is a constant,
  // because a function over the pools gave wrong membership in Yosys.
  logic [QUARTERS-1:0][POOL_DEPTH-1:0] entry_valid;

  for (genvar q = 0; q < QUARTERS; q++) begin : g_valid
    for (genvar entry = 0; entry < POOL_DEPTH; entry++) begin : g_entry
      assign entry_valid[q][entry] = int'(pool_count_r[q]) > entry;
    end
  end

  function automatic logic in_pool(input logic [SLOT_BITS-1:0] slot,
                                   input logic [QUARTERS-1:0][POOL_DEPTH-1:0] valid,
                                   input logic [QUARTERS-1:0][POOL_DEPTH-1:0][INDEX_BITS-1:0] pool);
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
        !i_free_valid[port] || !(map_r[slot_quarter(i_free_slot[port])][slot_index(i_free_slot[port])] ||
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
  // The sums are COUNT_BITS wide, which holds the bank, to keep the popcount
  // of the map small in the solver
  logic [COUNT_BITS-1:0] allocated_r;
  logic [COUNT_BITS-1:0] takes;
  logic [COUNT_BITS-1:0] frees;

  always_comb begin
    takes = COUNT_BITS'(i_take[0]) + COUNT_BITS'(i_take[1]);
    frees = '0;
    for (int port = 0; port < FREES; port++) begin
      frees += COUNT_BITS'(i_free_valid[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else begin
      allocated_r <= allocated_r + takes - frees;
    end
  end

  // Free slots of each quarter, counted from the takes and frees. The solver
  // relates a quarter's popcount across a cycle far faster than the whole
  // map's, so the bank's count is tied to the map through these.
  logic [QUARTERS-1:0][COUNT_BITS-1:0] quarter_free_r;
  logic [QUARTERS-1:0][COUNT_BITS-1:0] quarter_held;
  logic [COUNT_BITS-1:0]               quarter_sum;
  logic [COUNT_BITS-1:0]               held_sum;

  always_comb begin
    quarter_sum = '0;
    held_sum    = '0;
    for (int q = 0; q < QUARTERS; q++) begin
      quarter_held[q] = COUNT_BITS'(pool_count_r[q]);
      for (int index = 0; index < QUARTER_SIZE; index++) begin
        quarter_held[q] += COUNT_BITS'(map_r[q][index]);
      end
      quarter_sum += quarter_free_r[q];
      held_sum    += quarter_held[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarter_free_r <= {QUARTERS{COUNT_BITS'(QUARTER_SIZE)}};
    end else begin
      for (int q = 0; q < QUARTERS; q++) begin
        logic [COUNT_BITS-1:0] count;
        count = quarter_free_r[q];
        for (int lane = 0; lane < 2; lane++) begin
          count -= COUNT_BITS'(i_take[lane] && slot_quarter(o_slot[lane]) == QUARTER_W'(q));
        end
        for (int port = 0; port < FREES; port++) begin
          count += COUNT_BITS'(i_free_valid[port] && slot_quarter(i_free_slot[port]) == QUARTER_W'(q));
        end
        quarter_free_r[q] <= count;
      end
    end
  end

  // The proof takes the counts and the watched slot as two tasks, each with
  // the other's assertions left out
`ifndef FORMAL_SLOTS
  a_free_plus_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count + allocated_r == COUNT_BITS'(SLOTS));

  a_count_matches_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count == held_sum);

  a_count_of_quarters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_count == quarter_sum);

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter_count
    a_quarter_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) quarter_free_r[q] == quarter_held[q]);
  end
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

  assign watch_mapped = map_r[slot_quarter(watch)][slot_index(watch)];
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

bind kin_bank_alloc kin_bank_alloc_props #(.SLOTS(SLOTS)) u_alloc_props (.*);
