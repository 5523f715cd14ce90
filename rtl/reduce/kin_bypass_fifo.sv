// =============================================================================
// kin_bypass_fifo.sv : show-ahead FIFO that passes through when empty
// =============================================================================

module kin_bypass_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  logic             store_valid;
  logic             store_ready;
  logic             held_valid;
  logic [WIDTH-1:0] held_data;
  logic             through;

  // An input that meets an empty queue and a ready reader skips the queue
  assign through     = !held_valid && i_ready;
  assign store_valid = i_valid && !through;

  kin_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(store_valid),
      .o_ready(store_ready),
      .i_data (i_data),
      .o_valid(held_valid),
      .i_ready(i_ready),
      .o_data (held_data),
      .o_count(o_count)
  );

  assign o_ready = store_ready;
  assign o_valid = held_valid || i_valid;
  assign o_data  = held_valid ? held_data : i_data;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready || through);
`endif

endmodule
