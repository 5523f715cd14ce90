// =============================================================================
// kin_bank_table.sv : head table and chain descriptors of one bank
// =============================================================================

module kin_bank_table
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // head table operations, one per cycle
    input  logic          [ HREQS-1:0]             i_hreq_valid,
    input  kin_head_req_t [ HREQS-1:0]             i_hreq,
    output logic          [ HREQS-1:0]             o_hreq_grant,
    // granted if requested
    output logic          [ HREQS-1:0]             o_hreq_clear,
    output logic          [ HREQS-1:0]             o_hrsp_valid,
    output kin_head_t                              o_hrsp_word,
    // descriptor reads
    input  logic          [ DREQS-1:0]             i_dreq_valid,
    input  logic          [ DREQS-1:0][SLOT_W-1:0] i_dreq_slot,
    output logic          [ DREQS-1:0]             o_dreq_grant,
    output logic          [ DREQS-1:0]             o_drsp_valid,
    output kin_desc_t                              o_drsp,
    // descriptor write
    input  logic                                   i_dwrite_valid,
    input  logic          [SLOT_W-1:0]             i_dwrite_slot,
    input  kin_desc_t                              i_dwrite
);

  localparam int ROWS_HEAD = NUM_ENTRIES / HEAD_PACK;
  localparam int ROW_W = $clog2(ROWS_HEAD);
  localparam int LANE_W = $clog2(HEAD_PACK);
  localparam int ROW_BITS = HEAD_W * HEAD_PACK;

  // ---------------------------------------------------------------------------
  // Head table, stage 0: grant and read
  // ---------------------------------------------------------------------------
  logic                         stage_r;
  kin_head_req_t                stage_req_r;
  logic          [   HREQS-1:0] stage_owner_r;
  logic          [   HREQS-1:0] blocked;
  logic          [   HREQS-1:0] eligible;
  logic          [   HREQS-1:0] clear;
  logic          [   HREQS-1:0] grant;
  logic                         stage_writes;
  logic          [   ROW_W-1:0] stage_row;
  kin_head_req_t                granted_req;
  logic          [ROW_BITS-1:0] row_rdata;
  logic          [ROW_BITS-1:0] row_wdata;
  logic          [ROW_BITS-1:0] row_wmask;
  kin_head_t                    old_word;
  kin_head_t                    new_word;
  kin_head_t                    field_mask;

  assign stage_writes = stage_r && (stage_req_r.op != HOP_READ);
  assign stage_row    = ROW_W'(stage_req_r.entry >> LANE_W);

  // A read of the row written this cycle would return X, so it waits a cycle.
  // A requester is also told whether it would win if it asked, which depends
  // only on the requests ahead of it.
  always_comb begin
    logic ahead;
    ahead = 1'b0;
    for (int req = 0; req < HREQS; req++) begin
      blocked[req]  = stage_writes && ROW_W'(i_hreq[req].entry >> LANE_W) == stage_row;
      eligible[req] = i_hreq_valid[req] && !blocked[req];
      clear[req]    = !ahead && !blocked[req];
      ahead |= eligible[req];
    end
    grant       = '0;
    granted_req = i_hreq[0];
    for (int req = HREQS - 1; req >= 0; req--) begin
      if (eligible[req]) begin
        grant       = '0;
        grant[req]  = 1'b1;
        granted_req = i_hreq[req];
      end
    end
  end

  assign o_hreq_grant = grant;
  assign o_hreq_clear = clear;

  // ---------------------------------------------------------------------------
  // Head table, stage 1: response and write
  // ---------------------------------------------------------------------------
  assign old_word = kin_head_t'(row_rdata[stage_req_r.entry[LANE_W-1:0]*HEAD_W+:HEAD_W]);

  always_comb begin
    new_word   = old_word;
    field_mask = '0;
    case (stage_req_r.op)
      HOP_COMMIT: begin
        new_word.count   = old_word.count + CHAINS_W'(1);
        new_word.head    = stage_req_r.slot;
        field_mask.count = '1;
        field_mask.head  = '1;
      end
      HOP_TAKE: begin
        new_word.count   = '0;
        field_mask.count = '1;
      end
      HOP_KEEP: begin
        new_word.kept_valid   = 1'b1;
        new_word.kept         = stage_req_r.slot;
        field_mask.kept_valid = 1'b1;
        field_mask.kept       = '1;
      end
      HOP_FREE_RESULT: begin
        new_word.kept_valid   = 1'b0;
        field_mask.kept_valid = 1'b1;
      end
      HOP_FREE_ENTRY, HOP_CLEAR: begin
        new_word   = '0;
        field_mask = '1;
      end
      default: begin
        field_mask = '0;
      end
    endcase

    row_wdata = '0;
    row_wmask = '0;
    row_wdata[stage_req_r.entry[LANE_W-1:0]*HEAD_W+:HEAD_W] = new_word;
    row_wmask[stage_req_r.entry[LANE_W-1:0]*HEAD_W+:HEAD_W] = field_mask;
  end

  kin_ram_1r1w #(
      .DEPTH(ROWS_HEAD),
      .WIDTH(ROW_BITS)
  ) u_head (
      .i_clk  (i_clk),
      .i_re   (|grant),
      .i_raddr(ROW_W'(granted_req.entry >> LANE_W)),
      .o_rdata(row_rdata),
      .i_we   (stage_writes),
      .i_waddr(stage_row),
      .i_wdata(row_wdata),
      .i_wmask(row_wmask)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r       <= 1'b0;
      stage_owner_r <= '0;
    end else begin
      stage_r       <= |grant;
      stage_owner_r <= grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|grant) begin
      stage_req_r <= granted_req;
    end
  end

  assign o_hrsp_valid = stage_owner_r;
  assign o_hrsp_word  = old_word;

  // ---------------------------------------------------------------------------
  // Descriptors, two to a row
  // ---------------------------------------------------------------------------
  localparam int DESC_PACK = 2;
  localparam int DESC_ROWS = BANK_SLOTS / DESC_PACK;
  localparam int DESC_ROW_W = $clog2(DESC_ROWS);
  localparam int DESC_LANE_W = $clog2(DESC_PACK);
  localparam int DESC_BITS = DESC_W * DESC_PACK;

  logic [      DREQS-1:0] dgrant;
  logic [      DREQS-1:0] dgrant_r;
  logic [     SLOT_W-1:0] dread_slot;
  logic [DESC_LANE_W-1:0] dread_lane_r;
  logic [  DESC_BITS-1:0] drdata;
  logic [  DESC_BITS-1:0] dwdata;
  logic [  DESC_BITS-1:0] dwmask;

  // A read of the row being written waits, as in the head table
  always_comb begin
    dgrant     = '0;
    dread_slot = i_dreq_slot[0];
    for (int req = DREQS - 1; req >= 0; req--) begin
      if (i_dreq_valid[req] && !(i_dwrite_valid &&
          (i_dreq_slot[req] >> DESC_LANE_W) == (i_dwrite_slot >> DESC_LANE_W))) begin
        dgrant      = '0;
        dgrant[req] = 1'b1;
        dread_slot  = i_dreq_slot[req];
      end
    end

    dwdata = '0;
    dwmask = '0;
    dwdata[i_dwrite_slot[DESC_LANE_W-1:0]*DESC_W+:DESC_W] = i_dwrite;
    dwmask[i_dwrite_slot[DESC_LANE_W-1:0]*DESC_W+:DESC_W] = '1;
  end

  kin_ram_1r1w #(
      .DEPTH(DESC_ROWS),
      .WIDTH(DESC_BITS)
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (|dgrant),
      .i_raddr(DESC_ROW_W'(dread_slot >> DESC_LANE_W)),
      .o_rdata(drdata),
      .i_we   (i_dwrite_valid),
      .i_waddr(DESC_ROW_W'(i_dwrite_slot >> DESC_LANE_W)),
      .i_wdata(dwdata),
      .i_wmask(dwmask)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dgrant_r <= '0;
    end else begin
      dgrant_r <= dgrant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|dgrant) begin
      dread_lane_r <= dread_slot[DESC_LANE_W-1:0];
    end
  end

  assign o_dreq_grant = dgrant;
  assign o_drsp_valid = dgrant_r;
  assign o_drsp       = kin_desc_t'(drdata[dread_lane_r*DESC_W+:DESC_W]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_head_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_head_grant_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant == (i_hreq_valid & clear));

  a_desc_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|dgrant) && i_dwrite_valid |->
      (dread_slot >> DESC_LANE_W) != (i_dwrite_slot >> DESC_LANE_W));

  a_commit_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r && stage_req_r.op == HOP_COMMIT |-> int'(old_word.count) < CHAINS_MAX);
`endif

endmodule
