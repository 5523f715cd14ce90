// =============================================================================
// kin_replicator.sv : two replicator lanes and their shared context lookup
// =============================================================================

module kin_replicator
  import kin_pkg::*;
  import kin_egress_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // jobs, lane 0 contribution VC, lane 1 result VC
    input  logic            [          1:0]                i_job_valid,
    output logic            [          1:0]                o_job_ready,
    input  kin_job_t        [          1:0]                i_job,
    input  logic            [          1:0]                i_job_spared,
    output logic            [          1:0]                o_job_done_valid,
    output logic            [          1:0][  ENTRY_W-1:0] o_job_done_entry,
    // send-ups served by their prepared jobs ahead of the tracker's jobs
    output kin_served_t                                    o_served,
    // jobs prepared at issue, armed when result beat 0 is written
    input  logic                                           i_prep_valid,
    input  kin_prep_t                                      i_prep,
    input  logic                                           i_arm_valid,
    input  logic            [  ENTRY_W-1:0]                i_arm_entry,
    input  logic                                           i_cancel_valid,
    input  logic                                           i_cancel_group,
    input  logic            [  ENTRY_W-1:0]                i_cancel_entry,
    input  logic                                           i_busy_query_valid,
    input  logic            [  GROUP_W-1:0]                i_busy_query_group,
    output logic                                           o_busy,
    // context lookup
    output logic                                           o_ctx_valid,
    output logic            [  GROUP_W-1:0]                o_ctx_group,
    input  kin_ctx_t                                       i_ctx,
    // result reads
    output logic            [NUM_BANKS-1:0][          1:0] o_rread_valid,
    input  logic            [NUM_BANKS-1:0][          1:0] i_rread_ready,
    output kin_rread_req_t  [NUM_BANKS-1:0][          1:0] o_rread_req,
    input  logic            [NUM_BANKS-1:0][          1:0] i_rbeat_valid,
    output logic            [NUM_BANKS-1:0][          1:0] o_rbeat_ready,
    input  kin_rread_beat_t [NUM_BANKS-1:0][          1:0] i_rbeat,
    input  logic            [NUM_BANKS-1:0][          1:0] i_rbeat_soon,
    // lane beats to the ports
    output logic            [  NUM_VCS-1:0][NUM_PORTS-1:0] o_push,
    input  logic            [  NUM_VCS-1:0][NUM_PORTS-1:0] i_port_ready,
    output kin_lane_beat_t  [  NUM_VCS-1:0]                o_beat
);

  logic            [1:0]                lookup_req;
  logic            [1:0][  GROUP_W-1:0] lookup_group;
  logic            [1:0]                lookup_grant;
  logic                                 lookup_any;
  logic                                 lookup_index;
  logic            [1:0]                query_match;
  logic            [1:0][NUM_BANKS-1:0] lane_rread_valid;
  logic            [1:0][NUM_BANKS-1:0] lane_rread_ready;
  kin_rread_req_t  [1:0]                lane_rread_req;
  logic            [1:0][NUM_BANKS-1:0] lane_rbeat_valid;
  logic            [1:0][NUM_BANKS-1:0] lane_rbeat_ready;
  kin_rread_beat_t [1:0][NUM_BANKS-1:0] lane_rbeat;
  logic            [1:0][NUM_BANKS-1:0] lane_rbeat_soon;
  // Only the send-up lane reports a served job
  /* verilator lint_off UNUSEDSIGNAL */
  kin_served_t     [1:0]                served;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    kin_rep_lane #(
        .LANE(1'(lane))
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_job_valid   (i_job_valid[lane]),
        .o_job_ready   (o_job_ready[lane]),
        .i_job         (i_job[lane]),
        .i_job_spared  (i_job_spared[lane]),
        .o_done_valid  (o_job_done_valid[lane]),
        .o_done_entry  (o_job_done_entry[lane]),
        .o_served      (served[lane]),
        .i_prep_valid  (i_prep_valid && (i_prep.root == 1'(lane))),
        .i_prep        (i_prep),
        .i_arm_valid   (i_arm_valid),
        .i_arm_entry   (i_arm_entry),
        .i_cancel_valid(i_cancel_valid),
        .i_cancel_group(i_cancel_group),
        .i_cancel_entry(i_cancel_entry),
        .i_query_group (i_busy_query_group),
        .o_query_match (query_match[lane]),
        .o_lookup_req  (lookup_req[lane]),
        .o_lookup_group(lookup_group[lane]),
        .i_lookup_grant(lookup_grant[lane]),
        .i_ctx         (i_ctx),
        .o_rread_valid (lane_rread_valid[lane]),
        .i_rread_ready (lane_rread_ready[lane]),
        .o_rread_req   (lane_rread_req[lane]),
        .i_rbeat_valid (lane_rbeat_valid[lane]),
        .o_rbeat_ready (lane_rbeat_ready[lane]),
        .i_rbeat       (lane_rbeat[lane]),
        .i_rbeat_soon  (lane_rbeat_soon[lane]),
        .o_push        (o_push[lane]),
        .i_port_ready  (i_port_ready[lane]),
        .o_beat        (o_beat[lane])
    );

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign o_rread_valid[bank][lane]    = lane_rread_valid[lane][bank];
      assign lane_rread_ready[lane][bank] = i_rread_ready[bank][lane];
      assign o_rread_req[bank][lane]      = lane_rread_req[lane];
      assign lane_rbeat_valid[lane][bank] = i_rbeat_valid[bank][lane];
      assign o_rbeat_ready[bank][lane]    = lane_rbeat_ready[lane][bank];
      assign lane_rbeat[lane][bank]       = i_rbeat[bank][lane];
      assign lane_rbeat_soon[lane][bank]  = i_rbeat_soon[bank][lane];
    end
  end

  assign o_served = served[0];

  // ---------------------------------------------------------------------------
  // Context lookup, one lane per cycle
  // ---------------------------------------------------------------------------
  kin_rr_arb #(
      .N(2)
  ) u_lookup_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (lookup_req),
      .i_take (lookup_any),
      .o_valid(lookup_any),
      .o_grant(lookup_grant),
      .o_index(lookup_index)
  );

  assign o_ctx_valid = lookup_any;
  assign o_ctx_group = lookup_group[lookup_index];

  // ---------------------------------------------------------------------------
  // Busy answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_busy <= 1'b0;
    end else begin
      o_busy <= i_busy_query_valid && (|query_match);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lookup_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_grant));

  a_lookup_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lookup_req != '0) == lookup_any);

  a_busy_query_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy_query_valid |-> !$isunknown(
      i_busy_query_group
  ));
`endif

endmodule
