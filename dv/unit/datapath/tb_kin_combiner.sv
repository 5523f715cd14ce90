// =============================================================================
// tb_kin_combiner.sv : partial combiner against generated vectors
// =============================================================================

module tb_kin_combiner;

  `include "tb_datapath_vectors.svh"

  localparam int TAG_W    = 32;
  localparam int ID_W     = 16;
  localparam int PASSES   = 2;
  localparam int MAX_IDS  = PASSES * MAX_CB_CASES;
  localparam int MAX_WAIT = 200;
  localparam int WATCHDOG = 100_000;
  localparam int REPORTED = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          i_valid;
  logic                          o_ready;
  kin_pkg::kin_dtype_e           i_dtype;
  kin_pkg::kin_op_e              i_opcode;
  logic [3:0]                    i_present;
  logic [3:0][LANES-1:0][31:0]   i_partial;
  logic [7:0]                    i_bytes;
  logic [TAG_W-1:0]              i_tag;
  logic                          o_valid;
  logic [BEAT_W-1:0]             o_result;
  logic [TAG_W-1:0]              o_tag;

  always #1 clk = ~clk;

  kin_combiner #(
    .BEAT_W (BEAT_W),
    .TAG_W  (TAG_W)
  ) u_dut (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_valid   (i_valid),
    .o_ready   (o_ready),
    .i_dtype   (i_dtype),
    .i_opcode  (i_opcode),
    .i_present (i_present),
    .i_partial (i_partial),
    .i_bytes   (i_bytes),
    .i_tag     (i_tag),
    .o_valid   (o_valid),
    .o_result  (o_result),
    .o_tag     (o_tag)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  int               cycle = 0;
  int               issued = 0;
  int               accepted = 0;
  int               received = 0;
  int               result_checks = 0;
  int               stall_cycles = 0;
  int               latency = -1;
  int               case_of     [MAX_IDS];
  int               accept_cycle[MAX_IDS];
  logic [TAG_W-1:0] tag_of      [MAX_IDS];
  bit               done        [MAX_IDS];
  int               outstanding [$];
  int               schedule    [$];
  int               next = -1;
  int               hold_start = 0;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  // ---------------------------------------------------------------------------
  // Mismatch report
  // ---------------------------------------------------------------------------
  function automatic void report_lane(input int index, input int lane, input logic [31:0] expected,
                                      input logic [31:0] seen);
    logic [31:0] control;
    string       partials;

    control  = cb_control[index];
    partials = "";
    for (int p = 0; p < 4; p++) begin
      if (control[16+p]) begin
        partials = {partials, $sformatf(" p%0d=%08h", p, wide_lane(cb_partial[index*4+p], lane))};
      end
    end
    $display("MISMATCH o_result case %0d %s %s mask %01h bytes %0d lane %0d:%s expected %08h seen %08h",
             index, dtype_name(control[7:0]), opcode_name(control[15:8]), control[19:16],
             control[31:24], lane, partials, expected, seen);
  endfunction

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  function automatic void check_output();
    int         id;
    int         index;
    int         lane;
    int         errors;
    logic [7:0] dtype;

    id = int'(o_tag[ID_W-1:0]);
    if (id >= accepted || done[id] || o_tag != tag_of[id]) begin
      fail($sformatf("unexpected o_tag %08h at cycle %0d", o_tag, cycle));
    end
    done[id] = 1'b1;
    received++;

    if (latency < 0) begin
      latency = cycle - accept_cycle[id];
    end else if (cycle - accept_cycle[id] != latency) begin
      fail($sformatf("latency %0d for tag %08h, earlier %0d", cycle - accept_cycle[id], o_tag, latency));
    end
    foreach (outstanding[i]) begin
      if (outstanding[i] == id) begin
        outstanding.delete(i);
        break;
      end
    end

    index  = case_of[id];
    dtype  = cb_control[index][7:0];
    errors = 0;

    result_checks++;
    if (o_result != cb_result[index]) begin
      lane = first_bad_lane(cb_result[index], o_result, dtype, 0);
      while (lane >= 0 && errors < REPORTED) begin
        report_lane(index, lane, element(cb_result[index], dtype, lane), element(o_result, dtype, lane));
        errors++;
        lane = first_bad_lane(cb_result[index], o_result, dtype, lane + 1);
      end
      fail($sformatf("combiner case %0d differs", index));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    i_valid   <= 1'b0;
    i_dtype   <= kin_pkg::kin_dtype_e'($urandom_range(5, 0));
    i_opcode  <= kin_pkg::kin_op_e'($urandom_range(2, 0));
    i_present <= 4'($urandom);
    i_bytes   <= 8'($urandom_range(128, 1));
    i_tag     <= $urandom;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < LANES; k++) begin
        i_partial[p][k] <= $urandom;
      end
    end
  endtask

  task automatic drive_case(input int index);
    logic [31:0]      control;
    logic [TAG_W-1:0] tag;

    control = cb_control[index];
    tag     = {16'($urandom), 16'(issued)};
    case_of[issued] = index;
    tag_of[issued]  = tag;
    issued++;

    i_valid   <= 1'b1;
    i_dtype   <= kin_pkg::kin_dtype_e'(control[2:0]);
    i_opcode  <= kin_pkg::kin_op_e'(control[9:8]);
    i_present <= control[19:16];
    i_bytes   <= control[31:24];
    i_tag     <= tag;
    for (int p = 0; p < 4; p++) begin
      i_partial[p] <= cb_partial[index*4+p];
    end
  endtask

  // A set stays on the inputs until o_ready takes it, then the next schedule
  // entry is driven: a case index, or -1 for an idle cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d, %0d of %0d results", cycle, received, accepted));
    end

    if (rst_n && o_valid) begin
      check_output();
    end
    if (outstanding.size() != 0 && cycle - accept_cycle[outstanding[0]] > MAX_WAIT) begin
      fail($sformatf("no result for case %0d within %0d cycles", case_of[outstanding[0]], MAX_WAIT));
    end
    if (rst_n && i_valid && !o_ready && cycle - hold_start > MAX_WAIT) begin
      fail($sformatf("o_ready low for %0d cycles", MAX_WAIT));
    end

    if (rst_n && i_valid && o_ready) begin
      accept_cycle[accepted] = cycle;
      outstanding.push_back(accepted);
      accepted++;
    end else if (rst_n && i_valid) begin
      stall_cycles++;
    end

    if (!rst_n) begin
      drive_idle();
    end else if (!i_valid || o_ready) begin
      hold_start = cycle;
      if (schedule.size() == 0) begin
        drive_idle();
      end else begin
        next = schedule.pop_front();
        if (next < 0) begin
          drive_idle();
        end else begin
          drive_case(next);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int order[];

    load_vectors(1'b0, 1'b1, 1'b0);
    if (cb_cases == 0) begin
      fail("no combiner cases loaded");
    end

    foreach (done[i]) done[i] = 1'b0;

    // Valid held high in file order, then shuffled with random gaps
    for (int i = 0; i < cb_cases; i++) begin
      schedule.push_back(i);
    end
    repeat (3) schedule.push_back(-1);
    order = new[cb_cases];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      if ($urandom_range(3, 0) == 0) begin
        repeat ($urandom_range(4, 1)) schedule.push_back(-1);
      end
      schedule.push_back(order[i]);
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (schedule.size() != 0 || accepted < issued || received < issued) begin
      @(posedge clk);
    end
    repeat (MAX_WAIT) @(posedge clk);

    if (result_checks == 0 || result_checks != issued || issued != 2 * cb_cases) begin
      fail($sformatf("%0d result checks, %0d accepted, %0d issued", result_checks, accepted, issued));
    end
    $display("combiner: %0d cases, %0d result beats checked, latency %0d, %0d cycles waiting on o_ready",
             cb_cases, result_checks, latency, stall_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
