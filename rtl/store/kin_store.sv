// =============================================================================
// kin_store.sv : write crossbar and the eight banks
// =============================================================================

module kin_store
  import kin_pkg::*;
#(
    parameter int STAGE_PUSHES  = 3,
    parameter int STAGE_COLUMNS = 4,
    parameter int STAGE_DEPTH   = 32
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    // payload from the ports
    input  logic            [NUM_PORTS-1:0][  NUM_VCS-1:0]                 i_wr_valid,
    output logic            [NUM_PORTS-1:0][  NUM_VCS-1:0]                 o_wr_ready,
    input  kin_wbeat_t      [NUM_PORTS-1:0][  NUM_VCS-1:0]                 i_wr_beat,
    output logic            [NUM_PORTS-1:0][  NUM_VCS-1:0]                 o_landed_valid,
    output logic            [NUM_PORTS-1:0][  NUM_VCS-1:0][LAND_TAG_W-1:0] o_landed_tag,
    // reduction row reads, per bank
    input  logic            [NUM_BANKS-1:0]                                i_row_req_valid,
    output logic            [NUM_BANKS-1:0]                                o_row_req_ready,
    input  kin_row_req_t    [NUM_BANKS-1:0]                                i_row_req,
    output logic            [NUM_BANKS-1:0]                                o_row_valid,
    input  logic            [NUM_BANKS-1:0]                                i_row_ready,
    output kin_row_beat_t   [NUM_BANKS-1:0]                                o_row_beat,
    // in-place result writes, per bank
    input  logic            [NUM_BANKS-1:0]                                i_rwrite_valid,
    output logic            [NUM_BANKS-1:0]                                o_rwrite_ready,
    input  kin_rwrite_t     [NUM_BANKS-1:0]                                i_rwrite,
    // result reads for the replicator, per bank and lane
    input  logic            [NUM_BANKS-1:0][          1:0]                 i_rread_valid,
    output logic            [NUM_BANKS-1:0][          1:0]                 o_rread_ready,
    input  kin_rread_req_t  [NUM_BANKS-1:0][          1:0]                 i_rread_req,
    output logic            [NUM_BANKS-1:0][          1:0]                 o_rbeat_valid,
    input  logic            [NUM_BANKS-1:0][          1:0]                 i_rbeat_ready,
    output kin_rread_beat_t [NUM_BANKS-1:0][          1:0]                 o_rbeat,
    output logic            [NUM_BANKS-1:0][          1:0]                 o_rbeat_soon,
    // free walker
    input  logic            [NUM_BANKS-1:0]                                i_free_valid,
    output logic            [NUM_BANKS-1:0]                                o_free_ready,
    input  kin_free_req_t   [NUM_BANKS-1:0]                                i_free_req,
    output logic            [NUM_BANKS-1:0]                                o_free_done_valid,
    output logic            [NUM_BANKS-1:0][  ENTRY_W-1:0]                 o_free_done_entry,
    // slots returned to accounts, and free slots per bank
    output kin_credit_t     [NUM_BANKS-1:0]                                o_credit,
    output logic            [NUM_BANKS-1:0][ACCOUNT_W-1:0]                 o_free_count
);

  logic        [NUM_BANKS-1:0][1:0] bank_valid;
  kin_wbeat_t  [NUM_BANKS-1:0][1:0] bank_beat;
  logic        [NUM_BANKS-1:0][1:0] bank_pop;
  logic        [NUM_BANKS-1:0]      land_valid;
  kin_wbeat_t  [NUM_BANKS-1:0]      land_beat;
  logic        [NUM_BANKS-1:0]      land_pop;
  logic        [NUM_BANKS-1:0]      landed_valid;
  logic        [NUM_BANKS-1:0]      landed_ready;
  kin_landed_t [NUM_BANKS-1:0]      landed;

  kin_xbar #(
      .PUSHES   (STAGE_PUSHES),
      .COLUMNS  (STAGE_COLUMNS),
      .COL_DEPTH(STAGE_DEPTH)
  ) u_xbar (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr_beat     (i_wr_beat),
      .o_landed_valid(o_landed_valid),
      .o_landed_tag  (o_landed_tag),
      .o_bank_valid  (bank_valid),
      .o_bank_beat   (bank_beat),
      .i_bank_pop    (bank_pop),
      .o_land_valid  (land_valid),
      .o_land_beat   (land_beat),
      .i_land_pop    (land_pop),
      .i_landed_valid(landed_valid),
      .o_landed_ready(landed_ready),
      .i_landed      (landed)
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    kin_bank u_bank (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_wr_valid       (bank_valid[bank]),
        .i_wr_beat        (bank_beat[bank]),
        .o_wr_pop         (bank_pop[bank]),
        .i_land_valid     (land_valid[bank]),
        .i_land_beat      (land_beat[bank]),
        .o_land_pop       (land_pop[bank]),
        .o_landed_valid   (landed_valid[bank]),
        .i_landed_ready   (landed_ready[bank]),
        .o_landed         (landed[bank]),
        .i_row_req_valid  (i_row_req_valid[bank]),
        .o_row_req_ready  (o_row_req_ready[bank]),
        .i_row_req        (i_row_req[bank]),
        .o_row_valid      (o_row_valid[bank]),
        .i_row_ready      (i_row_ready[bank]),
        .o_row_beat       (o_row_beat[bank]),
        .i_rwrite_valid   (i_rwrite_valid[bank]),
        .o_rwrite_ready   (o_rwrite_ready[bank]),
        .i_rwrite         (i_rwrite[bank]),
        .i_rread_valid    (i_rread_valid[bank]),
        .o_rread_ready    (o_rread_ready[bank]),
        .i_rread_req      (i_rread_req[bank]),
        .o_rbeat_valid    (o_rbeat_valid[bank]),
        .i_rbeat_ready    (i_rbeat_ready[bank]),
        .o_rbeat          (o_rbeat[bank]),
        .o_rbeat_soon     (o_rbeat_soon[bank]),
        .i_free_valid     (i_free_valid[bank]),
        .o_free_ready     (o_free_ready[bank]),
        .i_free_req       (i_free_req[bank]),
        .o_free_done_valid(o_free_done_valid[bank]),
        .o_free_done_entry(o_free_done_entry[bank]),
        .o_credit         (o_credit[bank]),
        .o_free_count     (o_free_count[bank])
    );
  end

endmodule
