// =============================================================================
// kin_bank_alloc.sv : free map, slot pools and free count
// =============================================================================

module kin_bank_alloc
  import kin_pkg::*;
  import kin_store_pkg::*;
#(
    parameter  int SLOTS        = BANK_SLOTS,
    localparam int SLOT_BITS    = $clog2(SLOTS),
    localparam int COUNT_BITS   = SLOT_BITS + 1,
    localparam int QUARTER_SIZE = SLOTS / QUARTERS,
    localparam int INDEX_BITS   = $clog2(QUARTER_SIZE)
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // slot offers, lane 0 ahead of lane 1
    input  logic [           1:0]                i_want,
    input  logic [           1:0][QUARTER_W-1:0] i_pref,
    output logic [           1:0]                o_got,
    output logic [           1:0][SLOT_BITS-1:0] o_slot,
    input  logic [           1:0]                i_take,
    // returned slots
    input  logic [     FREES-1:0]                i_free_valid,
    input  logic [     FREES-1:0][SLOT_BITS-1:0] i_free_slot,
    output logic [COUNT_BITS-1:0]                o_free_count
);

  localparam int POOL_CNT_W = $clog2(POOL_DEPTH + 1);

  function automatic logic [QUARTER_W-1:0] slot_quarter(input logic [SLOT_BITS-1:0] slot);
    return slot[SLOT_BITS-1-:QUARTER_W];
  endfunction

  function automatic logic [INDEX_BITS-1:0] slot_index(input logic [SLOT_BITS-1:0] slot);
    return slot[INDEX_BITS-1:0];
  endfunction

  logic [  QUARTERS-1:0][QUARTER_SIZE-1:0]                 map_r;
  logic [  QUARTERS-1:0][QUARTER_SIZE-1:0]                 map_nxt;
  logic [  QUARTERS-1:0][  POOL_DEPTH-1:0][INDEX_BITS-1:0] pool_r;
  logic [  QUARTERS-1:0][  POOL_DEPTH-1:0][INDEX_BITS-1:0] pool_nxt;
  logic [  QUARTERS-1:0][  POOL_CNT_W-1:0]                 pool_count_r;
  logic [  QUARTERS-1:0][  POOL_CNT_W-1:0]                 pool_count_nxt;
  logic [COUNT_BITS-1:0]                                   free_count_r;
  logic [COUNT_BITS-1:0]                                   free_count_nxt;
  logic [COUNT_BITS-1:0]                                   free_count_base;
  logic [           3:0][  COUNT_BITS-1:0]                 free_count_step;

  logic [  QUARTERS-1:0]                                   avail0;
  logic [  QUARTERS-1:0]                                   avail1;
  logic [  QUARTERS-1:0]                                   refill_found;
  logic [  QUARTERS-1:0][  INDEX_BITS-1:0]                 refill_index;
  logic [ QUARTER_W-1:0]                                   quarter0;
  logic [ QUARTER_W-1:0]                                   quarter1;
  logic                                                    found0;
  logic                                                    found1;
  logic                                                    second1;

  // ---------------------------------------------------------------------------
  // Offers from the pools
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      avail0[q] = (pool_count_r[q] != '0);
    end
  end

  kin_ffs_from #(
      .N(QUARTERS)
  ) u_pick0 (
      .i_vec  (avail0),
      .i_start(i_pref[0]),
      .o_found(found0),
      .o_index(quarter0)
  );

  // Lane 1 sees the pools as if lane 0 takes its offer
  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      if (i_want[0] && found0 && quarter0 == QUARTER_W'(q)) begin
        avail1[q] = (pool_count_r[q] == POOL_CNT_W'(POOL_DEPTH));
      end else begin
        avail1[q] = avail0[q];
      end
    end
  end

  kin_ffs_from #(
      .N(QUARTERS)
  ) u_pick1 (
      .i_vec  (avail1),
      .i_start(i_pref[1]),
      .o_found(found1),
      .o_index(quarter1)
  );

  assign second1   = i_want[0] && found0 && (quarter0 == quarter1);

  assign o_got[0]  = i_want[0] && found0;
  assign o_got[1]  = i_want[1] && found1;
  assign o_slot[0] = {quarter0, pool_r[quarter0][0]};
  assign o_slot[1] = {quarter1, pool_r[quarter1][second1]};

  // ---------------------------------------------------------------------------
  // Refill search, one slot per quarter per cycle
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUARTERS; q++) begin : g_search
    kin_ffs #(
        .N(QUARTER_SIZE)
    ) u_ffs (
        .i_vec  (map_r[q]),
        .o_found(refill_found[q]),
        .o_index(refill_index[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Pool and map update
  // ---------------------------------------------------------------------------
  always_comb begin
    logic                  take_first;
    logic                  take_second;
    logic                  keep_first;
    logic                  keep_second;
    logic [POOL_CNT_W-1:0] kept;
    map_nxt        = map_r;
    pool_nxt       = pool_r;
    pool_count_nxt = pool_count_r;

    for (int q = 0; q < QUARTERS; q++) begin
      take_first  = (i_take[0] && quarter0 == QUARTER_W'(q)) ||
          (i_take[1] && quarter1 == QUARTER_W'(q) && !second1);
      take_second = i_take[1] && quarter1 == QUARTER_W'(q) && second1;
      keep_first = (pool_count_r[q] != '0) && !take_first;
      keep_second = (pool_count_r[q] == POOL_CNT_W'(POOL_DEPTH)) && !take_second;
      kept = POOL_CNT_W'(keep_first) + POOL_CNT_W'(keep_second);

      if (!keep_first) begin
        pool_nxt[q][0] = pool_r[q][1];
      end

      if (pool_count_r[q] != POOL_CNT_W'(POOL_DEPTH) && refill_found[q]) begin
        pool_nxt[q][kept[0]]        = refill_index[q];
        map_nxt[q][refill_index[q]] = 1'b0;
        pool_count_nxt[q]           = kept + POOL_CNT_W'(1);
      end else begin
        pool_count_nxt[q] = kept;
      end
    end

    for (int port = 0; port < FREES; port++) begin
      if (i_free_valid[port]) begin
        map_nxt[slot_quarter(i_free_slot[port])][slot_index(i_free_slot[port])] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free count
  // ---------------------------------------------------------------------------
  // The takes and the stop's free come last in the cycle, so the count is
  // formed for each of their four outcomes and only selected by them
  always_comb begin
    int frees;
    frees = 0;
    for (int port = 0; port < FREES; port++) begin
      if (i_free_valid[port] && port != FREE_STOP) begin
        frees++;
      end
    end
    free_count_base = free_count_r + COUNT_BITS'(frees);
  end

  always_comb begin
    for (int step = 0; step < 4; step++) begin
      free_count_step[step] = free_count_base - COUNT_BITS'(step) + COUNT_BITS'(1);
    end
  end

  always_comb begin
    int step;
    step = 1 + int'(i_take[0]) + int'(i_take[1]) - int'(i_free_valid[FREE_STOP]);
    free_count_nxt = free_count_step[step[1:0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r        <= '1;
      pool_count_r <= '0;
      free_count_r <= COUNT_BITS'(SLOTS);
    end else begin
      map_r        <= map_nxt;
      pool_count_r <= pool_count_nxt;
      free_count_r <= free_count_nxt;
    end
  end

  // Pool contents are qualified by the count
  always_ff @(posedge i_clk) begin
    pool_r <= pool_nxt;
  end

  assign o_free_count = free_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic int free_total();
    int total;
    total = 0;
    for (int q = 0; q < QUARTERS; q++) begin
      total += $countones(map_r[q]) + int'(pool_count_r[q]);
    end
    return total;
  endfunction

  function automatic logic slot_is_free(input logic [SLOT_BITS-1:0] slot);
    logic result;
    result = map_r[slot_quarter(slot)][slot_index(slot)];
    for (int entry = 0; entry < POOL_DEPTH; entry++) begin
      if (POOL_CNT_W'(entry) < pool_count_r[slot_quarter(
              slot
          )] && pool_r[slot_quarter(
              slot
          )][entry] == slot_index(
              slot
          )) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  a_count_matches_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_count_r) == free_total());

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take & ~o_got) == '0);

  for (genvar port = 0; port < FREES; port++) begin : g_free_checks
    a_free_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid[port] |-> !slot_is_free(
        i_free_slot[port]
    ));

    for (genvar other = port + 1; other < FREES; other++) begin : g_pair
      a_free_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_free_valid[port] && i_free_valid[other] |-> i_free_slot[port] != i_free_slot[other]);
    end
  end

  a_take_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take == 2'b11 |-> o_slot[0] != o_slot[1]);
`endif

endmodule
