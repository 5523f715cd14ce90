// =============================================================================
// tb_kin_datapath_quarter.sv : quarter-width datapath and combiner on vectors
// =============================================================================

module tb_kin_datapath_quarter;

  `include "tb_datapath_vectors.svh"

  // Every element lane is reduced on its own, so a quarter-width block given
  // the low quarter of a full-width case must return the low quarter of its
  // result, with the valid bytes cut to the quarter's 32.
  localparam int QUARTER_W     = BEAT_W / 4;
  localparam int QUARTER_LANES = QUARTER_W / 8;
  localparam int QUARTER_BYTES = QUARTER_W / 8;
  localparam int TAG_W         = 32;
  localparam int PASSES        = 2;
  localparam int MAX_WAIT      = 200;
  localparam int WATCHDOG      = 200_000;
  localparam int REPORTED      = 4;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
    end
  end

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  function automatic logic [7:0] quarter_bytes(input logic [7:0] bytes);
    return (bytes > 8'(QUARTER_BYTES)) ? 8'(QUARTER_BYTES) : bytes;
  endfunction

  function automatic int quarter_lanes(input logic [7:0] dtype);
    return QUARTER_LANES / elem_bytes(dtype);
  endfunction

  // ===========================================================================
  // Datapath
  // ===========================================================================
  logic                               dp_valid;
  kin_pkg::kin_dtype_e                dp_dtype;
  kin_pkg::kin_op_e                   dp_opcode;
  logic                [         7:0] dp_present;
  logic                [7:0][QUARTER_W-1:0] dp_in;
  logic                [         7:0] dp_bytes;
  logic                [   TAG_W-1:0] dp_tag;
  logic                               dp_out_valid;
  logic                [QUARTER_W-1:0] dp_out;
  logic                [   TAG_W-1:0] dp_out_tag;
  logic [QUARTER_LANES-1:0][31:0]     dp_out_wide;
  logic [QUARTER_LANES-1:0]           dp_out_wide_present;

  kin_datapath #(
      .BEAT_W(QUARTER_W),
      .TAG_W (TAG_W)
  ) u_datapath (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (dp_valid),
      .i_dtype       (dp_dtype),
      .i_opcode      (dp_opcode),
      .i_present     (dp_present),
      .i_operand     (dp_in),
      .i_bytes       (dp_bytes),
      .i_tag         (dp_tag),
      .o_valid       (dp_out_valid),
      .o_result      (dp_out),
      .o_tag         (dp_out_tag),
      .o_wide        (dp_out_wide),
      .o_wide_present(dp_out_wide_present)
  );

  // ---------------------------------------------------------------------------
  // Datapath scoreboard
  // ---------------------------------------------------------------------------
  int dp_issued = 0;
  int dp_checked = 0;
  int dp_lane_checks = 0;
  int dp_case_of [PASSES*MAX_DP_CASES];
  int dp_issue_cycle [PASSES*MAX_DP_CASES];
  int dp_outstanding [$];
  int dp_schedule [$];
  int dp_latency = -1;

  function automatic void check_datapath();
    int          id;
    int          index;
    int          errors;
    logic [ 7:0] dtype;
    logic [31:0] control;
    logic [BEAT_W-1:0] expected;
    logic [BEAT_W-1:0] seen;

    id = int'(dp_out_tag[15:0]);
    if (dp_outstanding.size() == 0 || dp_outstanding[0] != id) begin
      fail($sformatf("datapath: unexpected tag %08h at cycle %0d", dp_out_tag, cycle));
    end
    void'(dp_outstanding.pop_front());
    if (dp_latency < 0) begin
      dp_latency = cycle - dp_issue_cycle[id];
    end else if (cycle - dp_issue_cycle[id] != dp_latency) begin
      fail($sformatf("datapath: latency %0d, earlier %0d", cycle - dp_issue_cycle[id], dp_latency));
    end

    index    = dp_case_of[id];
    control  = dp_control[index];
    dtype    = control[7:0];
    errors   = 0;
    expected = BEAT_W'(dp_result[index][QUARTER_W-1:0]);
    seen     = BEAT_W'(dp_out);
    for (int k = 0; k < quarter_lanes(dtype); k++) begin
      dp_lane_checks++;
      if (element(expected, dtype, k) != element(seen, dtype, k)) begin
        if (errors < REPORTED) begin
          $display("MISMATCH datapath case %0d %s %s lane %0d expected %08h seen %08h", index,
                   dtype_name(dtype), opcode_name(control[15:8]), k, element(expected, dtype, k),
                   element(seen, dtype, k));
        end
        errors++;
      end
      if (dp_out_wide_present[k] != dp_wide_present[index][k]) begin
        errors++;
      end else if (dp_out_wide_present[k] &&
                   !wide_lane_matches(dtype, control[23:16], wide_lane(dp_wide[index], k),
                                      dp_out_wide[k])) begin
        if (errors < REPORTED) begin
          $display("MISMATCH datapath case %0d wide lane %0d expected %08h seen %08h", index, k,
                   wide_lane(dp_wide[index], k), dp_out_wide[k]);
        end
        errors++;
      end
    end
    for (int k = quarter_lanes(dtype); k < QUARTER_LANES; k++) begin
      if (dp_out_wide_present[k]) begin
        errors++;
      end
    end
    if (dp_out[QUARTER_W-1:0] != QUARTER_W'(expected) && errors == 0) begin
      errors++;
    end
    if (errors != 0) begin
      fail($sformatf("datapath case %0d, %0d lanes differ", index, errors));
    end
    dp_checked++;
  endfunction

  task automatic datapath_idle();
    dp_valid   <= 1'b0;
    dp_dtype   <= kin_pkg::kin_dtype_e'($urandom_range(5, 0));
    dp_opcode  <= kin_pkg::kin_op_e'($urandom_range(2, 0));
    dp_present <= 8'($urandom);
    dp_bytes   <= 8'($urandom_range(QUARTER_BYTES, 1));
    dp_tag     <= $urandom;
    for (int c = 0; c < 8; c++) begin
      for (int w = 0; w < QUARTER_W / 32; w++) begin
        dp_in[c][32*w+:32] <= $urandom;
      end
    end
  endtask

  task automatic datapath_case(input int index);
    logic [31:0] control;
    control = dp_control[index];
    dp_case_of[dp_issued]     = index;
    dp_issue_cycle[dp_issued] = cycle + 1;
    dp_outstanding.push_back(dp_issued);
    dp_valid   <= 1'b1;
    dp_dtype   <= kin_pkg::kin_dtype_e'(control[2:0]);
    dp_opcode  <= kin_pkg::kin_op_e'(control[9:8]);
    dp_present <= control[23:16];
    dp_bytes   <= quarter_bytes(control[31:24]);
    dp_tag     <= {16'($urandom), 16'(dp_issued)};
    for (int c = 0; c < 8; c++) begin
      dp_in[c] <= dp_operand[index*8+c][QUARTER_W-1:0];
    end
    dp_issued++;
  endtask

  always @(posedge clk) begin
    if (rst_n && dp_out_valid) begin
      check_datapath();
    end
    if (dp_outstanding.size() != 0 && cycle - dp_issue_cycle[dp_outstanding[0]] > MAX_WAIT) begin
      fail($sformatf("datapath: no result within %0d cycles", MAX_WAIT));
    end
    if (!rst_n || dp_schedule.size() == 0) begin
      datapath_idle();
    end else begin
      automatic int next = dp_schedule.pop_front();
      if (next < 0) datapath_idle();
      else datapath_case(next);
    end
  end

  // ===========================================================================
  // Combiner
  // ===========================================================================
  logic                                    cb_valid;
  logic                                    cb_ready;
  kin_pkg::kin_dtype_e                     cb_dtype;
  kin_pkg::kin_op_e                        cb_opcode;
  logic                [3:0]               cb_present;
  logic [3:0][QUARTER_LANES-1:0][31:0]     cb_in;
  logic                [7:0]               cb_bytes;
  logic                [TAG_W-1:0]         cb_tag;
  logic                                    cb_out_valid;
  logic                [QUARTER_W-1:0]     cb_out;
  logic                [TAG_W-1:0]         cb_out_tag;

  kin_combiner #(
      .BEAT_W(QUARTER_W),
      .TAG_W (TAG_W)
  ) u_combiner (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (cb_valid),
      .o_ready  (cb_ready),
      .i_dtype  (cb_dtype),
      .i_opcode (cb_opcode),
      .i_present(cb_present),
      .i_partial(cb_in),
      .i_bytes  (cb_bytes),
      .i_tag    (cb_tag),
      .o_valid  (cb_out_valid),
      .o_result (cb_out),
      .o_tag    (cb_out_tag)
  );

  // ---------------------------------------------------------------------------
  // Combiner scoreboard
  // ---------------------------------------------------------------------------
  int cb_issued = 0;
  int cb_accepted = 0;
  int cb_checked = 0;
  int cb_case_of [PASSES*MAX_CB_CASES];
  int cb_accept_cycle [PASSES*MAX_CB_CASES];
  int cb_outstanding [$];
  int cb_schedule [$];
  int cb_latency = -1;
  int cb_hold_start = 0;

  function automatic void check_combiner();
    int          id;
    int          index;
    int          errors;
    logic [ 7:0] dtype;
    logic [BEAT_W-1:0] expected;
    logic [BEAT_W-1:0] seen;

    id = int'(cb_out_tag[15:0]);
    if (cb_outstanding.size() == 0 || cb_outstanding[0] != id) begin
      fail($sformatf("combiner: unexpected tag %08h at cycle %0d", cb_out_tag, cycle));
    end
    void'(cb_outstanding.pop_front());
    if (cb_latency < 0) begin
      cb_latency = cycle - cb_accept_cycle[id];
    end else if (cycle - cb_accept_cycle[id] != cb_latency) begin
      fail($sformatf("combiner: latency %0d, earlier %0d", cycle - cb_accept_cycle[id], cb_latency));
    end

    index    = cb_case_of[id];
    dtype    = cb_control[index][7:0];
    errors   = 0;
    expected = BEAT_W'(cb_result[index][QUARTER_W-1:0]);
    seen     = BEAT_W'(cb_out);
    for (int k = 0; k < quarter_lanes(dtype); k++) begin
      if (element(expected, dtype, k) != element(seen, dtype, k)) begin
        if (errors < REPORTED) begin
          $display("MISMATCH combiner case %0d %s %s lane %0d expected %08h seen %08h", index,
                   dtype_name(dtype), opcode_name(cb_control[index][15:8]), k,
                   element(expected, dtype, k), element(seen, dtype, k));
        end
        errors++;
      end
    end
    if (cb_out != QUARTER_W'(expected) && errors == 0) begin
      errors++;
    end
    if (errors != 0) begin
      fail($sformatf("combiner case %0d, %0d lanes differ", index, errors));
    end
    cb_checked++;
  endfunction

  task automatic combiner_idle();
    cb_valid   <= 1'b0;
    cb_dtype   <= kin_pkg::kin_dtype_e'($urandom_range(5, 0));
    cb_opcode  <= kin_pkg::kin_op_e'($urandom_range(2, 0));
    cb_present <= 4'($urandom);
    cb_bytes   <= 8'($urandom_range(QUARTER_BYTES, 1));
    cb_tag     <= $urandom;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < QUARTER_LANES; k++) begin
        cb_in[p][k] <= $urandom;
      end
    end
  endtask

  task automatic combiner_case(input int index);
    logic [31:0] control;
    control = cb_control[index];
    cb_case_of[cb_issued] = index;
    cb_valid   <= 1'b1;
    cb_dtype   <= kin_pkg::kin_dtype_e'(control[2:0]);
    cb_opcode  <= kin_pkg::kin_op_e'(control[9:8]);
    cb_present <= control[19:16];
    cb_bytes   <= quarter_bytes(control[31:24]);
    cb_tag     <= {16'($urandom), 16'(cb_issued)};
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < QUARTER_LANES; k++) begin
        cb_in[p][k] <= wide_lane(cb_partial[index*4+p], k);
      end
    end
    cb_issued++;
  endtask

  // A set stays on the inputs until the combiner takes it
  always @(posedge clk) begin
    if (rst_n && cb_out_valid) begin
      check_combiner();
    end
    if (cb_outstanding.size() != 0 && cycle - cb_accept_cycle[cb_outstanding[0]] > MAX_WAIT) begin
      fail($sformatf("combiner: no result within %0d cycles", MAX_WAIT));
    end
    if (rst_n && cb_valid && !cb_ready && cycle - cb_hold_start > MAX_WAIT) begin
      fail($sformatf("combiner: o_ready low for %0d cycles", MAX_WAIT));
    end
    if (rst_n && cb_valid && cb_ready) begin
      cb_accept_cycle[cb_accepted] = cycle;
      cb_outstanding.push_back(cb_accepted);
      cb_accepted++;
    end
    if (!rst_n) begin
      combiner_idle();
    end else if (!cb_valid || cb_ready) begin
      cb_hold_start = cycle;
      if (cb_schedule.size() == 0) begin
        combiner_idle();
      end else begin
        automatic int next = cb_schedule.pop_front();
        if (next < 0) combiner_idle();
        else combiner_case(next);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  // Each case twice, in file order back to back, then shuffled with gaps
  task automatic plan(ref int schedule[$], input int cases);
    int order[];
    for (int i = 0; i < cases; i++) schedule.push_back(i);
    repeat (3) schedule.push_back(-1);
    order = new[cases];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      if ($urandom_range(3, 0) == 0) begin
        repeat ($urandom_range(4, 1)) schedule.push_back(-1);
      end
      schedule.push_back(order[i]);
    end
  endtask

  initial begin
    load_vectors(1'b1, 1'b1, 1'b0);
    if (dp_cases == 0 || cb_cases == 0) begin
      fail("no datapath or combiner cases loaded");
    end
    plan(dp_schedule, dp_cases);
    plan(cb_schedule, cb_cases);

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (dp_schedule.size() != 0 || cb_schedule.size() != 0 || dp_outstanding.size() != 0 ||
           cb_outstanding.size() != 0 || cb_accepted < cb_issued) begin
      @(posedge clk);
    end
    repeat (MAX_WAIT) @(posedge clk);

    if (dp_checked != PASSES * dp_cases || cb_checked != PASSES * cb_cases) begin
      fail($sformatf("%0d of %0d datapath and %0d of %0d combiner results checked", dp_checked,
                     PASSES * dp_cases, cb_checked, PASSES * cb_cases));
    end
    $display("quarter datapath: %0d cases, %0d results and %0d element lanes checked, latency %0d",
             dp_cases, dp_checked, dp_lane_checks, dp_latency);
    $display("quarter combiner: %0d cases, %0d results checked, latency %0d", cb_cases, cb_checked,
             cb_latency);
    $display("TEST PASSED");
    $finish;
  end

endmodule
