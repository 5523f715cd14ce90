// =============================================================================
// fakeram7_64x21.sv : behavioural model of the platform macro
// =============================================================================

module fakeram7_64x21 (
    output logic [20:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [20:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [20:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
