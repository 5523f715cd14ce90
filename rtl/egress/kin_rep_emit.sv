// =============================================================================
// kin_rep_emit.sv : header rewrite and multicast rounds of one lane
// =============================================================================

module kin_rep_emit
  import kin_pkg::*;
  import kin_egress_pkg::*;
#(
    parameter logic LANE = 1'b0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // job at the head of the emit FIFO
    input  logic                            i_job_valid,
    input  kin_rep_job_t                    i_job,
    output logic                            o_job_pop,
    // result beats of this lane from every bank
    input  logic            [NUM_BANKS-1:0] i_rbeat_valid,
    output logic            [NUM_BANKS-1:0] o_rbeat_ready,
    input  kin_rread_beat_t [NUM_BANKS-1:0] i_rbeat,
    input  logic            [NUM_BANKS-1:0] i_rbeat_soon,
    // last result beat taken, or the header of an ack or notice
    output logic                            o_end,
    // beats to the ports of the round
    output logic            [NUM_PORTS-1:0] o_push,
    input  logic            [NUM_PORTS-1:0] i_port_ready,
    output kin_lane_beat_t                  o_beat
);

  localparam int PORT_IDX_W = $clog2(NUM_PORTS);

  // ---------------------------------------------------------------------------
  // Position in the job
  // ---------------------------------------------------------------------------
  logic            [   ROUND_W-1:0] round_r;
  logic            [   BEATS_W-1:0] position_r;  // 0 header, b + 1 payload beat b
  logic                             out_valid_r;
  logic                             out_wait_r;
  logic            [ NUM_BANKS-1:0] soon_r;
  logic            [ NUM_PORTS-1:0] out_mask_r;
  kin_lane_beat_t                   out_beat_r;

  kin_job_t                         job;
  logic                             multicast;
  logic                             replay;
  logic                             ack;
  logic                             notice;
  logic                             header_only;
  logic                             header;
  logic                             round_last_beat;
  logic                             job_last_round;
  logic                             beat_valid;
  kin_rread_beat_t                  beat;
  logic                             out_ports;
  logic                             out_take;
  logic                             room;
  logic                             load;
  logic            [BEAT_IDX_W-1:0] payload_index;
  logic                             payload_last;

  assign job = i_job.job;
  assign multicast = (job.kind == JOB_MULTICAST);
  assign replay = (job.kind == JOB_REPLAY);
  assign ack = (job.kind == JOB_ACK_UP);
  assign notice = (job.kind == JOB_RETRY);
  assign header_only = ack || notice;
  assign header = (position_r == '0);
  assign payload_index = BEAT_IDX_W'(position_r - BEATS_W'(1));
  assign payload_last = !header && (position_r == job.beats);
  assign round_last_beat = header_only ? header : payload_last;
  assign job_last_round = !multicast || (READS_W'(round_r) == i_job.reads - READS_W'(1));

  assign beat_valid = i_rbeat_valid[job.bank];
  assign beat = i_rbeat[job.bank];

  // A round's header waits in the output register until the round's first
  // beat is offered, and leaves in the cycle that beat is loaded behind it.
  // The bank's early flag, registered here, tells that cycle, so the bank's
  // valid never reaches the port FIFOs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soon_r <= '0;
    end else begin
      soon_r <= i_rbeat_soon;
    end
  end

  assign out_ports = ((i_port_ready | ~out_mask_r) == '1);
  assign out_take = out_valid_r && out_ports && (!out_wait_r || soon_r[job.bank]);
  assign room = i_job_valid && (!out_valid_r || out_take);
  assign load = room && (header || beat_valid);

  assign o_job_pop = load && round_last_beat && job_last_round;
  assign o_end = o_job_pop;

  // Ready comes from the lane's own state and never waits for the bank's
  // valid, which would chain the bank's read lane into the port FIFOs.
  always_comb begin
    o_rbeat_ready = '0;
    if (room && !header) begin
      o_rbeat_ready[job.bank] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r    <= '0;
      position_r <= '0;
    end else if (load) begin
      if (round_last_beat) begin
        position_r <= '0;
        round_r    <= job_last_round ? '0 : round_r + ROUND_W'(1);
      end else begin
        position_r <= position_r + BEATS_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports and header of the round
  // ---------------------------------------------------------------------------
  logic     [NUM_PORTS-1:0]                 round_mask;
  logic     [NUM_PORTS-1:0][   CHILD_W-1:0] round_child;
  logic     [NUM_PORTS-1:0][EXT_PORT_W-1:0] round_ext_port;
  logic     [ NCHILD_W-1:0]                 remaining;
  kin_hdr_t                                 hdr;

  assign remaining = i_job.children - NCHILD_W'({round_r, 3'b000});

  always_comb begin
    round_mask     = '0;
    round_child    = '0;
    round_ext_port = '0;

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (multicast) begin
        round_mask[port]     = (remaining > NCHILD_W'(port));
        round_child[port]    = {round_r, PORT_IDX_W'(port)};
        round_ext_port[port] = i_job.child_port[{round_r, PORT_IDX_W'(port)}];
      end else if (replay || notice) begin
        round_mask[port]     = (job.child[PORT_IDX_W-1:0] == PORT_IDX_W'(port));
        round_child[port]    = job.child;
        round_ext_port[port] = i_job.child_port[job.child];
      end else begin
        round_mask[port]     = (job.seq[PORT_IDX_W-1:0] == PORT_IDX_W'(port));
        round_child[port]    = i_job.parent_child;
        round_ext_port[port] = i_job.parent_port;
      end
    end
  end

  // Child field stays zero here, each port fills in its own
  always_comb begin
    hdr = '0;
    hdr.magic = HDR_MAGIC;
    hdr.kind   = (multicast || replay) ? KIND_RESULT :
        notice ? KIND_RETRY : ack ? KIND_ACK : KIND_CONTRIB;
    hdr.opcode = job.opcode;
    hdr.dtype = job.dtype;
    hdr.group = job.entry[ENTRY_W-1:3];
    hdr.epoch = job.epoch;
    hdr.seq = job.seq;
    hdr.count = header_only ? '0 : job.count;
  end

  // ---------------------------------------------------------------------------
  // Payload keep and byte mask
  // ---------------------------------------------------------------------------
  logic [KEEP_W-1:0] last_keep;
  logic [KEEP_W-1:0] keep;
  logic [BEAT_W-1:0] byte_mask;

  always_comb begin
    for (int lane_byte = 0; lane_byte < KEEP_W; lane_byte++) begin
      last_keep[lane_byte] = (i_job.last_bytes == '0) ||
          (LAST_BYTES_W'(lane_byte) < i_job.last_bytes);
    end
    keep = payload_last ? last_keep : '1;
    for (int lane_byte = 0; lane_byte < KEEP_W; lane_byte++) begin
      byte_mask[8*lane_byte+:8] = {8{keep[lane_byte]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Lane output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= 1'b1;
    end else if (out_take) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wait_r <= 1'b0;
    end else if (load) begin
      out_wait_r <= header && !header_only;
    end else if (out_take) begin
      out_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_mask_r          <= round_mask;
      out_beat_r.header   <= header;
      out_beat_r.last     <= round_last_beat;
      out_beat_r.child    <= round_child;
      out_beat_r.ext_port <= round_ext_port;
      if (header) begin
        out_beat_r.keep <= '1;
        out_beat_r.data <= BEAT_W'(hdr);
      end else begin
        out_beat_r.keep <= keep;
        out_beat_r.data <= beat.data & byte_mask;
      end
    end
  end

  assign o_push = out_take ? out_mask_r : '0;
  assign o_beat = out_beat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_job_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid |-> (LANE == 1'b1) == (multicast || replay || notice) && job.kind <= JOB_RETRY);

  a_job_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !header_only |-> job.beats != '0 && int'(job.beats) <= MAX_BEATS &&
      i_job.reads != '0 && int'(i_job.reads) <= MAX_CHILDREN / NUM_PORTS);

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && !header |-> payload_index == beat.beat && beat.last == payload_last &&
      beat.lane == LANE);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_pop |=> i_job_valid && $stable(
      i_job
  ));

  a_round_has_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> out_mask_r != '0);

  a_header_only_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid && header_only |-> header);

  a_notice_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && notice |-> $onehot(
      round_mask
  ) && round_last_beat && job_last_round);

  a_rbeat_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rbeat_ready & i_rbeat_valid) != '0 |-> load && !header);

  a_rbeat_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && !header |-> o_rbeat_ready[job.bank]);

  // The header leaves with the round's first beat loaded behind it
  a_header_with_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_take && out_wait_r |-> load && payload_index == '0);

  // Nothing of the bank is taken while a header waits, so its early flag holds
  a_wait_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_wait_r && !out_take |-> o_rbeat_ready == '0);

  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && !out_take |=> out_valid_r && $stable(
      out_beat_r
  ) && $stable(
      out_mask_r
  ));
`endif

endmodule
