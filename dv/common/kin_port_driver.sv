// =============================================================================
// kin_port_driver.sv : switch-core side of one engine receive port
// =============================================================================

module kin_port_driver
  import kin_pkg::*;
  import kin_model_pkg::*;
  import kin_bfm_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  output logic               o_tvalid,
  input  logic               i_tready,
  output logic [BEAT_W-1:0]  o_tdata,
  output logic [KEEP_W-1:0]  o_tkeep,
  output logic               o_tlast,
  output kin_tuser_t         o_tuser,
  input  logic [NUM_VCS-1:0] i_credit,
  input  logic               i_link_ready
);

  localparam int ALLOT[NUM_VCS] = '{CONTRIB_FIFO_DEPTH, RESULT_FIFO_DEPTH};

  kin_driver_state state;
  longint          cycle;
  bit              link_seen;
  int              last_vc;
  int              driving_vc;

  initial begin
    o_tvalid  = 1'b0;
    o_tdata   = '0;
    o_tkeep   = '0;
    o_tlast   = 1'b0;
    o_tuser   = '0;
    cycle     = 0;
    link_seen = 1'b0;
    last_vc   = 1;
  end

  always @(posedge i_clk) begin
    int chosen;
    int eager_vc;
    bit pulse[NUM_VCS];
    cycle++;
    for (int v = 0; v < NUM_VCS; v++) pulse[v] = i_credit[v];

    // Full allotment on the rise of link-ready, ahead of a beat taken at once
    if (i_link_ready && i_rst_n && !link_seen) begin
      link_seen = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) begin
        state.credits[v]        = ALLOT[v];
        state.engine_credits[v] = ALLOT[v];
      end
    end

    // Beat of the cycle that just ended
    if (o_tvalid && i_tready && i_link_ready && i_rst_n) begin
      int        v;
      kin_packet packet;
      v = driving_vc;
      // First beat offered before link-ready rose
      if (state.active[v] == null) begin
        state.active[v]     = state.pending[v].pop_front();
        state.beat_index[v] = 0;
        if (state.credits[v] > 0) state.credits[v]--;
      end
      packet = state.active[v];
      // A beat without credit is dropped on arrival and takes no credit
      if (state.engine_credits[v] + int'(pulse[v]) <= 0) begin
        state.no_credit_beats++;
      end else begin
        if (state.engine_credits[v] <= 0) state.maybe_no_credit_beats++;
        state.engine_credits[v]--;
        if (state.beat_index[v] == 0 || state.beat_index[v] == packet.data.size() - 1) begin
          state.fifo_marked[v].push_back(packet);
          state.fifo_mark_at[v].push_back(state.fifo_in[v]);
        end
        state.fifo_in[v]++;
      end
      state.beats_sent[v]++;
      state.last_beat_cycle = cycle;
      if (state.beat_index[v] == 0) packet.first_cycle = cycle;
      state.beat_index[v]++;
      if (state.beat_index[v] == packet.data.size()) begin
        packet.last_cycle = cycle;
        state.packets_sent[v]++;
        state.done.push_back(packet);
        state.active[v] = null;
      end
    end

    // Link-ready protocol
    if (!i_link_ready || !i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (state.active[v] != null) state.packets_abandoned++;
        state.active[v]         = null;
        state.credits[v]        = 0;
        state.engine_credits[v] = 0;
        state.credit_due[v].delete();
        state.fifo_in[v]  = 0;
        state.fifo_out[v] = 0;
        state.fifo_marked[v].delete();
        state.fifo_mark_at[v].delete();
      end
      link_seen = 1'b0;
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (pulse[v]) begin
          state.credit_pulses[v]++;
          state.engine_credits[v]++;
          state.credit_due[v].push_back(cycle + state.round_trip);
          state.fifo_out[v]++;
          while (state.fifo_mark_at[v].size() != 0 && state.fifo_mark_at[v][0] < state.fifo_out[v]) begin
            kin_packet left;
            void'(state.fifo_mark_at[v].pop_front());
            left = state.fifo_marked[v].pop_front();
            if (left.header_exit < 0) begin
              left.header_exit = cycle;
              if (left.data.size() == 1) left.tail_exit = cycle;
              if (left.trace) $display("driver: cycle %0d port %0d header left the FIFO: %s", cycle, state.port,
                                       left.describe());
            end else begin
              left.tail_exit = cycle;
            end
          end
        end
        while (state.credit_due[v].size() != 0 && state.credit_due[v][0] <= cycle) begin
          void'(state.credit_due[v].pop_front());
          state.credits[v]++;
        end
      end
    end

    // Next beat, channels interleaved beat by beat
    chosen = -1;
    eager_vc = -1;
    if (!link_seen && i_rst_n && state.eager && !state.hold) begin
      if (state.pending[0].size() != 0) eager_vc = 0;
      else if (state.pending[1].size() != 0) eager_vc = 1;
    end else if (link_seen && i_rst_n && ($urandom_range(99) >= state.idle_percent)) begin
      bit ok0;
      bit ok1;
      ok0 = state.can_send(0);
      ok1 = state.can_send(1);
      if (ok0 && ok1) chosen = state.random_vc ? int'($urandom_range(1)) : 1 - last_vc;
      else if (ok0) chosen = 0;
      else if (ok1) chosen = 1;
      if (!ok0 && !state.hold && state.next_packet(0) != null) state.credit_stall_cycles++;
    end

    if (chosen >= 0) begin
      kin_packet packet;
      int        b;
      if (state.active[chosen] == null) begin
        state.active[chosen]     = state.pending[chosen].pop_front();
        state.beat_index[chosen] = 0;
      end
      packet = state.active[chosen];
      b      = state.beat_index[chosen];
      if (state.credits[chosen] > 0) state.credits[chosen]--;
      last_vc          = chosen;
      driving_vc       = chosen;
      o_tvalid         <= 1'b1;
      o_tdata          <= packet.data[b];
      o_tkeep          <= packet.keep[b];
      o_tlast          <= packet.last[b];
      o_tuser.vc       <= 1'(packet.vc);
      o_tuser.ext_port <= EXT_PORT_W'(packet.ext_port);
      o_tuser.poison   <= packet.last[b] && packet.poison;
    end else if (eager_vc >= 0) begin
      // Header offered while link-ready is low, taken in its first cycle
      kin_packet packet;
      packet           = state.pending[eager_vc][0];
      driving_vc       = eager_vc;
      o_tvalid         <= 1'b1;
      o_tdata          <= packet.data[0];
      o_tkeep          <= packet.keep[0];
      o_tlast          <= packet.last[0];
      o_tuser.vc       <= 1'(packet.vc);
      o_tuser.ext_port <= EXT_PORT_W'(packet.ext_port);
      o_tuser.poison   <= packet.last[0] && packet.poison;
    end else begin
      o_tvalid <= 1'b0;
      o_tdata  <= '0;
      o_tkeep  <= '0;
      o_tlast  <= 1'b0;
      o_tuser  <= '0;
    end
  end

endmodule
