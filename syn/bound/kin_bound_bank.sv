// =============================================================================
// kin_bound_bank.sv : one bank with its crossbar block
// =============================================================================

module kin_bound_bank
  import kin_pkg::*;
#(
    parameter int BANK = 0
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // port-VC streams, priority register and grants
    input  logic            [NUM_PORTS*NUM_VCS-1:0] i_valid,
    input  kin_wbeat_t      [NUM_PORTS*NUM_VCS-1:0] i_beat,
    input  logic            [NUM_PORTS*NUM_VCS-1:0] i_upper,
    output logic            [NUM_PORTS*NUM_VCS-1:0] o_grant,
    output logic            [NUM_PORTS*NUM_VCS-1:0] o_land_grant,
    // bank
    output logic                                    o_landed_valid,
    input  logic                                    i_landed_ready,
    output kin_landed_t                             o_landed,
    input  logic                                    i_row_req_valid,
    output logic                                    o_row_req_ready,
    input  kin_row_req_t                            i_row_req,
    output logic                                    o_row_valid,
    input  logic                                    i_row_ready,
    output kin_row_beat_t                           o_row_beat,
    input  logic                                    i_rwrite_valid,
    output logic                                    o_rwrite_ready,
    input  kin_rwrite_t                             i_rwrite,
    input  logic            [                  1:0] i_rread_valid,
    output logic            [                  1:0] o_rread_ready,
    input  kin_rread_req_t  [                  1:0] i_rread_req,
    output logic            [                  1:0] o_rbeat_valid,
    input  logic            [                  1:0] i_rbeat_ready,
    output kin_rread_beat_t [                  1:0] o_rbeat,
    output logic            [                  1:0] o_rbeat_soon,
    input  logic                                    i_free_valid,
    output logic                                    o_free_ready,
    input  kin_free_req_t                           i_free_req,
    output logic                                    o_free_done_valid,
    output logic            [          ENTRY_W-1:0] o_free_done_entry,
    output kin_credit_t                             o_credit,
    output logic            [        ACCOUNT_W-1:0] o_free_count
);

  logic       [1:0] bank_valid;
  kin_wbeat_t [1:0] bank_beat;
  logic       [1:0] bank_pop;
  logic             land_valid;
  kin_wbeat_t       land_beat;
  logic             land_pop;

  kin_xbar_bank #(
      .BANK(BANK)
  ) u_xbar_bank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_beat      (i_beat),
      .i_upper     (i_upper),
      .o_grant     (o_grant),
      .o_land_grant(o_land_grant),
      .o_bank_valid(bank_valid),
      .o_bank_beat (bank_beat),
      .i_bank_pop  (bank_pop),
      .o_land_valid(land_valid),
      .o_land_beat (land_beat),
      .i_land_pop  (land_pop)
  );

  kin_bank u_bank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (bank_valid),
      .i_wr_beat        (bank_beat),
      .o_wr_pop         (bank_pop),
      .i_land_valid     (land_valid),
      .i_land_beat      (land_beat),
      .o_land_pop       (land_pop),
      .o_landed_valid   (o_landed_valid),
      .i_landed_ready   (i_landed_ready),
      .o_landed         (o_landed),
      .i_row_req_valid  (i_row_req_valid),
      .o_row_req_ready  (o_row_req_ready),
      .i_row_req        (i_row_req),
      .o_row_valid      (o_row_valid),
      .i_row_ready      (i_row_ready),
      .o_row_beat       (o_row_beat),
      .i_rwrite_valid   (i_rwrite_valid),
      .o_rwrite_ready   (o_rwrite_ready),
      .i_rwrite         (i_rwrite),
      .i_rread_valid    (i_rread_valid),
      .o_rread_ready    (o_rread_ready),
      .i_rread_req      (i_rread_req),
      .o_rbeat_valid    (o_rbeat_valid),
      .i_rbeat_ready    (i_rbeat_ready),
      .o_rbeat          (o_rbeat),
      .o_rbeat_soon     (o_rbeat_soon),
      .i_free_valid     (i_free_valid),
      .o_free_ready     (o_free_ready),
      .i_free_req       (i_free_req),
      .o_free_done_valid(o_free_done_valid),
      .o_free_done_entry(o_free_done_entry),
      .o_credit         (o_credit),
      .o_free_count     (o_free_count)
  );

endmodule
