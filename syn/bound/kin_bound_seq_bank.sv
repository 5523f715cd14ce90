// =============================================================================
// kin_bound_seq_bank.sv : sequencer, one bank and the datapath's unpackers
// =============================================================================

module kin_bound_seq_bank
  import kin_pkg::*;
  import kin_reduce_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // sequencer
    input  logic                                                i_issue_valid,
    output logic                                                o_issue_ready,
    input  kin_issue_t                                          i_issue,
    output logic                                                o_res_start_valid,
    output logic            [  ENTRY_W-1:0]                     o_res_start_entry,
    output logic                                                o_res_done_valid,
    output logic            [  ENTRY_W-1:0]                     o_res_done_entry,
    input  logic                                                i_dp_valid,
    input  logic            [   BEAT_W-1:0]                     i_dp_result,
    input  kin_pass_tag_t                                       i_dp_tag,
    input  logic            [   KEEP_W-1:0][        31:0]       i_dp_wide,
    output logic                                                o_idle,
    // row reads and result writes of banks 1 to 7
    output logic            [NUM_BANKS-1:1]                     o_other_row_req_valid,
    input  logic            [NUM_BANKS-1:1]                     i_other_row_req_ready,
    output kin_row_req_t    [NUM_BANKS-1:1]                     o_other_row_req,
    input  logic            [NUM_BANKS-1:1]                     i_other_row_valid,
    output logic            [NUM_BANKS-1:1]                     o_other_row_ready,
    input  kin_row_beat_t   [NUM_BANKS-1:1]                     i_other_row_beat,
    output logic            [NUM_BANKS-1:1]                     o_other_rwrite_valid,
    input  logic            [NUM_BANKS-1:1]                     i_other_rwrite_ready,
    output kin_rwrite_t     [NUM_BANKS-1:1]                     o_other_rwrite,
    // datapath inputs that are registered without logic
    output kin_op_e                                             o_dp_opcode,
    output logic            [NUM_BANKS-1:0]                     o_dp_present,
    output logic            [  BYTES_W-1:0]                     o_dp_bytes,
    output kin_pass_tag_t                                       o_dp_tag,
    // unpacked operands
    output logic            [NUM_BANKS-1:0]                     o_unpack_valid,
    output logic            [NUM_BANKS-1:0][BEAT_W/8-1:0][31:0] o_unpack_lane,
    // bank 0
    input  logic            [          1:0]                     i_wr_valid,
    input  kin_wbeat_t      [          1:0]                     i_wr_beat,
    output logic            [          1:0]                     o_wr_pop,
    input  logic                                                i_land_valid,
    input  kin_wbeat_t                                          i_land_beat,
    output logic                                                o_land_pop,
    output logic                                                o_landed_valid,
    input  logic                                                i_landed_ready,
    output kin_landed_t                                         o_landed,
    input  logic            [          1:0]                     i_rread_valid,
    output logic            [          1:0]                     o_rread_ready,
    input  kin_rread_req_t  [          1:0]                     i_rread_req,
    output logic            [          1:0]                     o_rbeat_valid,
    input  logic            [          1:0]                     i_rbeat_ready,
    output kin_rread_beat_t [          1:0]                     o_rbeat,
    output logic            [          1:0]                     o_rbeat_soon,
    input  logic                                                i_free_valid,
    output logic                                                o_free_ready,
    input  kin_free_req_t                                       i_free_req,
    output logic                                                o_free_done_valid,
    output logic            [  ENTRY_W-1:0]                     o_free_done_entry,
    output kin_credit_t                                         o_credit,
    output logic            [ACCOUNT_W-1:0]                     o_free_count
);

  // ===========================================================================
  // Boundary nets
  // ===========================================================================
  logic          [NUM_BANKS-1:0]             row_req_valid;
  logic          [NUM_BANKS-1:0]             row_req_ready;
  kin_row_req_t  [NUM_BANKS-1:0]             row_req;
  logic          [NUM_BANKS-1:0]             row_valid;
  logic          [NUM_BANKS-1:0]             row_ready;
  kin_row_beat_t [NUM_BANKS-1:0]             row_beat;
  logic          [NUM_BANKS-1:0]             rwrite_valid;
  logic          [NUM_BANKS-1:0]             rwrite_ready;
  kin_rwrite_t   [NUM_BANKS-1:0]             rwrite;
  logic                                      dp_valid;
  kin_dtype_e                                dp_dtype;
  logic          [NUM_BANKS-1:0][BEAT_W-1:0] dp_operand;

  // Banks 1 to 7 are wrapper ports
  assign o_other_row_req_valid = row_req_valid[NUM_BANKS-1:1];
  assign o_other_row_req = row_req[NUM_BANKS-1:1];
  assign o_other_row_ready = row_ready[NUM_BANKS-1:1];
  assign o_other_rwrite_valid = rwrite_valid[NUM_BANKS-1:1];
  assign o_other_rwrite = rwrite[NUM_BANKS-1:1];
  assign row_req_ready[NUM_BANKS-1:1] = i_other_row_req_ready;
  assign row_valid[NUM_BANKS-1:1] = i_other_row_valid;
  assign row_beat[NUM_BANKS-1:1] = i_other_row_beat;
  assign rwrite_ready[NUM_BANKS-1:1] = i_other_rwrite_ready;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  kin_sequencer u_sequencer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_issue_valid    (i_issue_valid),
      .o_issue_ready    (o_issue_ready),
      .i_issue          (i_issue),
      .o_row_req_valid  (row_req_valid),
      .i_row_req_ready  (row_req_ready),
      .o_row_req        (row_req),
      .i_row_valid      (row_valid),
      .o_row_ready      (row_ready),
      .i_row_beat       (row_beat),
      .o_rwrite_valid   (rwrite_valid),
      .i_rwrite_ready   (rwrite_ready),
      .o_rwrite         (rwrite),
      .o_res_start_valid(o_res_start_valid),
      .o_res_start_entry(o_res_start_entry),
      .o_res_done_valid (o_res_done_valid),
      .o_res_done_entry (o_res_done_entry),
      .o_dp_valid       (dp_valid),
      .o_dp_dtype       (dp_dtype),
      .o_dp_opcode      (o_dp_opcode),
      .o_dp_present     (o_dp_present),
      .o_dp_operand     (dp_operand),
      .o_dp_bytes       (o_dp_bytes),
      .o_dp_tag         (o_dp_tag),
      .i_dp_valid       (i_dp_valid),
      .i_dp_result      (i_dp_result),
      .i_dp_tag         (i_dp_tag),
      .i_dp_wide        (i_dp_wide),
      .o_idle           (o_idle)
  );

  // ===========================================================================
  // Bank 0
  // ===========================================================================
  kin_bank u_bank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (i_wr_valid),
      .i_wr_beat        (i_wr_beat),
      .o_wr_pop         (o_wr_pop),
      .i_land_valid     (i_land_valid),
      .i_land_beat      (i_land_beat),
      .o_land_pop       (o_land_pop),
      .o_landed_valid   (o_landed_valid),
      .i_landed_ready   (i_landed_ready),
      .o_landed         (o_landed),
      .i_row_req_valid  (row_req_valid[0]),
      .o_row_req_ready  (row_req_ready[0]),
      .i_row_req        (row_req[0]),
      .o_row_valid      (row_valid[0]),
      .i_row_ready      (row_ready[0]),
      .o_row_beat       (row_beat[0]),
      .i_rwrite_valid   (rwrite_valid[0]),
      .o_rwrite_ready   (rwrite_ready[0]),
      .i_rwrite         (rwrite[0]),
      .i_rread_valid    (i_rread_valid),
      .o_rread_ready    (o_rread_ready),
      .i_rread_req      (i_rread_req),
      .o_rbeat_valid    (o_rbeat_valid),
      .i_rbeat_ready    (i_rbeat_ready),
      .o_rbeat          (o_rbeat),
      .o_rbeat_soon     (o_rbeat_soon),
      .i_free_valid     (i_free_valid),
      .o_free_ready     (o_free_ready),
      .i_free_req       (i_free_req),
      .o_free_done_valid(o_free_done_valid),
      .o_free_done_entry(o_free_done_entry),
      .o_credit         (o_credit),
      .o_free_count     (o_free_count)
  );

  // ===========================================================================
  // Operand unpackers, as in kin_datapath
  // ===========================================================================
  // The unpackers hold all of the datapath's logic ahead of its first
  // registers, so the rest of the datapath is left out.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_unpack
    kin_unpack #(
        .BEAT_W(BEAT_W)
    ) u_unpack (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(dp_valid),
        .i_dtype(dp_dtype),
        .i_beat (dp_operand[bank]),
        .o_valid(o_unpack_valid[bank]),
        .o_lane (o_unpack_lane[bank])
    );
  end

endmodule
