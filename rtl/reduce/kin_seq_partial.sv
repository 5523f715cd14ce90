// =============================================================================
// kin_seq_partial.sv : partial buffer and combiner for multi-row beats
// =============================================================================

module kin_seq_partial
  import kin_pkg::*;
  import kin_reduce_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_dp_valid,
    input  logic          [BEAT_W-1:0]       i_dp_result,
    input  kin_pass_tag_t                    i_dp_tag,
    input  logic          [KEEP_W-1:0][31:0] i_dp_wide,
    output logic                             o_wb_valid,
    output kin_wb_t                          o_wb
);

  localparam int BUFFERED = ROWS - 1;

  // ---------------------------------------------------------------------------
  // Partial buffer, rows before the closing one
  // ---------------------------------------------------------------------------
  logic [BUFFERED-1:0][KEEP_W-1:0][31:0] partial_r;
  logic                                  keep_partial;
  logic                                  combine;

  assign keep_partial = i_dp_valid && i_dp_tag.multi && !i_dp_tag.closing;
  assign combine      = i_dp_valid && i_dp_tag.multi && i_dp_tag.closing;

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < BUFFERED; row++) begin
      if (keep_partial && int'(i_dp_tag.row) == row) begin
        partial_r[row] <= i_dp_wide;
      end
    end
  end

  // The closing row goes straight in beside the buffered ones
  logic [ROWS-1:0][KEEP_W-1:0][31:0] comb_partial;
  logic [ROWS-1:0]                   comb_present;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      if (row < BUFFERED && int'(i_dp_tag.row) != row) begin
        comb_partial[row] = partial_r[row];
      end else begin
        comb_partial[row] = i_dp_wide;
      end
      comb_present[row] = (row <= int'(i_dp_tag.row));
    end
  end

  // ---------------------------------------------------------------------------
  // Combiner
  // ---------------------------------------------------------------------------
  logic                       comb_ready;
  logic                       comb_valid;
  logic          [BEAT_W-1:0] comb_result;
  logic          [ TAG_W-1:0] comb_tag_bits;
  kin_pass_tag_t              comb_tag;

  kin_combiner #(
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_combiner (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (combine),
      .o_ready  (comb_ready),
      .i_dtype  (i_dp_tag.dtype),
      .i_opcode (i_dp_tag.opcode),
      .i_present(comb_present),
      .i_partial(comb_partial),
      .i_bytes  (i_dp_tag.bytes),
      .i_tag    (i_dp_tag),
      .o_valid  (comb_valid),
      .o_result (comb_result),
      .o_tag    (comb_tag_bits)
  );

  assign comb_tag = comb_tag_bits;

  // ---------------------------------------------------------------------------
  // Result to write-back
  // ---------------------------------------------------------------------------
  logic direct;

  assign direct     = i_dp_valid && !i_dp_tag.multi;
  assign o_wb_valid = direct || comb_valid;

  always_comb begin
    if (comb_valid) begin
      o_wb = '{
          bank: comb_tag.bank,
          entry: comb_tag.entry,
          slot: comb_tag.slot,
          beat: comb_tag.beat,
          last: comb_tag.last,
          data: comb_result
      };
    end else begin
      o_wb = '{
          bank: i_dp_tag.bank,
          entry: i_dp_tag.entry,
          slot: i_dp_tag.slot,
          beat: i_dp_tag.beat,
          last: i_dp_tag.last,
          data: i_dp_result
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_comb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) combine |-> comb_ready);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct && comb_valid));

  a_comb_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comb_valid |-> comb_tag.multi && comb_tag.closing);

  // Rows of one beat reach the buffer in order
  logic                  seen_multi_r;
  logic                  last_closing_r;
  logic [     ROW_W-1:0] last_row_r;
  logic [BEAT_IDX_W-1:0] last_beat_r;
  logic [   ENTRY_W-1:0] last_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_multi_r <= 1'b0;
    end else if (i_dp_valid && i_dp_tag.multi) begin
      seen_multi_r <= 1'b1;
    end
    if (i_dp_valid && i_dp_tag.multi) begin
      last_closing_r <= i_dp_tag.closing;
      last_row_r     <= i_dp_tag.row;
      last_beat_r    <= i_dp_tag.beat;
      last_entry_r   <= i_dp_tag.entry;
    end
  end

  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dp_valid && i_dp_tag.multi && i_dp_tag.row != '0 |->
      seen_multi_r && !last_closing_r && last_row_r == i_dp_tag.row - ROW_W'(1) &&
      last_beat_r == i_dp_tag.beat && last_entry_r == i_dp_tag.entry);

  a_row_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dp_valid && i_dp_tag.multi && i_dp_tag.row == '0 && seen_multi_r |-> last_closing_r);

  // The combiner hands back the tag of the closing pass
  a_comb_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      comb_valid |-> comb_tag.row != '0 && comb_tag.bytes != '0 && comb_tag.opcode != OP_MIN + OP_MAX &&
      int'(comb_tag.dtype) <= int'(DT_INT32));
`endif

endmodule
