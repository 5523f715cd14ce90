// =============================================================================
// kin_csr_errlog.sv : sixteen-entry error log, oldest first
// =============================================================================

module kin_csr_errlog
  import kin_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  kin_error_t [            1:0] i_error,
    input  logic                         i_pop,
    output kin_error_t [      DEPTH-1:0] o_entry,
    output logic       [$clog2(DEPTH):0] o_count,
    output logic                         o_overflow,
    output logic                         o_logged,
    output logic                         o_lost
);

  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  kin_error_t [  DEPTH-1:0] entry_r;
  kin_error_t [  DEPTH-1:0] entry_nxt;
  logic       [LEVEL_W-1:0] count_r;
  logic       [LEVEL_W-1:0] count_nxt;
  logic                     overflow_r;
  logic                     overflow_nxt;
  logic       [        1:0] want;
  logic       [        1:0] keep;
  logic       [LEVEL_W-1:0] base;

  // Only drops found by group lookup are logged
  function automatic logic loggable(input logic valid, input kin_drop_e reason);
    return valid && (reason >= DROP_UNKNOWN_GROUP) && (reason <= DROP_UNEXPECTED);
  endfunction

  // ---------------------------------------------------------------------------
  // Pop, then append in lane order
  // ---------------------------------------------------------------------------
  always_comb begin
    entry_nxt    = entry_r;
    count_nxt    = count_r;
    overflow_nxt = overflow_r;
    keep         = 2'b00;

    if (i_pop && (count_r != '0)) begin
      for (int index = 0; index < DEPTH - 1; index++) begin
        entry_nxt[index] = entry_r[index+1];
      end
      entry_nxt[DEPTH-1] = '0;
      count_nxt          = count_r - LEVEL_W'(1);
      overflow_nxt       = 1'b0;
    end

    base = count_nxt;
    for (int lane = 0; lane < 2; lane++) begin
      want[lane] = loggable(i_error[lane].valid, i_error[lane].reason);
      if (want[lane]) begin
        if (base < LEVEL_W'(DEPTH)) begin
          entry_nxt[base[LEVEL_W-2:0]] = i_error[lane];
          base                         = base + LEVEL_W'(1);
          keep[lane]                   = 1'b1;
        end else begin
          overflow_nxt = 1'b1;
        end
      end
    end
    count_nxt = base;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r    <= '0;
      count_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      entry_r    <= entry_nxt;
      count_r    <= count_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  assign o_entry    = entry_r;
  assign o_count    = count_r;
  assign o_overflow = overflow_r;
  assign o_logged   = |keep;
  assign o_lost     = |(want & ~keep);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= LEVEL_W'(DEPTH));
  a_full_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == LEVEL_W'(DEPTH)) && !i_pop |=> count_r == LEVEL_W'(DEPTH));
`endif

endmodule
