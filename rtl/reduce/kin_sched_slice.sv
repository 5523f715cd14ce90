// =============================================================================
// kin_sched_slice.sv : ready and sequence bits of 32 groups
// =============================================================================

module kin_sched_slice
  import kin_pkg::*;
#(
    parameter int GROUPS  = 32,
    parameter int SLICE_W = GROUP_W - $clog2(GROUPS),
    parameter int LOCAL_W = $clog2(GROUPS),
    parameter int SPAN    = GROUPS * ENTRIES_PER_GROUP
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic [          SLICE_W-1:0]              i_slice,
    input  logic [                  1:0]              i_set_valid,
    input  logic [                  1:0][ENTRY_W-1:0] i_set_entry,
    input  logic [                  1:0]              i_clear_valid,
    input  logic [                  1:0][ENTRY_W-1:0] i_clear_entry,
    input  logic [                  1:0]              i_upper_valid,
    input  logic [                  1:0][ENTRY_W-1:0] i_upper_entry,
    input  logic [                  1:0]              i_upper_bit,
    input  logic [          LOCAL_W-1:0]              i_read_group,
    output logic [ENTRIES_PER_GROUP-1:0]              o_read_ready,
    output logic [ENTRIES_PER_GROUP-1:0]              o_read_upper,
    output logic [           GROUPS-1:0]              o_group_ready,
    output logic                                      o_any_r,
    output logic [             SPAN-1:0]              o_ready
);

  localparam int SUB_W = $clog2(ENTRIES_PER_GROUP);
  localparam int OFFSET_W = LOCAL_W + SUB_W;

  // ---------------------------------------------------------------------------
  // Port decode
  // ---------------------------------------------------------------------------
  // The slice index is a port, so every slice is the same module
  logic [1:0][SPAN-1:0] set_hit;
  logic [1:0][SPAN-1:0] clear_hit;
  logic [1:0][SPAN-1:0] upper_hit;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      set_hit[port]   = '0;
      clear_hit[port] = '0;
      upper_hit[port] = '0;
      if (i_set_valid[port] && i_set_entry[port][ENTRY_W-1-:SLICE_W] == i_slice) begin
        set_hit[port][i_set_entry[port][OFFSET_W-1:0]] = 1'b1;
      end
      if (i_clear_valid[port] && i_clear_entry[port][ENTRY_W-1-:SLICE_W] == i_slice) begin
        clear_hit[port][i_clear_entry[port][OFFSET_W-1:0]] = 1'b1;
      end
      if (i_upper_valid[port] && i_upper_entry[port][ENTRY_W-1-:SLICE_W] == i_slice) begin
        upper_hit[port][i_upper_entry[port][OFFSET_W-1:0]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ready bits, clears win over sets
  // ---------------------------------------------------------------------------
  logic [SPAN-1:0] ready_r;
  logic [SPAN-1:0] upper_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      ready_r <= (ready_r | set_hit[0] | set_hit[1]) & ~(clear_hit[0] | clear_hit[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int offset = 0; offset < SPAN; offset++) begin
      if (upper_hit[1][offset]) begin
        upper_r[offset] <= i_upper_bit[1];
      end else if (upper_hit[0][offset]) begin
        upper_r[offset] <= i_upper_bit[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Group summaries and the granted group's bits
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      o_group_ready[group] = |ready_r[group*ENTRIES_PER_GROUP+:ENTRIES_PER_GROUP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_any_r <= 1'b0;
    end else begin
      o_any_r <= |ready_r;
    end
  end

  assign o_read_ready = ready_r[i_read_group*ENTRIES_PER_GROUP+:ENTRIES_PER_GROUP];
  assign o_read_upper = upper_r[i_read_group*ENTRIES_PER_GROUP+:ENTRIES_PER_GROUP];
  assign o_ready      = ready_r;

endmodule
