// =============================================================================
// kin_bank.sv : one operand-store bank
// =============================================================================

module kin_bank
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // staged payload beats, lane 0 older
    input  logic            [          1:0] i_wr_valid,
    input  kin_wbeat_t      [          1:0] i_wr_beat,
    output logic            [          1:0] o_wr_pop,
    // staged beats of a parent's result
    input  logic                            i_land_valid,
    input  kin_wbeat_t                      i_land_beat,
    output logic                            o_land_pop,
    output logic                            o_landed_valid,
    input  logic                            i_landed_ready,
    output kin_landed_t                     o_landed,
    // reduction row reads
    input  logic                            i_row_req_valid,
    output logic                            o_row_req_ready,
    input  kin_row_req_t                    i_row_req,
    output logic                            o_row_valid,
    input  logic                            i_row_ready,
    output kin_row_beat_t                   o_row_beat,
    // in-place result writes
    input  logic                            i_rwrite_valid,
    output logic                            o_rwrite_ready,
    input  kin_rwrite_t                     i_rwrite,
    // result reads
    input  logic            [          1:0] i_rread_valid,
    output logic            [          1:0] o_rread_ready,
    input  kin_rread_req_t  [          1:0] i_rread_req,
    output logic            [          1:0] o_rbeat_valid,
    input  logic            [          1:0] i_rbeat_ready,
    output kin_rread_beat_t [          1:0] o_rbeat,
    output logic            [          1:0] o_rbeat_soon,
    // free walker
    input  logic                            i_free_valid,
    output logic                            o_free_ready,
    input  kin_free_req_t                   i_free_req,
    output logic                            o_free_done_valid,
    output logic            [  ENTRY_W-1:0] o_free_done_entry,
    // returned slots and free slots
    output kin_credit_t                     o_credit,
    output logic            [ACCOUNT_W-1:0] o_free_count
);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic             [    QUARTERS-1:0]                q_data_en;
  logic             [    QUARTERS-1:0]                q_data_we;
  logic             [    QUARTERS-1:0]                q_link_en;
  logic             [    QUARTERS-1:0]                q_link_we;
  logic             [    QUARTERS-1:0][  INDEX_W-1:0] q_addr;
  logic             [    QUARTERS-1:0][   BEAT_W-1:0] q_wdata;
  logic             [    QUARTERS-1:0][   LINK_W-1:0] q_wlink;
  logic             [    QUARTERS-1:0][   BEAT_W-1:0] q_rdata;
  logic             [    QUARTERS-1:0][   LINK_W-1:0] q_rlink;

  logic             [             1:0]                alloc_want;
  logic             [             1:0][QUARTER_W-1:0] alloc_pref;
  logic             [             1:0]                alloc_got;
  logic             [             1:0][   SLOT_W-1:0] alloc_slot;
  logic             [             1:0]                alloc_take;
  kin_take_t                                          take_when;
  logic             [       FREES-1:0]                free_valid;
  logic             [       FREES-1:0][   SLOT_W-1:0] free_slot;

  logic             [             1:0]                lane_request;
  logic             [             1:0][   SLOT_W-1:0] lane_slot;
  logic             [             1:0]                lane_grant;
  logic             [             1:0]                lane_go;
  logic             [             1:0]                lane_stall;
  logic             [             1:0]                lane_write;
  logic             [             1:0][   SLOT_W-1:0] lane_write_slot;
  logic             [             1:0][   BEAT_W-1:0] lane_write_data;
  logic             [             1:0][   LINK_W-1:0] lane_write_link;
  logic             [             1:0][QUARTER_W-1:0] write_quarter;
  logic             [    QUARTERS-1:0]                stalled;

  logic             [       HREQS-1:0]                hreq_valid;
  kin_head_req_t    [       HREQS-1:0]                hreq;
  logic             [       HREQS-1:0]                hreq_grant;
  logic             [       HREQS-1:0]                hreq_clear;
  logic             [       HREQS-1:0]                hrsp_valid;
  kin_head_t                                          hrsp_word;
  logic             [       DREQS-1:0]                dreq_valid;
  logic             [       DREQS-1:0][   SLOT_W-1:0] dreq_slot;
  logic             [       DREQS-1:0]                dreq_grant;
  logic             [       DREQS-1:0]                drsp_valid;
  kin_desc_t                                          drsp;
  logic                                               dwrite_valid;
  logic             [      SLOT_W-1:0]                dwrite_slot;
  kin_desc_t                                          dwrite;

  logic                                               commit_valid;
  logic                                               commit_ready;
  kin_commit_t                                        commit;
  logic                                               write_commit_valid;
  logic                                               write_commit_ready;
  kin_commit_t                                        write_commit;
  logic                                               land_commit_valid;
  logic                                               land_commit_ready;
  kin_commit_t                                        land_commit;
  logic                                               land_write;
  logic             [     INDEX_W-1:0]                land_index;
  logic             [      BEAT_W-1:0]                land_data;
  logic                                               land_held_r;
  kin_commit_t                                        land_held_commit_r;
  logic                                               landed_push;
  logic                                               landed_room;
  kin_landed_t                                        landed_item;

  logic             [     CREDITS-1:0]                credit_valid;
  logic             [     CREDITS-1:0]                credit_ready;
  kin_credit_item_t [     CREDITS-1:0]                credit_item;

  logic             [     READERS-1:0]                plan_valid;
  logic             [     READERS-1:0][QUARTER_W-1:0] plan_quarter;
  logic             [     READERS-1:0]                plan_grant;
  logic             [     READERS-1:0]                reader_reserved;
  logic             [     READERS-1:0][QUARTER_W-1:0] reader_quarter;
  logic             [     READERS-1:0]                reader_read;
  logic             [     READERS-1:0][  INDEX_W-1:0] reader_index;
  logic             [     READERS-1:0]                reader_begun;
  logic             [     READERS-1:0]                reader_in_hand;
  logic                                               lane_priority_r;

  logic                                               row_can_load;
  logic                                               row_load;
  logic             [    CHAINS_W-1:0]                row_count;
  logic             [     BEATS_W-1:0]                row_beats;
  logic             [     ENTRY_W-1:0]                row_entry;
  logic             [  CHAINS_MAX-1:0][   SLOT_W-1:0] row_head;
  logic             [  CHAINS_MAX-1:0]                row_free;
  logic             [  CHAINS_MAX-1:0][          1:0] row_rows;
  logic                                               row_freed;
  logic                                               row_done;
  logic                                               row_hold;

  logic                                               walker_plan_valid;
  logic             [   QUARTER_W-1:0]                walker_plan_quarter;
  logic                                               walker_plan_grant;
  logic                                               walker_reserved;
  logic             [   QUARTER_W-1:0]                walker_reserved_quarter;
  logic                                               walker_read;
  logic             [     INDEX_W-1:0]                walker_index;
  logic             [     ENTRY_W-1:0]                walker_entry;
  logic                                               walker_hold;

  logic                                               rbuf_plan_valid;
  logic             [   QUARTER_W-1:0]                rbuf_plan_quarter;
  logic                                               rbuf_plan_grant;

  kin_rwrite_t      [             1:0]                rbuf_r;
  logic                                               rbuf_head_r;
  logic             [             1:0]                rbuf_count_r;
  logic                                               rbuf_reserved_r;
  logic             [   QUARTER_W-1:0]                rbuf_reserved_quarter_r;
  kin_rwrite_t                                        rbuf_head;
  kin_rwrite_t                                        rbuf_next;
  logic                                               rbuf_push;
  logic                                               rbuf_pop;
  logic             [   QUARTER_W-1:0]                rwrite_quarter;
  logic                                               rwrite_take;
  logic                                               rwrite_direct;
  logic                                               record_free;
  logic                                               result_write;
  kin_rwrite_t                                        result_beat;

  logic             [OPEN_RESULTS-1:0]                write_active_r;
  logic             [OPEN_RESULTS-1:0][  ENTRY_W-1:0] write_entry_r;
  logic             [OPEN_RESULTS-1:0][  BEATS_W-1:0] write_count_r;
  logic             [OPEN_RESULTS-1:0][    RUN_W-1:0] write_run_r;
  logic             [OPEN_RESULTS-1:0]                write_paced;
  logic             [OPEN_RESULTS-1:0][  BEATS_W-1:0] write_soon;

  // ---------------------------------------------------------------------------
  // Quarters
  // ---------------------------------------------------------------------------
  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    kin_bank_quarter u_quarter (
        .i_clk    (i_clk),
        .i_data_en(q_data_en[q]),
        .i_data_we(q_data_we[q]),
        .i_link_en(q_link_en[q]),
        .i_link_we(q_link_we[q]),
        .i_addr   (q_addr[q]),
        .i_wdata  (q_wdata[q]),
        .i_wlink  (q_wlink[q]),
        .o_rdata  (q_rdata[q]),
        .o_rlink  (q_rlink[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Reservations for the next cycle
  // ---------------------------------------------------------------------------
  assign write_quarter[0] = quarter_of(lane_write_slot[0]);
  assign write_quarter[1] = quarter_of(lane_write_slot[1]);

  always_comb begin
    stalled = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_stall[lane]) begin
        stalled[write_quarter[lane]] = 1'b1;
      end
    end
  end

  // A held payload write on its fourth cycle of waiting takes its quarter
  // ahead of every reservation, so it waits at most four cycles. The
  // requesters above it step through the quarters and rarely meet it that
  // often, but a lane's next packet or the buffer's next beat may begin at
  // any quarter, and without this no bound would hold.
  logic [         1:0][1:0] stall_wait_r;
  logic [QUARTERS-1:0]      urgent;
  logic [QUARTERS-1:0]      before_stalled;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!i_rst_n || !lane_stall[lane]) begin
        stall_wait_r[lane] <= '0;
      end else if (stall_wait_r[lane] != 2'd3) begin
        stall_wait_r[lane] <= stall_wait_r[lane] + 2'd1;
      end
    end
  end

  always_comb begin
    urgent = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_stall[lane] && stall_wait_r[lane] == 2'd3) begin
        urgent[write_quarter[lane]] = 1'b1;
      end
    end
  end

  // Quarters just before a held write's quarter
  assign before_stalled = {stalled[0], stalled[QUARTERS-1:1]};

  // A result lane whose packet has begun takes its quarter first, because a beat
  // it misses is an idle cycle on the ports. Two begun lanes that read every
  // cycle run in different quarters, since the second began in a quarter the
  // first had left. A begun lane that resumes after its output FIFO was full
  // goes after the other begun lane, even one that did not read in this cycle,
  // and after a buffered result write, because it has beats in hand. The
  // buffered write comes next, so that a read running behind it keeps its lead,
  // then a payload write held back by a reservation, the row reader, the result
  // lanes before beat 0, the landing and the walker. Two begun lanes otherwise
  // swap priority every cycle. Two lanes before beat 0 always do, so that a
  // lane streaming one-beat results cannot hold off the other's beat 0. A lane
  // before beat 0 also keeps out of the quarter just before a held write's, so
  // that its beat 1 does not meet it.
  // Each requester is refused when one above it wants the same quarter. A
  // requester above that is refused still keeps the quarter from those below,
  // so the wants stand in for the grants and no grant waits on another.
  logic                              lane0_first;
  logic [         1:0]               resume;
  logic [ READERS-1:0][QUARTERS-1:0] want;
  logic [QUARTERS-1:0]               want_rbuf;
  logic [QUARTERS-1:0]               begun_want;
  logic [QUARTERS-1:0]               reading_want;
  logic [QUARTERS-1:0]               early_want;
  logic [QUARTERS-1:0]               above_rbuf;
  logic [QUARTERS-1:0]               above_row;
  logic [QUARTERS-1:0]               above_lanes;
  logic [QUARTERS-1:0]               above_land;
  logic [QUARTERS-1:0]               above_walker;
  logic [         1:0][QUARTERS-1:0] above_lane;

  assign lane0_first = (reader_reserved[READER_RES0] != reader_reserved[READER_RES1]) ?
      reader_reserved[READER_RES0] : (resume[0] != resume[1]) ? resume[1] : !lane_priority_r;

  for (genvar lane = 0; lane < 2; lane++) begin : g_resume
    assign resume[lane] = reader_begun[READER_RES0+lane] && !reader_reserved[READER_RES0+lane] &&
        reader_in_hand[READER_RES0+lane];
  end

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      want[reader] = '0;
      if (plan_valid[reader]) begin
        want[reader][plan_quarter[reader]] = 1'b1;
      end
    end
    want_rbuf = '0;
    if (rbuf_plan_valid) begin
      want_rbuf[rbuf_plan_quarter] = 1'b1;
    end
  end

  always_comb begin
    logic [QUARTERS-1:0] begun0;
    logic [QUARTERS-1:0] begun1;
    logic [QUARTERS-1:0] early0;
    logic [QUARTERS-1:0] early1;
    begun0       = reader_begun[READER_RES0] ? want[READER_RES0] : '0;
    begun1       = reader_begun[READER_RES1] ? want[READER_RES1] : '0;
    early0       = reader_begun[READER_RES0] ? '0 : want[READER_RES0];
    early1       = reader_begun[READER_RES1] ? '0 : want[READER_RES1];
    begun_want   = begun0 | begun1;
    reading_want = (resume[0] ? '0 : begun0) | (resume[1] ? '0 : begun1);
    early_want   = early0 | early1;
    above_rbuf   = reading_want | urgent;
    above_row    = begun_want | want_rbuf | stalled;
    above_lanes  = above_row | want[READER_ROW] | before_stalled;
    above_land   = above_row | want[READER_ROW] | early_want;
    above_walker = above_land | want[READER_LAND];

    // Begun lanes, then the lanes before beat 0 below the row reader
    if (reader_begun[READER_RES0]) begin
      above_lane[0] = urgent | (lane0_first ? '0 : begun1) | (resume[0] ? want_rbuf : '0);
    end else begin
      above_lane[0] = above_lanes | (lane_priority_r ? early1 : '0);
    end
    if (reader_begun[READER_RES1]) begin
      above_lane[1] = urgent | (lane0_first ? begun0 : '0) | (resume[1] ? want_rbuf : '0);
    end else begin
      above_lane[1] = above_lanes | (lane_priority_r ? '0 : early0);
    end

    plan_grant              = '0;
    plan_grant[READER_RES0] = plan_valid[READER_RES0] && !above_lane[0][plan_quarter[READER_RES0]];
    plan_grant[READER_RES1] = plan_valid[READER_RES1] && !above_lane[1][plan_quarter[READER_RES1]];
    rbuf_plan_grant         = rbuf_plan_valid && !above_rbuf[rbuf_plan_quarter];
    plan_grant[READER_ROW]  = plan_valid[READER_ROW] && !above_row[plan_quarter[READER_ROW]];
    plan_grant[READER_LAND] = plan_valid[READER_LAND] && !above_land[plan_quarter[READER_LAND]];
    walker_plan_grant       = walker_plan_valid && !above_walker[walker_plan_quarter];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_priority_r <= 1'b0;
    end else begin
      lane_priority_r <= !lane_priority_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Quarter arbitration
  // ---------------------------------------------------------------------------
  // Payload writes are decided a cycle ahead and made from registers. The
  // decision sees only registered state, and a write that meets a reservation
  // is held until its quarter is free, at most four cycles.
  logic [QUARTERS-1:0]                reserved;
  logic [QUARTERS-1:0]                written;
  logic [         1:0][QUARTER_W-1:0] lane_quarter;

  always_comb begin
    reserved = '0;
    for (int reader = 0; reader < READERS; reader++) begin
      if (reader_reserved[reader]) begin
        reserved[reader_quarter[reader]] = 1'b1;
      end
    end
    if (rbuf_reserved_r) begin
      reserved[rbuf_reserved_quarter_r] = 1'b1;
    end
    if (walker_reserved) begin
      reserved[walker_reserved_quarter] = 1'b1;
    end
  end

  always_comb begin
    written = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_write[lane]) begin
        written[write_quarter[lane]] = 1'b1;
      end
    end
  end

  assign lane_quarter[0] = quarter_of(lane_slot[0]);
  assign lane_quarter[1] = quarter_of(lane_slot[1]);

  // A held write goes as soon as its quarter is free, so new writes keep out
  // of its quarter. They also keep out of the quarter that the buffered result
  // write asks for, which is known from registers. A payload write stalled
  // there instead would take the quarter from the result's next beat when both
  // beats share a quarter.
  logic [QUARTERS-1:0] kept;

  always_comb begin
    kept = stalled;
    if (rbuf_plan_valid) begin
      kept[rbuf_plan_quarter] = 1'b1;
    end
  end

  assign lane_grant[0] = lane_request[0] && !lane_stall[0] && !kept[lane_quarter[0]];

  assign lane_grant[1] = lane_request[1] && !lane_stall[1] && !kept[lane_quarter[1]] &&
      !(lane_request[0] && lane_quarter[0] == lane_quarter[1]);

  // The takes meet the grants here, so that a grant reaches the allocator
  // through two gates
  assign alloc_take[0] = lane_grant[0] && take_when.lane0;
  assign alloc_take[1] = (lane_grant[0] && take_when.open1) || (lane_grant[1] && take_when.lane1 &&
      (take_when.stop0 || (lane_grant[0] && take_when.write0)));

  // ---------------------------------------------------------------------------
  // In-place result writes
  // ---------------------------------------------------------------------------
  // A result beat is written at once when nothing is buffered and its quarter
  // is free. Otherwise it waits in a buffer of two, whose head asks for its
  // quarter a cycle ahead like a reader, so a result streams at one beat per
  // cycle beside full payload traffic.
  assign rbuf_head = rbuf_r[rbuf_head_r];
  assign rbuf_next = rbuf_r[!rbuf_head_r];
  assign rbuf_pop = rbuf_reserved_r;

  // Beat 0 opens a written-beat record, so it needs a free one
  assign record_free = (write_active_r != '1);
  assign o_rwrite_ready = (rbuf_count_r != 2'd2 || rbuf_pop) &&
      (i_rwrite.beat != '0 || record_free);
  assign rwrite_take = i_rwrite_valid && o_rwrite_ready;

  assign rwrite_quarter = quarter_of(i_rwrite.slot);
  assign rwrite_direct = rwrite_take && (rbuf_count_r == '0) && !reserved[rwrite_quarter] &&
      !written[rwrite_quarter];
  assign rbuf_push = rwrite_take && !rwrite_direct;

  // The beat that heads the buffer next cycle plans its quarter now
  assign rbuf_plan_valid = rbuf_pop ? (rbuf_count_r == 2'd2) : (rbuf_count_r != '0);
  assign rbuf_plan_quarter = quarter_of(rbuf_pop ? rbuf_next.slot : rbuf_head.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbuf_head_r     <= 1'b0;
      rbuf_count_r    <= '0;
      rbuf_reserved_r <= 1'b0;
    end else begin
      rbuf_head_r     <= rbuf_head_r ^ rbuf_pop;
      rbuf_count_r    <= rbuf_count_r + 2'(rbuf_push) - 2'(rbuf_pop);
      rbuf_reserved_r <= rbuf_plan_valid && rbuf_plan_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    rbuf_reserved_quarter_r <= rbuf_plan_quarter;
    if (rbuf_push) begin
      rbuf_r[rbuf_head_r^rbuf_count_r[0]] <= i_rwrite;
    end
  end

  assign result_write = rwrite_direct || rbuf_pop;
  assign result_beat = rbuf_pop ? rbuf_head : i_rwrite;

  // A walk waits while a result beat of its entry is buffered
  assign walker_hold = (rbuf_count_r != '0 && rbuf_head.entry == walker_entry) ||
      (rbuf_count_r == 2'd2 && rbuf_next.entry == walker_entry);

  // Quarter ports
  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      q_data_en[q] = 1'b0;
      q_data_we[q] = 1'b0;
      q_link_en[q] = 1'b0;
      q_link_we[q] = 1'b0;
      q_addr[q]    = index_of(lane_write_slot[0]);
      q_wdata[q]   = lane_write_data[0];
      q_wlink[q]   = lane_write_link[0];

      if (walker_read && walker_reserved_quarter == QUARTER_W'(q)) begin
        q_link_en[q] = 1'b1;
        q_addr[q]    = walker_index;
      end

      if (result_write && quarter_of(result_beat.slot) == QUARTER_W'(q)) begin
        q_data_en[q] = 1'b1;
        q_data_we[q] = 1'b1;
        q_link_en[q] = 1'b0;
        q_addr[q]    = index_of(result_beat.slot);
        q_wdata[q]   = result_beat.data;
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (lane_write[lane] && write_quarter[lane] == QUARTER_W'(q)) begin
          q_data_en[q] = 1'b1;
          q_data_we[q] = 1'b1;
          q_link_en[q] = 1'b1;
          q_link_we[q] = 1'b1;
          q_addr[q]    = index_of(lane_write_slot[lane]);
          q_wdata[q]   = lane_write_data[lane];
          q_wlink[q]   = lane_write_link[lane];
        end
      end

      // The landing writes data and reads the link word that leads on
      if (land_write && reader_quarter[READER_LAND] == QUARTER_W'(q)) begin
        q_data_en[q] = 1'b1;
        q_data_we[q] = 1'b1;
        q_link_en[q] = 1'b1;
        q_link_we[q] = 1'b0;
        q_addr[q]    = land_index;
        q_wdata[q]   = land_data;
      end

      for (int reader = 0; reader < READER_LAND; reader++) begin
        if (reader_read[reader] && reader_quarter[reader] == QUARTER_W'(q)) begin
          q_data_en[q] = 1'b1;
          q_data_we[q] = 1'b0;
          q_link_en[q] = 1'b1;
          q_link_we[q] = 1'b0;
          q_addr[q]    = reader_index[reader];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free map and slot pools
  // ---------------------------------------------------------------------------
  kin_bank_alloc u_alloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_want      (alloc_want),
      .i_pref      (alloc_pref),
      .o_got       (alloc_got),
      .o_slot      (alloc_slot),
      .i_take      (alloc_take),
      .i_free_valid(free_valid),
      .i_free_slot (free_slot),
      .o_free_count(o_free_count)
  );

  // ---------------------------------------------------------------------------
  // Payload writes and commits
  // ---------------------------------------------------------------------------
  kin_bank_write u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_wr_valid),
      .i_beat        (i_wr_beat),
      .o_pop         (o_wr_pop),
      .o_want        (alloc_want),
      .o_pref        (alloc_pref),
      .i_got         (alloc_got),
      .i_got_slot    (alloc_slot),
      .o_take_when   (take_when),
      .o_request     (lane_request),
      .o_request_slot(lane_slot),
      .i_grant       (lane_grant),
      .o_go          (lane_go),
      .i_reserved    (reserved),
      .o_stall       (lane_stall),
      .o_write       (lane_write),
      .o_write_slot  (lane_write_slot),
      .o_write_data  (lane_write_data),
      .o_write_link  (lane_write_link),
      .o_free_valid  (free_valid[FREE_STOP]),
      .o_free_slot   (free_slot[FREE_STOP]),
      .o_commit_valid(write_commit_valid),
      .i_commit_ready(write_commit_ready),
      .o_commit      (write_commit)
  );

  // ---------------------------------------------------------------------------
  // Parent's result landing
  // ---------------------------------------------------------------------------
  kin_bank_land u_land (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (i_land_valid),
      .i_beat            (i_land_beat),
      .o_pop             (o_land_pop),
      .o_hreq_valid      (hreq_valid[HREQ_OWOPEN]),
      .o_hreq            (hreq[HREQ_OWOPEN]),
      .i_hreq_grant      (hreq_grant[HREQ_OWOPEN]),
      .i_hrsp_valid      (hrsp_valid[HREQ_OWOPEN]),
      .i_hrsp_word       (hrsp_word),
      .o_plan_valid      (plan_valid[READER_LAND]),
      .o_plan_quarter    (plan_quarter[READER_LAND]),
      .i_plan_grant      (plan_grant[READER_LAND]),
      .o_reserved        (reader_reserved[READER_LAND]),
      .o_reserved_quarter(reader_quarter[READER_LAND]),
      .o_write           (land_write),
      .o_write_index     (land_index),
      .o_write_data      (land_data),
      .i_rlink           (q_rlink),
      .o_commit_valid    (land_commit_valid),
      .i_commit_ready    (land_commit_ready),
      .o_commit          (land_commit)
  );

  assign reader_read[READER_LAND] = land_write;
  assign reader_index[READER_LAND] = land_index;
  assign reader_begun[READER_LAND] = 1'b0;
  assign reader_in_hand[READER_LAND] = 1'b0;

  // A landing's commit waits a cycle in its own register and then goes ahead
  // of the payload's, so neither side waits on the other's decision
  assign land_commit_ready = !land_held_r || commit_ready;
  assign write_commit_ready = commit_ready && !land_held_r;
  assign commit_valid = land_held_r || write_commit_valid;
  assign commit = land_held_r ? land_held_commit_r : write_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_held_r <= 1'b0;
    end else if (land_commit_valid && land_commit_ready) begin
      land_held_r <= 1'b1;
    end else if (commit_ready) begin
      land_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (land_commit_valid && land_commit_ready) begin
      land_held_commit_r <= land_commit;
    end
  end

  kin_bank_commit u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (commit_valid),
      .o_ready       (commit_ready),
      .i_commit      (commit),
      .o_hreq_valid  (hreq_valid[HREQ_COMMIT]),
      .o_hreq        (hreq[HREQ_COMMIT]),
      .i_hreq_clear  (hreq_clear[HREQ_COMMIT]),
      .i_hrsp_valid  (hrsp_valid[HREQ_COMMIT]),
      .i_hrsp_word   (hrsp_word),
      .o_dwrite_valid(dwrite_valid),
      .o_dwrite_slot (dwrite_slot),
      .o_dwrite      (dwrite),
      .o_landed_valid(landed_push),
      .i_landed_ready(landed_room),
      .o_landed      (landed_item),
      .o_credit_valid(credit_valid[CREDIT_COMMIT]),
      .i_credit_ready(credit_ready[CREDIT_COMMIT]),
      .o_credit      (credit_item[CREDIT_COMMIT])
  );

  // A landed event passes straight to the crossbar when none waits
  logic        landed_held;
  logic        landed_store;
  kin_landed_t landed_head;

  assign landed_store = landed_push && (landed_held || !i_landed_ready);

  kin_fifo #(
      .WIDTH($bits(kin_landed_t)),
      .DEPTH(2)
  ) u_landed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(landed_store),
      .o_ready(landed_room),
      .i_data (landed_item),
      .o_valid(landed_held),
      .i_ready(i_landed_ready),
      .o_data (landed_head),
      .o_count()
  );

  assign o_landed_valid = landed_held || landed_push;
  assign o_landed       = landed_held ? landed_head : landed_item;

  // ---------------------------------------------------------------------------
  // Head table and descriptors
  // ---------------------------------------------------------------------------
  kin_bank_table u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hreq_valid  (hreq_valid),
      .i_hreq        (hreq),
      .o_hreq_grant  (hreq_grant),
      .o_hreq_clear  (hreq_clear),
      .o_hrsp_valid  (hrsp_valid),
      .o_hrsp_word   (hrsp_word),
      .i_dreq_valid  (dreq_valid),
      .i_dreq_slot   (dreq_slot),
      .o_dreq_grant  (dreq_grant),
      .o_drsp_valid  (drsp_valid),
      .o_drsp        (drsp),
      .i_dwrite_valid(dwrite_valid),
      .i_dwrite_slot (dwrite_slot),
      .i_dwrite      (dwrite)
  );

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------
  kin_bank_rowctl u_rowctl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_row_req_valid),
      .o_req_ready   (o_row_req_ready),
      .i_req         (i_row_req),
      .o_hreq_valid  (hreq_valid[HREQ_ROW]),
      .o_hreq        (hreq[HREQ_ROW]),
      .i_hreq_grant  (hreq_grant[HREQ_ROW]),
      .i_hrsp_valid  (hrsp_valid[HREQ_ROW]),
      .i_hrsp_word   (hrsp_word),
      .o_dreq_valid  (dreq_valid[DREQ_ROW]),
      .o_dreq_slot   (dreq_slot[DREQ_ROW]),
      .i_dreq_grant  (dreq_grant[DREQ_ROW]),
      .i_drsp_valid  (drsp_valid[DREQ_ROW]),
      .i_drsp        (drsp),
      .i_can_load    (row_can_load),
      .o_load        (row_load),
      .o_count       (row_count),
      .o_beats       (row_beats),
      .o_entry       (row_entry),
      .o_head        (row_head),
      .o_free        (row_free),
      .o_row         (row_rows),
      .i_freed       (row_freed),
      .i_set_done    (row_done),
      .o_hold        (row_hold),
      .o_credit_valid(credit_valid[CREDIT_ROW]),
      .i_credit_ready(credit_ready[CREDIT_ROW]),
      .o_credit      (credit_item[CREDIT_ROW])
  );

  kin_bank_read #(
      .CHAINS(CHAINS_MAX),
      .DEPTH (4),
      .META_W(2)
  ) u_row_read (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_can_load        (row_can_load),
      .i_load            (row_load),
      .i_count           (row_count),
      .i_beats           (row_beats),
      .i_entry           (row_entry),
      .i_head            (row_head),
      .i_free            (row_free),
      .i_meta            (row_rows),
      .i_hold            (row_hold),
      .i_limit_stay      (1'b1),
      .i_limit_step      (1'b1),
      .i_limit_load      (1'b1),
      .o_plan_beat       (),
      .o_plan_valid      (plan_valid[READER_ROW]),
      .o_plan_quarter    (plan_quarter[READER_ROW]),
      .i_plan_grant      (plan_grant[READER_ROW]),
      .o_reserved        (reader_reserved[READER_ROW]),
      .o_reserved_quarter(reader_quarter[READER_ROW]),
      .o_read            (reader_read[READER_ROW]),
      .o_read_index      (reader_index[READER_ROW]),
      .i_rdata           (q_rdata),
      .i_rlink           (q_rlink),
      .o_free_valid      (row_freed),
      .o_free_slot       (free_slot[FREE_ROW]),
      .o_done            (row_done),
      .o_idle            (),
      .o_begun           (),
      .o_in_hand         (),
      .o_valid           (o_row_valid),
      .i_ready           (i_row_ready),
      .o_slot            (o_row_beat.slot),
      .o_beat            (o_row_beat.beat),
      .o_meta            (o_row_beat.row),
      .o_last            (o_row_beat.last),
      .o_data            (o_row_beat.data)
  );

  assign free_valid[FREE_ROW] = row_freed;
  assign reader_begun[READER_ROW] = 1'b0;
  assign reader_in_hand[READER_ROW] = 1'b0;

  // ---------------------------------------------------------------------------
  // Result reads
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < 2; lane++) begin : g_rlane
    kin_bank_rlane #(
        .LANE(1'(lane))
    ) u_rlane (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_req_valid       (i_rread_valid[lane]),
        .o_req_ready       (o_rread_ready[lane]),
        .i_req             (i_rread_req[lane]),
        .o_hreq_valid      (hreq_valid[HREQ_RLANE0+lane]),
        .o_hreq            (hreq[HREQ_RLANE0+lane]),
        .i_hreq_grant      (hreq_grant[HREQ_RLANE0+lane]),
        .i_hrsp_valid      (hrsp_valid[HREQ_RLANE0+lane]),
        .i_hrsp_word       (hrsp_word),
        .i_write_active    (write_active_r),
        .i_write_entry     (write_entry_r),
        .i_write_count     (write_count_r),
        .i_write_paced     (write_paced),
        .i_write_soon      (write_soon),
        .o_plan_valid      (plan_valid[READER_RES0+lane]),
        .o_plan_quarter    (plan_quarter[READER_RES0+lane]),
        .i_plan_grant      (plan_grant[READER_RES0+lane]),
        .o_reserved        (reader_reserved[READER_RES0+lane]),
        .o_reserved_quarter(reader_quarter[READER_RES0+lane]),
        .o_begun           (reader_begun[READER_RES0+lane]),
        .o_in_hand         (reader_in_hand[READER_RES0+lane]),
        .o_read            (reader_read[READER_RES0+lane]),
        .o_read_index      (reader_index[READER_RES0+lane]),
        .i_rdata           (q_rdata),
        .i_rlink           (q_rlink),
        .o_valid           (o_rbeat_valid[lane]),
        .i_ready           (i_rbeat_ready[lane]),
        .o_beat            (o_rbeat[lane]),
        .o_soon            (o_rbeat_soon[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Result beats written
  // ---------------------------------------------------------------------------
  // A direct result can overtake the tail of a combined one in the write-back
  // queue, so each open result keeps its own written-beat count. A record
  // opens when beat 0 is taken, before a buffered beat 0 is written, so that a
  // result read never finds its entry without a count.
  logic [OPEN_RESULTS-1:0] write_match;
  logic [OPEN_RESULTS-1:0] write_open;
  logic                    result_open;

  assign result_open = rwrite_take && (i_rwrite.beat == '0);

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int record = 0; record < OPEN_RESULTS; record++) begin
      write_match[record] = write_active_r[record] && write_entry_r[record] == result_beat.entry;
    end
    for (int record = 0; record < OPEN_RESULTS; record++) begin
      write_open[record] = !taken && !write_active_r[record];
      taken |= !write_active_r[record];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_active_r <= '0;
      write_count_r  <= '0;
    end else begin
      for (int record = 0; record < OPEN_RESULTS; record++) begin
        if (result_open && write_open[record]) begin
          write_active_r[record] <= !(rwrite_direct && i_rwrite.last);
          write_count_r[record]  <= BEATS_W'(rwrite_direct);
        end else if (result_write && write_match[record]) begin
          write_active_r[record] <= !result_beat.last;
          write_count_r[record]  <= BEATS_W'(result_beat.beat) + BEATS_W'(1);
        end
      end
    end
  end

  // A buffered beat is written in this cycle from registers, so a read
  // planned now for the next cycle may count it
  always_comb begin
    for (int record = 0; record < OPEN_RESULTS; record++) begin
      write_soon[record] = write_count_r[record] +
          BEATS_W'(rbuf_pop && rbuf_head.entry == write_entry_r[record]);
    end
  end

  // A result is paced once RESULT_START of its beats are written in
  // consecutive cycles. A cycle without a write restarts the run until then,
  // so a result that falls behind early is read once it has caught up again.
  // Only a paced result is read before its last beat is written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_run_r <= '0;
    end else begin
      for (int record = 0; record < OPEN_RESULTS; record++) begin
        if (result_open && write_open[record]) begin
          write_run_r[record] <= RUN_W'(rwrite_direct);
        end else if (write_active_r[record] && !write_paced[record]) begin
          if (result_write && write_match[record]) begin
            write_run_r[record] <= write_run_r[record] + RUN_W'(1);
          end else if (write_count_r[record] != '0) begin
            write_run_r[record] <= '0;
          end
        end
      end
    end
  end

  for (genvar record = 0; record < OPEN_RESULTS; record++) begin : g_paced
    assign write_paced[record] = (write_run_r[record] == RUN_W'(RESULT_START));
  end

  always_ff @(posedge i_clk) begin
    for (int record = 0; record < OPEN_RESULTS; record++) begin
      if (result_open && write_open[record]) begin
        write_entry_r[record] <= i_rwrite.entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free walker
  // ---------------------------------------------------------------------------
  kin_bank_walker u_walker (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (i_free_valid),
      .o_req_ready       (o_free_ready),
      .i_req             (i_free_req),
      .o_done_valid      (o_free_done_valid),
      .o_done_entry      (o_free_done_entry),
      .o_hreq_valid      (hreq_valid[HREQ_WALKER]),
      .o_hreq            (hreq[HREQ_WALKER]),
      .i_hreq_grant      (hreq_grant[HREQ_WALKER]),
      .i_hrsp_valid      (hrsp_valid[HREQ_WALKER]),
      .i_hrsp_word       (hrsp_word),
      .o_dreq_valid      (dreq_valid[DREQ_WALKER]),
      .o_dreq_slot       (dreq_slot[DREQ_WALKER]),
      .i_dreq_grant      (dreq_grant[DREQ_WALKER]),
      .i_drsp_valid      (drsp_valid[DREQ_WALKER]),
      .i_drsp            (drsp),
      .o_entry           (walker_entry),
      .i_hold            (walker_hold),
      .o_plan_valid      (walker_plan_valid),
      .o_plan_quarter    (walker_plan_quarter),
      .i_plan_grant      (walker_plan_grant),
      .o_reserved        (walker_reserved),
      .o_reserved_quarter(walker_reserved_quarter),
      .o_read            (walker_read),
      .o_read_index      (walker_index),
      .i_rlink           (q_rlink),
      .o_free_valid      (free_valid[FREE_WALKER]),
      .o_free_slot       (free_slot[FREE_WALKER]),
      .o_credit_valid    (credit_valid[CREDIT_WALKER]),
      .i_credit_ready    (credit_ready[CREDIT_WALKER]),
      .o_credit          (credit_item[CREDIT_WALKER])
  );

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  kin_bank_credit u_credit (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (credit_valid),
      .o_ready (credit_ready),
      .i_item  (credit_item),
      .o_credit(o_credit)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [BANK_SLOTS-1:0] allocated_r;
  logic [BANK_SLOTS-1:0] allocated_nxt;

  // Shadow of every slot held by a chain or a landing packet
  always_comb begin
    allocated_nxt = allocated_r;
    for (int lane = 0; lane < 2; lane++) begin
      if (alloc_take[lane]) begin
        allocated_nxt[alloc_slot[lane]] = 1'b1;
      end
    end
    for (int port = 0; port < FREES; port++) begin
      if (free_valid[port]) begin
        allocated_nxt[free_slot[port]] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else begin
      allocated_r <= allocated_nxt;
    end
  end

  a_free_plus_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_free_count) + $countones(
      allocated_r
  ) == BANK_SLOTS);

  for (genvar lane = 0; lane < 2; lane++) begin : g_alloc_checks
    a_no_double_allocation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_take[lane] |-> !allocated_r[alloc_slot[lane]]);

    a_payload_to_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_go[lane] |-> allocated_r[lane_slot[lane]] ||
        (alloc_take[0] && lane_slot[lane] == alloc_slot[0]));
  end

  for (genvar port = 0; port < FREES; port++) begin : g_free_checks
    a_free_of_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_valid[port] |-> allocated_r[free_slot[port]]);
  end

  a_landing_to_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_write |-> allocated_r[{
    reader_quarter[READER_LAND], land_index
  }]);

  a_result_to_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_write |-> allocated_r[result_beat.slot]);

  a_buffered_result_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rbuf_pop |-> rbuf_count_r != '0 && quarter_of(
      rbuf_head.slot
  ) == rbuf_reserved_quarter_r);

  // Beats of one result in order, results of different entries interleaved
  logic [OPEN_RESULTS-1:0] write_next;
  logic [OPEN_RESULTS-1:0] take_match;

  always_comb begin
    for (int record = 0; record < OPEN_RESULTS; record++) begin
      write_next[record] = write_match[record] &&
          BEATS_W'(result_beat.beat) == write_count_r[record];
      take_match[record] = write_active_r[record] && write_entry_r[record] == i_rwrite.entry;
    end
  end

  a_result_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_open |-> take_match == '0 && write_open != '0);

  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_write && !(result_open && rwrite_direct) |-> $onehot(
      write_next
  ));

  for (genvar record = 1; record < OPEN_RESULTS; record++) begin : g_open_checks
    for (genvar other = 0; other < record; other++) begin : g_other
      a_open_results_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(write_active_r[record] && write_active_r[other] &&
            write_entry_r[record] == write_entry_r[other]));
    end
  end

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter_checks
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        {reader_read[0] && reader_quarter[0] == QUARTER_W'(q),
                    reader_read[1] && reader_quarter[1] == QUARTER_W'(q),
                    reader_read[2] && reader_quarter[2] == QUARTER_W'(q),
                    reader_read[3] && reader_quarter[3] == QUARTER_W'(q),
                    result_write && quarter_of(
            result_beat.slot
        ) == QUARTER_W'(q), lane_write[0] && write_quarter[0] == QUARTER_W'(q),
            lane_write[1] && write_quarter[1] == QUARTER_W'(q),
            walker_read && walker_reserved_quarter == QUARTER_W'(q)}
    ) <= 1);
  end


  // A begun lane is refused only by the other begun lane, which may be one
  // that resumes with beats in hand only while this one resumes too, by a held
  // write on its fourth cycle, or, while it resumes, by the buffered result
  // write
  for (genvar lane = 0; lane < 2; lane++) begin : g_begun_checks
    localparam int READER = READER_RES0 + lane;
    localparam int OTHER = READER_RES1 - lane;

    a_begun_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        reader_begun[READER] && plan_valid[READER] |-> plan_grant[READER] ||
        (reader_begun[OTHER] && plan_grant[OTHER] && (resume[lane] || !resume[1-lane]) &&
         plan_quarter[OTHER] == plan_quarter[READER]) || urgent[plan_quarter[READER]] ||
        (resume[lane] && rbuf_plan_grant && rbuf_plan_quarter == plan_quarter[READER]));
  end

  // A held write on its fourth cycle finds its quarter free in the next
  for (genvar lane = 0; lane < 2; lane++) begin : g_urgent_checks
    a_urgent_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_stall[lane] && stall_wait_r[lane] == 2'd3 |=> lane_write[lane]);
  end

  a_reserved_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {reader_reserved, rbuf_reserved_r, walker_reserved}
  ) == $countones(
      reserved
  ));

  a_row_request_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid && !i_row_ready |=> o_row_valid && $stable(
      o_row_beat
  ));
`endif

endmodule
