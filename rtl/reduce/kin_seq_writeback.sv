// =============================================================================
// kin_seq_writeback.sv : result beats to the result child's bank
// =============================================================================

module kin_seq_writeback
  import kin_pkg::*;
  import kin_reduce_pkg::*;
#(
    parameter int DEPTH = 20,
    parameter int OCCUPANCY_W = $clog2(DEPTH + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    output logic                          o_ready,
    input  kin_wb_t                       i_wb,
    output logic        [OCCUPANCY_W-1:0] o_count,
    output logic                          o_pop,
    output logic        [  NUM_BANKS-1:0] o_rwrite_valid,
    input  logic        [  NUM_BANKS-1:0] i_rwrite_ready,
    output kin_rwrite_t [  NUM_BANKS-1:0] o_rwrite,
    output logic                          o_res_start_valid,
    output logic        [    ENTRY_W-1:0] o_res_start_entry,
    output logic                          o_res_done_valid,
    output logic        [    ENTRY_W-1:0] o_res_done_entry
);

  localparam int WB_W = $bits(kin_wb_t);

  logic                   head_valid;
  logic        [WB_W-1:0] head_bits;
  kin_wb_t                head;
  kin_rwrite_t            beat;

  kin_seq_queue #(
      .WIDTH(WB_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_wb),
      .o_valid(head_valid),
      .i_ready(o_pop),
      .o_data (head_bits),
      .o_count(o_count)
  );

  assign head = head_bits;
  assign beat = '{
          entry: head.entry,
          slot: head.slot,
          beat: head.beat,
          last: head.last,
          data: head.data
      };

  // ---------------------------------------------------------------------------
  // Head goes to its bank only
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_rwrite_valid[bank] = head_valid && (head.bank == BANK_W'(bank));
      o_rwrite[bank]       = beat;
    end
  end

  assign o_pop = head_valid && i_rwrite_ready[head.bank];

  // ---------------------------------------------------------------------------
  // Result events
  // ---------------------------------------------------------------------------
  // Result-start is registered, so it leaves a cycle after beat 0 is written.
  // It arms the replicator's prepared job, and a flop keeps the bank's ready
  // and the queue bypass off the replicator's start path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_start_valid <= 1'b0;
    end else begin
      o_res_start_valid <= o_pop && (head.beat == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    o_res_start_entry <= head.entry;
  end

  assign o_res_done_valid = o_pop && head.last;
  assign o_res_done_entry = head.entry;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);

  a_rwrite_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rwrite_valid));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_stable
    a_rwrite_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rwrite_valid[bank] && !i_rwrite_ready[bank] |=>
        o_rwrite_valid[bank] && $stable(
        o_rwrite[bank]
    ));
  end

  // Beats of one result leave in order. Results of a multi-row chunk take the
  // longer combiner path, so beats of different chunks may interleave.
  logic [NUM_ENTRIES-1:0] open_r;
  logic [ BEAT_IDX_W-1:0] next_beat_r[NUM_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (o_pop) begin
      open_r[head.entry] <= !head.last;
    end
    if (o_pop) begin
      next_beat_r[head.entry] <= head.beat + BEAT_IDX_W'(1);
    end
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop |-> (open_r[head.entry] ? head.beat == next_beat_r[head.entry] : head.beat == '0));
`endif

endmodule
