// =============================================================================
// kin_xbar_select.sv : one-hot selection of a stream's beat
// =============================================================================

module kin_xbar_select
  import kin_pkg::*;
(
    input  logic       [NUM_PORTS*NUM_VCS-1:0] i_select,
    input  kin_wbeat_t [NUM_PORTS*NUM_VCS-1:0] i_beat,
    output kin_wbeat_t                         o_beat
);

  // AND-OR, so an empty selection gives zero
  always_comb begin
    o_beat = '0;
    for (int stream = 0; stream < NUM_PORTS * NUM_VCS; stream++) begin
      o_beat |= i_select[stream] ? i_beat[stream] : '0;
    end
  end

endmodule
