// =============================================================================
// kin_bank_write.sv : payload write lanes and chain building
// =============================================================================

module kin_bank_write
  import kin_pkg::*;
  import kin_store_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // staged beats, lane 0 older
    input  logic        [         1:0]                i_valid,
    input  kin_wbeat_t  [         1:0]                i_beat,
    output logic        [         1:0]                o_pop,
    // slot offers
    output logic        [         1:0]                o_want,
    output logic        [         1:0][QUARTER_W-1:0] o_pref,
    input  logic        [         1:0]                i_got,
    input  logic        [         1:0][   SLOT_W-1:0] i_got_slot,
    output kin_take_t                                 o_take_when,
    // quarter request and grant for the next cycle
    output logic        [         1:0]                o_request,
    output logic        [         1:0][   SLOT_W-1:0] o_request_slot,
    input  logic        [         1:0]                i_grant,
    output logic        [         1:0]                o_go,
    // quarter writes decided earlier, held while a reader has the quarter
    input  logic        [QUARTERS-1:0]                i_reserved,
    output logic        [         1:0]                o_stall,
    output logic        [         1:0]                o_write,
    output logic        [         1:0][   SLOT_W-1:0] o_write_slot,
    output logic        [         1:0][   BEAT_W-1:0] o_write_data,
    output logic        [         1:0][   LINK_W-1:0] o_write_link,
    // pre-allocated slot of a stopped packet
    output logic                                      o_free_valid,
    output logic        [  SLOT_W-1:0]                o_free_slot,
    // closed packets
    output logic                                      o_commit_valid,
    input  logic                                      i_commit_ready,
    output kin_commit_t                               o_commit
);

  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int STREAM_W = $clog2(STREAMS);
  localparam int HELD = 4;
  localparam int HELD_W = $clog2(HELD);

  // ---------------------------------------------------------------------------
  // Stream contexts
  // ---------------------------------------------------------------------------
  logic        [  STREAMS-1:0]                slot_valid_r;
  logic        [  STREAMS-1:0]                slot_valid_nxt;
  logic        [  STREAMS-1:0][   SLOT_W-1:0] slot_r;
  logic        [  STREAMS-1:0][   SLOT_W-1:0] slot_nxt;
  logic        [  STREAMS-1:0][   SLOT_W-1:0] head_r;
  logic        [  STREAMS-1:0][   SLOT_W-1:0] head_nxt;
  logic        [  STREAMS-1:0][QUARTER_W-1:0] after_r;
  logic        [QUARTER_W-1:0]                open_quarter_r;
  logic        [QUARTER_W-1:0]                open_quarter_nxt;

  logic        [          1:0][ STREAM_W-1:0] stream;
  kin_wbeat_t                                 beat0;
  kin_wbeat_t                                 beat1;
  logic                                       lane0_valid;
  logic                                       lane1_valid;
  logic                                       lane0_stop;
  logic                                       lane0_open;
  logic                                       lane0_write;
  logic                                       lane0_go;
  logic                                       lane0_commit;
  logic                                       lane1_write;
  logic        [   SLOT_W-1:0]                lane0_slot;
  logic                                       lane1_follow;
  logic        [   SLOT_W-1:0]                lane1_slot;
  logic                                       lane1_go;
  logic                                       lane1_commit;
  logic        [          1:0][   LINK_W-1:0] lane_link;
  kin_commit_t                                commit0;
  kin_commit_t                                commit1;

  // ---------------------------------------------------------------------------
  // Held beats
  // ---------------------------------------------------------------------------
  // Beats are taken from the staging into four registers before any decode.
  // The take is judged on the count held before this cycle's writes, so that
  // the staging pop leaves from registers, and four places keep two beats a
  // cycle moving.
  kin_wbeat_t  [     HELD-1:0]                held_r;
  logic        [   HELD_W-1:0]                read_r;
  logic        [   HELD_W-1:0]                fill_r;
  logic        [     HELD_W:0]                count_r;
  logic        [          1:0]                accept;
  logic        [          1:0]                taken;

  assign accept[0] = i_valid[0] && (count_r != (HELD_W + 1)'(HELD));
  assign accept[1] = i_valid[1] && (count_r <= (HELD_W + 1)'(HELD - 2));
  assign o_pop = accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r  <= '0;
      fill_r  <= '0;
      count_r <= '0;
    end else begin
      read_r <= read_r + HELD_W'(taken[0]) + HELD_W'(taken[1]);
      fill_r <= fill_r + HELD_W'(accept[0]) + HELD_W'(accept[1]);
      count_r <= count_r + (HELD_W + 1)'(accept[0]) + (HELD_W + 1)'(accept[1]) -
          (HELD_W + 1)'(taken[0]) - (HELD_W + 1)'(taken[1]);
    end
  end

  // Each held beat also keeps its stream as a one-hot code, which selects the
  // stream's next quarter for the allocation without a binary decode
  logic [HELD-1:0][STREAMS-1:0] held_stream_r;

  always_ff @(posedge i_clk) begin
    for (int place = 0; place < HELD; place++) begin
      if (accept[0] && fill_r == HELD_W'(place)) begin
        held_r[place]        <= i_beat[0];
        held_stream_r[place] <= STREAMS'(1) << {i_beat[0].port, i_beat[0].vc};
      end else if (accept[1] && fill_r + HELD_W'(1) == HELD_W'(place)) begin
        held_r[place]        <= i_beat[1];
        held_stream_r[place] <= STREAMS'(1) << {i_beat[1].port, i_beat[1].vc};
      end
    end
  end

  // The data multiplexers select with a one-hot copy of the read place, so
  // their fanout stays off the read place that the decode uses
  logic [HELD-1:0]             data_place_r;
  logic [     1:0][BEAT_W-1:0] held_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_place_r <= HELD'(1);
    end else if (taken[1]) begin
      data_place_r <= {data_place_r[HELD-3:0], data_place_r[HELD-1:HELD-2]};
    end else if (taken[0]) begin
      data_place_r <= {data_place_r[HELD-2:0], data_place_r[HELD-1]};
    end
  end

  always_comb begin
    held_data = '0;
    for (int place = 0; place < HELD; place++) begin
      if (data_place_r[place]) begin
        held_data[0] |= held_r[place].data;
      end
      if (data_place_r[(place+HELD-1)%HELD]) begin
        held_data[1] |= held_r[place].data;
      end
    end
  end

  // The fields that steer the decision and the allocation are selected by a
  // one-hot place of their own, one place ahead of the data's copy so that
  // synthesis keeps the two apart, and read_r keeps only the other fields
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic                  vc;
    logic [BEAT_IDX_W-1:0] beat;
    logic                  stop;
    logic                  last;
  } key_t;

  logic [HELD-1:0] key_place_r;
  logic [HELD-1:0] stream_place_r;
  key_t            key0;
  key_t            key1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_place_r    <= HELD'(2);
      stream_place_r <= HELD'(4);
    end else if (taken[1]) begin
      key_place_r    <= {key_place_r[HELD-3:0], key_place_r[HELD-1:HELD-2]};
      stream_place_r <= {stream_place_r[HELD-3:0], stream_place_r[HELD-1:HELD-2]};
    end else if (taken[0]) begin
      key_place_r    <= {key_place_r[HELD-2:0], key_place_r[HELD-1]};
      stream_place_r <= {stream_place_r[HELD-2:0], stream_place_r[HELD-1]};
    end
  end

  // Streams of the two oldest beats, one-hot, from a third place copy
  logic [1:0][STREAMS-1:0] stream_code;

  always_comb begin
    stream_code = '0;
    for (int place = 0; place < HELD; place++) begin
      if (stream_place_r[(place+2)%HELD]) begin
        stream_code[0] |= held_stream_r[place];
      end
      if (stream_place_r[(place+1)%HELD]) begin
        stream_code[1] |= held_stream_r[place];
      end
    end
  end

  always_comb begin
    key_t held_key;
    key0 = '0;
    key1 = '0;
    for (int place = 0; place < HELD; place++) begin
      held_key = '{
          port: held_r[place].port,
          vc: held_r[place].vc,
          beat: held_r[place].beat,
          stop: held_r[place].stop,
          last: held_r[place].last
      };
      if (key_place_r[(place+1)%HELD]) begin
        key0 |= held_key;
      end
      if (key_place_r[place]) begin
        key1 |= held_key;
      end
    end
  end

  assign lane0_valid = (count_r != '0);
  assign lane1_valid = (count_r >= (HELD_W + 1)'(2));
  assign beat0 = held_r[read_r];
  assign beat1 = held_r[read_r+HELD_W'(1)];
  assign stream[0] = {key0.port, key0.vc};
  assign stream[1] = {key1.port, key1.vc};

  // ---------------------------------------------------------------------------
  // Lane 0: every kind of beat
  // ---------------------------------------------------------------------------
  // A stream's beats arrive in order and each packet closes before the next
  // opens, so beat 0 alone tells an opening beat
  assign lane0_stop = lane0_valid && key0.stop;
  assign lane0_open = lane0_valid && !key0.stop && (key0.beat == '0);
  assign lane0_write = lane0_valid && !key0.stop && (key0.beat != '0);

  assign lane0_commit = (lane0_stop || ((lane0_write || lane0_open) && key0.last));
  assign lane0_slot = lane0_open ? i_got_slot[0] : slot_r[stream[0]];

  // A first beat takes its own slot and the next one from the two offers
  always_comb begin
    lane0_go = 1'b0;
    if (lane0_open) begin
      lane0_go = i_got[0] && i_grant[0] && (key0.last ? i_commit_ready : i_got[1]);
    end else if (lane0_stop) begin
      lane0_go = i_commit_ready;
    end else if (lane0_write) begin
      lane0_go = i_grant[0] && (key0.last ? i_commit_ready : i_got[0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane 1: plain payload beside lane 0
  // ---------------------------------------------------------------------------
  // The next beat of the lane 0 chain goes in the slot lane 0 allocates now,
  // so a backlog of one stream still drains two beats a cycle.
  assign lane1_follow = lane1_valid && (stream[1] == stream[0]) && lane0_write && !key0.last &&
      i_got[0] && !key1.stop;
  assign lane1_slot = lane1_follow ? i_got_slot[0] : slot_r[stream[1]];
  assign lane1_write = !lane0_open && (lane1_follow || (lane1_valid && !key1.stop &&
      (key1.beat != '0) && (stream[1] != stream[0])));
  assign lane1_commit = lane1_write && key1.last;

  assign lane1_go = lane0_go && lane1_write && i_grant[1] &&
      (key1.last ? (i_commit_ready && !lane0_commit) : i_got[1]);

  assign taken = {lane1_go, lane0_go};

  // ---------------------------------------------------------------------------
  // Slot offers and quarter requests
  // ---------------------------------------------------------------------------
  // The quarter after each stream's slot is kept in a register of its own
  logic [1:0][QUARTER_W-1:0] after;

  always_comb begin
    after = '0;
    for (int index = 0; index < STREAMS; index++) begin
      if (stream_code[0][index]) begin
        after[0] |= after_r[index];
      end
      if (stream_code[1][index]) begin
        after[1] |= after_r[index];
      end
    end
  end

  assign o_want[0] = lane0_open || (lane0_write && !key0.last);
  assign o_pref[0] = lane0_open ? open_quarter_r : after[0];
  assign o_want[1] = lane0_open ? !key0.last : (lane1_write && !key1.last);
  assign o_pref[1] = (lane0_open || lane1_follow) ? quarter_of(
      i_got_slot[0]
  ) + QUARTER_W'(1) : after[1];

  // Take conditions without the grants, which the bank adds
  assign o_take_when.lane0 = lane0_open ? (i_got[0] && (key0.last ? i_commit_ready : i_got[1])) :
      (lane0_write && !key0.last && i_got[0]);
  assign o_take_when.open1 = lane0_open && i_got[0] && i_got[1] && !key0.last;
  assign o_take_when.lane1 = !lane0_open && lane1_write && !key1.last && i_got[1];
  assign o_take_when.stop0 = lane0_stop && i_commit_ready;
  assign o_take_when.write0 = lane0_write && (key0.last ? i_commit_ready : i_got[0]);

  assign o_request[0] = lane0_write || (lane0_open && i_got[0]);
  assign o_request[1] = lane1_write;
  assign o_request_slot[0] = lane0_slot;
  assign o_request_slot[1] = lane1_slot;
  assign o_go = {lane1_go, lane0_go && !lane0_stop};

  always_comb begin
    kin_link_t link0;
    kin_link_t link1;
    link0        = '0;
    link0.beat   = key0.beat;
    link0.entry  = beat0.entry;
    link0.next   = key0.last ? '0 : (lane0_open ? i_got_slot[1] : i_got_slot[0]);
    link1        = '0;
    link1.beat   = key1.beat;
    link1.entry  = beat1.entry;
    link1.next   = key1.last ? '0 : i_got_slot[1];
    lane_link[0] = link0;
    lane_link[1] = link1;
  end

  // ---------------------------------------------------------------------------
  // Quarter writes, from the cycle after the decision
  // ---------------------------------------------------------------------------
  // A write whose quarter a reader has reserved waits. The bank keeps the
  // next reservations out of that quarter, except those of result lanes whose
  // packet has begun and of a buffered result write, and keeps them all out
  // of it on the write's fourth cycle of waiting.
  logic [1:0]             pending_r;
  logic [1:0][SLOT_W-1:0] write_slot_r;
  logic [1:0][LINK_W-1:0] write_link_r;
  logic [1:0][BEAT_W-1:0] write_data_r;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_stall[lane] = pending_r[lane] && i_reserved[quarter_of(write_slot_r[lane])];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= o_stall | o_go;
    end
  end

  // Datapath registers qualified by pending_r
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!o_stall[lane]) begin
        write_slot_r[lane] <= o_request_slot[lane];
        write_link_r[lane] <= lane_link[lane];
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (!o_stall[lane]) begin
        write_data_r[lane] <= held_data[lane];
      end
    end
  end

  assign o_write      = pending_r & ~o_stall;
  assign o_write_slot = write_slot_r;
  assign o_write_link = write_link_r;
  assign o_write_data = write_data_r;

  assign o_free_valid = lane0_go && lane0_stop && (key0.beat != '0);
  assign o_free_slot  = slot_r[stream[0]];

  // ---------------------------------------------------------------------------
  // Closed packets
  // ---------------------------------------------------------------------------
  always_comb begin
    commit0       = '0;
    commit0.entry = beat0.entry;
    commit0.child = beat0.child;
    commit0.head  = lane0_open ? i_got_slot[0] : head_r[stream[0]];
    commit0.port  = beat0.port;
    commit0.vc    = beat0.vc;
    commit0.tag   = beat0.tag;
    if (beat0.stop) begin
      commit0.chain  = (beat0.beat != '0);
      commit0.slots  = BEATS_W'(beat0.beat);
      commit0.credit = beat0.beats - BEATS_W'(beat0.beat);
    end else begin
      commit0.chain  = 1'b1;
      commit0.slots  = BEATS_W'(beat0.beat) + BEATS_W'(1);
      commit0.credit = beat0.beats - BEATS_W'(beat0.beat) - BEATS_W'(1);
    end

    commit1        = '0;
    commit1.chain  = 1'b1;
    commit1.entry  = beat1.entry;
    commit1.child  = beat1.child;
    commit1.head   = head_r[stream[1]];
    commit1.slots  = BEATS_W'(beat1.beat) + BEATS_W'(1);
    commit1.credit = beat1.beats - BEATS_W'(beat1.beat) - BEATS_W'(1);
    commit1.port   = beat1.port;
    commit1.vc     = beat1.vc;
    commit1.tag    = beat1.tag;
  end

  // Lane 1 closes a packet only when lane 0 does not, so the record is chosen
  // without the grants
  assign o_commit_valid = (lane0_go && lane0_commit) || (lane1_go && lane1_commit);
  assign o_commit = lane0_commit ? commit0 : commit1;

  // ---------------------------------------------------------------------------
  // Context update
  // ---------------------------------------------------------------------------
  always_comb begin
    slot_valid_nxt   = slot_valid_r;
    slot_nxt         = slot_r;
    head_nxt         = head_r;
    open_quarter_nxt = open_quarter_r;

    if (lane0_go) begin
      if (lane0_open) begin
        open_quarter_nxt = open_quarter_r + QUARTER_W'(1);
      end
      if (lane0_commit) begin
        slot_valid_nxt[stream[0]] = 1'b0;
      end else if (lane0_open) begin
        slot_nxt[stream[0]]       = i_got_slot[1];
        head_nxt[stream[0]]       = i_got_slot[0];
        slot_valid_nxt[stream[0]] = 1'b1;
      end else begin
        slot_nxt[stream[0]] = i_got_slot[0];
      end
    end

    if (lane1_go) begin
      if (lane1_commit) begin
        slot_valid_nxt[stream[1]] = 1'b0;
      end else begin
        slot_nxt[stream[1]] = i_got_slot[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= '0;
      open_quarter_r <= '0;
    end else begin
      slot_valid_r   <= slot_valid_nxt;
      open_quarter_r <= open_quarter_nxt;
    end
  end

  // Datapath registers qualified by the valid flags
  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
    head_r <= head_nxt;
    for (int index = 0; index < STREAMS; index++) begin
      after_r[index] <= quarter_of(slot_nxt[index]) + QUARTER_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The bank's takes, formed as there, are the takes of the lane decisions
  a_take_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {(i_grant[0] && o_take_when.open1) || (i_grant[1] && o_take_when.lane1 &&
       (o_take_when.stop0 || (i_grant[0] && o_take_when.write0))),
       i_grant[0] && o_take_when.lane0} ==
      {lane0_open ? (lane0_go && !key0.last) : (lane1_go && !key1.last),
       lane0_go && (lane0_open || (lane0_write && !key0.last))});

  a_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane0_write |-> after[0] == quarter_of(
      slot_r[stream[0]]
  ) + QUARTER_W'(1));

  a_stream_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!lane0_valid || stream_code[0] == STREAMS'(1) << stream[0]) &&
      (!lane1_valid || stream_code[1] == STREAMS'(1) << stream[1]));

  a_stream_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_place_r == HELD'(1) << (read_r + HELD_W'(2)));

  a_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(lane0_commit && lane1_go && lane1_commit));

  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken[1] |-> taken[0]);

  a_valid_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[1] |-> i_valid[0]);

  // Cycles in a row that each lane's write has waited
  logic [1:0][2:0] stall_run_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!i_rst_n || !o_stall[lane]) begin
        stall_run_r[lane] <= '0;
      end else begin
        stall_run_r[lane] <= stall_run_r[lane] + 3'd1;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_stall_checks
    a_stall_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stall[lane] |-> stall_run_r[lane] < 3'd4);
  end

  a_go_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_go & o_stall) == '0);

  a_data_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) data_place_r == HELD'(1) << read_r);

  a_key_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      key_place_r == HELD'(1) << (read_r + HELD_W'(1)));

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= HELD);

  a_open_at_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane0_valid && !beat0.stop |-> slot_valid_r[stream[0]] == (beat0.beat != '0));

  a_lane1_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane1_valid && !beat1.stop && stream[1] != stream[0] |->
      slot_valid_r[stream[1]] == (beat1.beat != '0));

  a_stop_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane0_stop && beat0.beat != '0 |-> slot_valid_r[stream[0]]);

  a_no_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane0_valid |-> !beat0.overwrite);

  a_beat_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane0_valid && !beat0.stop |-> BEATS_W'(beat0.beat) < beat0.beats);

`endif

endmodule
