// =============================================================================
// kin_bank_commit.sv : chain commit, landed events and stop credits
// =============================================================================

module kin_bank_commit
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // closed packets from the write lanes
    input  logic                          i_valid,
    output logic                          o_ready,
    input  kin_commit_t                   i_commit,
    // head table
    output logic                          o_hreq_valid,
    output kin_head_req_t                 o_hreq,
    input  logic                          i_hreq_clear,
    input  logic                          i_hrsp_valid,
    input  kin_head_t                     i_hrsp_word,
    // descriptor of the new chain
    output logic                          o_dwrite_valid,
    output logic             [SLOT_W-1:0] o_dwrite_slot,
    output kin_desc_t                     o_dwrite,
    // landed event and returned slots
    output logic                          o_landed_valid,
    input  logic                          i_landed_ready,
    output kin_landed_t                   o_landed,
    output logic                          o_credit_valid,
    input  logic                          i_credit_ready,
    output kin_credit_item_t              o_credit
);

  localparam int QUEUE_DEPTH = 4;

  logic        queue_valid;
  logic        queue_pop;
  kin_commit_t queue_head;
  logic        back_valid_r;
  logic        back_first_r;
  kin_commit_t back_r;
  logic        back_done;
  logic        back_free;
  logic        back_late;
  logic        head_early;
  logic        head_go;

  kin_fifo #(
      .WIDTH($bits(kin_commit_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_commit),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count()
  );

  // ---------------------------------------------------------------------------
  // Head table update
  // ---------------------------------------------------------------------------
  // A packet with no credit to return reports landed as it leaves the queue,
  // a cycle before its head word is written. The reduction reads the chain no
  // earlier than three cycles after the report, so the write always comes
  // first. A stopped packet reports with its credit from the back stage, and
  // the queue head waits while it does, so the events keep their order.
  assign back_late  = back_valid_r && (back_r.credit != '0);
  assign back_done  = back_valid_r && (!back_late || (i_landed_ready && i_credit_ready));
  assign back_free  = !back_valid_r || back_done;
  assign head_early = (queue_head.credit == '0);
  assign head_go    = back_free && (!head_early || (i_landed_ready && !back_late));

  assign o_hreq_valid = queue_valid && queue_head.chain && head_go;
  assign o_hreq.op = HOP_COMMIT;
  assign o_hreq.entry = queue_head.entry;
  assign o_hreq.slot = queue_head.head;

  // The table's clear stands for the grant, which is the same whenever the
  // request is made, so the pop and the landed event skip the arbitration
  assign queue_pop = queue_valid && head_go && (!queue_head.chain || i_hreq_clear);

  // Descriptor written with the head table response
  assign o_dwrite_valid = back_valid_r && back_first_r && back_r.chain;
  assign o_dwrite_slot = back_r.head;
  assign o_dwrite.prev = (i_hrsp_word.count != '0) ? i_hrsp_word.head : '0;
  assign o_dwrite.child = back_r.child;
  assign o_dwrite.slots = back_r.slots;

  // ---------------------------------------------------------------------------
  // Landed event and credit
  // ---------------------------------------------------------------------------
  assign o_landed_valid = back_late ? i_credit_ready : (queue_pop && head_early);
  assign o_landed.valid = 1'b1;
  assign o_landed.port = back_late ? back_r.port : queue_head.port;
  assign o_landed.vc = back_late ? back_r.vc : queue_head.vc;
  assign o_landed.tag = back_late ? back_r.tag : queue_head.tag;

  assign o_credit_valid = back_late && i_landed_ready;
  assign o_credit.group = back_r.entry[ENTRY_W-1-:GROUP_W];
  assign o_credit.count = back_r.credit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_valid_r <= 1'b0;
      back_first_r <= 1'b0;
    end else begin
      if (queue_pop) begin
        back_valid_r <= 1'b1;
      end else if (back_done) begin
        back_valid_r <= 1'b0;
      end
      back_first_r <= queue_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_pop) begin
      back_r <= queue_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);

  a_response_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      back_valid_r && back_first_r && back_r.chain |-> i_hrsp_valid);

  a_chain_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_commit.chain |-> i_commit.slots != '0 && int'(i_commit.slots) <= MAX_BEATS);
`endif

endmodule
