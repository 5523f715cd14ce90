// =============================================================================
// kin_bank_rlane.sv : result read lane with written-beat limit
// =============================================================================

module kin_bank_rlane
  import kin_pkg::*;
  import kin_store_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // result read request
    input  logic                                        i_req_valid,
    output logic                                        o_req_ready,
    input  kin_rread_req_t                              i_req,
    // head table
    output logic                                        o_hreq_valid,
    output kin_head_req_t                               o_hreq,
    input  logic                                        i_hreq_grant,
    input  logic                                        i_hrsp_valid,
    input  kin_head_t                                   i_hrsp_word,
    // result being written
    input  logic                                        i_write_active,
    input  logic            [  ENTRY_W-1:0]             i_write_entry,
    input  logic            [  BEATS_W-1:0]             i_write_count,
    // quarter reservation and access
    output logic                                        o_plan_valid,
    output logic            [QUARTER_W-1:0]             o_plan_quarter,
    input  logic                                        i_plan_grant,
    output logic                                        o_reserved,
    output logic            [QUARTER_W-1:0]             o_reserved_quarter,
    output logic                                        o_read,
    output logic            [  INDEX_W-1:0]             o_read_index,
    input  logic            [ QUARTERS-1:0][BEAT_W-1:0] i_rdata,
    input  logic            [ QUARTERS-1:0][LINK_W-1:0] i_rlink,
    // beats out
    output logic                                        o_valid,
    input  logic                                        i_ready,
    output kin_rread_beat_t                             o_beat
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_LOOKUP,
    S_RESPONSE,
    S_LOAD
  } state_e;

  state_e                      state_r;
  state_e                      state_nxt;
  kin_rread_req_t              req_r;
  logic           [SLOT_W-1:0] head_r;
  logic                        can_load;
  logic                        load;
  logic                        limit_on;
  logic           [SLOT_W-1:0] out_slot;

  assign o_req_ready = (state_r == S_IDLE);

  assign o_hreq_valid = (state_r == S_LOOKUP);
  assign o_hreq.op = HOP_READ;
  assign o_hreq.entry = req_r.entry;
  assign o_hreq.slot = '0;

  assign load = (state_r == S_LOAD) && can_load;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE:     if (i_req_valid) state_nxt = S_LOOKUP;
      S_LOOKUP:   if (i_hreq_grant) state_nxt = S_RESPONSE;
      S_RESPONSE: state_nxt = S_LOAD;
      S_LOAD:     if (can_load) state_nxt = S_IDLE;
      default:    state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && i_req_valid) begin
      req_r <= i_req;
    end
    if (state_r == S_RESPONSE) begin
      head_r <= i_hrsp_word.kept;
    end
  end

  // ---------------------------------------------------------------------------
  // Chain reader
  // ---------------------------------------------------------------------------
  // The limit follows the streaming request, which stays in req_r until the
  // next request is accepted after the load.
  logic [ENTRY_W-1:0] stream_entry_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      stream_entry_r <= req_r.entry;
    end
  end

  assign limit_on = i_write_active && (i_write_entry == stream_entry_r);

  kin_bank_read #(
      .CHAINS(1),
      .DEPTH (4),
      .META_W(1)
  ) u_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_can_load        (can_load),
      .i_load            (load),
      .i_count           (CHAINS_W'(1)),
      .i_beats           (req_r.beats),
      .i_entry           (req_r.entry),
      .i_head            (head_r),
      .i_free            (1'b0),
      .i_meta            (LANE),
      .i_hold            (1'b0),
      .i_limit_on        (limit_on),
      .i_limit           (i_write_count),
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
      .o_valid           (o_valid),
      .i_ready           (i_ready),
      .o_slot            (out_slot),
      .o_beat            (o_beat.beat),
      .o_meta            (o_beat.lane),
      .o_last            (o_beat.last),
      .o_data            (o_beat.data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_result_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_RESPONSE |-> i_hrsp_valid && i_hrsp_word.kept_valid);

  a_request_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && o_req_ready |-> i_req.beats != '0 && int'(i_req.beats) <= MAX_BEATS &&
      i_req.lane == LANE);
`endif

endmodule
