// =============================================================================
// kin_sequencer.sv : row reads, stream alignment and tree passes
// =============================================================================

module kin_sequencer
  import kin_pkg::*;
  import kin_reduce_pkg::*;
#(
    parameter int REQ_DEPTH   = 4,
    parameter int ALIGN_DEPTH = 4,
    parameter int PASS_DEPTH  = 8,
    parameter int WB_DEPTH    = 20
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // issued chunks
    input  logic                                      i_issue_valid,
    output logic                                      o_issue_ready,
    input  kin_issue_t                                i_issue,
    // bank row reads and result writes
    output logic          [NUM_BANKS-1:0]             o_row_req_valid,
    input  logic          [NUM_BANKS-1:0]             i_row_req_ready,
    output kin_row_req_t  [NUM_BANKS-1:0]             o_row_req,
    input  logic          [NUM_BANKS-1:0]             i_row_valid,
    output logic          [NUM_BANKS-1:0]             o_row_ready,
    input  kin_row_beat_t [NUM_BANKS-1:0]             i_row_beat,
    output logic          [NUM_BANKS-1:0]             o_rwrite_valid,
    input  logic          [NUM_BANKS-1:0]             i_rwrite_ready,
    output kin_rwrite_t   [NUM_BANKS-1:0]             o_rwrite,
    // result events
    output logic                                      o_res_start_valid,
    output logic          [  ENTRY_W-1:0]             o_res_start_entry,
    output logic                                      o_res_done_valid,
    output logic          [  ENTRY_W-1:0]             o_res_done_entry,
    // tree passes
    output logic                                      o_dp_valid,
    output kin_dtype_e                                o_dp_dtype,
    output kin_op_e                                   o_dp_opcode,
    output logic          [NUM_BANKS-1:0]             o_dp_present,
    output logic          [NUM_BANKS-1:0][BEAT_W-1:0] o_dp_operand,
    output logic          [  BYTES_W-1:0]             o_dp_bytes,
    output kin_pass_tag_t                             o_dp_tag,
    input  logic                                      i_dp_valid,
    input  logic          [   BEAT_W-1:0]             i_dp_result,
    input  kin_pass_tag_t                             i_dp_tag,
    input  logic          [   KEEP_W-1:0][      31:0] i_dp_wide,
    output logic                                      o_idle
);

  localparam int REQ_W = $bits(kin_row_req_t);
  localparam int BEAT_REC_W = $bits(kin_row_beat_t);
  localparam int PASS_W = $bits(kin_pass_chunk_t);
  localparam int OFF_DIRECT = DP_LATENCY;
  localparam int OFF_COMB = DP_LATENCY + COMB_LATENCY;
  localparam int CREDIT_W = $clog2(WB_DEPTH + 1);
  localparam int CHUNKS_W = 8;

  // ===========================================================================
  // Dispatch: one row of requests per cycle
  // ===========================================================================
  logic            [   ROWS_W-1:0] issue_rows;
  logic            [NUM_BANKS-1:0] issue_last_banks;
  logic            [    ROW_W-1:0] disp_row_r;
  logic                            disp_last_row;
  logic            [NUM_BANKS-1:0] disp_need;
  logic            [NUM_BANKS-1:0] req_room;
  logic                            pass_room;
  logic                            dispatch;
  logic            [NUM_BANKS-1:0] req_push;
  logic                            pass_push;
  kin_pass_chunk_t                 pass_push_data;

  assign issue_rows = rows_of(i_issue.desc.children);
  assign issue_last_banks = last_row_banks(i_issue.desc.children[BANK_W-1:0]);
  assign disp_last_row = (ROWS_W'(disp_row_r) == issue_rows - ROWS_W'(1));
  assign disp_need = disp_last_row ? issue_last_banks : '1;

  assign dispatch = i_issue_valid && ((req_room | ~disp_need) == '1) &&
      (disp_row_r != '0 || pass_room);
  assign req_push = {NUM_BANKS{dispatch}} & disp_need;
  assign pass_push = dispatch && (disp_row_r == '0);
  assign o_issue_ready = dispatch && disp_last_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_row_r <= '0;
    end else if (dispatch) begin
      disp_row_r <= disp_last_row ? '0 : disp_row_r + ROW_W'(1);
    end
  end

  assign pass_push_data = '{
          entry: i_issue.entry,
          beats: i_issue.desc.beats,
          rows: issue_rows,
          last_present: issue_last_banks,
          last_bytes: last_beat_bytes(i_issue.desc.count[BYTES_W-2:0], i_issue.desc.dtype),
          opcode: i_issue.desc.opcode,
          dtype: i_issue.desc.dtype,
          result_bank: i_issue.desc.result_bank
      };

  // ===========================================================================
  // Per-bank request and alignment queues
  // ===========================================================================
  logic          [NUM_BANKS-1:0] align_valid;
  logic          [NUM_BANKS-1:0] align_pop;
  kin_row_beat_t [NUM_BANKS-1:0] align_head;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    kin_row_req_t req_data;
    logic [REQ_W-1:0] req_out;
    logic [BEAT_REC_W-1:0] beat_out;
    logic [$clog2(REQ_DEPTH+1)-1:0] req_count;
    logic [$clog2(ALIGN_DEPTH+1)-1:0] align_count;
    logic row_take;

    assign req_data = '{
            entry: i_issue.entry,
            child: {disp_row_r, BANK_W'(bank)},
            beats: i_issue.desc.beats,
            keep: (disp_row_r == '0) && (i_issue.desc.result_bank == BANK_W'(bank)),
            row: disp_row_r
        };

    kin_bypass_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(REQ_DEPTH)
    ) u_req (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(req_push[bank]),
        .o_ready(req_room[bank]),
        .i_data (req_data),
        .o_valid(o_row_req_valid[bank]),
        .i_ready(i_row_req_ready[bank]),
        .o_data (req_out),
        .o_count(req_count)
    );

    assign o_row_req[bank] = req_out;

    // A row beat that finds its queue empty can go to the tree in its cycle.
    // The bank holds a beat that was refused, and the bypass queue expects no
    // push while full, so only a taken beat is offered.
    assign row_take = i_row_valid[bank] && o_row_ready[bank];

    kin_bypass_fifo #(
        .WIDTH(BEAT_REC_W),
        .DEPTH(ALIGN_DEPTH)
    ) u_align (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(row_take),
        .o_ready(o_row_ready[bank]),
        .i_data (i_row_beat[bank]),
        .o_valid(align_valid[bank]),
        .i_ready(align_pop[bank]),
        .o_data (beat_out),
        .o_count(align_count)
    );

    assign align_head[bank] = beat_out;
  end

  // ===========================================================================
  // Pass engine: beat by beat, rows 0 to R-1 in consecutive passes
  // ===========================================================================
  logic                                       pass_valid;
  logic                                       pass_pop;
  kin_pass_chunk_t                            pass_head;
  logic            [              PASS_W-1:0] pass_out;
  logic            [$clog2(PASS_DEPTH+1)-1:0] pass_count;

  kin_fifo #(
      .WIDTH(PASS_W),
      .DEPTH(PASS_DEPTH)
  ) u_pass (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pass_push),
      .o_ready(pass_room),
      .i_data (pass_push_data),
      .o_valid(pass_valid),
      .i_ready(pass_pop),
      .o_data (pass_out),
      .o_count(pass_count)
  );

  assign pass_head = pass_out;

  logic [BEAT_IDX_W-1:0] beat_r;
  logic [     ROW_W-1:0] row_r;
  logic [    SLOT_W-1:0] slot_r;
  logic                  closing;
  logic                  multi;
  logic                  last_beat;
  logic [ NUM_BANKS-1:0] present;
  logic                  heads_ok;
  logic                  reserve;
  logic [    OFF_COMB:0] busy_r;
  logic [    OFF_COMB:0] reserve_bit;
  logic [  CREDIT_W-1:0] credit_r;
  logic                  slot_ok;
  logic                  fire;
  logic [    SLOT_W-1:0] slot;
  logic                  wb_pop;

  assign closing   = (ROWS_W'(row_r) == pass_head.rows - ROWS_W'(1));
  assign multi     = (pass_head.rows != ROWS_W'(1));
  assign last_beat = (BEATS_W'(beat_r) == pass_head.beats - BEATS_W'(1));
  assign present   = closing ? pass_head.last_present : '1;
  assign heads_ok  = ((align_valid | ~present) == '1);

  // Every closing pass books the cycle its result reaches the write-back queue,
  // so direct and combined results never arrive together.
  always_comb begin
    reserve_bit = '0;
    if (multi) begin
      reserve_bit[OFF_COMB] = 1'b1;
    end else begin
      reserve_bit[OFF_DIRECT] = 1'b1;
    end
  end

  assign slot_ok   = !closing || ((credit_r != '0) && ((busy_r & reserve_bit) == '0));
  assign fire      = pass_valid && heads_ok && slot_ok;
  assign reserve   = fire && closing;
  assign pass_pop  = fire && closing && last_beat;
  assign align_pop = {NUM_BANKS{fire}} & present;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      row_r  <= '0;
    end else if (fire) begin
      if (!closing) begin
        row_r <= row_r + ROW_W'(1);
      end else begin
        row_r  <= '0;
        beat_r <= last_beat ? '0 : beat_r + BEAT_IDX_W'(1);
      end
    end
  end

  // Result slot comes with row 0 from the result child's bank
  assign slot = (row_r == '0) ? align_head[pass_head.result_bank].slot : slot_r;

  always_ff @(posedge i_clk) begin
    if (fire && row_r == '0) begin
      slot_r <= slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r | (reserve ? reserve_bit : '0)) >> 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back credits
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(WB_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(reserve) + CREDIT_W'(wb_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Pass to the datapath
  // ---------------------------------------------------------------------------
  assign o_dp_valid   = fire;
  assign o_dp_dtype   = pass_head.dtype;
  assign o_dp_opcode  = pass_head.opcode;
  assign o_dp_present = present;
  assign o_dp_bytes   = last_beat ? pass_head.last_bytes : BYTES_W'(KEEP_W);

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_dp_operand[bank] = align_head[bank].data;
    end
  end

  assign o_dp_tag = '{
          entry: pass_head.entry,
          slot: slot,
          beat: beat_r,
          last: last_beat,
          bytes: o_dp_bytes,
          opcode: pass_head.opcode,
          dtype: pass_head.dtype,
          bank: pass_head.result_bank,
          row: row_r,
          closing: closing,
          multi: multi
      };

  // ===========================================================================
  // Partials and write-back
  // ===========================================================================
  logic    wb_valid;
  kin_wb_t wb_data;
  logic    wb_ready;
  logic    wb_done;
  logic [$clog2(WB_DEPTH+1)-1:0] wb_count;

  kin_seq_partial u_partial (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_dp_valid (i_dp_valid),
      .i_dp_result(i_dp_result),
      .i_dp_tag   (i_dp_tag),
      .i_dp_wide  (i_dp_wide),
      .o_wb_valid (wb_valid),
      .o_wb       (wb_data)
  );

  kin_seq_writeback #(
      .DEPTH(WB_DEPTH)
  ) u_writeback (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (wb_valid),
      .o_ready          (wb_ready),
      .i_wb             (wb_data),
      .o_count          (wb_count),
      .o_pop            (wb_pop),
      .o_rwrite_valid   (o_rwrite_valid),
      .i_rwrite_ready   (i_rwrite_ready),
      .o_rwrite         (o_rwrite),
      .o_res_start_valid(o_res_start_valid),
      .o_res_start_entry(o_res_start_entry),
      .o_res_done_valid (wb_done),
      .o_res_done_entry (o_res_done_entry)
  );

  assign o_res_done_valid = wb_done;

  // ===========================================================================
  // Chunks in flight
  // ===========================================================================
  logic [CHUNKS_W-1:0] chunks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunks_r <= '0;
    end else begin
      chunks_r <= chunks_r + CHUNKS_W'(pass_push) - CHUNKS_W'(wb_done);
    end
  end

  assign o_idle = (chunks_r == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  int unsigned busy_count;

  always_comb begin
    busy_count = 0;
    for (int index = 0; index <= OFF_COMB; index++) begin
      busy_count += int'(busy_r[index]);
    end
  end

  a_wb_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(credit_r) + int'(wb_count) + busy_count == WB_DEPTH);

  a_wb_on_booking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid == busy_r[0]);

  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid |-> wb_ready);

  // Passes as they should leave the datapath
  logic          [DP_LATENCY-1:0] sent_valid_r;
  kin_pass_tag_t [DP_LATENCY-1:0] sent_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= '0;
    end else begin
      sent_valid_r <= {sent_valid_r[DP_LATENCY-2:0], fire};
    end
    sent_tag_r <= {sent_tag_r[DP_LATENCY-2:0], o_dp_tag};
  end

  a_dp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dp_valid == sent_valid_r[DP_LATENCY-1]);

  a_dp_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dp_valid |-> i_dp_tag == sent_tag_r[DP_LATENCY-1]);

  a_pass_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pass_count) <= int'(chunks_r));

  a_chunks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(wb_done && chunks_r == '0) && !(pass_push && chunks_r == '1));

  a_issue_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_issue.desc.children != '0 && int'(i_issue.desc.children) <= MAX_CHILDREN &&
      i_issue.desc.beats != '0 && int'(i_issue.desc.beats) <= MAX_BEATS);

  a_issue_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && !o_issue_ready |=> i_issue_valid && $stable(
      i_issue
  ));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_row_beat_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_row_valid[bank] && !o_row_ready[bank] |=> i_row_valid[bank] && $stable(
        i_row_beat[bank]
    ));

    a_row_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_row_req_valid[bank] && !i_row_req_ready[bank] |=>
        o_row_req_valid[bank] && $stable(
        o_row_req[bank]
    ));

    // Beats reach the pass engine in pass order
    a_align_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        align_pop[bank] |-> align_head[bank].beat == beat_r && align_head[bank].row == row_r &&
        align_head[bank].last == last_beat);

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) align_pop[bank] |-> align_valid[bank]);

    // A bank never returns more beats than were asked of it
    int unsigned owed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owed_r <= 0;
      end else begin
        owed_r <= owed_r + (req_push[bank] ? int'(i_issue.desc.beats) : 0) - int'(align_pop[bank]);
      end
    end

    a_beats_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(g_bank[bank].align_count) <= owed_r);

    a_idle_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chunks_r == '0 |-> g_bank[bank].req_count == '0 && g_bank[bank].align_count == '0 && owed_r == 0);
  end
`endif

endmodule
