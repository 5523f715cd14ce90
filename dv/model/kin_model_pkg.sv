// =============================================================================
// kin_model_pkg.sv : transaction-level reference model of the engine
// =============================================================================

package kin_model_pkg;

  import kin_pkg::*;

  `include "kin_model_arith.svh"

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [KEEP_W-1:0] keep_t;

  // ---------------------------------------------------------------------------
  // Failure report
  // ---------------------------------------------------------------------------
  function automatic void kin_fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  // ---------------------------------------------------------------------------
  // Format helpers
  // ---------------------------------------------------------------------------
  function automatic int elem_bytes(input int dtype);
    case (dtype)
      DT_FP32, DT_INT32: return 4;
      DT_BF16, DT_FP16:  return 2;
      default:           return 1;
    endcase
  endfunction

  function automatic int beats_of(input int count, input int dtype);
    return (count * elem_bytes(dtype) + KEEP_W - 1) / KEEP_W;
  endfunction

  function automatic int last_bytes(input int count, input int dtype);
    return count * elem_bytes(dtype) - KEEP_W * (beats_of(count, dtype) - 1);
  endfunction

  function automatic int max_elements(input int dtype);
    return MAX_BEATS * KEEP_W / elem_bytes(dtype);
  endfunction

  function automatic keep_t keep_mask(input int bytes);
    keep_t mask;
    mask = '0;
    for (int k = 0; k < bytes; k++) mask[k] = 1'b1;
    return mask;
  endfunction

  function automatic beat_t byte_mask(input int bytes);
    beat_t mask;
    mask = '0;
    for (int k = 0; k < bytes; k++) mask[8*k+:8] = 8'hFF;
    return mask;
  endfunction

  function automatic int result_child_of(input int seq, input int group, input int children);
    int width;
    width = (children < 8) ? children : 8;
    return ((seq + group) % 8) % width;
  endfunction

  function automatic string drop_name(input int reason);
    kin_drop_e value;
    value = kin_drop_e'(reason);
    return value.name();
  endfunction

  // ---------------------------------------------------------------------------
  // Packet
  // ---------------------------------------------------------------------------
  typedef class kin_job;
  typedef class kin_alt;

  // Beat 0 is the header. The beat lists are built by finish() and can then be
  // edited to make length, tkeep and tlast faults.
  class kin_packet;
    kin_hdr_t          hdr;
    beat_t             header_high;
    beat_t             payload[$];
    int                vc;
    int                ext_port;
    bit                poison;
    bit                ignore_credit;
    int                port;
    longint            first_cycle;
    longint            last_cycle;
    longint            header_exit;
    longint            tail_exit;
    bit                trace;
    bit                optional;
    bit                retransmission;
    int                forced_outcome;
    bit                stopped;
    bit                delivered;
    longint            not_before;
    kin_job            job;
    kin_packet         answer;
    kin_packet         in_flight[$];
    bit                charge_open;
    kin_alt            alt;
    bit                maybe_duplicate;
    int                outcome;
    beat_t             data[$];
    keep_t             keep[$];
    bit                last[$];

    function new();
      hdr         = '0;
      header_high = '0;
      hdr.magic   = HDR_MAGIC;
      forced_outcome = -1;
      header_exit    = -1;
      tail_exit      = -1;
      trace          = 1'b0;
      stopped        = 1'b0;
      delivered      = 1'b0;
      not_before     = -1;
      job            = null;
      answer         = null;
      charge_open    = 1'b0;
      alt            = null;
      maybe_duplicate = 1'b0;
      outcome        = -1;
    endfunction

    function automatic int beats();
      return beats_of(int'(hdr.count), int'(hdr.dtype));
    endfunction

    function automatic void finish();
      beat_t head;
      data.delete();
      keep.delete();
      last.delete();
      head           = header_high;
      head[HDR_W-1:0] = hdr;
      data.push_back(head);
      keep.push_back({{(KEEP_W - 16) {1'b0}}, 16'hFFFF});
      last.push_back(payload.size() == 0);
      foreach (payload[b]) begin
        data.push_back(payload[b]);
        keep.push_back((b == payload.size() - 1) ?
                       keep_mask(last_bytes(int'(hdr.count), int'(hdr.dtype))) : '1);
        last.push_back(b == payload.size() - 1);
      end
    endfunction

    function automatic kin_packet copy();
      kin_packet other;
      other = new();
      other.hdr           = hdr;
      other.header_high   = header_high;
      other.payload       = payload;
      other.vc            = vc;
      other.ext_port      = ext_port;
      other.poison        = poison;
      other.ignore_credit = ignore_credit;
      other.port          = port;
      other.optional      = optional;
      other.forced_outcome = forced_outcome;
      other.stopped       = stopped;
      other.data          = data;
      other.keep          = keep;
      other.last          = last;
      return other;
    endfunction

    function automatic string describe();
      return $sformatf("port %0d vc %0d kind %0d group %0d epoch %0d seq %0d child %0d count %0d ext %0d",
                       port, vc, hdr.kind, hdr.group, hdr.epoch, hdr.seq, hdr.child, hdr.count,
                       ext_port);
    endfunction
  endclass

  // Outcome the engine may have chosen instead of the model's, which moves
  // the counted reasons of one or two packets together. Two alternatives that
  // move the same copy exclude each other, and the leader of such a pair is
  // the one opened first.
  class kin_alt;
    bit        live;
    kin_alt    other;
    bit        leader;
    kin_packet packet[$];
    int        from[$];
    int        to[$];

    function new();
      live   = 1'b1;
      other  = null;
      leader = 1'b0;
    endfunction

    function automatic void move(kin_packet copy, input int from_reason, input int to_reason);
      packet.push_back(copy);
      from.push_back(from_reason);
      to.push_back(to_reason);
      copy.alt = this;
    endfunction

    function automatic string signature();
      string text;
      text = "";
      foreach (packet[i]) text = {text, $sformatf("%0d:%0d>%0d ", packet[i].port, from[i], to[i])};
      return text;
    endfunction
  endclass

  // Payload of a contribution, with junk beyond the count that the engine must
  // ignore
  function automatic void fill_payload(kin_packet packet, input bit junk);
    int    beats;
    beat_t value;
    beats = packet.beats();
    packet.payload.delete();
    for (int b = 0; b < beats; b++) begin
      for (int w = 0; w < BEAT_W / 32; w++) value[32*w+:32] = $urandom();
      if (b == beats - 1 && !junk) value &= byte_mask(last_bytes(int'(packet.hdr.count), int'(packet.hdr.dtype)));
      packet.payload.push_back(value);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Group context
  // ---------------------------------------------------------------------------
  class kin_context;
    int epoch;
    int start_seq;
    int children;
    int opcode;
    int dtype;
    bit root;
    int parent_port;
    int parent_child;
    int child_port[MAX_CHILDREN];
    int reserve;
    int timeout;

    function new();
      epoch        = 0;
      start_seq    = 0;
      children     = 1;
      opcode       = OP_SUM;
      dtype        = DT_FP32;
      root         = 1'b1;
      parent_port  = 0;
      parent_child = 0;
      foreach (child_port[c]) child_port[c] = c;
      reserve      = 0;
      timeout      = 0;
    endfunction

    function automatic kin_context copy();
      kin_context other;
      other = new();
      other.epoch        = epoch;
      other.start_seq    = start_seq;
      other.children     = children;
      other.opcode       = opcode;
      other.dtype        = dtype;
      other.root         = root;
      other.parent_port  = parent_port;
      other.parent_child = parent_child;
      other.child_port   = child_port;
      other.reserve      = reserve;
      other.timeout      = timeout;
      return other;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Replicator job
  // ---------------------------------------------------------------------------
  typedef enum int {
    JOB_MULTICAST,
    JOB_REPLAY,
    JOB_SEND_UP,
    JOB_RESEND,
    JOB_ACK,
    JOB_NOTICE
  } job_kind_e;

  // The packets one job sends. A job stays open until its last packet has been
  // seen or its expectations are dropped, which bounds the engine's queue from
  // above.
  class kin_job;
    job_kind_e kind;
    int        group;
    int        seq;
    int        vc;
    int        child;
    int        pending;
    longint    end_cycle;
    kin_packet packets[$];

    function new(input job_kind_e job_kind, input int g, input int job_seq, input int job_child);
      kind      = job_kind;
      group     = g;
      seq       = job_seq;
      child     = job_child;
      vc        = (job_kind == JOB_MULTICAST || job_kind == JOB_REPLAY || job_kind == JOB_NOTICE) ? VC_RESULT :
                  VC_CONTRIB;
      pending   = 0;
      end_cycle = -1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Chunk tracker entry
  // ---------------------------------------------------------------------------
  typedef enum int {
    ENTRY_COLLECT,
    ENTRY_FINAL,
    ENTRY_PARTIAL,
    ENTRY_ACKED
  } entry_state_e;

  class kin_entry;
    int           seq;
    entry_state_e state;
    bit           seen[MAX_CHILDREN];
    bit           stored[MAX_CHILDREN];
    bit           acked[MAX_CHILDREN];
    int           count;
    int           epoch;
    bit           uncertain;
    kin_packet    operand[MAX_CHILDREN];
    kin_packet    tentative[MAX_CHILDREN][$];
    kin_packet    refusals[MAX_CHILDREN][$];
    kin_packet    doubtful[MAX_CHILDREN][$];
    kin_packet    admitted[MAX_CHILDREN];
    bit           reopen[MAX_CHILDREN];
    bit           informed[MAX_CHILDREN];
    bit           overturned;
    bit           engine_done;
    bit           refused_child[MAX_CHILDREN];
    longint       refused_at;
    longint       charge_first;
    int           refused_count;
    bit           resend_marked;
    kin_packet    repeats[$];
    kin_packet    partial_repeats[$];
    longint       resend_first;
    longint       resend_last;
    longint       landing_from;
    longint       landing_to;
    kin_packet    last_ack;
    kin_packet    answer_open;
    beat_t        result[$];
    kin_job       jobs[$];

    function new(input int first_seq);
      seq = first_seq;
      clear();
    endfunction

    function automatic void clear();
      state     = ENTRY_COLLECT;
      count     = 0;
      uncertain = 1'b0;
      foreach (seen[c]) begin
        seen[c]    = 1'b0;
        stored[c]  = 1'b0;
        acked[c]   = 1'b0;
        operand[c] = null;
      end
      forget_refusals();
      engine_done = 1'b0;
      resend_marked = 1'b0;
      repeats.delete();
      partial_repeats.delete();
      resend_first = -1;
      resend_last  = -1;
      landing_from = -1;
      landing_to   = -1;
      last_ack    = null;
      answer_open = null;
      result.delete();
      jobs.delete();
    endfunction

    // Discard: the seen bitmap survives, so the release it raised is not
    // raised again when the retransmissions arrive
    function automatic void restart();
      state     = ENTRY_COLLECT;
      count     = 0;
      uncertain = 1'b0;
      foreach (stored[c]) begin
        stored[c]  = 1'b0;
        acked[c]   = 1'b0;
        operand[c] = null;
      end
      forget_refusals();
      engine_done   = 1'b0;
      resend_marked = 1'b0;
      repeats.delete();
      partial_repeats.delete();
      resend_first = -1;
      resend_last  = -1;
      landing_from = -1;
      landing_to   = -1;
      answer_open  = null;
      result.delete();
    endfunction

    function automatic void forget_refusals();
      foreach (tentative[c]) begin
        tentative[c].delete();
        refusals[c].delete();
        doubtful[c].delete();
        admitted[c]      = null;
        reopen[c]        = 1'b0;
        informed[c]      = 1'b0;
        refused_child[c] = 1'b0;
      end
      overturned    = 1'b0;
      refused_at    = -1;
      charge_first  = -1;
      refused_count = 0;
    endfunction

    function automatic bit any_stored();
      foreach (stored[c]) if (stored[c]) return 1'b1;
      return 1'b0;
    endfunction

    function automatic bit job_open(input job_kind_e kind, input int child = -1);
      foreach (jobs[j]) begin
        if (jobs[j].kind == kind && jobs[j].pending != 0 && (child < 0 || jobs[j].child == child)) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  class kin_group;
    bit         valid;
    kin_context ctx;
    kin_entry   entry[ENTRIES_PER_GROUP];
    int         charged[NUM_BANKS];
    kin_job     open_jobs[$];
  endclass

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Outcomes are decided when a packet has been sent in full. A chunk charge
  // is decided on the accounts as the model holds them, and also with the
  // slots of recent frees not yet returned in the engine and of recent charges
  // not yet made there. Where the readings differ the charge is uncertain: the
  // model admits the contribution, and a retry notice for it from the engine
  // turns it into a refusal.
  class kin_model;
    // Job queue places per channel, and the margin kept below the half-free
    // bound for headers of other ports that the engine saw first
    localparam int JOB_PLACES = 16;

    // Cycles either side of the parent's result's header exit, and after its
    // tail exit, within which a copy's header may have met it either way
    localparam int LAND_MARGIN = 2;
    localparam int LAND_TAIL   = 16;
    localparam int JOB_MARGIN = 2;

    // Cycles over which a free of the model may still be pending in the
    // engine, over which a charge of the model may not yet have been decided
    // there, and between two headers of one entry that share a charge
    localparam int FREE_SETTLE   = 1000;
    localparam int CHARGE_SETTLE = 8;
    localparam int FOLLOW_CYCLES = 3;

    // Cycles after the header of a chunk's charging copy within which a copy
    // of another child may have followed that charge in the engine, because
    // the engine decides at the header and the model at the last beat
    localparam int CHARGE_OPEN = 64;

    typedef struct {
      longint    at;
      longint    header;
      int        group;
      int        bank;
      int        slots;
      kin_packet source;
    } pool_event_t;

    // A claim the engine may hold and the model not. charge is the arrival
    // of the uncertain charge that may have taken or kept it, taken that of
    // the refusal that began it, key and open its order (engine_order), and
    // sure tells that the claim stands once that charge is known refused.
    typedef struct {
      int     bank;
      int     group;
      int     slots;
      longint ends;
      longint taken;
      longint charge;
      longint key;
      bit     open;
      bit     sure;
    } maybe_claim_t;

    // Operand slots of a complete chunk, freed in the model at completion and
    // in the engine as the reduction reads them
    typedef struct {
      int group;
      int seq;
      int bank;
      int slots;
    } operand_hold_t;

    // Installs whose check the engine may have made before or after a
    // charge that the model decides later
    typedef struct {
      int     group;
      int     banks;
      int     reserve;
      bit     taken;
      longint from;
      longint to;
    } install_event_t;

    kin_group       group[NUM_GROUPS];
    int             fair_num;
    longint         predicted[NUM_PORTS][NUM_DROP_REASONS];
    kin_alt         alts[$];
    longint         maybe_replay[NUM_PORTS];
    longint         maybe_unexpected[NUM_PORTS];
    longint         packets_in[NUM_PORTS];
    longint         results_final;
    kin_packet      expected[string][$];
    int             expected_required;
    longint         matched;
    bit             verbose;
    bit             replay_optional;
    bit             queue_held;
    int             jobs_open[NUM_VCS];
    longint         jobs_closed[NUM_VCS][$];
    longint         replays_optional;

    // Chunk charges, claims and notices
    int             claim_time;
    int             resend_delay;
    longint         time_origin;
    int             pool_margin;
    int             claim_group[NUM_BANKS];
    int             claim_slots[NUM_BANKS];
    longint         claim_until[NUM_BANKS];
    longint         claim_at[NUM_BANKS];
    longint         claim_key[NUM_BANKS];
    bit             claim_open[NUM_BANKS];
    bit             claim_doubt[NUM_BANKS];
    int             misfit[NUM_BANKS];
    int             misfit_readings;
    int             misfit_group;
    longint         misfit_at;
    longint         claims_taken;
    longint         now;
    pool_event_t    pool_events[$];
    operand_hold_t  operand_holds[$];
    maybe_claim_t   maybe_claim[$];
    install_event_t install_events[$];
    install_event_t install_pending;
    kin_packet      flight[$];
    longint         charges_unsure;
    longint         refusals_predicted;
    longint         refusals_seen;
    longint         notices_expected;
    longint         resends_marked;

    // Outcomes changed once the engine showed its choice, for the error log
    // the testbench expects, and the counts of each kind of change
    kin_packet      relabel_packet[$];
    kin_packet      alt_joined[$];
    int             relabel_from[$];
    int             relabel_to[$];
    longint         refusals_overturned;
    longint         admissions_overturned;
    longint         duplicates_overturned;
    longint         timeouts_followed;
    string          note;

    function new();
      foreach (group[g]) begin
        group[g]       = new();
        group[g].valid = 1'b0;
        group[g].ctx   = new();
      end
      fair_num = 8;
      reset();
    endfunction

    // Reset of the engine
    function automatic void reset();
      foreach (group[g]) begin
        group[g].valid = 1'b0;
        group[g].open_jobs.delete();
        foreach (group[g].charged[k]) group[g].charged[k] = 0;
      end
      foreach (predicted[p, r]) predicted[p][r] = 0;
      alts.delete();
      foreach (maybe_replay[p]) maybe_replay[p] = 0;
      foreach (maybe_unexpected[p]) maybe_unexpected[p] = 0;
      foreach (packets_in[p]) packets_in[p] = 0;
      foreach (jobs_open[v]) begin
        jobs_open[v] = 0;
        jobs_closed[v].delete();
      end
      results_final     = 0;
      replays_optional  = 0;
      expected.delete();
      expected_required = 0;
      fair_num          = 8;
      replay_optional   = 1'b0;
      queue_held        = 1'b0;
      claim_time        = 64;
      resend_delay      = 16;
      time_origin       = 0;
      pool_margin       = 0;
      foreach (claim_group[k]) begin
        claim_group[k] = -1;
        claim_slots[k] = 0;
        claim_until[k] = 0;
        claim_at[k]    = 0;
        claim_key[k]   = 0;
        claim_open[k]  = 1'b0;
        claim_doubt[k] = 1'b0;
        misfit[k]      = 0;
      end
      misfit_readings    = 0;
      misfit_group       = -1;
      misfit_at          = -1;
      claims_taken       = 0;
      now                = 0;
      pool_events.delete();
      operand_holds.delete();
      maybe_claim.delete();
      install_events.delete();
      flight.delete();
      install_pending    = '{-1, 0, 0, 1'b0, -1, -1};
      charges_unsure     = 0;
      refusals_predicted = 0;
      refusals_seen      = 0;
      notices_expected   = 0;
      resends_marked     = 0;
      relabel_packet.delete();
      alt_joined.delete();
      relabel_from.delete();
      relabel_to.delete();
      refusals_overturned   = 0;
      admissions_overturned = 0;
      duplicates_overturned = 0;
      timeouts_followed     = 0;
      note                  = "";
    endfunction

    // Moves one packet's predicted outcome once the engine has shown another
    function automatic void relabel(kin_packet packet, input kin_drop_e from, input kin_drop_e to);
      if (packet.alt != null) begin
        packet.alt.live = 1'b0;
        if (packet.alt.other != null) packet.alt.other.live = 1'b0;
      end
      predicted[packet.port][from]--;
      predicted[packet.port][to]++;
      relabel_packet.push_back(packet);
      relabel_from.push_back(int'(from));
      relabel_to.push_back(int'(to));
      if (verbose) begin
        $display("model: cycle %0d relabelled %s -> %s: %s", now, from.name(), to.name(), packet.describe());
      end
    endfunction

    // Open alternatives. A copy admitted on an uncertain charge may have been
    // refused without a notice, a refusal may have been a duplicate of the
    // older copy, and so on. Once a later copy of the same chunk and child
    // comes, the alternative refusal carries that copy's admission with it.
    function automatic void open_alt(kin_packet packet, input kin_drop_e from, input kin_drop_e to);
      kin_alt alt;
      alt = new();
      alt.move(packet, int'(from), int'(to));
      alts.push_back(alt);
    endfunction

    function automatic bit chain_alt(kin_packet first, kin_packet later, input kin_drop_e later_reason);
      kin_alt alt;
      if (first == null || later == null || first.outcome != int'(DROP_NONE) || later.alt != null) return 1'b0;
      alt = first.alt;
      if (alt != null && (!alt.live || alt.packet.size() != 1)) return 1'b0;
      if (alt == null) begin
        alt = new();
        alt.move(first, int'(DROP_NONE), int'(DROP_NO_SPACE));
        alts.push_back(alt);
        alt_joined.push_back(first);
      end
      alt.move(later, int'(later_reason), int'(DROP_NONE));
      if (verbose) $display("model: cycle %0d %s may be the first admitted copy", now, later.describe());
      return 1'b1;
    endfunction

    // Where a child's later copy may be the chunk's first admitted one, the
    // repeats of other children decided before it may have found the chunk
    // still collecting. Each such replay may then have been a duplicate.
    function automatic void replays_before(kin_entry entry, input int child);
      foreach (entry.doubtful[c]) begin
        if (c == child) continue;
        foreach (entry.doubtful[c][i]) begin
          kin_packet copy;
          kin_alt    alt;
          copy = entry.doubtful[c][i];
          if (copy.outcome != int'(DROP_REPLAY) || copy.maybe_duplicate) continue;
          copy.maybe_duplicate = 1'b1;
          alt = new();
          alt.move(copy, int'(DROP_REPLAY), int'(DROP_DUPLICATE));
          alts.push_back(alt);
          alt_joined.push_back(copy);
        end
      end
    endfunction

    // A stored child's retransmission decided after later copies of other
    // children that may be their chunk's first admitted ones may find the
    // chunk with every child stored and its result not yet final, where it is
    // a duplicate. A copy that may itself be the first admitted one of its
    // child takes this alternative as the rival of its chain.
    function automatic void duplicate_after(kin_entry entry, kin_packet packet, input int children);
      kin_alt alt;
      kin_alt chain;
      bit     completed;
      int     child;
      child = packet.hdr.child;
      if (packet.maybe_duplicate || entry.admitted[child] == null ||
          entry.admitted[child].outcome != int'(DROP_NONE)) begin
        return;
      end
      completed = 1'b0;
      for (int c = 0; c < children; c++) begin
        kin_packet first;
        if (c == child) continue;
        first = entry.admitted[c];
        if (first == null || first.alt == null || !first.alt.live || first.alt.packet.size() != 2) continue;
        if (first.alt.packet[0] == first && first.alt.to[1] == int'(DROP_NONE)) completed = 1'b1;
      end
      if (!completed) return;

      chain = packet.alt;
      if (chain != null && (!chain.live || chain.other != null)) return;
      packet.maybe_duplicate = 1'b1;
      alt = new();
      alt.move(packet, int'(DROP_REPLAY), int'(DROP_DUPLICATE));
      if (chain != null) begin
        chain.other  = alt;
        chain.leader = 1'b1;
        alt.other    = chain;
      end
      alts.push_back(alt);
      if (verbose) $display("model: cycle %0d %s may find its chunk complete and not final", now, packet.describe());
    endfunction

    // Settles an alternative from what the engine showed, here its error log
    function automatic void close_alt(kin_alt alt, input bit taken);
      if (alt == null || !alt.live) return;
      alt.live = 1'b0;
      if (!taken) return;
      foreach (alt.packet[m]) begin
        relabel(alt.packet[m], kin_drop_e'(alt.from[m]), kin_drop_e'(alt.to[m]));
        alt.packet[m].outcome = alt.to[m];
      end
    endfunction

    // Reason the packet has if its open alternative is taken, or -1
    function automatic int alt_reason(kin_packet packet);
      if (packet == null || packet.alt == null || !packet.alt.live) return -1;
      foreach (packet.alt.packet[m]) if (packet.alt.packet[m] == packet) return packet.alt.to[m];
      return -1;
    endfunction

    function automatic int open_alternatives();
      int total;
      total = 0;
      foreach (alts[i]) if (alts[i].live) total++;
      return total;
    endfunction

    // True when the counters seen are the predicted ones with some choice of
    // the open alternatives taken. Alternatives of equal moves are counted
    // together, and ports that no alternative joins are decided apart. A pair
    // of rival alternatives gives two kinds with a shared count, of which at
    // most that count are taken together.
    localparam longint ALT_SEARCH_LIMIT = 64'd20000000;

    function automatic bit port_allowed(input int port, input longint seen[NUM_DROP_REASONS],
                                        input longint delta[NUM_DROP_REASONS]);
      longint want[NUM_DROP_REASONS];
      foreach (want[r]) want[r] = predicted[port][r] + delta[r];
      foreach (want[r]) begin
        if (r == int'(DROP_NO_CREDIT) || r == int'(DROP_DUPLICATE) || r == int'(DROP_REPLAY)) continue;
        if (seen[r] != want[r]) return 1'b0;
      end

      // A repeat answered as a duplicate may have been decided as a replay
      // once its chunk completed
      if (seen[DROP_DUPLICATE] + seen[DROP_REPLAY] != want[DROP_DUPLICATE] + want[DROP_REPLAY]) return 1'b0;
      return seen[DROP_REPLAY] >= want[DROP_REPLAY] && seen[DROP_REPLAY] <= want[DROP_REPLAY] + maybe_replay[port];
    endfunction

    function automatic bit counters_allowed(input longint seen[NUM_PORTS][NUM_DROP_REASONS], output string why);
      kin_alt kinds[$];
      int     counts[$];
      int     rival[$];
      int     index[string];
      int     component[NUM_PORTS];
      bit     done[NUM_PORTS];
      why = "";
      foreach (alts[i]) begin
        string key;
        bit    paired;
        if (!alts[i].live) continue;
        paired = alts[i].other != null && alts[i].other.live;
        if (paired && !alts[i].leader) continue;
        key = alts[i].signature();
        if (paired) key = {key, "or ", alts[i].other.signature()};
        if (!index.exists(key)) begin
          index[key] = kinds.size();
          kinds.push_back(alts[i]);
          counts.push_back(0);
          rival.push_back(paired ? kinds.size() : -1);
          if (paired) begin
            kinds.push_back(alts[i].other);
            counts.push_back(0);
            rival.push_back(-1);
          end
        end
        counts[index[key]]++;
        if (paired) counts[index[key] + 1]++;
      end

      // Ports joined by an alternative form one component
      foreach (component[p]) component[p] = p;
      foreach (kinds[i]) begin
        for (int m = 1; m < kinds[i].packet.size(); m++) begin
          int from_component;
          int to_component;
          from_component = component[kinds[i].packet[m].port];
          to_component   = component[kinds[i].packet[0].port];
          foreach (component[p]) if (component[p] == from_component) component[p] = to_component;
        end
      end
      foreach (done[p]) done[p] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        int     members[$];
        int     taken[$];
        longint delta[NUM_PORTS][NUM_DROP_REASONS];
        longint visits;
        bit     found;
        if (done[p]) continue;
        foreach (kinds[i]) if (component[kinds[i].packet[0].port] == component[p]) members.push_back(i);
        foreach (members[i]) taken.push_back(0);
        foreach (delta[q, r]) delta[q][r] = 0;
        found  = 1'b0;
        visits = 0;
        forever begin
          int digit;
          found = 1'b1;
          foreach (members[i]) begin
            if (rival[members[i]] < 0) continue;
            foreach (members[k]) begin
              if (members[k] == rival[members[i]] && taken[i] + taken[k] > counts[members[i]]) found = 1'b0;
            end
          end
          for (int q = 0; found && q < NUM_PORTS; q++) begin
            if (component[q] == component[p] && !port_allowed(q, seen[q], delta[q])) found = 1'b0;
          end
          if (found) break;
          visits++;
          if (visits > ALT_SEARCH_LIMIT) begin
            why = $sformatf("port %0d: %0d open alternatives too many to search", p, members.size());
            return 1'b0;
          end

          // Next choice, counted like an odometer
          digit = 0;
          while (digit < members.size() && taken[digit] == counts[members[digit]]) begin
            kin_alt alt;
            alt = kinds[members[digit]];
            foreach (alt.packet[m]) begin
              delta[alt.packet[m].port][alt.from[m]] += taken[digit];
              delta[alt.packet[m].port][alt.to[m]]   -= taken[digit];
            end
            taken[digit] = 0;
            digit++;
          end
          if (digit == members.size()) break;
          taken[digit]++;
          begin
            kin_alt alt;
            alt = kinds[members[digit]];
            foreach (alt.packet[m]) begin
              delta[alt.packet[m].port][alt.from[m]]--;
              delta[alt.packet[m].port][alt.to[m]]++;
            end
          end
        end
        if (!found) begin
          why = $sformatf("port %0d: no choice of %0d open alternatives gives the counters seen", p, members.size());
          foreach (members[i]) why = {why, $sformatf(", %0d of [%s]", counts[members[i]], kinds[members[i]].signature())};
          return 1'b0;
        end
        for (int q = 0; q < NUM_PORTS; q++) if (component[q] == component[p]) done[q] = 1'b1;
      end
      return 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Slot accounts
    // -------------------------------------------------------------------------
    function automatic int banks_used(input int g);
      return (group[g].ctx.children < NUM_BANKS) ? group[g].ctx.children : NUM_BANKS;
    endfunction

    function automatic int unfilled(input int g, input int bank);
      if (!group[g].valid || bank >= banks_used(g)) return 0;
      return (group[g].ctx.reserve > group[g].charged[bank]) ?
             group[g].ctx.reserve - group[g].charged[bank] : 0;
    endfunction

    function automatic int bank_charged(input int bank);
      int total;
      total = 0;
      foreach (group[g]) if (group[g].valid) total += group[g].charged[bank];
      return total;
    endfunction

    function automatic int bank_unfilled(input int bank, input int except);
      int total;
      total = 0;
      foreach (group[g]) if (g != except) total += unfilled(g, bank);
      return total;
    endfunction

    function automatic void charge(input int g, input int bank, input int slots, input longint header = -1,
                                   kin_packet source = null);
      group[g].charged[bank] += slots;
      if (group[g].charged[bank] < 0) kin_fail($sformatf("model: group %0d bank %0d account below zero", g, bank));
      pool_events.push_back('{now, header, g, bank, slots, source});
      while (pool_events.size() != 0 && pool_events[0].at < now - 2 * FREE_SETTLE) void'(pool_events.pop_front());
    endfunction

    // The reduction of a chunk has begun once its result or partial is seen
    // on a port, so its operand slots become an ordinary recent free. A seq of
    // -1 settles every chunk of the group.
    function automatic void settle_operands(input int g, input int seq);
      for (int i = operand_holds.size() - 1; i >= 0; i--) begin
        if (operand_holds[i].group != g || (seq >= 0 && operand_holds[i].seq != seq)) continue;
        pool_events.push_back('{now, -1, g, operand_holds[i].bank, -operand_holds[i].slots, null});
        operand_holds.delete(i);
      end
    endfunction

    function automatic int operands_held(input int g, input int bank);
      int total;
      total = 0;
      foreach (operand_holds[i]) begin
        if ((g < 0 || operand_holds[i].group == g) && operand_holds[i].bank == bank) total += operand_holds[i].slots;
      end
      return total;
    endfunction

    // Children of group g held in bank, m(b) of the slot accounts
    function automatic int children_in(input int g, input int bank);
      int n;
      n = group[g].ctx.children;
      return (n > bank) ? (n - bank - 1) / NUM_BANKS + 1 : 0;
    endfunction

    function automatic void charge_chunk(input int g, input int beats, input int sign, input longint header = -1,
                                         kin_packet source = null);
      for (int k = 0; k < banks_used(g); k++) charge(g, k, sign * children_in(g, k) * beats, header, source);
    endfunction

    // Charged slots of chunks still collecting that no payload has written
    function automatic int never_written(input int bank);
      int total;
      total = 0;
      foreach (group[g]) begin
        if (!group[g].valid || bank >= banks_used(g)) continue;
        foreach (group[g].entry[e]) begin
          kin_entry entry;
          entry = group[g].entry[e];
          if (entry == null || entry.state != ENTRY_COLLECT || entry.count == 0) continue;
          for (int c = bank; c < group[g].ctx.children; c += NUM_BANKS) begin
            if (!entry.stored[c]) total += beats_of(entry.count, group[g].ctx.dtype);
          end
        end
      end
      return total;
    endfunction

    // One bank's part of a chunk charge: 1 accepted, 0 refused because the
    // shared part does not fit, -1 refused by the fair share or a claim. A
    // claim other than the bank's own is passed as its owner and slots.
    function automatic int bank_verdict(input int g, input int bank, input int need, input int slack,
                                        input bit claim_on, output int shared_part, input int owner = -2,
                                        input int owner_slots = 0);
      int held;
      int reserve;
      int shared_free;
      int shared_use;
      int fair;
      held        = group[g].charged[bank];
      reserve     = group[g].ctx.reserve;
      shared_part = (held >= reserve) ? need : ((held + need > reserve) ? held + need - reserve : 0);
      if (shared_part == 0) return 1;
      shared_free = BANK_SLOTS - bank_charged(bank) - bank_unfilled(bank, -1) + slack;
      shared_use  = (held > reserve) ? held - reserve : 0;
      fair        = (fair_num == 0) ? 16 : fair_num;
      if (shared_part > shared_free) return 0;
      if (shared_use * 16 >= fair * shared_free) return -1;
      if (owner == -2) begin
        owner       = claim_group[bank];
        owner_slots = claim_slots[bank];
      end
      if (claim_on && owner != g && shared_free - shared_part < owner_slots) return -1;
      return 1;
    endfunction

    function automatic bit claim_stands(input int bank, input longint at);
      return claim_time != 0 && claim_group[bank] >= 0 && at < claim_until[bank];
    endfunction

    // Order of two charge decisions in the engine, read from their header
    // exits: 1 when a came first, -1 when b did, 0 when open. The key of a
    // header whose exit is not known is its arrival, a lower bound.
    function automatic int engine_order(input longint a, input bit a_open, input longint b, input bit b_open);
      if (!a_open && a + CHARGE_SETTLE < b) return 1;
      if (!b_open && b + CHARGE_SETTLE < a) return -1;
      return 0;
    endfunction

    // A claim of another group that the engine may hold in the bank and
    // that may have been taken before a refusal with the given key
    function automatic bit maybe_before(input int g, input int bank, input longint at, input longint key,
                                        input bit open);
      foreach (maybe_claim[i]) begin
        if (maybe_claim[i].bank != bank || maybe_claim[i].group == g || maybe_claim[i].ends <= at) continue;
        if (engine_order(maybe_claim[i].key, maybe_claim[i].open, key, open) != -1) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Claims the engine may hold and the model not: a charge the model took
    // as uncertain may have been refused there. The refusal takes a claim in
    // every bank where no claim stood and its shared part did not fit, and
    // it leaves the group's own claims standing. Called before the charge is
    // made, so that the parts are those of a refusal. A claim is sure when
    // every reading of the charge found the part too large and no other
    // claim can have come first.
    function automatic void maybe_claims(input int g, input int beats, input longint at, input longint exit = -1);
      longint key;
      bit     open;
      if (claim_time == 0) return;
      while (maybe_claim.size() != 0 && maybe_claim[0].ends <= at - CHARGE_SETTLE) void'(maybe_claim.pop_front());
      key  = (exit >= 0) ? exit : at;
      open = exit < 0;
      for (int k = 0; k < banks_used(g); k++) begin
        int part;
        bit sure;
        if (claim_stands(k, at) && claim_group[k] == g) begin
          maybe_claim.push_back('{k, g, claim_slots[k], claim_until[k] + CHARGE_SETTLE, claim_at[k], at, claim_key[k],
                                  claim_open[k], !claim_doubt[k]});
          continue;
        end
        void'(bank_verdict(g, k, children_in(g, k) * beats, 0, 1'b0, part));
        if (part == 0) continue;
        sure = misfit_group == g && misfit_at == at && misfit[k] == misfit_readings;
        if (claim_stands(k, at)) begin
          int order;
          order = engine_order(claim_key[k], claim_open[k], key, open);
          if (order == 1 && !claim_doubt[k]) continue;
          if (order != -1) sure = 1'b0;
        end
        if (maybe_before(g, k, at, key, open)) sure = 1'b0;
        maybe_claim.push_back('{k, g, part, at + 16 * claim_time + CHARGE_SETTLE, at, at, key, open, sure});
        if (verbose) begin
          $display("model: cycle %0d group %0d may hold the claim of bank %0d, %0d slots, %s", now, g, k, part,
                   sure ? "sure if refused" : "open");
        end
      end
    endfunction

    function automatic void maybe_claim_at(input int g, input int bank, input longint at, output int owner,
                                           output int slots);
      owner = -1;
      slots = 0;
      foreach (maybe_claim[i]) begin
        if (maybe_claim[i].bank != bank || maybe_claim[i].group == g || maybe_claim[i].ends <= at) continue;
        if (maybe_claim[i].slots > slots) begin
          owner = maybe_claim[i].group;
          slots = maybe_claim[i].slots;
        end
      end
    endfunction

    // The engine refused a charge of group g that the model took as
    // uncertain at cycle charge_at. Its claims become the model's where they
    // are sure, replacing any claim the model gave meanwhile to a later
    // refusal, which the engine could not have given. The others stay open,
    // and so does the model's claim in their banks.
    function automatic void claims_refused(input int g, input longint charge_at);
      for (int i = maybe_claim.size() - 1; i >= 0; i--) begin
        maybe_claim_t maybe;
        int           k;
        bit           sure;
        maybe = maybe_claim[i];
        if (maybe.group != g || maybe.charge != charge_at) continue;
        k = maybe.bank;
        if (maybe.ends - CHARGE_SETTLE <= now) begin
          maybe_claim.delete(i);
          continue;
        end
        sure = maybe.sure;
        if (claim_stands(k, now) && claim_group[k] != g) begin
          int order;
          order = engine_order(claim_key[k], claim_open[k], maybe.key, maybe.open);
          if (order == 1 && !claim_doubt[k]) begin
            maybe_claim.delete(i);
            continue;
          end
          if (order != -1) sure = 1'b0;
        end
        if (maybe_before(g, k, now, maybe.key, maybe.open)) sure = 1'b0;
        if (!sure) begin
          if (claim_stands(k, now) && claim_group[k] != g) claim_doubt[k] = 1'b1;
          if (verbose) $display("model: cycle %0d claim of group %0d in bank %0d stays open", now, g, k);
          continue;
        end
        if (verbose) begin
          $display("model: cycle %0d refusal of group %0d at %0d holds the claim of bank %0d, %0d slots, in place of %s",
                   now, g, maybe.taken, k, maybe.slots, claim_stands(k, now) ?
                   $sformatf("group %0d's taken at %0d", claim_group[k], claim_at[k]) : "none");
        end
        claim_group[k] = g;
        claim_slots[k] = maybe.slots;
        claim_until[k] = maybe.ends - CHARGE_SETTLE;
        claim_at[k]    = maybe.taken;
        claim_key[k]   = maybe.key;
        claim_open[k]  = maybe.open;
        claim_doubt[k] = 1'b0;
        maybe_claim.delete(i);
      end
    endfunction

    // A charge of group g that the engine made ends its claims there
    function automatic void claims_charged(input int g, input longint latest = -1);
      for (int i = maybe_claim.size() - 1; i >= 0; i--) begin
        if (maybe_claim[i].group == g && (latest < 0 || maybe_claim[i].charge <= latest)) maybe_claim.delete(i);
      end
      if (latest < 0) foreach (claim_group[k]) if (claim_group[k] == g) claim_group[k] = -1;
    endfunction

    // Chunk charge of a first contribution whose header arrived at cycle at
    // and left the credit FIFO at cycle exit (-1 while still in it): 1
    // accepted, 0 refused, -1 uncertain
    function automatic int decide_charge(input int g, input int beats, input longint at, input longint exit = -1);
      int  low[NUM_BANKS];
      int  high[NUM_BANKS];
      int  shift[NUM_BANKS];
      bit  claim_near[NUM_BANKS];
      bit  own_claim[NUM_BANKS];
      int  maybe_owner[NUM_BANKS];
      int  maybe_slots[NUM_BANKS];
      bit  install_near;
      int  accepted;
      int  readings;
      install_near = install_shift(g, exit, shift);
      foreach (low[k]) begin
        low[k]        = pool_margin;
        high[k]       = pool_margin;
        misfit[k]     = 0;

        // A claim from a header that may have been decided after this one,
        // or one that the engine may not hold, is read both ways
        claim_near[k] = claim_group[k] >= 0 && claim_time != 0 &&
                        (claim_until[k] - at <= CHARGE_SETTLE && at - claim_until[k] <= CHARGE_SETTLE);
        if (claim_stands(k, at) && claim_group[k] != g &&
            (claim_doubt[k] || engine_order(claim_key[k], claim_open[k], (exit >= 0) ? exit : at, exit < 0) != 1)) begin
          claim_near[k] = 1'b1;
        end
        maybe_claim_at(g, k, at, maybe_owner[k], maybe_slots[k]);

        // Where the group may hold the bank's claim, no other claim stands
        // there in that reading
        own_claim[k] = 1'b0;
        foreach (maybe_claim[i]) begin
          if (maybe_claim[i].group == g && maybe_claim[i].bank == k && maybe_claim[i].ends > at) own_claim[k] = 1'b1;
        end
      end
      foreach (pool_events[i]) begin
        if (pool_events[i].slots < 0 && pool_events[i].at > at - FREE_SETTLE) low[pool_events[i].bank] -= pool_events[i].slots;
        if (pool_events[i].slots > 0 && pool_events[i].header > at - CHARGE_SETTLE) high[pool_events[i].bank] += pool_events[i].slots;
      end
      foreach (low[k]) low[k] += operands_held(-1, k);

      // Uncertain charges that the engine may have refused silently
      foreach (group[other]) begin
        if (!group[other].valid || other == g) continue;
        for (int k = 0; k < banks_used(other); k++) high[k] += open_charges(other, k);
      end
      accepted = 0;
      readings = 0;
      for (int reading = 0; reading < 12; reading++) begin
        bit ok;
        if (reading >= 6 && !install_near) break;
        ok = 1'b1;
        for (int k = 0; k < banks_used(g); k++) begin
          int slack;
          int part;
          int verdict;
          bit claim_on;
          slack    = (reading % 3 == 0) ? 0 : ((reading % 3 == 1) ? -low[k] : high[k]);
          slack   += (reading >= 6) ? shift[k] : 0;
          claim_on = claim_stands(k, at) ^ (reading % 6 >= 3 && claim_near[k]);
          if (reading % 6 >= 3 && own_claim[k]) claim_on = 1'b0;
          if (reading % 6 >= 3 && !claim_on && !own_claim[k] && maybe_slots[k] > 0) begin
            if (bank_verdict(g, k, children_in(g, k) * beats, slack, 1'b1, part, maybe_owner[k],
                             maybe_slots[k]) != 1) begin
              ok = 1'b0;
            end
          end
          verdict = bank_verdict(g, k, children_in(g, k) * beats, slack, claim_on, part);
          if (verdict != 1) ok = 1'b0;
          if (verdict == 0) misfit[k]++;
        end
        readings++;
        if (ok) accepted++;
      end
      misfit_group    = g;
      misfit_at       = at;
      misfit_readings = readings;
      if (verbose) begin
        string claims;
        claims = "";
        for (int k = 0; k < banks_used(g); k++) begin
          claims = {claims, claim_stands(k, at) ? $sformatf(" %0d:g%0d:%0d%s", k, claim_group[k], claim_slots[k],
                                                            claim_near[k] ? "?" : "") : $sformatf(" %0d:-", k)};
        end
        $display("model: cycle %0d charge of group %0d first %0d exit %0d: %0d of %0d readings accept, claims%s", now,
                 g, at, exit, accepted, readings, claims);
      end
      if (accepted == readings) return 1;
      if (accepted == 0) return 0;
      return -1;
    endfunction

    // Claims of a refused charge, in the banks where its shared part did not
    // fit and no claim stands. A standing claim that came from a later
    // header gives way, and one whose order is open stays with this claim
    // as the alternative.
    function automatic void take_claims(input int g, input int beats, input longint at, input longint exit = -1);
      longint key;
      bit     open;
      if (claim_time == 0) return;
      key  = (exit >= 0) ? exit : at;
      open = exit < 0;
      for (int k = 0; k < banks_used(g); k++) begin
        int part;
        if (bank_verdict(g, k, children_in(g, k) * beats, 0, 1'b0, part) != 0) continue;

        // An open claim of another group may have lost the bank to this one
        foreach (maybe_claim[i]) begin
          if (maybe_claim[i].bank == k && maybe_claim[i].group != g && maybe_claim[i].ends > at &&
              engine_order(key, open, maybe_claim[i].key, maybe_claim[i].open) != -1) begin
            maybe_claim[i].sure = 1'b0;
          end
        end

        if (claim_stands(k, at)) begin
          int order;
          if (claim_group[k] == g) continue;
          order = engine_order(claim_key[k], claim_open[k], key, open);
          if (order != -1) begin
            if (order == 0) claim_doubt[k] = 1'b1;
            if (claim_doubt[k]) begin
              maybe_claim.push_back('{k, g, part, at + 16 * claim_time + CHARGE_SETTLE, at, at, key, open, 1'b0});
            end
            continue;
          end
          if (verbose) begin
            $display("model: cycle %0d claim of group %0d in bank %0d came from a later header and gives way", now,
                     claim_group[k], k);
          end
        end
        claim_group[k] = g;
        claim_slots[k] = part;
        claim_until[k] = at + 16 * claim_time;
        claim_at[k]    = at;
        claim_key[k]   = key;
        claim_open[k]  = open;
        claim_doubt[k] = maybe_before(g, k, at, key, open);
        claims_taken++;
        if (verbose) begin
          $display("model: cycle %0d group %0d takes the claim of bank %0d, %0d slots%s", now, g, k, part,
                   claim_doubt[k] ? ", open" : "");
        end
      end
    endfunction

    function automatic void end_claims(input int g);
      claims_charged(g);
    endfunction

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------
    // Slots that one contribution in flight, which the model has not yet
    // decided, may already have charged or freed in the engine: the chunk
    // charge of a first contribution, and the release of s - 4 by the last
    // child seen
    function automatic void flight_slots(kin_packet packet, input int g, input int bank, output int charged,
                                         output int freed);
      kin_entry entry;
      kin_entry older;
      int       seq;
      bit       last_seen;
      charged = 0;
      freed   = 0;
      seq     = packet.hdr.seq;
      entry   = group[g].entry[seq % ENTRIES_PER_GROUP];
      if (entry.seq != seq || entry.state != ENTRY_COLLECT) return;
      if (entry.count == 0) charged = children_in(g, bank) * packet.beats();
      last_seen = !entry.seen[packet.hdr.child];
      for (int c = 0; c < group[g].ctx.children; c++) if (c != packet.hdr.child && !entry.seen[c]) last_seen = 1'b0;
      older = group[g].entry[((seq - CHUNK_WINDOW) & 16'hFFFF) % ENTRIES_PER_GROUP];
      if (!last_seen || older.seq != ((seq - CHUNK_WINDOW) & 16'hFFFF) || older.count == 0) return;
      if (older.state == ENTRY_COLLECT) begin
        freed = children_in(g, bank) * beats_of(older.count, group[g].ctx.dtype);
      end else if (older.state != ENTRY_ACKED &&
                   result_child_of(older.seq, g, group[g].ctx.children) % NUM_BANKS == bank) begin
        freed = beats_of(older.count, group[g].ctx.dtype);
      end
    endfunction

    // Room for a reservation in one bank as the engine may hold it at an
    // install check: the slots not charged less every installed group's
    // unfilled reservation. The engine may not yet have freed what the model
    // freed lately, may have refused a charge that the model holds as
    // uncertain, may not yet have decided a charge whose header is still in
    // its credit FIFO, and may have decided the contributions in flight that
    // the testbench lists in flight. The room never falls below zero, because
    // the unfilled reservations never exceed the slots not charged.
    function automatic void install_room(input int bank, output int low, output int high);
      int most;
      int least;
      int reserved;
      most     = 0;
      least    = 0;
      reserved = 0;
      foreach (group[g]) begin
        int up;
        int down;
        if (!group[g].valid || bank >= banks_used(g)) continue;
        up   = group[g].charged[bank];
        up  += operands_held(g, bank);
        down = group[g].charged[bank] - open_charges(g, bank);
        foreach (pool_events[i]) begin
          if (pool_events[i].group != g || pool_events[i].bank != bank) continue;
          if (pool_events[i].slots < 0 && pool_events[i].at > now - FREE_SETTLE) up -= pool_events[i].slots;
          if (pool_events[i].slots > 0 && pool_events[i].source != null && pool_events[i].source.header_exit < 0) begin
            down -= pool_events[i].slots;
          end
        end
        foreach (flight[i]) begin
          int charged;
          int freed;
          if (int'(flight[i].hdr.group) != g || flight[i].hdr.kind != KIND_CONTRIB) continue;
          flight_slots(flight[i], g, bank, charged, freed);
          up   += charged;
          down -= freed;
        end
        if (down < 0) down = 0;
        most     += (up > group[g].ctx.reserve) ? up : group[g].ctx.reserve;
        least    += (down > group[g].ctx.reserve) ? down : group[g].ctx.reserve;
        reserved += group[g].ctx.reserve;
      end
      low  = BANK_SLOTS - most;
      high = BANK_SLOTS - least;
      if (low < 0) low = 0;
      if (high > BANK_SLOTS - reserved) high = BANK_SLOTS - reserved;
      if (high < low) high = low;
    endfunction

    // Slots of chunk charges that the model holds while the engine may have
    // refused them
    function automatic int open_charges(input int g, input int bank);
      int total;
      total = 0;
      foreach (group[g].entry[e]) begin
        kin_entry entry;
        entry = group[g].entry[e];
        if (entry == null || entry.state != ENTRY_COLLECT || entry.count == 0 || !entry.uncertain) continue;
        total += children_in(g, bank) * beats_of(entry.count, group[g].ctx.dtype);
      end
      return total;
    endfunction

    // Install check: BUSY, then BAD_ARG, then NO_SPACE. Returns -1 where the
    // accounts allow both OK and NO_SPACE.
    function automatic int install_check(input int g, input kin_context ctx);
      bit open;
      if (group[g].valid) return int'(CST_BUSY);
      if (ctx.children < 1 || ctx.children > MAX_CHILDREN || ctx.opcode > OP_MAX || ctx.dtype > DT_INT32 ||
          ctx.reserve > BANK_SLOTS || ctx.parent_child >= MAX_CHILDREN) begin
        return int'(CST_BAD_ARG);
      end
      open = 1'b0;
      for (int k = 0; k < ((ctx.children < NUM_BANKS) ? ctx.children : NUM_BANKS); k++) begin
        int low;
        int high;
        install_room(k, low, high);
        if (high < ctx.reserve) return int'(CST_NO_SPACE);
        if (low < ctx.reserve) open = 1'b1;
      end
      return open ? -1 : int'(CST_OK);
    endfunction

    // Install command from its start to the engine's answer. The engine's
    // check falls between the two, so the outcome is open unless the check
    // gives the same answer at both ends. Charges decided meanwhile may count
    // the reservation. install_start returns the check at the start, and
    // install_end the outcome the specification allows, after which the
    // group is installed if the engine answered OK.
    function automatic int install_start(input int g, input kin_context ctx);
      int status;
      status = install_check(g, ctx);
      if (status == int'(CST_OK) || status == int'(CST_NO_SPACE) || status < 0) begin
        install_pending = '{g, (ctx.children < NUM_BANKS) ? ctx.children : NUM_BANKS, ctx.reserve, 1'b0, now, -1};
      end
      return status;
    endfunction

    function automatic int install_end(input int g, input kin_context ctx, input int first, input int status);
      install_event_t done;
      int             allowed;
      allowed = install_check(g, ctx);
      if (allowed != first) allowed = -1;
      if (install_pending.group == g) begin
        done       = install_pending;
        done.taken = status == int'(CST_OK);
        done.to    = now;
        if (done.reserve != 0) install_events.push_back(done);
      end
      install_pending = '{-1, 0, 0, 1'b0, -1, -1};
      while (install_events.size() != 0 && install_events[0].to < now - 2 * FREE_SETTLE) begin
        void'(install_events.pop_front());
      end
      if (status != int'(CST_OK) || group[g].valid) return allowed;
      group[g].valid = 1'b1;
      group[g].ctx   = ctx.copy();
      foreach (group[g].charged[k]) group[g].charged[k] = 0;
      for (int e = 0; e < ENTRIES_PER_GROUP; e++) begin
        int seq;
        seq = (ctx.start_seq + e) & 16'hFFFF;
        group[g].entry[seq % ENTRIES_PER_GROUP] = new(seq);
      end
      return allowed;
    endfunction

    // Shift of the shared slots still free for a charge of group g whose
    // header left the credit FIFO at cycle exit, where the engine may have
    // decided it on the other side of an install's check. A charge decided
    // before the check of an install that succeeded did not count its
    // reservation, and one decided while the check ran counted it even when
    // the install failed. The check falls between the start and the end of
    // the command. Returns 1 when some install is that near.
    function automatic bit install_shift(input int g, input longint exit, output int shift[NUM_BANKS]);
      install_event_t nearby[$];
      bit             found;
      foreach (shift[k]) shift[k] = 0;
      foreach (install_events[i]) nearby.push_back(install_events[i]);
      if (install_pending.group >= 0) nearby.push_back(install_pending);
      found = 1'b0;
      foreach (nearby[i]) begin
        bit pending;
        pending = nearby[i].to < 0;
        if (nearby[i].group == g) continue;
        if (nearby[i].taken && (exit < 0 || exit > nearby[i].to + CHARGE_SETTLE)) continue;
        if (!nearby[i].taken && !pending && (exit < 0 || exit < nearby[i].from - CHARGE_SETTLE ||
                                           exit > nearby[i].to + CHARGE_SETTLE)) continue;
        if (pending && exit >= 0 && exit < nearby[i].from - CHARGE_SETTLE) continue;
        for (int k = 0; k < nearby[i].banks; k++) begin
          if (nearby[i].taken) shift[k] += unfilled(nearby[i].group, k);
          else shift[k] -= nearby[i].reserve;
        end
        found = 1'b1;
      end
      return found;
    endfunction

    // A retained result is busy while a job that must still send it is open,
    // and a partial sent up is busy until the parent's result is final
    function automatic kin_cmd_status_e retire(input int g, input int epoch);
      if (!group[g].valid) return CST_INVALID;
      if (epoch != group[g].ctx.epoch) return CST_EPOCH;
      foreach (group[g].entry[e]) begin
        if (group[g].entry[e].state == ENTRY_COLLECT && group[g].entry[e].count != 0) return CST_BUSY;
        if (group[g].entry[e].state == ENTRY_PARTIAL) return CST_BUSY;
      end
      foreach (group[g].open_jobs[j]) if (job_required(group[g].open_jobs[j])) return CST_BUSY;
      settle_operands(g, -1);
      foreach (group[g].charged[k]) if (group[g].charged[k] != 0) charge(g, k, -group[g].charged[k]);
      group[g].valid = 1'b0;
      end_claims(g);
      return CST_OK;
    endfunction

    // A chunk collecting with a child seen and nothing charged, as a discard
    // or a refused charge leaves it
    function automatic bit chunk_started(input int g);
      foreach (group[g].entry[e]) begin
        kin_entry entry;
        entry = group[g].entry[e];
        if (entry.state != ENTRY_COLLECT || entry.count != 0) continue;
        for (int c = 0; c < group[g].ctx.children; c++) if (entry.seen[c]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Queued jobs are cancelled, so every packet still expected becomes
    // optional
    function automatic kin_cmd_status_e abort(input int g);
      if (!group[g].valid) return CST_INVALID;
      settle_operands(g, -1);
      foreach (group[g].charged[k]) if (group[g].charged[k] != 0) charge(g, k, -group[g].charged[k]);
      group[g].valid = 1'b0;
      end_claims(g);
      cancel_group(g);
      forget_resends(g);
      return CST_OK;
    endfunction

    // A resend marked by a notice is queued only while the group is not being
    // aborted, so one still waiting for its delay at the abort never leaves
    function automatic void forget_resends(input int g);
      kin_job jobs[$];
      jobs = group[g].open_jobs;
      foreach (jobs[j]) if (jobs[j].kind == JOB_RESEND) forget_job(jobs[j]);
    endfunction

    // -------------------------------------------------------------------------
    // Replicator jobs and expected transmissions
    // -------------------------------------------------------------------------
    function automatic string key_of(input int port, input int kind, input int g, input int seq,
                                     input int child);
      return $sformatf("p%0d k%0d g%0d s%0d c%0d", port, kind, g, seq, child);
    endfunction

    function automatic kin_job open_job(input job_kind_e kind, input int g, kin_entry entry, input int child);
      kin_job job;
      job = new(kind, g, entry.seq, child);
      entry.jobs.push_back(job);
      group[g].open_jobs.push_back(job);
      jobs_open[job.vc]++;
      return job;
    endfunction

    function automatic void close_job(kin_job job, input longint end_cycle);
      job.end_cycle = end_cycle;
      jobs_open[job.vc]--;
      jobs_closed[job.vc].push_back(end_cycle);
      if (jobs_closed[job.vc].size() > 64) void'(jobs_closed[job.vc].pop_front());
      foreach (group[job.group].open_jobs[j]) begin
        if (group[job.group].open_jobs[j] == job) begin
          group[job.group].open_jobs.delete(j);
          break;
        end
      end
    endfunction

    function automatic bit job_required(kin_job job);
      foreach (job.packets[i]) if (!job.packets[i].optional && !job.packets[i].delivered) return 1'b1;
      return 1'b0;
    endfunction

    // Upper bound of the jobs queued on a channel when a header arrived:
    // every job open now, and every job that closed since
    function automatic int jobs_at(input int vc, input longint since);
      int total;
      total = jobs_open[vc];
      foreach (jobs_closed[vc][i]) if (jobs_closed[vc][i] >= since) total++;
      return total;
    endfunction

    // Half-free rule: a replay or resend is queued only while 8 of the 16
    // places are free. Where the bound cannot tell, the job is optional. A
    // test that holds more than half of the queue sets queue_held, and then
    // no job may follow a retransmission.
    function automatic bit job_room(input int vc, input longint since);
      return jobs_at(vc, since) + JOB_MARGIN <= JOB_PLACES / 2;
    endfunction

    function automatic void expect_packet(kin_job job, kin_packet packet);
      string key;
      packet.finish();
      packet.job = job;
      key = key_of(packet.port, packet.hdr.kind, packet.hdr.group, packet.hdr.seq, packet.hdr.child);
      expected[key].push_back(packet);
      job.packets.push_back(packet);
      job.pending++;
      if (!packet.optional) expected_required++;
    endfunction

    function automatic void make_optional(kin_job job);
      foreach (job.packets[i]) begin
        if (!job.packets[i].optional && !job.packets[i].delivered) begin
          job.packets[i].optional = 1'b1;
          expected_required--;
        end
      end
    endfunction

    // Release, completion by acknowledgement and abort cancel queued jobs.
    // Only the jobs of the entry or group are visited.
    // An acknowledgement up is never dropped, so it survives both.
    function automatic void cancel_entry(kin_entry entry);
      foreach (entry.jobs[j]) begin
        if (entry.jobs[j].pending != 0 && entry.jobs[j].kind != JOB_ACK) make_optional(entry.jobs[j]);
      end
    endfunction

    function automatic void cancel_group(input int g);
      foreach (group[g].open_jobs[j]) make_optional(group[g].open_jobs[j]);
    endfunction

    // Called once the engine is idle with every port taking beats, when a
    // packet still optional will never come
    function automatic void expire_optional();
      foreach (group[g]) if (group[g].open_jobs.size() != 0) forget_group(g);
    endfunction

    // Nothing of the group may be sent any more: its optional expectations go
    function automatic void forget_group(input int g);
      kin_job jobs[$];
      jobs = group[g].open_jobs;
      foreach (jobs[j]) forget_job(jobs[j]);
    endfunction

    // The optional packets of one job that have not come are no longer expected
    function automatic void forget_job(kin_job job);
      foreach (job.packets[i]) begin
        kin_packet packet;
        string     key;
        packet = job.packets[i];
        if (!packet.optional || packet.delivered) continue;
        key = key_of(packet.port, packet.hdr.kind, packet.hdr.group, packet.hdr.seq, packet.hdr.child);
        if (!expected.exists(key)) continue;
        foreach (expected[key][k]) begin
          if (expected[key][k] == packet) begin
            expected[key].delete(k);
            job.pending--;
            break;
          end
        end
        if (expected[key].size() == 0) expected.delete(key);
      end
      if (job.pending == 0 && job.end_cycle < 0) close_job(job, 0);
    endfunction

    function automatic kin_packet make_out(input int g, kin_entry entry, input int kind, input int child,
                                           input int port, input int ext_port);
      kin_packet packet;
      packet = new();
      packet.hdr.kind   = kind;
      packet.hdr.opcode = group[g].ctx.opcode;
      packet.hdr.dtype  = group[g].ctx.dtype;
      packet.hdr.group  = g;
      packet.hdr.epoch  = entry.epoch;
      packet.hdr.seq    = entry.seq;
      packet.hdr.child  = child;
      packet.hdr.count  = (kind == KIND_ACK || kind == KIND_RETRY) ? 0 : entry.count;
      packet.vc         = (kind == KIND_RESULT || kind == KIND_RETRY) ? VC_RESULT : VC_CONTRIB;
      packet.ext_port   = ext_port;
      packet.port       = port;
      if (kind == KIND_RETRY) packet.hdr.epoch = group[g].ctx.epoch;
      if (kind == KIND_CONTRIB || kind == KIND_RESULT) packet.payload = entry.result;
      return packet;
    endfunction

    function automatic kin_packet result_packet(input int g, kin_entry entry, input int child);
      return make_out(g, entry, KIND_RESULT, child, child % NUM_PORTS, group[g].ctx.child_port[child]);
    endfunction

    function automatic void multicast(input int g, kin_entry entry);
      kin_job job;
      job = open_job(JOB_MULTICAST, g, entry, -1);
      for (int c = 0; c < group[g].ctx.children; c++) expect_packet(job, result_packet(g, entry, c));
    endfunction

    function automatic void replay(input int g, kin_entry entry, input int child, input bit optional);
      kin_job    job;
      kin_packet packet;
      job             = open_job(JOB_REPLAY, g, entry, child);
      packet          = result_packet(g, entry, child);
      packet.optional = optional;
      if (optional) replays_optional++;
      expect_packet(job, packet);
    endfunction

    function automatic void send_up(input int g, kin_entry entry, input job_kind_e kind, input bit optional);
      kin_job    job;
      kin_packet packet;
      job    = open_job(kind, g, entry, -1);
      packet = make_out(g, entry, KIND_CONTRIB, group[g].ctx.parent_child, entry.seq % NUM_PORTS,
                        group[g].ctx.parent_port);
      packet.optional = optional;
      if (optional) replays_optional++;
      expect_packet(job, packet);
    endfunction

    // Retry notice to a refused child. The half-free rule can stop it, so it is
    // optional where the bound cannot tell, and none is expected where a test
    // holds more than half of the queue.
    function automatic kin_packet notice(input int g, kin_entry entry, input int child, input longint first_cycle,
                                         input bit force_optional = 1'b0);
      kin_job    job;
      kin_packet packet;
      if (queue_held) return null;
      job             = open_job(JOB_NOTICE, g, entry, child);
      packet          = make_out(g, entry, KIND_RETRY, child, child % NUM_PORTS, group[g].ctx.child_port[child]);
      packet.optional = force_optional || replay_optional || !job_room(VC_RESULT, first_cycle);
      notices_expected++;
      expect_packet(job, packet);
      return packet;
    endfunction

    function automatic void send_ack(input int g, kin_entry entry);
      kin_job job;
      job = open_job(JOB_ACK, g, entry, -1);
      expect_packet(job, make_out(g, entry, KIND_ACK, group[g].ctx.parent_child, entry.seq % NUM_PORTS,
                                  group[g].ctx.parent_port));
    endfunction

    function automatic bit is_expected(kin_packet packet);
      string key;
      key = key_of(packet.port, packet.hdr.kind, packet.hdr.group, packet.hdr.seq, packet.hdr.child);
      return expected.exists(key) && expected[key].size() != 0;
    endfunction

    // Monitor side: every packet sent by the engine must be expected and match
    function automatic void check_out(kin_packet packet);
      string     key;
      kin_packet want;
      key = key_of(packet.port, packet.hdr.kind, packet.hdr.group, packet.hdr.seq, packet.hdr.child);
      if (verbose) begin
        $display("engine: cycle %0d first %0d %s%s", now, packet.first_cycle, packet.describe(),
                 (expected.exists(key) && expected[key].size() != 0) ? "" : " (not predicted)");
      end
      if ((!expected.exists(key) || expected[key].size() == 0) && packet.hdr.kind == KIND_RETRY) begin
        notice_seen(packet);
        return;
      end
      if (!expected.exists(key) || expected[key].size() == 0) begin
        if (!admit_refused(packet)) kin_fail($sformatf("unexpected packet: %s", packet.describe()));
      end
      if (!expected.exists(key) || expected[key].size() == 0) begin
        kin_fail($sformatf("unexpected packet: %s", packet.describe()));
      end
      want = expected[key].pop_front();
      want.delivered = 1'b1;
      if (!want.optional) expected_required--;
      if (expected[key].size() == 0) expected.delete(key);
      if (want.job != null) begin
        want.job.pending--;
        if (want.job.pending == 0) close_job(want.job, packet.last_cycle);
      end
      if (packet.hdr !== want.hdr) begin
        kin_fail($sformatf("header mismatch on %s: seen %h expected %h", packet.describe(), packet.hdr,
                           want.hdr));
      end

      // A multicast or send-up shows that the engine holds every child of the
      // chunk, so a copy sent after it finds the chunk complete
      if (want.job != null && want.job.kind != JOB_NOTICE) settle_operands(packet.hdr.group, packet.hdr.seq);
      if (want.job != null && (want.job.kind == JOB_MULTICAST || want.job.kind == JOB_SEND_UP)) begin
        kin_entry entry;
        entry = group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
        if (entry.seq == int'(packet.hdr.seq)) begin
          if (entry.uncertain && !entry.engine_done) claims_charged(packet.hdr.group, entry.charge_first);
          entry.engine_done = 1'b1;
          foreach (entry.reopen[c]) entry.reopen[c] = 1'b0;
        end
        release_issued(packet);
      end
      if (packet.hdr.kind == KIND_RESULT) begin
        kin_entry entry;
        entry = group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
        if (entry.seq == int'(packet.hdr.seq)) entry.informed[packet.hdr.child] = 1'b1;
      end
      if (packet.hdr.kind == KIND_RETRY) begin
        kin_entry entry;
        refusals_seen++;
        entry = group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
        foreach (entry.refusals[packet.hdr.child][i]) begin
          if (entry.refusals[packet.hdr.child][i].answer == want) begin
            entry.refusals[packet.hdr.child].delete(i);
            break;
          end
        end
      end
      if (want.not_before >= 0) begin
        kin_entry entry;
        if (packet.first_cycle < want.not_before) begin
          kin_fail($sformatf("resend after a notice left at cycle %0d, before cycle %0d: %s", packet.first_cycle,
                             want.not_before, packet.describe()));
        end
        entry = group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
        if (entry.seq == int'(packet.hdr.seq)) entry.resend_marked = 1'b0;
      end
      if (packet.vc != want.vc || packet.ext_port != want.ext_port) begin
        kin_fail($sformatf("sideband mismatch on %s: expected vc %0d ext %0d", packet.describe(), want.vc,
                           want.ext_port));
      end
      if (packet.payload.size() != want.payload.size()) begin
        kin_fail($sformatf("length mismatch on %s: %0d beats, expected %0d", packet.describe(),
                           packet.payload.size(), want.payload.size()));
      end
      foreach (want.payload[b]) begin
        if (packet.payload[b] !== want.payload[b]) begin
          for (int k = 0; k < KEEP_W; k++) begin
            if (packet.payload[b][8*k+:8] !== want.payload[b][8*k+:8]) begin
              kin_fail($sformatf("data mismatch on %s: beat %0d byte %0d seen %h expected %h (word %h vs %h)",
                                 packet.describe(), b, k, packet.payload[b][8*k+:8], want.payload[b][8*k+:8],
                                 packet.payload[b][8*(k/4*4)+:32], want.payload[b][8*(k/4*4)+:32]));
            end
          end
        end
      end
      matched++;
    endfunction

    // A notice the model did not predict must answer a copy whose refusal the
    // engine was free to choose: one admitted on an uncertain charge, the copy
    // that charged the chunk or followed that charge when the engine refused
    // it, or one that the model counted against an older refused copy of the
    // same child. Any other notice is an error.
    function automatic void notice_seen(kin_packet packet);
      int        g;
      int        child;
      kin_entry  entry;
      kin_packet copy;
      g     = packet.hdr.group;
      child = packet.hdr.child;
      entry = group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
      if (!group[g].valid || entry.seq != int'(packet.hdr.seq)) begin
        kin_fail($sformatf("unexpected retry notice: %s", packet.describe()));
      end
      if (packet.hdr !== make_out(g, entry, KIND_RETRY, child, 0, 0).hdr ||
          packet.ext_port != group[g].ctx.child_port[child] || packet.port != child % NUM_PORTS) begin
        kin_fail($sformatf("retry notice fields: %s", packet.describe()));
      end
      copy = null;
      if (entry.tentative[child].size() != 0) begin
        copy = entry.tentative[child].pop_front();
        refused(copy.port, copy);
      end else if (entry.admitted[child] != null && !entry.informed[child] &&
                   (entry.admitted[child].charge_open || entry.overturned)) begin
        copy = entry.admitted[child];
        refused(copy.port, copy);
        admissions_overturned++;
      end else if (entry.doubtful[child].size() != 0) begin
        copy = entry.doubtful[child].pop_front();
        relabel(copy, kin_drop_e'(copy.outcome), DROP_NO_SPACE);
        copy.outcome = int'(DROP_NO_SPACE);
        duplicates_overturned++;
      end else if (may_have_timed_out(g, entry, child)) begin
        copy = timed_out(g, entry, child);
      end
      if (copy == null) kin_fail($sformatf("unexpected retry notice: %s", packet.describe()));
      if (verbose) $display("model: cycle %0d notice answers the copy %s first %0d", now, copy.describe(), copy.first_cycle);
      refusals_seen++;
      matched++;
    endfunction

    // A stored copy decided more than the group's timeout after the chunk was
    // charged may have found the chunk discarded by the timeout sweep, which
    // the ports do not show
    function automatic bit may_have_timed_out(input int g, kin_entry entry, input int child);
      kin_packet copy;
      longint    decided;
      if (group[g].ctx.timeout == 0 || entry.state != ENTRY_COLLECT || entry.count == 0 || !entry.stored[child]) begin
        return 1'b0;
      end
      copy    = entry.operand[child];
      decided = (copy.header_exit >= 0) ? copy.header_exit : copy.last_cycle;
      return entry.charge_first >= 0 && decided - entry.charge_first > 1024 * longint'(group[g].ctx.timeout);
    endfunction

    // The notice shows the discard. The child's copy was refused by a new
    // charge, and copies of other children stored after it were decided after
    // the discard as well, so their outcomes are open.
    function automatic kin_packet timed_out(input int g, kin_entry entry, input int child);
      kin_packet copy;
      kin_packet later[$];
      copy = entry.operand[child];
      for (int c = 0; c < group[g].ctx.children; c++) begin
        if (c != child && entry.stored[c] && entry.operand[c].first_cycle >= copy.first_cycle) begin
          later.push_back(entry.operand[c]);
        end
      end
      if (verbose) $display("model: cycle %0d chunk %0d of group %0d taken as discarded by timeout", now, entry.seq, g);
      discard(g, entry.seq);
      relabel(copy, DROP_NONE, DROP_NO_SPACE);
      copy.outcome = int'(DROP_NO_SPACE);
      foreach (later[i]) entry.doubtful[later[i].hdr.child].push_back(later[i]);
      timeouts_followed++;
      return copy;
    endfunction

    // A result or partial that the model did not predict. For a chunk that
    // the model holds as collecting, the engine admitted copies that the model
    // refused for space or counted as duplicates, and every child not stored
    // must have one, the first of which is taken. For a final result, a copy
    // of the child whose outcome was open found the chunk complete and was
    // answered with a replay.
    function automatic bit admit_refused(kin_packet packet);
      int        g;
      int        child;
      kin_entry  entry;
      kin_packet copy;
      g     = packet.hdr.group;
      child = packet.hdr.child;
      if (packet.hdr.kind != KIND_RESULT && packet.hdr.kind != KIND_CONTRIB) return 1'b0;
      if (!group[g].valid) return 1'b0;
      entry = group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
      if (entry.seq != int'(packet.hdr.seq)) return 1'b0;

      // Replay of a copy whose outcome was open. A replay that started before
      // the last acknowledgement was decided runs to its end.
      if (packet.hdr.kind == KIND_RESULT &&
          (entry.state == ENTRY_FINAL ||
           (entry.state == ENTRY_ACKED && entry.last_ack != null &&
            (entry.last_ack.header_exit < 0 || packet.first_cycle <= entry.last_ack.header_exit)))) begin
        copy = null;
        if (entry.doubtful[child].size() != 0) copy = entry.doubtful[child].pop_front();
        else if (entry.tentative[child].size() != 0) copy = entry.tentative[child].pop_front();
        else if (replayed_stored(g, entry, packet)) return 1'b1;
        if (copy == null || copy.first_cycle > packet.first_cycle) return 1'b0;
        relabel(copy, kin_drop_e'(copy.outcome), DROP_REPLAY);
        copy.outcome = int'(DROP_REPLAY);
        duplicates_overturned++;
        replay(g, entry, child, 1'b0);
        if (verbose) $display("model: cycle %0d the engine replayed for the copy %s", now, copy.describe());
        return 1'b1;
      end

      // Admission of copies the model refused
      if (entry.state != ENTRY_COLLECT) return 1'b0;
      for (int c = 0; c < group[g].ctx.children; c++) begin
        if (entry.stored[c]) continue;
        copy = (entry.refusals[c].size() != 0) ? entry.refusals[c][0] :
               (entry.doubtful[c].size() != 0) ? entry.doubtful[c][0] : null;
        if (copy == null) return 1'b0;
        if (entry.count != 0 && int'(copy.hdr.count) != entry.count) return 1'b0;
      end
      for (int c = 0; c < group[g].ctx.children; c++) begin
        if (entry.stored[c]) continue;
        if (entry.refusals[c].size() != 0) begin
          copy = entry.refusals[c].pop_front();
          refusals_overturned++;
          later_than_admitted(entry, c);
        end else begin
          copy = entry.doubtful[c].pop_front();
          duplicates_overturned++;
        end
        relabel(copy, kin_drop_e'(copy.outcome), DROP_NONE);
        copy.outcome = int'(DROP_NONE);
        if (copy.answer != null && copy.answer.job != null) make_optional(copy.answer.job);
        if (entry.count == 0) begin
          charge_chunk(g, copy.beats(), 1, copy.first_cycle, copy);
          claims_charged(g);
          entry.count = copy.hdr.count;
        end
        if (verbose) $display("model: cycle %0d the engine admitted the copy %s", now, copy.describe());
        admit(g, entry, copy);
      end
      return 1'b1;
    endfunction

    // Replay for the copy that the model stored last for a child, while an
    // older copy of that child still waits for a retry notice. The engine
    // admitted the older copy, so the stored one was a retransmission that
    // found the result final.
    function automatic bit replayed_stored(input int g, kin_entry entry, kin_packet packet);
      int        child;
      kin_packet stored;
      kin_packet older;
      child  = packet.hdr.child;
      stored = entry.admitted[child];
      if (stored == null || entry.refusals[child].size() == 0 || stored.first_cycle > packet.first_cycle) return 1'b0;
      older = entry.refusals[child][entry.refusals[child].size() - 1];
      if (older.first_cycle >= stored.first_cycle) return 1'b0;
      void'(entry.refusals[child].pop_back());
      relabel(older, kin_drop_e'(older.outcome), DROP_NONE);
      older.outcome = int'(DROP_NONE);
      if (older.answer != null && older.answer.job != null) make_optional(older.answer.job);
      refusals_overturned++;
      relabel(stored, kin_drop_e'(stored.outcome), DROP_REPLAY);
      stored.outcome        = int'(DROP_REPLAY);
      entry.admitted[child] = older;
      replay(g, entry, child, 1'b0);
      if (verbose) begin
        $display("model: cycle %0d the engine admitted the copy %s and replayed for the copy %s", now,
                 older.describe(), stored.describe());
      end
      return 1'b1;
    endfunction

    // Later copies of a child whose refused copy the engine admitted found
    // the child stored or the chunk final, never refused. Each is a duplicate
    // until the engine shows a replay for it, and its notice need not come.
    function automatic void later_than_admitted(kin_entry entry, input int child);
      while (entry.refusals[child].size() != 0) begin
        kin_packet later;
        later = entry.refusals[child].pop_front();
        relabel(later, kin_drop_e'(later.outcome), DROP_DUPLICATE);
        later.outcome = int'(DROP_DUPLICATE);
        if (later.answer != null && later.answer.job != null) make_optional(later.answer.job);
        maybe_replay[later.port]++;
        entry.doubtful[child].push_back(later);
        if (verbose) $display("model: cycle %0d copy %s taken as a duplicate of the admitted one", now,
                              later.describe());
      end
    endfunction

    function automatic string missing();
      string text;
      text = "";
      foreach (expected[key]) begin
        foreach (expected[key][i]) begin
          if (!expected[key][i].optional) text = {text, " [", expected[key][i].describe(), "]"};
        end
      end
      return text;
    endfunction

    // -------------------------------------------------------------------------
    // Reduction
    // -------------------------------------------------------------------------
    function automatic void reduce(input int g, kin_entry entry);
      logic [MAX_CHILDREN-1:0]             present;
      logic [MAX_CHILDREN-1:0][BEAT_W-1:0] operands;
      int                                  beats;
      int                                  dtype;
      int                                  valid;
      dtype = group[g].ctx.dtype;
      beats = beats_of(entry.count, dtype);
      entry.result.delete();
      present = '0;
      for (int c = 0; c < group[g].ctx.children; c++) present[c] = 1'b1;
      for (int b = 0; b < beats; b++) begin
        valid    = (b == beats - 1) ? last_bytes(entry.count, dtype) : KEEP_W;
        operands = '0;
        for (int c = 0; c < group[g].ctx.children; c++) begin
          operands[c] = entry.operand[c].payload[b] & byte_mask(valid);
        end
        entry.result.push_back(kin_arith_reduce(kin_dtype_e'(dtype), kin_op_e'(group[g].ctx.opcode), present,
                                                operands, valid));
      end
    endfunction

    // Every child stored: the chunk is reduced and the result is final or sent
    function automatic void complete(input int g, kin_entry entry);
      int beats;
      int keeper;
      int read[NUM_BANKS];
      beats  = beats_of(entry.count, group[g].ctx.dtype);
      keeper = result_child_of(entry.seq, g, group[g].ctx.children);
      reduce(g, entry);
      entry.epoch = group[g].ctx.epoch;
      foreach (read[k]) read[k] = 0;
      for (int c = 0; c < group[g].ctx.children; c++) begin
        if (c != keeper) read[c % NUM_BANKS] += beats;
        entry.operand[c] = null;
      end

      // Operand slots leave the account now but stay held in the readings of
      // a charge until the result is seen, because issue can wait thousands
      // of cycles behind a full result queue
      foreach (read[k]) begin
        if (read[k] == 0) continue;
        group[g].charged[k] -= read[k];
        if (group[g].charged[k] < 0) kin_fail($sformatf("model: group %0d bank %0d account below zero", g, k));
        operand_holds.push_back('{g, entry.seq, k, read[k]});
      end
      if (group[g].ctx.root) begin
        entry.state = ENTRY_FINAL;
        results_final++;
        multicast(g, entry);
      end else begin
        entry.state = ENTRY_PARTIAL;
        send_up(g, entry, JOB_SEND_UP, 1'b0);
      end
      late_repeats(g, entry);
    endfunction

    // The engine decides a header when it takes it from the port's credit
    // FIFO, which can be long after the model decided the packet at its last
    // beat. A repeat answered as a duplicate whose header is still in the FIFO
    // when the chunk completes may therefore be answered as a replay or resend.
    function automatic void late_repeats(input int g, kin_entry entry);
      bit asked[MAX_CHILDREN];
      foreach (asked[c]) asked[c] = 1'b0;
      foreach (entry.repeats[i]) begin
        kin_packet packet;
        packet = entry.repeats[i];
        if (packet.header_exit >= 0) continue;
        maybe_replay[packet.port]++;
        if (asked[packet.hdr.child]) continue;
        asked[packet.hdr.child] = 1'b1;
        if (group[g].ctx.root) replay(g, entry, packet.hdr.child, 1'b1);
        else send_up(g, entry, JOB_RESEND, 1'b1);
      end
      entry.repeats.delete();
    endfunction

    function automatic void free_entry(input int g, kin_entry entry);
      int beats;
      beats = beats_of(entry.count, group[g].ctx.dtype);
      if (entry.state == ENTRY_COLLECT) begin
        // Written and never-written slots of the chunk charge return together
        if (entry.count != 0) charge_chunk(g, beats, -1);
      end else if (entry.state != ENTRY_ACKED) begin
        charge(g, result_child_of(entry.seq, g, group[g].ctx.children), -beats);
      end
    endfunction

    // Released chunks, kept with the entry they left until the chunk that
    // released them is seen to issue, keyed by group and entry
    kin_entry released_old[int];
    kin_entry released_entry[int];
    longint   released_issue[int];

    // Release of the entry that serves seq. Its queued jobs are cancelled, so
    // what they would still send becomes optional.
    function automatic void release_entry(input int g, input int seq);
      kin_entry entry;
      entry = group[g].entry[seq % ENTRIES_PER_GROUP];
      if (entry.seq != seq) return;
      keep_released(g, entry);
      settle_operands(g, seq);
      free_entry(g, entry);
      cancel_entry(entry);
      entry.clear();
      entry.seq = (seq + ENTRIES_PER_GROUP) & 16'hFFFF;
    endfunction

    function automatic void keep_released(input int g, kin_entry entry);
      kin_entry old;
      int       key;
      key = g * ENTRIES_PER_GROUP + entry.seq % ENTRIES_PER_GROUP;
      if (entry.state != ENTRY_FINAL && entry.state != ENTRY_ACKED) begin
        released_old.delete(key);
        return;
      end
      old        = new(entry.seq);
      old.state  = entry.state;
      old.acked  = entry.acked;
      old.count  = entry.count;
      old.epoch  = entry.epoch;
      old.result = entry.result;
      released_old[key]   = old;
      released_entry[key] = entry;
      released_issue[key] = -1;
    endfunction

    // The first multicast or send-up of the chunk four ahead shows that the
    // release has entered its lane
    function automatic void release_issued(kin_packet packet);
      int seq;
      int key;
      seq = (int'(packet.hdr.seq) - CHUNK_WINDOW) & 16'hFFFF;
      key = int'(packet.hdr.group) * ENTRIES_PER_GROUP + seq % ENTRIES_PER_GROUP;
      if (!released_old.exists(key) || released_old[key].seq != seq || released_issue[key] >= 0) return;
      released_issue[key] = packet.first_cycle;
    endfunction

    // The entry as it was before its release, for a copy of the released
    // chunk that the engine may have decided ahead of the release. The engine
    // queues a release and decides the headers already in the lane on the old
    // entry. No bound on that wait is given, so the window closes only at the
    // issue of the releasing chunk, which waits for the release.
    function automatic kin_entry before_release(kin_packet packet);
      kin_entry entry;
      longint   header;
      int       key;
      key = int'(packet.hdr.group) * ENTRIES_PER_GROUP + packet.hdr.seq % ENTRIES_PER_GROUP;
      if (!released_old.exists(key) || released_old[key].seq != int'(packet.hdr.seq)) return null;
      entry = group[packet.hdr.group].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
      if (released_entry[key] != entry || entry.seq != ((int'(packet.hdr.seq) + ENTRIES_PER_GROUP) & 16'hFFFF)) begin
        return null;
      end
      header = (packet.header_exit >= 0) ? packet.header_exit : packet.first_cycle;
      if (released_issue[key] >= 0 && header >= released_issue[key]) return null;
      return released_old[key];
    endfunction

    // A stale contribution inside that window may take the old entry's
    // outcome instead: a replay of its final result, or a duplicate once
    // every child acknowledged
    function automatic kin_drop_e stale(input int g, kin_packet packet, input kin_drop_e format);
      kin_entry  old;
      kin_drop_e other;
      old = before_release(packet);
      if (old == null || packet.hdr.kind != KIND_CONTRIB || packet.alt != null) return DROP_STALE;
      if (old.state == ENTRY_ACKED) begin
        other = DROP_DUPLICATE;
      end else if (format != DROP_NONE) begin
        other = format;
      end else begin
        other = DROP_REPLAY;
        replay(g, old, packet.hdr.child, 1'b1);
        packet.answer = old.jobs[old.jobs.size() - 1].packets[0];
      end
      open_alt(packet, DROP_STALE, other);
      note = "copy of a released chunk that may be ahead of its release";
      return DROP_STALE;
    endfunction

    // Chunk discarded by a late error or a timeout: the stored payloads and the
    // count go, the seen bitmap stays
    function automatic void discard(input int g, input int seq);
      kin_entry entry;
      entry = group[g].entry[seq % ENTRIES_PER_GROUP];
      if (entry.seq != seq || entry.state != ENTRY_COLLECT) return;
      free_entry(g, entry);
      entry.restart();
    endfunction

    // -------------------------------------------------------------------------
    // Received packet
    // -------------------------------------------------------------------------
    function automatic kin_drop_e group_check(input int port, kin_packet packet);
      int g;
      g = packet.hdr.group;
      if (!group[g].valid) return DROP_UNKNOWN_GROUP;
      if (packet.hdr.epoch != group[g].ctx.epoch) return DROP_EPOCH;
      if (packet.hdr.kind == KIND_RESULT || packet.hdr.kind == KIND_RETRY) begin
        if (group[g].ctx.root) return DROP_UNEXPECTED;
        if (packet.hdr.opcode != group[g].ctx.opcode || packet.hdr.dtype != group[g].ctx.dtype ||
            packet.hdr.child != group[g].ctx.parent_child || packet.ext_port != group[g].ctx.parent_port) begin
          return DROP_BAD_FIELD;
        end
        return DROP_NONE;
      end
      if (packet.hdr.opcode != group[g].ctx.opcode || packet.hdr.dtype != group[g].ctx.dtype ||
          packet.hdr.child >= group[g].ctx.children ||
          packet.ext_port != group[g].ctx.child_port[packet.hdr.child]) begin
        return DROP_BAD_FIELD;
      end
      return DROP_NONE;
    endfunction

    // Format checks of the port, for packets the testbench built on purpose
    function automatic kin_drop_e format_check(kin_packet packet);
      int beats;
      bit header_only;
      header_only = packet.hdr.kind == KIND_ACK || packet.hdr.kind == KIND_RETRY;
      if (packet.hdr.magic != HDR_MAGIC || packet.hdr.opcode == 2'd3 || packet.hdr.dtype > DT_INT32) begin
        return DROP_MALFORMED;
      end
      if (!header_only && (packet.hdr.count == 0 || packet.hdr.count > max_elements(packet.hdr.dtype))) begin
        return DROP_MALFORMED;
      end
      if ((packet.hdr.kind == KIND_RESULT || packet.hdr.kind == KIND_RETRY) != (packet.vc == VC_RESULT)) begin
        return DROP_MALFORMED;
      end
      if (header_only != packet.last[0]) return DROP_MALFORMED;
      if (header_only) return packet.poison ? DROP_POISON : DROP_NONE;
      beats = beats_of(packet.hdr.count, packet.hdr.dtype);
      if (packet.data.size() != beats + 1) return DROP_LENGTH;
      for (int b = 1; b <= beats; b++) begin
        if (packet.last[b] != (b == beats)) return DROP_LENGTH;
        if (packet.keep[b] !== ((b == beats) ? keep_mask(last_bytes(packet.hdr.count, packet.hdr.dtype)) : '1)) begin
          return DROP_LENGTH;
        end
      end
      return packet.poison ? DROP_POISON : DROP_NONE;
    endfunction

    function automatic void count(input int port, input kin_drop_e reason);
      predicted[port][reason]++;
      if (verbose) $display("model: port %0d outcome %s", port, reason.name());
    endfunction

    // Outcome of a packet that the engine received in full on port
    function automatic kin_drop_e receive(input int port, kin_packet packet);
      kin_drop_e format;
      kin_drop_e reason;
      packets_in[port]++;
      if (packet.forced_outcome >= 0) begin
        reason = kin_drop_e'(packet.forced_outcome);
        count(port, reason);
        return reason;
      end
      format = format_check(packet);
      if (format == DROP_MALFORMED) begin
        count(port, format);
        return format;
      end
      note   = "";
      reason = lookup(port, packet, format);
      packet.outcome = int'(reason);
      predicted[port][reason]++;
      if (verbose) begin
        $display("model: cycle %0d %s first %0d last %0d exit %0d%s -> %s%s%s", now, packet.describe(),
                 packet.first_cycle, packet.last_cycle, packet.header_exit, packet.retransmission ? " again" : "",
                 reason.name(), (note == "") ? "" : ", ", note);
      end
      return reason;
    endfunction

    // True while a send-up or resend of the entry may still read the partial,
    // judged at the first beat of a packet. A job whose last beat left in the
    // cycle of that first beat has read the whole partial before the header
    // is decided, so it no longer counts.
    function automatic bit partial_busy(kin_entry entry, input longint first_cycle);
      foreach (entry.jobs[j]) begin
        if (entry.jobs[j].kind != JOB_SEND_UP && entry.jobs[j].kind != JOB_RESEND) continue;
        if (job_required(entry.jobs[j]) || entry.jobs[j].end_cycle > first_cycle) return 1'b1;
      end
      return 1'b0;
    endfunction

    // An optional upward job still open may be queued in the engine
    function automatic bit partial_maybe_busy(kin_entry entry);
      foreach (entry.jobs[j]) begin
        if (entry.jobs[j].kind != JOB_SEND_UP && entry.jobs[j].kind != JOB_RESEND) continue;
        if (entry.jobs[j].end_cycle < 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic kin_drop_e lookup(input int port, kin_packet packet, input kin_drop_e format);
      int        g;
      int        seq;
      int        child;
      int        distance;
      bit        optional;
      kin_entry  entry;
      kin_drop_e reason;
      g      = packet.hdr.group;
      seq    = packet.hdr.seq;
      child  = packet.hdr.child;
      reason = group_check(port, packet);
      if (reason != DROP_NONE) return reason;
      entry    = group[g].entry[seq % ENTRIES_PER_GROUP];
      distance = 16'(seq - entry.seq);
      distance = (distance >= 32768) ? distance - 65536 : distance;

      // Sequence checks of every kind. A drop decided at the header writes
      // nothing, so it keeps its own reason whatever the packet's tlast, tkeep
      // or poison.
      if (distance < 0) return stale(g, packet, format);
      if (distance >= ENTRIES_PER_GROUP) return DROP_OVERRUN;

      // Acknowledgement
      if (packet.hdr.kind == KIND_ACK) begin
        if (format != DROP_NONE) return format;
        if (distance != 0 || !(entry.state == ENTRY_FINAL || entry.state == ENTRY_ACKED)) return DROP_UNEXPECTED;
        if (entry.acked[child]) return DROP_DUPLICATE;
        entry.acked[child] = 1'b1;
        if (all_set(entry.acked, group[g].ctx.children)) begin
          charge(g, result_child_of(entry.seq, g, group[g].ctx.children), -beats_of(entry.count,
                 group[g].ctx.dtype));
          entry.state    = ENTRY_ACKED;
          entry.last_ack = packet;
          cancel_entry(entry);
        end
        return DROP_NONE;
      end

      // Retry notice from the parent marks the partial for a delayed resend
      if (packet.hdr.kind == KIND_RETRY) begin
        kin_job    job;
        kin_packet resend;
        if (format != DROP_NONE) return format;
        if (distance != 0 || entry.state != ENTRY_PARTIAL) return DROP_UNEXPECTED;
        if (entry.resend_marked) return DROP_DUPLICATE;
        entry.resend_marked = 1'b1;
        resends_marked++;
        job    = open_job(JOB_RESEND, g, entry, -1);
        resend = make_out(g, entry, KIND_CONTRIB, group[g].ctx.parent_child, entry.seq % NUM_PORTS,
                          group[g].ctx.parent_port);
        resend.optional   = entry.uncertain || replay_optional || queue_held;
        resend.not_before = packet.first_cycle + 16 * resend_delay;
        if (resend.optional) replays_optional++;
        expect_packet(job, resend);
        if (!resend.optional) entry.resend_first = resend.not_before;
        entry.resend_last = resend.not_before + RESEND_SLACK;
        return DROP_NONE;
      end

      // Result from the parent. An answer admitted here while an optional
      // upward job of the entry was open may have been refused under that job
      // in the engine, so the next answer may be the one taken.
      if (packet.hdr.kind == KIND_RESULT) begin
        if (distance == 0 && entry.state != ENTRY_PARTIAL && entry.answer_open != null && format == DROP_NONE &&
            packet.hdr.count == entry.count && packet.alt == null && entry.answer_open.alt == null) begin
          kin_alt alt;
          alt = new();
          alt.move(entry.answer_open, int'(DROP_NONE), int'(DROP_DUPLICATE));
          alt.move(packet, int'(DROP_UNEXPECTED), int'(DROP_NONE));
          alts.push_back(alt);
          maybe_unexpected[packet.port]++;
          entry.answer_open = null;
          note = "the earlier answer may have met an upward job";
          return DROP_UNEXPECTED;
        end
        if (distance != 0 || entry.state != ENTRY_PARTIAL) return DROP_UNEXPECTED;
        if (packet.hdr.count != entry.count) return DROP_COUNT;
        if (partial_busy(entry, packet.first_cycle)) return DROP_DUPLICATE;
        if (format != DROP_NONE) begin
          free_entry(g, entry);
          entry.restart();
          return format;
        end
        entry.answer_open = partial_maybe_busy(entry) ? packet : null;
        entry.result  = packet.payload;
        foreach (entry.result[b]) begin
          if (b == entry.result.size() - 1) entry.result[b] &= byte_mask(last_bytes(entry.count, group[g].ctx.dtype));
        end
        entry.epoch   = group[g].ctx.epoch;
        entry.state   = ENTRY_FINAL;
        results_final++;
        landed_over(g, entry, packet);
        multicast(g, entry);
        send_ack(g, entry);
        return DROP_NONE;
      end

      // Contribution. The release of s - 4 follows the seen bitmap of s
      // becoming full, once.
      if (!entry.seen[child]) begin
        entry.seen[child] = 1'b1;
        if (all_set(entry.seen, group[g].ctx.children)) release_entry(g, (seq - CHUNK_WINDOW) & 16'hFFFF);
      end

      // The engine refused the copy of this child that completed the chunk in
      // the model. Every copy is then admitted in the model until the engine
      // shows its result, and a copy behind another such copy may find the
      // chunk complete and be answered as a retransmission.
      if (entry.reopen[child] && entry.state != ENTRY_COLLECT && format == DROP_NONE) begin
        if (entry.tentative[child].size() != 0) begin
          if (group[g].ctx.root) replay(g, entry, child, 1'b1);
          else send_up(g, entry, JOB_RESEND, 1'b1);
        end
        entry.tentative[child].push_back(packet);
        open_alt(packet, DROP_NONE, DROP_NO_SPACE);
        note = "admitted while the engine's answer is open";
        return DROP_NONE;
      end
      case (entry.state)
        ENTRY_COLLECT: begin
          int verdict;
          bit ambiguous;
          ambiguous = 1'b0;
          if (entry.stored[child]) begin
            if (format != DROP_NONE) return DROP_DUPLICATE;
            entry.repeats.push_back(packet);
            if (entry.uncertain || entry.overturned || entry.operand[child].charge_open) begin
              entry.doubtful[child].push_back(packet);
              void'(chain_alt(entry.operand[child], packet, DROP_DUPLICATE));
              note = "duplicate of a copy whose charge is open";
            end
            return DROP_DUPLICATE;
          end

          // Follower of a refused charge, or a second copy counted against it
          if (entry.count == 0 && entry.refused_at >= 0 && packet.first_cycle - entry.refused_at <= FOLLOW_CYCLES) begin
            if (entry.refused_child[child]) begin
              if (format == DROP_NONE) entry.doubtful[child].push_back(packet);
              note = "second copy within the follow window of a refusal";
              return DROP_DUPLICATE;
            end
            if (packet.hdr.count != entry.refused_count) return DROP_COUNT;
            entry.refused_child[child] = 1'b1;
            refusals_predicted++;
            packet.answer = notice(g, entry, child, packet.first_cycle, format != DROP_NONE);
            if (format == DROP_NONE) entry.refusals[child].push_back(packet);
            note = "follower of a refused charge";
            return DROP_NO_SPACE;
          end
          if (entry.count != 0 && packet.hdr.count != entry.count) return DROP_COUNT;

          // Chunk charge at the first admitted contribution
          if (entry.count == 0) begin
            verdict = decide_charge(g, packet.beats(), packet.first_cycle, packet.header_exit);
            if (verdict == 0) begin
              take_claims(g, packet.beats(), packet.first_cycle, packet.header_exit);
              foreach (entry.refused_child[c]) entry.refused_child[c] = 1'b0;
              entry.refused_at           = packet.first_cycle;
              entry.refused_count        = packet.hdr.count;
              entry.refused_child[child] = 1'b1;
              refusals_predicted++;

              // A copy decided within three cycles of an older refused copy of
              // the same child is a duplicate without a notice. The model
              // cannot see the decision, only that the older copy's header had
              // not left its FIFO more than three cycles before this one came.
              if (entry.refusals[child].size() != 0 && format == DROP_NONE) begin
                kin_packet older;
                older = entry.refusals[child][entry.refusals[child].size() - 1];
                if (older.header_exit < 0 || older.header_exit + FOLLOW_CYCLES >= packet.first_cycle) begin
                  ambiguous = 1'b1;
                  open_alt(packet, DROP_NO_SPACE, DROP_DUPLICATE);
                  note = "chunk charge refused or duplicate of the older copy";
                end
              end
              packet.answer = notice(g, entry, child, packet.first_cycle, format != DROP_NONE || ambiguous);
              if (format == DROP_NONE) entry.refusals[child].push_back(packet);
              if (!ambiguous) note = "chunk charge refused";
              return DROP_NO_SPACE;
            end
            if (verdict < 0) maybe_claims(g, packet.beats(), packet.first_cycle, packet.header_exit);
            else claims_charged(g);
            charge_chunk(g, packet.beats(), 1, packet.first_cycle, packet);
            for (int k = 0; k < banks_used(g); k++) if (claim_group[k] == g) claim_group[k] = -1;
            entry.count        = packet.hdr.count;
            entry.charge_first = packet.first_cycle;
            if (verdict < 0) begin
              entry.uncertain = 1'b1;
              charges_unsure++;
            end
            note = (verdict < 0) ? "chunk charge uncertain" : "chunk charge accepted";
          end
          packet.charge_open = packet.first_cycle - entry.charge_first <= CHARGE_OPEN;
          if (entry.uncertain) begin
            entry.tentative[child].push_back(packet);
            if (format == DROP_NONE) open_alt(packet, DROP_NONE, DROP_NO_SPACE);
          end
          if (format != DROP_NONE) begin
            discard(g, seq);
            return format;
          end
          admit(g, entry, packet);
          return DROP_NONE;
        end
        ENTRY_FINAL: begin
          longint header;
          if (format != DROP_NONE) return format;

          // A copy decided after the parent's result whose header reached
          // the engine while the result landed is a duplicate
          header = (packet.header_exit >= 0) ? packet.header_exit : packet.first_cycle;
          if (entry.landing_to >= 0 && header > entry.landing_from - LAND_MARGIN &&
              header <= entry.landing_to + LAND_TAIL) begin
            if (header <= entry.landing_from + LAND_MARGIN || header > entry.landing_to - LAND_MARGIN) begin
              maybe_replay[packet.port]++;
              replay(g, entry, child, 1'b1);
            end
            note = "retransmission while the parent's result landed";
            return DROP_DUPLICATE;
          end
          if (!entry.engine_done && (entry.uncertain || entry.overturned ||
                                     (entry.admitted[child] != null && entry.admitted[child].charge_open))) begin
            entry.doubtful[child].push_back(packet);
            if (chain_alt(entry.admitted[child], packet, DROP_REPLAY)) replays_before(entry, child);
            duplicate_after(entry, packet, group[g].ctx.children);
            note = "retransmission before the engine showed the chunk complete";
          end
          if (queue_held) return DROP_REPLAY;
          optional = entry.uncertain || replay_optional || !job_room(VC_RESULT, packet.first_cycle) ||
                     entry.job_open(JOB_MULTICAST) || entry.job_open(JOB_REPLAY, child);
          replay(g, entry, child, optional);
          return DROP_REPLAY;
        end
        ENTRY_PARTIAL: begin
          int     spaced;
          longint header;
          if (format != DROP_NONE) return format;
          entry.partial_repeats.push_back(packet);
          if (queue_held) return DROP_REPLAY;
          header = (packet.header_exit >= 0) ? packet.header_exit : packet.first_cycle;
          spaced = resend_spaced(entry, header);
          if (spaced == 0) begin
            note = "no resend, an upward job or the last resend too near";
            return DROP_REPLAY;
          end
          optional = spaced < 0 || entry.uncertain || replay_optional || !job_room(VC_CONTRIB, packet.first_cycle);
          if (spaced < 0) note = "resend open, an upward job or the last resend near";
          send_up(g, entry, JOB_RESEND, optional);
          packet.answer = entry.jobs[entry.jobs.size() - 1].packets[0];
          if (!optional) entry.resend_first = header;
          entry.resend_last = header;
          return DROP_REPLAY;
        end
        ENTRY_ACKED: begin
          if (format != DROP_NONE) return DROP_DUPLICATE;
          // A repeat whose header came before the last acknowledgement left
          // its FIFO may have been taken while the result was still final
          if (entry.last_ack != null &&
              (entry.last_ack.header_exit < 0 || packet.first_cycle <= entry.last_ack.header_exit)) begin
            maybe_replay[packet.port]++;
            replay(g, entry, child, 1'b1);
          end
          return DROP_DUPLICATE;
        end
        default: return DROP_DUPLICATE;
      endcase
    endfunction

    // The model decides a retransmission at its last beat and the engine at
    // its header, so a retransmission of the partial decided here before the
    // parent's result may have reached the engine while the result landed,
    // where it is a duplicate with no resend. Header exits more than two
    // cycles apart tell the order, and a copy nearer the result or still in
    // its FIFO may also be a replay request.
    function automatic void landed_over(input int g, kin_entry entry, kin_packet result);
      longint landing;
      landing = (result.header_exit >= 0) ? result.header_exit : now;
      entry.landing_from = landing;
      entry.landing_to   = (result.tail_exit >= 0) ? result.tail_exit : now;
      foreach (entry.partial_repeats[i]) begin
        kin_packet copy;
        copy = entry.partial_repeats[i];
        if (copy.header_exit >= 0 && copy.header_exit < landing - LAND_MARGIN) continue;
        if (copy.answer != null && copy.answer.job != null && !copy.answer.delivered) begin
          make_optional(copy.answer.job);
        end
        if (copy.outcome != int'(DROP_REPLAY)) continue;
        relabel(copy, DROP_REPLAY, DROP_DUPLICATE);
        copy.outcome = int'(DROP_DUPLICATE);
        if (copy.header_exit < 0) replay(g, entry, copy.hdr.child, 1'b1);
        if (copy.header_exit < 0 || copy.header_exit <= landing + LAND_MARGIN) maybe_replay[copy.port]++;
      end
      entry.partial_repeats.delete();
    endfunction

    // Resend spacing for a retransmission whose header the engine decided at
    // cycle header: 1 queued, 0 not, -1 either. The engine's time count
    // starts near time_origin, and its jobs stop reading before the model
    // sees their last beat, so readings near either edge are open.
    // resend_first and resend_last bound the queuing of the last resend,
    // which an open resend leaves unknown. An upward job not yet seen once now
    // is past header + JOB_TAIL is taken as queued at the header, so every
    // upward packet of the chunk that began by then must have been checked.
    localparam int TIME_UNIT    = 1024;
    localparam int TIME_SLACK   = 16;
    localparam int JOB_TAIL     = 40;
    localparam int RESEND_SLACK = 16;

    function automatic longint time_unit(input longint at);
      return (at - time_origin) / TIME_UNIT;
    endfunction

    function automatic int resend_spaced(kin_entry entry, input longint header);
      bit     open_reading;
      bit     spaced_sure;
      longint early;
      longint late;
      open_reading = 1'b0;
      foreach (entry.jobs[j]) begin
        kin_job    job;
        kin_packet packet;
        job = entry.jobs[j];
        if (job.kind != JOB_SEND_UP && job.kind != JOB_RESEND) continue;
        packet = job.packets[0];
        if (job.end_cycle >= 0 && !packet.delivered) continue;
        if (packet.not_before >= 0 && header < packet.not_before - RESEND_SLACK) continue;
        if (packet.not_before >= 0 && header <= packet.not_before + RESEND_SLACK && !packet.delivered) begin
          open_reading = 1'b1;
          continue;
        end
        if (packet.delivered) begin
          if (job.end_cycle < header) continue;
          if (job.end_cycle > header + JOB_TAIL) return 0;
          open_reading = 1'b1;
        end else if (packet.optional || now <= header + JOB_TAIL) begin
          open_reading = 1'b1;
        end else begin
          return 0;
        end
      end

      // The first resend after the send-up is not held back
      spaced_sure = 1'b1;
      if (entry.resend_last >= 0) begin
        early = time_unit(header + TIME_SLACK) - time_unit(entry.resend_first - TIME_SLACK);
        late  = time_unit(header - TIME_SLACK) - time_unit(entry.resend_last + TIME_SLACK);
        if (entry.resend_first >= 0 && early < 2) return 0;
        spaced_sure = late >= 2;
      end
      return (open_reading || !spaced_sure) ? -1 : 1;
    endfunction

    function automatic bit all_set(input bit flags[MAX_CHILDREN], input int children);
      for (int c = 0; c < children; c++) if (!flags[c]) return 1'b0;
      return 1'b1;
    endfunction

    function automatic void admit(input int g, kin_entry entry, kin_packet packet);
      int child;
      child = packet.hdr.child;
      entry.count           = packet.hdr.count;
      entry.stored[child]   = 1'b1;
      entry.operand[child]  = packet;
      entry.admitted[child] = packet;
      if (all_set(entry.stored, group[g].ctx.children)) complete(g, entry);
    endfunction

    // The engine refused a contribution that the model admitted on an
    // uncertain charge, as its retry notice or its counter shows. The chunk
    // charge returns when no child stays stored. A chunk that the model has
    // already completed takes the child's next copy as admitted.
    function automatic void refused(input int port, kin_packet packet);
      kin_entry entry;
      int       g;
      int       child;
      g     = packet.hdr.group;
      child = packet.hdr.child;
      entry = group[g].entry[packet.hdr.seq % ENTRIES_PER_GROUP];
      if (entry.seq != int'(packet.hdr.seq) || (entry.state == ENTRY_COLLECT && !entry.stored[child])) begin
        kin_fail($sformatf("model: refusal of a packet it did not hold: %s", packet.describe()));
      end
      relabel(packet, DROP_NONE, DROP_NO_SPACE);
      packet.outcome = int'(DROP_NO_SPACE);
      if (entry.admitted[child] == packet) entry.admitted[child] = null;
      if (entry.uncertain && packet.first_cycle == entry.charge_first) claims_refused(g, entry.charge_first);
      if (entry.state != ENTRY_COLLECT) begin
        if (!entry.engine_done) entry.reopen[child] = 1'b1;
        return;
      end
      if (entry.operand[child] != packet) return;
      entry.overturned     = 1'b1;
      entry.stored[child]  = 1'b0;
      entry.operand[child] = null;
      if (!entry.any_stored()) begin
        if (entry.uncertain) claims_refused(g, entry.charge_first);
        if (verbose) $display("model: cycle %0d chunk %0d of group %0d returns its charge", now, entry.seq, g);
        charge_chunk(g, beats_of(entry.count, group[g].ctx.dtype), -1);
        entry.count = 0;
      end
    endfunction
  endclass

endpackage
