// =============================================================================
// kin_lane_op_int.sv : INT32-only lane operator for the control coverage build
// =============================================================================

// Same name, parameters, ports and latency as the RTL operator, so that the
// datapath and combiner around it are the real ones. Only INT32 passes are
// modelled, and any other pass stops the run.
module kin_lane_op #(
    parameter kin_reduce_pkg::kin_formats_t       FORMATS = kin_reduce_pkg::FORMATS_ALL,
    parameter bit                                 WIDENED = 1'b0,
    parameter logic                         [2:0] CUTS    = kin_reduce_pkg::LANE_CUTS
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  kin_pkg::kin_op_e        i_opcode,
    input  logic                    i_int,
    input  logic                    i_a_present,
    input  logic                    i_b_present,
    input  logic             [31:0] i_a,
    input  logic             [31:0] i_b,
    output logic                    o_valid,
    output logic                    o_present,
    output logic             [31:0] o_y
);

  import kin_pkg::*;

  localparam int LATENCY = 1 + $countones(CUTS);

  // ---------------------------------------------------------------------------
  // Operator
  // ---------------------------------------------------------------------------
  logic [31:0] y_nxt;

  always_comb begin
    if (!i_a_present && !i_b_present) begin
      y_nxt = '0;
    end else if (!i_b_present) begin
      y_nxt = i_a;
    end else if (!i_a_present) begin
      y_nxt = i_b;
    end else begin
      case (i_opcode)
        OP_MIN:  y_nxt = ($signed(i_a) < $signed(i_b)) ? i_a : i_b;
        OP_MAX:  y_nxt = ($signed(i_a) > $signed(i_b)) ? i_a : i_b;
        default: y_nxt = i_a + i_b;
      endcase
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && i_valid && !i_int) begin
      $display("TEST FAILED: INT32 lane operator stand-in given a pass of another type");
      $fatal(1, "INT32 lane operator stand-in given a pass of another type");
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  logic [LATENCY-1:0][31:0] y_r;
  logic [LATENCY-1:0]       valid_r;
  logic [LATENCY-1:0]       present_r;

  always_ff @(posedge i_clk) begin
    y_r[0] <= y_nxt;
    for (int stage = 1; stage < LATENCY; stage++) begin
      y_r[stage] <= y_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      present_r <= '0;
    end else begin
      valid_r[0]   <= i_valid;
      present_r[0] <= i_a_present | i_b_present;
      for (int stage = 1; stage < LATENCY; stage++) begin
        valid_r[stage]   <= valid_r[stage-1];
        present_r[stage] <= present_r[stage-1];
      end
    end
  end

  assign o_y       = y_r[LATENCY-1];
  assign o_valid   = valid_r[LATENCY-1];
  assign o_present = present_r[LATENCY-1];

endmodule
