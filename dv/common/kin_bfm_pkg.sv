// =============================================================================
// kin_bfm_pkg.sv : shared state of the switch-port models
// =============================================================================

package kin_bfm_pkg;

  import kin_pkg::*;
  import kin_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Receive port driver
  // ---------------------------------------------------------------------------
  class kin_driver_state;
    int        port;
    int        round_trip;
    int        idle_percent;
    bit        random_vc;
    bit        hold;
    bit        eager;

    kin_packet pending[NUM_VCS][$];
    kin_packet active[NUM_VCS];
    int        beat_index[NUM_VCS];
    int        credits[NUM_VCS];
    int        engine_credits[NUM_VCS];
    longint    credit_due[NUM_VCS][$];
    kin_packet done[$];

    // First and last beats of packets waiting in the engine's credit FIFO, by
    // the count of beats taken with credit before them
    longint    fifo_in[NUM_VCS];
    longint    fifo_out[NUM_VCS];
    kin_packet fifo_marked[NUM_VCS][$];
    longint    fifo_mark_at[NUM_VCS][$];

    longint    beats_sent[NUM_VCS];
    longint    packets_sent[NUM_VCS];
    longint    packets_abandoned;
    longint    credit_pulses[NUM_VCS];
    longint    no_credit_beats;
    longint    maybe_no_credit_beats;
    longint    credit_stall_cycles;
    longint    last_beat_cycle;

    function new(input int port_index);
      port         = port_index;
      round_trip   = 10;
      idle_percent = 0;
      random_vc    = 1'b1;
      hold         = 1'b0;
      eager        = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        active[v]         = null;
        fifo_in[v]        = 0;
        fifo_out[v]       = 0;
        credits[v]        = 0;
        engine_credits[v] = 0;
        beat_index[v]     = 0;
      end
      last_beat_cycle = 0;
      clear_counts();
    endfunction

    function automatic void send(kin_packet packet);
      packet.port = port;
      if (packet.data.size() == 0) packet.finish();
      pending[packet.vc].push_back(packet);
    endfunction

    function automatic bit idle();
      return pending[0].size() == 0 && pending[1].size() == 0 && active[0] == null && active[1] == null;
    endfunction

    function automatic void clear_counts();
      for (int v = 0; v < NUM_VCS; v++) begin
        beats_sent[v]    = 0;
        packets_sent[v]  = 0;
        credit_pulses[v] = 0;
      end
      packets_abandoned     = 0;
      no_credit_beats       = 0;
      maybe_no_credit_beats = 0;
      credit_stall_cycles   = 0;
    endfunction

    function automatic void flush();
      for (int v = 0; v < NUM_VCS; v++) begin
        pending[v].delete();
        active[v] = null;
      end
    endfunction

    function automatic kin_packet next_packet(input int vc);
      if (active[vc] != null) return active[vc];
      if (pending[vc].size() != 0) return pending[vc][0];
      return null;
    endfunction

    function automatic bit can_send(input int vc);
      kin_packet packet;
      packet = next_packet(vc);
      if (packet == null || hold) return 1'b0;
      return credits[vc] > 0 || packet.ignore_credit;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Transmit port monitor
  // ---------------------------------------------------------------------------
  // Ready mode 0 holds tready high, 1 drives it randomly with ready_percent,
  // 2 holds it low, and 3 takes ready_budget more beats and then holds it low.
  // credit_hold keeps back every credit pulse of its channel, the allotment
  // given at the rise of link-ready included.
  class kin_monitor_state;
    int        port;
    int        ready_mode;
    int        ready_percent;
    int        allotment[NUM_VCS];
    int        round_trip;
    int        credit_period;
    int        ready_budget;
    bit        credit_hold[NUM_VCS];

    kin_packet received[$];
    kin_packet assembling[NUM_VCS];
    int        held[NUM_VCS];
    int        owed[NUM_VCS];
    longint    return_due[NUM_VCS][$];
    int        period_count[NUM_VCS];
    bit        link_seen;

    longint    beats[NUM_VCS];
    longint    packets[NUM_VCS];
    longint    first_beat_cycle;

    function new(input int port_index);
      port          = port_index;
      ready_mode    = 0;
      ready_percent = 50;
      allotment     = '{32, 32};
      round_trip    = 8;
      credit_period = 1;
      ready_budget  = 0;
      link_seen     = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        assembling[v]   = null;
        held[v]         = 0;
        owed[v]         = 0;
        period_count[v] = 0;
      end
      clear_counts();
    endfunction

    function automatic void clear_counts();
      for (int v = 0; v < NUM_VCS; v++) begin
        beats[v]   = 0;
        packets[v] = 0;
      end
      first_beat_cycle = -1;
    endfunction
  endclass

endpackage
