// =============================================================================
// kin_bound_sched_seq.sv : scheduler and sequencer timed together
// =============================================================================

module kin_bound_sched_seq
  import kin_pkg::*;
  import kin_reduce_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // scheduler
    input  logic          [            1:0]             i_cand_valid,
    input  kin_chunk_t    [            1:0]             i_cand,
    input  logic                                        i_withdraw_valid,
    input  logic          [    ENTRY_W-1:0]             i_withdraw_entry,
    input  kin_landing_t  [NUM_LANDING-1:0]             i_landing,
    input  logic                                        i_hold,
    output logic                                        o_prep_valid,
    output kin_prep_t                                   o_prep,
    output logic                                        o_idle,
    // sequencer
    output logic          [  NUM_BANKS-1:0]             o_row_req_valid,
    input  logic          [  NUM_BANKS-1:0]             i_row_req_ready,
    output kin_row_req_t  [  NUM_BANKS-1:0]             o_row_req,
    input  logic          [  NUM_BANKS-1:0]             i_row_valid,
    output logic          [  NUM_BANKS-1:0]             o_row_ready,
    input  kin_row_beat_t [  NUM_BANKS-1:0]             i_row_beat,
    output logic          [  NUM_BANKS-1:0]             o_rwrite_valid,
    input  logic          [  NUM_BANKS-1:0]             i_rwrite_ready,
    output kin_rwrite_t   [  NUM_BANKS-1:0]             o_rwrite,
    output logic                                        o_res_start_valid,
    output logic          [    ENTRY_W-1:0]             o_res_start_entry,
    output logic                                        o_res_done_valid,
    output logic          [    ENTRY_W-1:0]             o_res_done_entry,
    output logic                                        o_dp_valid,
    output kin_dtype_e                                  o_dp_dtype,
    output kin_op_e                                     o_dp_opcode,
    output logic          [  NUM_BANKS-1:0]             o_dp_present,
    output logic          [  NUM_BANKS-1:0][BEAT_W-1:0] o_dp_operand,
    output logic          [    BYTES_W-1:0]             o_dp_bytes,
    output kin_pass_tag_t                               o_dp_tag,
    input  logic                                        i_dp_valid,
    input  logic          [     BEAT_W-1:0]             i_dp_result,
    input  kin_pass_tag_t                               i_dp_tag,
    input  logic          [     KEEP_W-1:0][      31:0] i_dp_wide
);

  logic       issue_valid;
  logic       issue_ready;
  kin_issue_t issue;
  logic       sched_idle;
  logic       seq_idle;

  kin_scheduler u_scheduler (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cand_valid    (i_cand_valid),
      .i_cand          (i_cand),
      .i_withdraw_valid(i_withdraw_valid),
      .i_withdraw_entry(i_withdraw_entry),
      .i_landing       (i_landing),
      .i_hold          (i_hold),
      .o_issue_valid   (issue_valid),
      .i_issue_ready   (issue_ready),
      .o_issue         (issue),
      .o_prep_valid    (o_prep_valid),
      .o_prep          (o_prep),
      .o_idle          (sched_idle)
  );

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
      .o_dp_valid       (o_dp_valid),
      .o_dp_dtype       (o_dp_dtype),
      .o_dp_opcode      (o_dp_opcode),
      .o_dp_present     (o_dp_present),
      .o_dp_operand     (o_dp_operand),
      .o_dp_bytes       (o_dp_bytes),
      .o_dp_tag         (o_dp_tag),
      .i_dp_valid       (i_dp_valid),
      .i_dp_result      (i_dp_result),
      .i_dp_tag         (i_dp_tag),
      .i_dp_wide        (i_dp_wide),
      .o_idle           (seq_idle)
  );

  assign o_idle = sched_idle && seq_idle;

endmodule
