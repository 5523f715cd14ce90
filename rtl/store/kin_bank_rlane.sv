// =============================================================================
// kin_bank_rlane.sv : result read lane with written-beat limit
// =============================================================================

module kin_bank_rlane
  import kin_pkg::*;
  import kin_store_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // result read request
    input  logic                                            i_req_valid,
    output logic                                            o_req_ready,
    input  kin_rread_req_t                                  i_req,
    // head table
    output logic                                            o_hreq_valid,
    output kin_head_req_t                                   o_hreq,
    input  logic                                            i_hreq_grant,
    input  logic                                            i_hrsp_valid,
    input  kin_head_t                                       i_hrsp_word,
    // results being written
    input  logic            [OPEN_RESULTS-1:0]              i_write_active,
    input  logic            [OPEN_RESULTS-1:0][ENTRY_W-1:0] i_write_entry,
    input  logic            [OPEN_RESULTS-1:0][BEATS_W-1:0] i_write_count,
    input  logic            [OPEN_RESULTS-1:0]              i_write_paced,
    input  logic            [OPEN_RESULTS-1:0][BEATS_W-1:0] i_write_soon,
    // quarter reservation and access
    output logic                                            o_plan_valid,
    output logic            [   QUARTER_W-1:0]              o_plan_quarter,
    input  logic                                            i_plan_grant,
    output logic                                            o_reserved,
    output logic            [   QUARTER_W-1:0]              o_reserved_quarter,
    output logic                                            o_begun,
    output logic                                            o_in_hand,
    output logic                                            o_read,
    output logic            [     INDEX_W-1:0]              o_read_index,
    input  logic            [    QUARTERS-1:0][ BEAT_W-1:0] i_rdata,
    input  logic            [    QUARTERS-1:0][ LINK_W-1:0] i_rlink,
    // beats out
    output logic                                            o_valid,
    input  logic                                            i_ready,
    output kin_rread_beat_t                                 o_beat,
    // a beat is offered next cycle unless one is taken now
    output logic                                            o_soon
);

  localparam int QUEUE = 4;
  localparam int QUEUE_W = $clog2(QUEUE + 1);

  typedef struct packed {
    kin_rread_req_t    req;
    logic [SLOT_W-1:0] head;
  } found_t;

  // ---------------------------------------------------------------------------
  // Requests, lookups in flight and looked-up requests
  // ---------------------------------------------------------------------------
  logic                            queued_valid;
  logic                            queued_pop;
  kin_rread_req_t                  queued;
  logic                            lookup_room;
  logic                            lookup_take;
  kin_rread_req_t                  lookup;
  logic                            flight_valid;
  kin_rread_req_t                  flight;
  logic           [   QUEUE_W-1:0] flight_count;
  logic                            flight_room;
  logic                            found_valid;
  logic                            found_queued;
  logic                            found_room;
  found_t                          found;
  found_t                          found_head;
  found_t                          found_push;
  logic           [   QUEUE_W-1:0] found_count;
  logic                            can_load;
  logic                            load;
  logic                            limit_stay;
  logic                            limit_step;
  logic                            limit_load;
  logic           [BEAT_IDX_W-1:0] plan_beat;
  logic           [    SLOT_W-1:0] out_slot;
  logic           [   ENTRY_W-1:0] stream_entry_r;
  logic                            stream_whole_r;

  // A request that finds the queue empty asks for its lookup at once, and is
  // queued only when that lookup is not granted.
  kin_fifo #(
      .WIDTH($bits(kin_rread_req_t)),
      .DEPTH(QUEUE)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid && (queued_valid || !lookup_take)),
      .o_ready(o_req_ready),
      .i_data (i_req),
      .o_valid(queued_valid),
      .i_ready(queued_pop),
      .o_data (queued),
      .o_count()
  );

  // A lookup leaves only when its answer has a place in the found queue
  assign lookup_room = (int'(flight_count) + int'(found_count) < QUEUE);
  assign lookup = queued_valid ? queued : i_req;
  assign o_hreq_valid = (queued_valid || i_req_valid) && lookup_room;
  assign o_hreq.op = HOP_READ;
  assign o_hreq.entry = lookup.entry;
  assign o_hreq.slot = '0;
  assign lookup_take = o_hreq_valid && i_hreq_grant;
  assign queued_pop = lookup_take && queued_valid;

  kin_fifo #(
      .WIDTH($bits(kin_rread_req_t)),
      .DEPTH(QUEUE)
  ) u_flight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lookup_take),
      .o_ready(flight_room),
      .i_data (lookup),
      .o_valid(flight_valid),
      .i_ready(i_hrsp_valid),
      .o_data (flight),
      .o_count(flight_count)
  );

  assign found_push.req  = flight;
  assign found_push.head = i_hrsp_word.kept;

  // An answer that finds the found queue empty can load the reader at once
  kin_fifo #(
      .WIDTH($bits(found_t)),
      .DEPTH(QUEUE)
  ) u_found (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_hrsp_valid && (found_queued || !load)),
      .o_ready(found_room),
      .i_data (found_push),
      .o_valid(found_queued),
      .i_ready(load && found_queued),
      .o_data (found_head),
      .o_count(found_count)
  );

  always_comb begin
    found_valid = found_queued || i_hrsp_valid;
    found       = found_queued ? found_head : found_push;
  end

  // ---------------------------------------------------------------------------
  // Chain reader
  // ---------------------------------------------------------------------------
  // A chain loads in the cycle of the last read of the one before, and its
  // first read is planned in that cycle, so the limit follows the loading entry.
  assign load = found_valid && can_load;

  always_ff @(posedge i_clk) begin
    if (load) begin
      stream_entry_r <= found.req.entry;
      stream_whole_r <= found.req.whole;
    end
  end

  // The records are matched against the streaming and the loading entry, and
  // the limits of the beat planned again, the next beat and beat 0 are found
  // from them, so that the load and the issue, which follow the link RAM
  // output, only select among the three. A result that is whole or not paced
  // is read only once its record closes. Beat 0 of any other waits for
  // RESULT_START beats written, and a later beat may count a buffered beat
  // that is written in this cycle.
  always_comb begin
    logic                  stream_on;
    logic [   BEATS_W-1:0] stream_count;
    logic [   BEATS_W-1:0] stream_soon;
    logic                  found_on;
    logic [   BEATS_W-1:0] load_count;
    logic [BEAT_IDX_W-1:0] step_beat;
    stream_on    = 1'b0;
    stream_count = '0;
    stream_soon  = '0;
    found_on     = 1'b0;
    load_count   = '0;
    for (int record = 0; record < OPEN_RESULTS; record++) begin
      if (i_write_active[record] && i_write_entry[record] == stream_entry_r) begin
        stream_on = 1'b1;
        if (!stream_whole_r && i_write_paced[record]) begin
          stream_count = i_write_count[record];
          stream_soon  = i_write_soon[record];
        end
      end
      if (i_write_active[record] && i_write_entry[record] == found.req.entry) begin
        found_on = 1'b1;
        if (!found.req.whole && i_write_paced[record]) begin
          load_count = i_write_count[record];
        end
      end
    end
    step_beat = plan_beat + BEAT_IDX_W'(1);
    limit_stay = !stream_on || (BEATS_W'(plan_beat) < stream_soon &&
        (plan_beat != '0 || stream_count >= BEATS_W'(RESULT_START)));
    limit_step = !stream_on || (BEATS_W'(step_beat) < stream_soon &&
        (step_beat != '0 || stream_count >= BEATS_W'(RESULT_START)));
    limit_load = !found_on || load_count >= BEATS_W'(RESULT_START);
  end

  kin_bank_read #(
      .CHAINS(1),
      .DEPTH (4),
      .META_W(1),
      .BYPASS(1'b1)
  ) u_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_can_load        (can_load),
      .i_load            (load),
      .i_count           (CHAINS_W'(1)),
      .i_beats           (found.req.beats),
      .i_entry           (found.req.entry),
      .i_head            (found.head),
      .i_free            (1'b0),
      .i_meta            (LANE),
      .i_hold            (1'b0),
      .i_limit_stay      (limit_stay),
      .i_limit_step      (limit_step),
      .i_limit_load      (limit_load),
      .o_plan_beat       (plan_beat),
      .o_plan_valid      (o_plan_valid),
      .o_plan_quarter    (o_plan_quarter),
      .i_plan_grant      (i_plan_grant),
      .o_reserved        (o_reserved),
      .o_reserved_quarter(o_reserved_quarter),
      .o_read            (o_read),
      .o_read_index      (o_read_index),
      .i_rdata           (i_rdata),
      .i_rlink           (i_rlink),
      .o_free_valid      (),
      .o_free_slot       (),
      .o_done            (),
      .o_idle            (),
      .o_begun           (o_begun),
      .o_in_hand         (o_in_hand),
      .o_valid           (o_valid),
      .i_ready           (i_ready),
      .o_slot            (out_slot),
      .o_beat            (o_beat.beat),
      .o_meta            (o_beat.lane),
      .o_last            (o_beat.last),
      .o_data            (o_beat.data)
  );

  // A read issued now is offered next cycle, and a beat offered now stays
  assign o_soon = o_valid || o_read;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_result_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hrsp_valid |-> flight_valid && i_hrsp_word.kept_valid);

  a_lookup_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_take |=> i_hrsp_valid);

  a_flight_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_take |-> flight_room);

  a_request_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_take && !queued_valid |-> i_req_valid);

  a_found_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hrsp_valid |-> found_room);

  a_request_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> i_req.beats != '0 && int'(i_req.beats) <= MAX_BEATS &&
      i_req.lane == LANE);
`endif

endmodule
