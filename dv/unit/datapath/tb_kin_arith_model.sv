// =============================================================================
// tb_kin_arith_model.sv : C arithmetic model against generated vectors
// =============================================================================

module tb_kin_arith_model;

  `include "tb_datapath_vectors.svh"
  `include "kin_model_arith.svh"

  localparam int WATCHDOG = 20_000;
  localparam int REPORTED = 4;

  logic clk = 1'b0;
  int   cycle = 0;
  int   tree_checks = 0;
  int   lane_checks = 0;
  int   reduce_checks = 0;
  int   combine_checks = 0;
  int   group_checks = 0;

  always #1 clk = ~clk;

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  function automatic void compare_beats(input string what, input int index, input logic [31:0] control,
                                        input logic [BEAT_W-1:0] expected, input logic [BEAT_W-1:0] seen);
    int lane;
    int shown;

    if (seen == expected) begin
      return;
    end
    shown = 0;
    lane  = first_bad_lane(expected, seen, control[7:0], 0);
    while (lane >= 0 && shown < REPORTED) begin
      $display("MISMATCH %s case %0d %s %s bytes %0d lane %0d: python %08h C %08h", what, index,
               dtype_name(control[7:0]), opcode_name(control[15:8]), control[31:24], lane,
               element(expected, control[7:0], lane), element(seen, control[7:0], lane));
      shown++;
      lane = first_bad_lane(expected, seen, control[7:0], lane + 1);
    end
    fail($sformatf("%s case %0d: C model and Python vectors differ", what, index));
  endfunction

  // ---------------------------------------------------------------------------
  // Datapath vectors: tree lanes and packed result
  // ---------------------------------------------------------------------------
  task automatic check_datapath(input int index);
    logic [31:0]                       control;
    logic [7:0][BEAT_W-1:0]            operands;
    logic [GROUP_MAX-1:0][BEAT_W-1:0]  group_operands;
    logic [LANES-1:0][31:0]            wide;
    logic [LANES-1:0]                  wide_present;
    logic [BEAT_W-1:0]                 result;
    logic [31:0]                       expected;

    control = dp_control[index];
    for (int c = 0; c < GROUP_MAX; c++) begin
      group_operands[c] = (c < 8) ? dp_operand[index*8+c] : '0;
    end
    for (int c = 0; c < 8; c++) begin
      operands[c] = dp_operand[index*8+c];
    end

    kin_arith_tree(kin_pkg::kin_dtype_e'(control[2:0]), kin_pkg::kin_op_e'(control[9:8]), control[23:16],
                   operands, wide, wide_present);
    tree_checks++;
    for (int k = 0; k < lanes_of(control[7:0]); k++) begin
      lane_checks++;
      expected = wide_lane(dp_wide[index], k);
      if (wide_present[k] != dp_wide_present[index][k]
          || (wide_present[k] && !wide_lane_matches(control[7:0], control[23:16], expected, wide[k]))) begin
        $display("MISMATCH tree case %0d %s %s mask %02h lane %0d: python %0b/%08h C %0b/%08h", index,
                 dtype_name(control[7:0]), opcode_name(control[15:8]), control[23:16], k,
                 dp_wide_present[index][k], expected, wide_present[k], wide[k]);
        fail($sformatf("tree case %0d: C model and Python vectors differ", index));
      end
    end

    result = kin_arith_reduce(kin_pkg::kin_dtype_e'(control[2:0]), kin_pkg::kin_op_e'(control[9:8]),
                              {24'h0, control[23:16]}, group_operands, int'(control[31:24]));
    reduce_checks++;
    compare_beats("datapath", index, control, dp_result[index], result);
  endtask

  // ---------------------------------------------------------------------------
  // Combiner and group vectors
  // ---------------------------------------------------------------------------
  task automatic check_combiner(input int index);
    logic [31:0]                  control;
    logic [3:0][LANES-1:0][31:0]  partials;
    logic [BEAT_W-1:0]            result;

    control = cb_control[index];
    for (int p = 0; p < 4; p++) begin
      partials[p] = cb_partial[index*4+p];
    end
    result = kin_arith_combine(kin_pkg::kin_dtype_e'(control[2:0]), kin_pkg::kin_op_e'(control[9:8]),
                               control[19:16], partials, int'(control[31:24]));
    combine_checks++;
    compare_beats("combiner", index, control, cb_result[index], result);
  endtask

  task automatic check_group(input int index);
    logic [31:0]                       control;
    logic [GROUP_MAX-1:0][BEAT_W-1:0]  operands;
    logic [BEAT_W-1:0]                 result;

    control = gr_control[index];
    for (int c = 0; c < GROUP_MAX; c++) begin
      operands[c] = gr_operand[index*GROUP_MAX+c];
    end
    result = kin_arith_reduce(kin_pkg::kin_dtype_e'(control[2:0]), kin_pkg::kin_op_e'(control[9:8]),
                              gr_present[index], operands, int'(control[31:24]));
    group_checks++;
    compare_beats("group", index, control, gr_result[index], result);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    load_vectors(1'b1, 1'b1, 1'b1);
    if (dp_cases == 0 || cb_cases == 0 || gr_cases == 0) begin
      fail($sformatf("case counts %0d %0d %0d", dp_cases, cb_cases, gr_cases));
    end

    for (int i = 0; i < dp_cases; i++) begin
      @(posedge clk);
      check_datapath(i);
    end
    for (int i = 0; i < cb_cases; i++) begin
      @(posedge clk);
      check_combiner(i);
    end
    for (int i = 0; i < gr_cases; i++) begin
      @(posedge clk);
      check_group(i);
    end

    if (tree_checks != dp_cases || reduce_checks != dp_cases || combine_checks != cb_cases
        || group_checks != gr_cases || lane_checks == 0) begin
      fail("check counts do not match the case counts");
    end
    $display("arith model: %0d tree (%0d lanes), %0d reduce, %0d combine, %0d group cases agree",
             tree_checks, lane_checks, reduce_checks, combine_checks, group_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
