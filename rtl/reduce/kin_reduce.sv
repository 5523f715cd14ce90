// =============================================================================
// kin_reduce.sv : ready scheduler, sequencer and reduction datapath
// =============================================================================

module kin_reduce
  import kin_pkg::*;
  import kin_reduce_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic          [          1:0]                              i_cand_valid,
    input  kin_chunk_t    [          1:0]                              i_cand,
    input  logic                                                       i_withdraw_valid,
    input  logic          [  ENTRY_W-1:0]                              i_withdraw_entry,
    input  kin_landing_t  [NUM_PORTS-1:0][NUM_VCS-1:0][LAND_SLOTS-1:0] i_landing,
    input  logic                                                       i_hold,
    output logic                                                       o_idle,
    // bank row reads and result writes
    output logic          [NUM_BANKS-1:0]                              o_row_req_valid,
    input  logic          [NUM_BANKS-1:0]                              i_row_req_ready,
    output kin_row_req_t  [NUM_BANKS-1:0]                              o_row_req,
    input  logic          [NUM_BANKS-1:0]                              i_row_valid,
    output logic          [NUM_BANKS-1:0]                              o_row_ready,
    input  kin_row_beat_t [NUM_BANKS-1:0]                              i_row_beat,
    output logic          [NUM_BANKS-1:0]                              o_rwrite_valid,
    input  logic          [NUM_BANKS-1:0]                              i_rwrite_ready,
    output kin_rwrite_t   [NUM_BANKS-1:0]                              o_rwrite,
    // to the tracker
    output logic                                                       o_res_start_valid,
    output logic          [  ENTRY_W-1:0]                              o_res_start_entry,
    output logic                                                       o_res_done_valid,
    output logic          [  ENTRY_W-1:0]                              o_res_done_entry,
    // to the replicator
    output logic                                                       o_prep_valid,
    output kin_prep_t                                                  o_prep
);

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  kin_landing_t [NUM_LANDING-1:0] landing;
  logic                           issue_valid;
  logic                           issue_ready;
  kin_issue_t                     issue;
  logic                           sched_idle;
  logic                           seq_idle;

  assign landing = i_landing;

  kin_scheduler u_scheduler (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cand_valid    (i_cand_valid),
      .i_cand          (i_cand),
      .i_withdraw_valid(i_withdraw_valid),
      .i_withdraw_entry(i_withdraw_entry),
      .i_landing       (landing),
      .i_hold          (i_hold),
      .o_issue_valid   (issue_valid),
      .i_issue_ready   (issue_ready),
      .o_issue         (issue),
      .o_prep_valid    (o_prep_valid),
      .o_prep          (o_prep),
      .o_idle          (sched_idle)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                                      dp_in_valid;
  kin_dtype_e                                dp_in_dtype;
  kin_op_e                                   dp_in_opcode;
  logic          [NUM_BANKS-1:0]             dp_in_present;
  logic          [NUM_BANKS-1:0][BEAT_W-1:0] dp_in_operand;
  logic          [  BYTES_W-1:0]             dp_in_bytes;
  kin_pass_tag_t                             dp_in_tag;
  logic                                      dp_out_valid;
  logic          [   BEAT_W-1:0]             dp_out_result;
  logic          [    TAG_W-1:0]             dp_out_tag;
  logic          [   KEEP_W-1:0][      31:0] dp_out_wide;
  logic          [   KEEP_W-1:0]             dp_out_wide_present;

  kin_sequencer u_sequencer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_issue_valid    (issue_valid),
      .o_issue_ready    (issue_ready),
      .i_issue          (issue),
      .o_row_req_valid  (o_row_req_valid),
      .i_row_req_ready  (i_row_req_ready),
      .o_row_req        (o_row_req),
      .i_row_valid      (i_row_valid),
      .o_row_ready      (o_row_ready),
      .i_row_beat       (i_row_beat),
      .o_rwrite_valid   (o_rwrite_valid),
      .i_rwrite_ready   (i_rwrite_ready),
      .o_rwrite         (o_rwrite),
      .o_res_start_valid(o_res_start_valid),
      .o_res_start_entry(o_res_start_entry),
      .o_res_done_valid (o_res_done_valid),
      .o_res_done_entry (o_res_done_entry),
      .o_dp_valid       (dp_in_valid),
      .o_dp_dtype       (dp_in_dtype),
      .o_dp_opcode      (dp_in_opcode),
      .o_dp_present     (dp_in_present),
      .o_dp_operand     (dp_in_operand),
      .o_dp_bytes       (dp_in_bytes),
      .o_dp_tag         (dp_in_tag),
      .i_dp_valid       (dp_out_valid),
      .i_dp_result      (dp_out_result),
      .i_dp_tag         (dp_out_tag),
      .i_dp_wide        (dp_out_wide),
      .o_idle           (seq_idle)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------
  kin_datapath #(
      .BEAT_W(BEAT_W),
      .TAG_W (TAG_W)
  ) u_datapath (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (dp_in_valid),
      .i_dtype       (dp_in_dtype),
      .i_opcode      (dp_in_opcode),
      .i_present     (dp_in_present),
      .i_operand     (dp_in_operand),
      .i_bytes       (dp_in_bytes),
      .i_tag         (dp_in_tag),
      .o_valid       (dp_out_valid),
      .o_result      (dp_out_result),
      .o_tag         (dp_out_tag),
      .o_wide        (dp_out_wide),
      .o_wide_present(dp_out_wide_present)
  );

  assign o_idle = sched_idle && seq_idle;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every lane of a pass with a child present comes out present
  a_wide_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dp_out_valid |-> dp_out_wide_present != '0);

  a_hold_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold && o_idle ##1 i_hold |-> o_idle);
`endif

endmodule
