// =============================================================================
// tb_kin_ingress_port.sv : ingress port testbench with behavioural models
// =============================================================================

module tb_kin_ingress_port;
  import kin_pkg::*;

  localparam int PORT = 3;
  localparam int WATCHDOG = 400000;
  localparam int ALLOT[2] = '{32, 16};

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;

  always #1 clk = !clk;

  logic                                          rx_tvalid;
  logic                                          rx_tready;
  logic            [ BEAT_W-1:0]                 rx_tdata;
  logic            [ KEEP_W-1:0]                 rx_tkeep;
  logic                                          rx_tlast;
  kin_tuser_t                                    rx_tuser;
  logic            [        1:0]                 rx_credit;
  logic                                          link_ready;
  logic                                          link_up;
  logic            [        1:0]                 adm_valid;
  logic            [        1:0]                 adm_ready;
  kin_adm_req_t    [        1:0]                 adm_req;
  logic            [        1:0]                 rsp_valid;
  kin_adm_rsp_t    [        1:0]                 rsp;
  logic            [        1:0]                 wr_valid;
  logic            [        1:0]                 wr_ready;
  kin_wbeat_t      [        1:0]                 wr_beat;
  logic            [        1:0]                 landed_valid;
  logic            [        1:0][LAND_TAG_W-1:0] landed_tag;
  kin_landing_t    [        1:0][LAND_SLOTS-1:0] landing;
  logic                                          stop_valid;
  logic                                          stop_group;
  logic            [ENTRY_W-1:0]                 stop_entry;
  logic                                          late_valid;
  logic            [ENTRY_W-1:0]                 late_entry;
  logic                                          final_valid;
  logic            [ENTRY_W-1:0]                 final_entry;
  kin_drop_event_t [        1:0]                 drop;

  kin_ingress_port #(
      .PORT(PORT)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_enable      (enable),
      .i_rx_tvalid   (rx_tvalid),
      .o_rx_tready   (rx_tready),
      .i_rx_tdata    (rx_tdata),
      .i_rx_tkeep    (rx_tkeep),
      .i_rx_tlast    (rx_tlast),
      .i_rx_tuser    (rx_tuser),
      .o_rx_credit   (rx_credit),
      .o_link_ready  (link_ready),
      .o_link_up     (link_up),
      .o_adm_valid   (adm_valid),
      .i_adm_ready   (adm_ready),
      .o_adm_req     (adm_req),
      .i_rsp_valid   (rsp_valid),
      .i_rsp         (rsp),
      .o_wr_valid    (wr_valid),
      .i_wr_ready    (wr_ready),
      .o_wr_beat     (wr_beat),
      .i_landed_valid(landed_valid),
      .i_landed_tag  (landed_tag),
      .o_landing     (landing),
      .i_stop_valid  (stop_valid),
      .i_stop_group  (stop_group),
      .i_stop_entry  (stop_entry),
      .o_late_valid  (late_valid),
      .o_late_entry  (late_entry),
      .o_final_valid (final_valid),
      .o_final_entry (final_entry),
      .o_drop        (drop)
  );

  // ---------------------------------------------------------------------------
  // Failure and watchdog
  // ---------------------------------------------------------------------------
  int cycle = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Packet records
  // ---------------------------------------------------------------------------
  typedef enum int {
    ERR_NONE,
    ERR_EARLY,
    ERR_LATE,
    ERR_KEEP,
    ERR_POISON
  } err_e;

  typedef enum int {
    BAD_NONE,
    BAD_MAGIC,
    BAD_NOTICE_VC,
    BAD_NOTICE_PAYLOAD,
    BAD_OPCODE,
    BAD_DTYPE,
    BAD_COUNT_ZERO,
    BAD_COUNT_HIGH,
    BAD_VC,
    BAD_ACK_PAYLOAD,
    BAD_NO_PAYLOAD,
    BAD_HDR_KEEP
  } bad_e;

  typedef enum int {
    DEC_WRITE,
    DEC_DROP,
    DEC_REPLAY,
    DEC_TAKEN
  } dec_e;

  typedef struct {
    int        id;
    int        vc;
    int        kind;
    int        opcode;
    int        dtype;
    int        group;
    int        epoch;
    int        seq;
    int        child;
    int        count;
    int        ext;
    int        beats;
    int        last_bytes;
    err_e      err;
    int        err_at;
    bad_e      bad;
    dec_e      dec;
    kin_drop_e drop_reason;
    bit        overwrite;
    int        entry;
    int        bank;
    int        tag;
    // wire beats of the payload, after the header
    int        wire_beats;
    // set while landing
    int        sent;
    int        stop_budget;
    bit        stop_seen;
    int        wire_cycle;
    int        decide_cycle;
  } pkt_t;

  pkt_t packets[$];

  function automatic int elem_bytes(input int dtype);
    case (dtype)
      0, 5: return 4;
      1, 2: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic logic [BEAT_W-1:0] payload(input int id, input int beat);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      data[word*32+:32] = 32'(id * 65537 + beat * 257 + word * 3) ^ 32'h5a5a_0000;
    end
    return data;
  endfunction

  function automatic logic [KEEP_W-1:0] low_keep(input int bytes);
    logic [KEEP_W-1:0] keep;
    for (int index = 0; index < KEEP_W; index++) keep[index] = (index < bytes);
    return keep;
  endfunction

  int next_id = 1;

  // Random packet for one VC; bad and error kinds only when allowed
  function automatic pkt_t make_packet(input int vc, input bit allow_bad, input bit allow_err,
                                       input int max_beats);
    pkt_t pkt;
    int   size;
    int   limit;
    pkt.id = next_id;
    next_id++;
    pkt.vc = vc;
    if (vc == 1) pkt.kind = ($urandom_range(0, 3) == 0) ? 3 : 1;
    else pkt.kind = ($urandom_range(0, 4) == 0) ? 2 : 0;
    pkt.opcode = $urandom_range(0, 2);
    pkt.dtype  = $urandom_range(0, 5);
    pkt.group  = $urandom_range(0, 1023);
    pkt.epoch  = $urandom_range(0, 255);
    pkt.seq    = $urandom_range(0, 65535);
    pkt.child  = $urandom_range(0, 31);
    pkt.ext    = $urandom_range(0, 63);
    size       = elem_bytes(pkt.dtype);
    limit      = (max_beats * 128) / size;
    pkt.count  = $urandom_range(1, limit);
    // The count of a header-only packet is not checked
    if (pkt.kind >= 2 && $urandom_range(0, 3) == 0) begin
      pkt.count = ($urandom_range(0, 1) == 0) ? 0 : 8191;
    end
    pkt.beats      = (pkt.count * size + 127) / 128;
    pkt.last_bytes = pkt.count * size - 128 * (pkt.beats - 1);
    pkt.err        = ERR_NONE;
    pkt.err_at     = 0;
    pkt.bad        = BAD_NONE;
    if (allow_bad && $urandom_range(0, 7) == 0) begin
      pkt.bad = bad_e'($urandom_range(1, 11));
      case (pkt.bad)
        BAD_MAGIC:     ;
        BAD_NOTICE_VC: if (vc == 0) pkt.kind = 3;
 else pkt.bad = BAD_NOTICE_PAYLOAD;
        default:       ;
      endcase
      case (pkt.bad)
        BAD_NOTICE_PAYLOAD: pkt.kind = 3;
        BAD_OPCODE:         pkt.opcode = 3;
        BAD_DTYPE:          pkt.dtype = $urandom_range(6, 7);
        BAD_COUNT_ZERO:     pkt.count = 0;
        BAD_COUNT_HIGH:     pkt.count = 4096 / size + $urandom_range(1, 100);
        BAD_VC:             pkt.kind = (vc == 1) ? 0 : 1;
        BAD_ACK_PAYLOAD:    if (vc == 0) pkt.kind = 2;
 else pkt.bad = BAD_MAGIC;
        BAD_NO_PAYLOAD: begin
          if (pkt.kind == 2) pkt.bad = BAD_ACK_PAYLOAD;
          if (pkt.kind == 3) pkt.bad = BAD_NOTICE_PAYLOAD;
        end
        default:            ;
      endcase
    end
    if (pkt.kind >= 2 && pkt.bad == BAD_NONE) begin
      pkt.wire_beats = 0;
    end else if (pkt.bad == BAD_NO_PAYLOAD) begin
      pkt.wire_beats = 0;
    end else if (pkt.bad == BAD_NOTICE_VC) begin
      pkt.wire_beats = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 3);
    end else if (pkt.bad == BAD_ACK_PAYLOAD || pkt.bad == BAD_NOTICE_PAYLOAD) begin
      pkt.wire_beats = $urandom_range(1, 3);
    end else if (pkt.bad != BAD_NONE) begin
      pkt.wire_beats = $urandom_range(1, 4);
    end else begin
      pkt.wire_beats = pkt.beats;
      if (allow_err && $urandom_range(0, 9) == 0) begin
        pkt.err = err_e'($urandom_range(1, 4));
        case (pkt.err)
          ERR_EARLY: begin
            if (pkt.beats < 2) pkt.err = ERR_LATE;
            else begin
              pkt.err_at     = $urandom_range(0, pkt.beats - 2);
              pkt.wire_beats = pkt.err_at + 1;
            end
          end
          ERR_KEEP: pkt.err_at = $urandom_range(0, pkt.beats - 1);
          default:  ;
        endcase
        if (pkt.err == ERR_LATE) pkt.wire_beats = pkt.beats + 1;
      end
    end
    pkt.dec         = DEC_WRITE;
    pkt.drop_reason = DROP_NONE;
    pkt.overwrite   = 1'b0;
    pkt.entry       = int'({pkt.group[9:0], pkt.seq[2:0]});
    pkt.bank        = $urandom_range(0, 7);
    pkt.sent        = 0;
    pkt.stop_budget = -1;
    pkt.stop_seen   = 1'b0;
    return pkt;
  endfunction

  function automatic logic [HDR_W-1:0] header_of(input pkt_t pkt);
    kin_hdr_t hdr;
    hdr             = '0;
    hdr.magic       = (pkt.bad == BAD_MAGIC) ? 8'h5e : HDR_MAGIC;
    hdr.kind        = 2'(pkt.kind);
    hdr.opcode      = 2'(pkt.opcode);
    hdr.dtype       = 3'(pkt.dtype);
    hdr.group       = 10'(pkt.group);
    hdr.epoch       = 8'(pkt.epoch);
    hdr.seq         = 16'(pkt.seq);
    hdr.child       = 5'(pkt.child);
    hdr.count       = 13'(pkt.count);
    hdr.reserved_hi = 51'(pkt.id);
    return hdr;
  endfunction

  // Wire beat j of a packet, 0 = header
  task automatic wire_beat(input pkt_t pkt, input int index, output logic [BEAT_W-1:0] data,
                           output logic [KEEP_W-1:0] keep, output logic last, output logic poison);
    poison = 1'b0;
    if (index == 0) begin
      data = payload(pkt.id, 99);
      data[HDR_W-1:0] = header_of(pkt);
      keep = '1;
      if (pkt.bad == BAD_HDR_KEEP) keep[$urandom_range(0, 15)] = 1'b0;
      last = (pkt.wire_beats == 0);
    end else begin
      data = payload(pkt.id, index - 1);
      last = (index == pkt.wire_beats);
      keep = '1;
      if (pkt.bad == BAD_NONE) begin
        if (index - 1 == pkt.beats - 1) keep = low_keep(pkt.last_bytes);
        if (pkt.err == ERR_LATE && index - 1 == pkt.beats) keep = low_keep(5);
        if (pkt.err == ERR_KEEP && index - 1 == pkt.err_at) begin
          keep = (index - 1 == pkt.beats - 1 && pkt.last_bytes != 128) ? '1 : low_keep(64);
        end
        if (pkt.err == ERR_POISON && last) poison = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected outcome of a landing packet from the payload beats on the wire
  // ---------------------------------------------------------------------------
  // outcome: 0 complete, 1 length error, 2 poison; good = data beats sent first
  task automatic outcome_of(input pkt_t pkt, input int delivered, output int outcome,
                            output int good);
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              poison;
    logic [KEEP_W-1:0] want;
    outcome = 1;
    good    = 0;
    for (int beat = 0; beat < 40; beat++) begin
      if (beat >= delivered) begin
        outcome = 1;
        good    = beat;
        return;
      end
      wire_beat(pkt, beat + 1, data, keep, last, poison);
      want = (beat == pkt.beats - 1) ? low_keep(pkt.last_bytes) : '1;
      if (last != (beat == pkt.beats - 1) || keep != want) begin
        outcome = 1;
        good    = beat;
        return;
      end
      if (last && poison) begin
        outcome = 2;
        good    = beat;
        return;
      end
      if (last) begin
        outcome = 0;
        good    = pkt.beats;
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected counts
  // ---------------------------------------------------------------------------
  int exp_drop[NUM_DROP_REASONS];
  int got_drop[NUM_DROP_REASONS];
  int exp_late_entries[$];
  int credits_back;
  int beats_taken;

  // ---------------------------------------------------------------------------
  // Switch core: credits and sending
  // ---------------------------------------------------------------------------
  int credit[2];
  pkt_t send_queue[2][$];
  int send_index[2];
  bit sending[2];
  bit no_credit_ack;
  bit link_seen;
  bit offer_taken;
  bit traffic_on;
  int vc_turn;

  // Packets whose header went out, in order per VC, for the admission model
  pkt_t req_expect[2][$];
  // Packets sent with their wire beats counted, in order per VC
  int wire_sent[int];
  bit wire_cut[int];

  // Credits and the beats that went out on the wire
  task automatic watch_wire();
    if (!rst_n) begin
      credit[0] = 0;
      credit[1] = 0;
    end else begin
      if (link_ready && !link_seen) begin
        credit[0]    = ALLOT[0];
        credit[1]    = ALLOT[1];
        beats_taken  = 0;
        credits_back = 0;
      end
      for (int vc = 0; vc < 2; vc++) begin
        if (rx_credit[vc]) begin
          if (!link_ready) fail("credit pulse while link down");
          credit[vc]++;
          credits_back++;
          if (credit[vc] > ALLOT[vc]) fail($sformatf("vc %0d credit above allotment", vc));
        end
      end
      if (rx_tvalid && rx_tready) begin
        int vc;
        vc = int'(rx_tuser.vc);
        if (credit[vc] > 0) begin
          pkt_t pkt;
          credit[vc]--;
          beats_taken++;
          if (stream_on) begin
            if (stream_beats == 0) stream_first = cycle;
            stream_last = cycle;
            stream_beats++;
          end
          if (send_queue[vc].size() == 0) fail("tracked beat without a packet");
          pkt = send_queue[vc][0];
          if (send_index[vc] == 0) begin
            pkt.wire_cycle = cycle;
            send_queue[vc][0] = pkt;
            wire_sent[pkt.id] = 0;
            wire_cut[pkt.id] = 1'b0;
            if (pkt.bad != BAD_NONE) exp_drop[DROP_MALFORMED]++;
            else req_expect[vc].push_back(pkt);
          end else begin
            wire_sent[pkt.id]++;
          end
          if (rx_tlast) begin
            void'(send_queue[vc].pop_front());
            send_index[vc] = 0;
          end else begin
            send_index[vc]++;
          end
        end else begin
          exp_drop[DROP_NO_CREDIT]++;
        end
      end
    end
    link_seen   = link_ready && rst_n;
    offer_taken = rx_tvalid && rx_tready && rst_n;
  endtask

  // Beats of the streaming run and the cycles of its first and last beat
  bit                stream_on = 1'b0;
  int                stream_beats = 0;
  int                stream_first = 0;
  int                stream_last = 0;

  // Drive at the falling edge; the DUT samples at the rising edge
  logic [BEAT_W-1:0] beat_data;
  logic [KEEP_W-1:0] beat_keep;
  logic              beat_last;
  logic              beat_poison;
  bit                held;

  always @(negedge clk) begin
    int choice;
    bit can[2];
    // A beat offered while link-ready is low stays offered for the first cycle
    held = rx_tvalid && !offer_taken;
    if (!held || !traffic_on) begin
      rx_tvalid = 1'b0;
    end
    if (!held && traffic_on) begin
      if (no_credit_ack && credit[0] == 0 && send_index[0] == 0) begin
        pkt_t ack;
        ack = make_packet(0, 1'b0, 1'b0, 1);
        ack.kind = 2;
        ack.wire_beats = 0;
        wire_beat(ack, 0, beat_data, beat_keep, beat_last, beat_poison);
        rx_tvalid = 1'b1;
        rx_tdata = beat_data;
        rx_tkeep = beat_keep;
        rx_tlast = 1'b1;
        rx_tuser = '{poison: 1'b0, ext_port: 6'(ack.ext), vc: 1'b0};
        no_credit_ack = 1'b0;
      end else begin
        for (int vc = 0; vc < 2; vc++) begin
          can[vc] = (send_queue[vc].size() > 0) && (credit[vc] > 0) && link_ready;
        end
        choice = -1;
        if (can[0] && can[1]) choice = $urandom_range(0, 1);
        else if (can[0]) choice = 0;
        else if (can[1]) choice = 1;
        if (choice >= 0) begin
          pkt_t pkt;
          pkt = send_queue[choice][0];
          wire_beat(pkt, send_index[choice], beat_data, beat_keep, beat_last, beat_poison);
          rx_tvalid = 1'b1;
          rx_tdata  = beat_data;
          rx_tkeep  = beat_keep;
          rx_tlast  = beat_last;
          rx_tuser  = '{poison: beat_poison, ext_port: 6'(pkt.ext), vc: 1'(choice)};
        end
      end
    end
  end

  // Abandon the packets in progress when the link goes down or the engine resets
  task automatic abandon();
    for (int vc = 0; vc < 2; vc++) begin
      if (send_index[vc] > 0) begin
        wire_cut[send_queue[vc][0].id] = 1'b1;
        void'(send_queue[vc].pop_front());
      end
      send_index[vc] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Admission model: requests checked in order, decisions in order
  // ---------------------------------------------------------------------------
  typedef struct {
    pkt_t pkt;
    int   due;
  } decision_t;

  decision_t pending_dec          [2] [$];
  // Cycles from a header on the wire to its request, and from a decision to
  // the first payload beat offered to the store
  bit        timing_on = 1'b0;
  int        request_gaps         [$];
  int        write_gaps           [$];
  int        notice_requests = 0;
  int        adm_ready_pct;
  int        dec_delay_max;
  // Fixed delays that overlap, as in the engine, instead of random ones in turn
  bit        pipelined = 1'b0;
  // Decisions drawn per packet, overlapping and in order, and the cycles of
  // each contribution's request and header for the hold figures
  bit        drawn = 1'b0;
  int        dec_delay_min;
  int        header_left[$];
  int        request_cycle[CONTRIB_LAND_SLOTS][$];
  int        header_cycle[CONTRIB_LAND_SLOTS][$];
  int        hold_count[64];
  int        header_count[64];
  int        write_pct;
  bit        overwrite_all = 1'b0;

  task automatic watch_admission();
    if (rst_n) begin
      for (int vc = 0; vc < 2; vc++) begin
        if (adm_valid[vc] && adm_ready[vc]) begin
          pkt_t      pkt;
          decision_t dec;
          int        last_due;
          if (req_expect[vc].size() == 0) fail("unexpected admission request");
          pkt = req_expect[vc].pop_front();
          if (adm_req[vc].port != PORT_W'(PORT) || adm_req[vc].vc != 1'(vc) ||
              adm_req[vc].ext_port != 6'(pkt.ext) || adm_req[vc].kind != 2'(pkt.kind) ||
              adm_req[vc].opcode != 2'(pkt.opcode) || adm_req[vc].dtype != 3'(pkt.dtype) ||
              adm_req[vc].group != 10'(pkt.group) || adm_req[vc].epoch != 8'(pkt.epoch) ||
              adm_req[vc].seq != 16'(pkt.seq) || adm_req[vc].child != 5'(pkt.child) ||
              adm_req[vc].count != 13'(pkt.count) || adm_req[vc].beats != 6'(pkt.beats)) begin
            fail($sformatf(
                 {
                   "request fields differ for packet %0d on VC %0d: expected kind %0d ",
                   "group %0d epoch %0d seq %0d child %0d count %0d beats %0d ext %0d, ",
                   "seen kind %0d group %0d epoch %0d seq %0d child %0d count %0d beats %0d ",
                   "ext %0d"
                 },
                 pkt.id,
                 vc,
                 pkt.kind,
                 pkt.group,
                 pkt.epoch,
                 pkt.seq,
                 pkt.child,
                 pkt.count,
                 pkt.beats,
                 pkt.ext,
                 adm_req[vc].kind,
                 adm_req[vc].group,
                 adm_req[vc].epoch,
                 adm_req[vc].seq,
                 adm_req[vc].child,
                 adm_req[vc].count,
                 adm_req[vc].beats,
                 adm_req[vc].ext_port
                 ));
          end
          pkt.tag = int'(adm_req[vc].tag);
          if (timing_on) request_gaps.push_back(cycle - pkt.wire_cycle);
          if (pkt.kind < 2 && pkt.tag >= vc_slots(vc)) begin
            fail($sformatf(
                 "request of packet %0d names tag %0d of %0d", pkt.id, pkt.tag, vc_slots(vc)));
          end
          if (pkt.kind == 3) notice_requests++;
          if (pkt.kind >= 2) begin
            pkt.dec = ($urandom_range(0, 1) == 0) ? DEC_TAKEN : DEC_DROP;
          end else if ($urandom_range(0, 99) < write_pct) begin
            pkt.dec = DEC_WRITE;
          end else begin
            pkt.dec = ($urandom_range(0, 3) == 0) ? DEC_REPLAY : DEC_DROP;
          end
          pkt.drop_reason = (pkt.dec == DEC_DROP) ? kin_drop_e'($urandom_range(5, 14)) :
              (pkt.dec == DEC_REPLAY) ? DROP_REPLAY : DROP_NONE;
          pkt.overwrite = (pkt.dec == DEC_WRITE) && (vc == 1) &&
              (overwrite_all || $urandom_range(0, 1) == 1);
          last_due = (pending_dec[vc].size() > 0) ? pending_dec[vc][$].due : cycle;
          dec.pkt = pkt;
          if (drawn && vc == 0 && pkt.kind < 2) request_cycle[pkt.tag].push_back(cycle);
          if (drawn) begin
            dec.due = cycle + $urandom_range(dec_delay_min, dec_delay_max);
            if (dec.due <= last_due) dec.due = last_due + 1;
          end else if (pipelined) begin
            // Admission as a pipeline: a fixed delay from the request, in order
            dec.due = cycle + dec_delay_max;
            if (dec.due <= last_due) dec.due = last_due + 1;
          end else begin
            dec.due = ((cycle > last_due) ? cycle : last_due) + $urandom_range(1, dec_delay_max);
          end
          pending_dec[vc].push_back(dec);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Store model: beats checked against the packet, landed events in order
  // ---------------------------------------------------------------------------
  pkt_t store_expect[2][$];
  int landed_due[2][$];
  int landed_tags[2][$];
  int land_pkt_ids[2][$];
  bit land_clean[2][$];
  int wr_ready_pct;
  int land_delay_max;
  int stored_beats;

  // Landing register model, with the contribution VC's registers first in
  // the exported array and the result VC's after them
  localparam int MODEL_SLOTS = (CONTRIB_LAND_SLOTS > RESULT_LAND_SLOTS) ?
      CONTRIB_LAND_SLOTS : RESULT_LAND_SLOTS;

  bit land_valid[2][MODEL_SLOTS];
  int land_entry[2][MODEL_SLOTS];
  bit land_late [2][MODEL_SLOTS];
  bit land_done [2][MODEL_SLOTS];
  bit land_over [2][MODEL_SLOTS];
  bit land_hold [2][MODEL_SLOTS];

  function automatic int vc_slots(input int vc);
    return (vc == 0) ? CONTRIB_LAND_SLOTS : RESULT_LAND_SLOTS;
  endfunction

  function automatic kin_landing_t exported(input int vc, input int tag);
    int flat;
    flat = (vc == 0) ? tag : CONTRIB_LAND_SLOTS + tag;
    return landing[flat/LAND_SLOTS][flat%LAND_SLOTS];
  endfunction

  // Final event registered from the landed cycle
  bit final_due;
  int final_due_entry;

  int last_store_cycle;
  int finals;

  task automatic watch_store();
    if (rst_n) begin
      for (int vc = 0; vc < 2; vc++) begin
        if (wr_valid[vc] && wr_ready[vc]) begin
          pkt_t       pkt;
          kin_wbeat_t beat;
          int         outcome;
          int         good;
          int         delivered;
          bit         closes;
          beat = wr_beat[vc];
          if (store_expect[vc].size() == 0) fail("beat for no landing packet");
          pkt = store_expect[vc][0];
          if (beat.port != PORT_W'(PORT) || beat.vc != 1'(vc) || beat.tag != LAND_TAG_W'(pkt.tag) ||
              beat.entry != 13'(pkt.entry) || beat.bank != 3'(pkt.bank) ||
              beat.overwrite != pkt.overwrite || beat.child != 5'(pkt.child) ||
              beat.beats != 6'(pkt.beats)) begin
            fail($sformatf("store beat routing fields differ, packet %0d", pkt.id));
          end
          if (timing_on && pkt.sent == 0 && !beat.stop)
            write_gaps.push_back(cycle - pkt.decide_cycle);
          if (beat.beat != 5'(pkt.sent))
            fail($sformatf("beat index %0d, expected %0d", beat.beat, pkt.sent));
          closes = 1'b0;
          if (beat.stop) begin
            if (!beat.last) fail("stop beat without last");
            delivered = wire_sent.exists(pkt.id) ? wire_sent[pkt.id] : 0;
            outcome_of(pkt, (wire_cut.exists(pkt.id) && wire_cut[pkt.id]) ? delivered : 99, outcome,
                       good);
            if (pkt.stop_seen && pkt.sent < good) begin
              exp_drop[DROP_DISCARD]++;
            end else if (outcome != 0 && good == pkt.sent) begin
              exp_drop[(outcome==2)?DROP_POISON : DROP_LENGTH]++;
              land_late[vc][pkt.tag] = 1'b1;
              pair_late(pkt.entry, 1'b1);
            end else begin
              fail($sformatf("unexpected stop beat at %0d, packet %0d", pkt.sent, pkt.id));
            end
            closes = 1'b1;
          end else begin
            if (beat.data != payload(pkt.id, pkt.sent)) fail("payload data differs");
            if (beat.last != (pkt.sent == pkt.beats - 1)) fail("last flag wrong");
            if (pkt.stop_budget == 0) fail("data beat written after the stop broadcast");
            if (pkt.stop_budget > 0) pkt.stop_budget--;
            pkt.sent++;
            stored_beats++;
            last_store_cycle = cycle;
            closes = beat.last;
            // A packet that lands whole is counted as accepted by its port
            if (beat.last) exp_drop[DROP_NONE]++;
          end
          store_expect[vc][0] = pkt;
          if (closes) begin
            int last_due;
            void'(store_expect[vc].pop_front());
            last_due = (landed_due[vc].size() > 0) ? landed_due[vc][$] : cycle;
            if (drawn && vc == 0) begin
              if (header_left.size() == 0) fail("packet closed before its header left");
              header_cycle[pkt.tag].push_back(header_left.pop_front());
            end
            if (pipelined) begin
              landed_due[vc].push_back(
                  (cycle + land_delay_max > last_due) ? cycle + land_delay_max : last_due + 1);
            end else begin
              landed_due[vc].push_back(((cycle > last_due) ? cycle : last_due) + $urandom_range(
                                       1, land_delay_max));
            end
            landed_tags[vc].push_back(pkt.tag);
            land_pkt_ids[vc].push_back(pkt.id);
            land_clean[vc].push_back(!beat.stop && pkt.overwrite);
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Recovery model: every late error answered by a stop broadcast
  // ---------------------------------------------------------------------------
  int stop_due[$];
  int stop_entries[$];
  bit stop_groups[$];
  int random_stop_pct;

  int early_late[$];

  // The late event and the stop beat may come in either order; the stop
  // broadcast answers once both were seen.
  task automatic pair_late(input int entry, input bit from_store);
    int index[$];
    if (from_store) index = early_late.find_first_index(item) with (item == entry);
    else index = exp_late_entries.find_first_index(item) with (item == entry);
    if (index.size() == 0) begin
      if (from_store) exp_late_entries.push_back(entry);
      else early_late.push_back(entry);
    end else begin
      if (from_store) early_late.delete(index[0]);
      else exp_late_entries.delete(index[0]);
      stop_due.push_back(cycle + $urandom_range(1, 12));
      stop_entries.push_back(entry);
      stop_groups.push_back(1'b0);
    end
  endtask

  task automatic watch_late();
    if (rst_n && late_valid) pair_late(int'(late_entry), 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Inputs toward the DUT, driven at the falling edge
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    adm_ready    = '0;
    rsp_valid    = '0;
    landed_valid = '0;
    wr_ready     = '0;
    stop_valid   = 1'b0;
    stop_group   = 1'b0;
    if (rst_n) begin
      for (int vc = 0; vc < 2; vc++) begin
        adm_ready[vc] = ($urandom_range(0, 99) < adm_ready_pct);
        wr_ready[vc]  = ($urandom_range(0, 99) < wr_ready_pct);
        if (pending_dec[vc].size() > 0 && pending_dec[vc][0].due <= cycle) begin
          rsp_valid[vc]     = 1'b1;
          rsp[vc].reason    = pending_dec[vc][0].pkt.drop_reason;
          rsp[vc].write     = (pending_dec[vc][0].pkt.dec == DEC_WRITE);
          rsp[vc].overwrite = pending_dec[vc][0].pkt.overwrite;
          rsp[vc].entry     = 13'(pending_dec[vc][0].pkt.entry);
          rsp[vc].bank      = 3'(pending_dec[vc][0].pkt.bank);
        end
        if (landed_due[vc].size() > 0 && landed_due[vc][0] <= cycle) begin
          landed_valid[vc] = 1'b1;
          landed_tag[vc]   = LAND_TAG_W'(landed_tags[vc][0]);
        end
      end
      if (stop_due.size() > 0 && stop_due[0] <= cycle) begin
        stop_valid = 1'b1;
        stop_entry = 13'(stop_entries[0]);
        stop_group = stop_groups[0];
      end else if ($urandom_range(0, 999) < random_stop_pct) begin
        int candidates[$];
        for (int vc = 0; vc < 2; vc++) begin
          for (int index = 0; index < store_expect[vc].size(); index++) begin
            candidates.push_back(store_expect[vc][index].entry);
          end
        end
        if (candidates.size() > 0) begin
          stop_valid = 1'b1;
          stop_entry = 13'(candidates[$urandom_range(0, candidates.size()-1)]);
          stop_group = ($urandom_range(0, 3) == 0);
        end
      end
    end
  end

  // Bookkeeping of what was driven, at the rising edge after the checks
  function automatic bit stop_match(input int entry);
    return stop_valid && (stop_group ? ((entry >> 3) == int'(stop_entry[12:3])) :
        (entry == int'(stop_entry)));
  endfunction

  task automatic check_outputs();
    if (rst_n) begin
      // Landing registers, outputs before this edge against the model
      // A register freed by the landed event of this cycle shows clear already
      for (int vc = 0; vc < 2; vc++) begin
        for (int tag = 0; tag < vc_slots(vc); tag++) begin
          bit expect_valid;
          expect_valid = land_valid[vc][tag] && !(landed_valid[vc] && int'(landed_tag[vc]) == tag &&
                                                  !land_late[vc][tag] && !land_over[vc][tag]);
          if (exported(vc, tag).valid != expect_valid) begin
            fail($sformatf(
                 "landing register vc %0d tag %0d is %0b, expected %0b",
                 vc,
                 tag,
                 exported(
                     vc, tag
                 ).valid,
                 expect_valid
                 ));
          end
          if (land_valid[vc][tag] && exported(vc, tag).entry != 13'(land_entry[vc][tag])) begin
            fail("landing register entry differs");
          end
        end
      end

      // Final events only for clean parent's results, one cycle after landing
      if (final_valid != final_due) begin
        fail("final event mismatch");
      end
      if (final_valid && final_entry != 13'(final_due_entry)) begin
        fail("final event entry differs");
      end
      if (final_valid) finals++;

      for (int side = 0; side < 2; side++) begin
        if (drop[side].valid) begin
          if (drop[side].port != PORT_W'(PORT)) fail("drop event port wrong");
          if ((side == 0) != (drop[side].reason == DROP_NO_CREDIT))
            fail("drop event on wrong side");
          got_drop[drop[side].reason]++;
        end
      end
    end
  endtask

  // A stop broadcast lets at most the beat already in the output register through
  task automatic watch_stop();
    if (rst_n && stop_valid) begin
      for (int vc = 0; vc < 2; vc++) begin
        for (int tag = 0; tag < vc_slots(vc); tag++) begin
          if (land_valid[vc][tag] && stop_match(land_entry[vc][tag])) land_late[vc][tag] = 1'b0;
        end
        for (int index = 0; index < store_expect[vc].size(); index++) begin
          if (stop_match(store_expect[vc][index].entry) && !store_expect[vc][index].stop_seen) begin
            store_expect[vc][index].stop_seen   = 1'b1;
            store_expect[vc][index].stop_budget = 1;
          end
        end
      end
    end
  endtask

  task automatic watch_landing();
    final_due = 1'b0;
    if (rst_n) begin
      for (int vc = 0; vc < 2; vc++) begin
        if (rsp_valid[vc]) begin
          pkt_t pkt;
          pkt = pending_dec[vc].pop_front().pkt;
          if (pkt.dec == DEC_WRITE) begin
            if (land_valid[vc][pkt.tag]) fail("decision for a busy tag");
            land_valid[vc][pkt.tag] = 1'b1;
            land_entry[vc][pkt.tag] = pkt.entry;
            land_late[vc][pkt.tag] = 1'b0;
            land_done[vc][pkt.tag] = 1'b0;
            land_over[vc][pkt.tag] = pkt.overwrite;
            land_hold[vc][pkt.tag] = 1'b0;
            pkt.decide_cycle = cycle;
            store_expect[vc].push_back(pkt);
          end
        end
        if (landed_valid[vc]) begin
          int tag;
          tag = landed_tags[vc].pop_front();
          if (drawn && vc == 0) begin
            int hold;
            hold = cycle - request_cycle[tag].pop_front();
            hold_count[(hold > 63) ? 63 : hold]++;
            hold = cycle - header_cycle[tag].pop_front();
            header_count[(hold > 63) ? 63 : hold]++;
          end
          void'(landed_due[vc].pop_front());
          void'(land_pkt_ids[vc].pop_front());
          if (vc == 1) begin
            final_due       = land_clean[vc][0];
            final_due_entry = land_entry[vc][tag];
          end
          void'(land_clean[vc].pop_front());
          land_done[vc][tag] = 1'b1;
          land_hold[vc][tag] = land_over[vc][tag];
        end
      end

      if (stop_valid && stop_due.size() > 0 && stop_due[0] <= cycle &&
          stop_entries[0] == int'(stop_entry)) begin
        void'(stop_due.pop_front());
        void'(stop_entries.pop_front());
        void'(stop_groups.pop_front());
      end

      // A parent's result keeps its landing register for the cycle of its final event
      for (int vc = 0; vc < 2; vc++) begin
        for (int tag = 0; tag < vc_slots(vc); tag++) begin
          if (land_done[vc][tag] && !land_late[vc][tag] && !land_hold[vc][tag]) begin
            land_valid[vc][tag] = 1'b0;
            land_done[vc][tag]  = 1'b0;
          end
          land_hold[vc][tag] = 1'b0;
        end
      end
    end
  endtask

  // Headers of the contribution VC leaving the credit FIFO
  always @(posedge clk) begin
    if (rst_n && drawn && u_dut.g_vc[0].u_vc.o_pop && u_dut.g_vc[0].u_vc.head_header) begin
      header_left.push_back(cycle);
    end
  end

  // One ordered pass of every model per rising edge
  always @(posedge clk) begin
    check_outputs();
    watch_wire();
    watch_admission();
    watch_stop();
    watch_store();
    watch_late();
    watch_landing();
  end

  // ---------------------------------------------------------------------------
  // Model reset with the engine
  // ---------------------------------------------------------------------------
  task automatic clear_models();
    for (int vc = 0; vc < 2; vc++) begin
      req_expect[vc].delete();
      pending_dec[vc].delete();
      store_expect[vc].delete();
      landed_due[vc].delete();
      landed_tags[vc].delete();
      land_pkt_ids[vc].delete();
      land_clean[vc].delete();
      for (int tag = 0; tag < MODEL_SLOTS; tag++) begin
        land_valid[vc][tag] = 1'b0;
        land_late[vc][tag]  = 1'b0;
        land_done[vc][tag]  = 1'b0;
        land_over[vc][tag]  = 1'b0;
        land_hold[vc][tag]  = 1'b0;
      end
    end
    final_due = 1'b0;
    stop_due.delete();
    stop_entries.delete();
    stop_groups.delete();
    exp_late_entries.delete();
    early_late.delete();
    for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
      exp_drop[reason] = 0;
      got_drop[reason] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic fill(input int count, input bit allow_bad, input bit allow_err,
                      input int max_beats);
    for (int index = 0; index < count; index++) begin
      int vc;
      vc = $urandom_range(0, 1);
      send_queue[vc].push_back(make_packet(vc, allow_bad, allow_err, max_beats));
    end
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (send_queue[0].size() > 0 || send_queue[1].size() > 0 || rx_tvalid ||
           req_expect[0].size() > 0 || req_expect[1].size() > 0 ||
           pending_dec[0].size() > 0 || pending_dec[1].size() > 0 ||
           store_expect[0].size() > 0 || store_expect[1].size() > 0 ||
           landed_due[0].size() > 0 || landed_due[1].size() > 0 || stop_due.size() > 0 ||
           credit[0] != ALLOT[0] || credit[1] != ALLOT[1]) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("traffic did not drain");
    end
    repeat (30) @(posedge clk);
  endtask

  task automatic check_counts(input string phase);
    for (int reason = 0; reason < NUM_DROP_REASONS; reason++) begin
      if (exp_drop[reason] != got_drop[reason]) begin
        fail($sformatf(
             "%s: drop reason %0d counted %0d, expected %0d",
             phase,
             reason,
             got_drop[reason],
             exp_drop[reason]
             ));
      end
    end
    if (exp_late_entries.size() != 0) fail($sformatf("%s: late errors missing", phase));
    if (early_late.size() != 0) fail($sformatf("%s: late errors without a stop beat", phase));
    for (int vc = 0; vc < 2; vc++) begin
      for (int tag = 0; tag < LAND_SLOTS; tag++) begin
        if (landing[vc][tag].valid) fail($sformatf("%s: landing register left valid", phase));
      end
    end
    $display(
        "%s: beats %0d stored %0d credits %0d malformed %0d length %0d poison %0d discard %0d no-credit %0d",
        phase, beats_taken, stored_beats, credits_back, got_drop[DROP_MALFORMED],
        got_drop[DROP_LENGTH], got_drop[DROP_POISON], got_drop[DROP_DISCARD],
        got_drop[DROP_NO_CREDIT]);
    if (credits_back != beats_taken)
      fail($sformatf("%s: %0d credits for %0d beats", phase, credits_back, beats_taken));
  endtask

  task automatic wait_link_up(input int limit);
    int waited;
    waited = 0;
    while (!link_ready) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $display("idle %b cut %b enable %b", u_dut.vc_idle, u_dut.cut_r, enable);
        for (int vc = 0; vc < 2; vc++)
        $display(
            "vc%0d empty %b head %0d queue %b wr %b ev %b req %0d dec %0d store %0d",
            vc,
            vc == 0 ? u_dut.g_vc[0].u_vc.buffer_empty : u_dut.g_vc[1].u_vc.buffer_empty,
            vc == 0 ? u_dut.g_vc[0].u_vc.head_state_r : u_dut.g_vc[1].u_vc.head_state_r,
            vc == 0 ? u_dut.g_vc[0].u_vc.queue_valid : u_dut.g_vc[1].u_vc.queue_valid,
            vc == 0 ? u_dut.g_vc[0].u_vc.wr_valid_r : u_dut.g_vc[1].u_vc.wr_valid_r,
            vc == 0 ? u_dut.g_vc[0].u_vc.event_valid_r : u_dut.g_vc[1].u_vc.event_valid_r,
            req_expect[vc].size(),
            pending_dec[vc].size(),
            store_expect[vc].size()
        );
        fail("link-ready did not rise");
      end
    end
  endtask

  // Clean packet of one kind
  function automatic pkt_t make_kind(input int vc, input int kind);
    pkt_t pkt;
    do pkt = make_packet(vc, 1'b0, 1'b0, 2); while (pkt.kind != kind);
    return pkt;
  endfunction

  // Retry notice of the given count, header only unless payload beats are given
  function automatic pkt_t make_notice(input int vc, input int count, input int wire_beats);
    pkt_t pkt;
    pkt            = make_packet(vc, 1'b0, 1'b0, 1);
    pkt.kind       = 3;
    pkt.count      = count;
    pkt.beats      = (count * elem_bytes(pkt.dtype) + 127) / 128;
    pkt.wire_beats = wire_beats;
    if (vc == 0) pkt.bad = BAD_NOTICE_VC;
    else if (wire_beats > 0) pkt.bad = BAD_NOTICE_PAYLOAD;
    return pkt;
  endfunction

  // Offer a header while link-ready is low; it must go in the first cycle
  task automatic offer_first_beat();
    pkt_t pkt;
    pkt = make_packet(0, 1'b0, 1'b0, 2);
    send_queue[0].push_front(pkt);
    send_index[0] = 0;
    if (link_ready) fail("link-ready already high");
    wire_beat(pkt, 0, beat_data, beat_keep, beat_last, beat_poison);
    rx_tvalid = 1'b1;
    rx_tdata  = beat_data;
    rx_tkeep  = beat_keep;
    rx_tlast  = beat_last;
    rx_tuser  = '{poison: 1'b0, ext_port: 6'(pkt.ext), vc: 1'b0};
  endtask

  // ---------------------------------------------------------------------------
  // Streaming of three-beat packets
  // ---------------------------------------------------------------------------
  // Decisions 8 cycles after the request and landed events 6 cycles after
  // the last beat, overlapped, as in the engine when idle. A lone packet must reach
  // admission one cycle after its header is on the wire and offer its first
  // payload beat one cycle after its decision. Back-to-back three-beat
  // contributions on one VC must then move at one beat per cycle.
  function automatic pkt_t make_three_beat();
    pkt_t pkt;
    pkt            = make_packet(0, 1'b0, 1'b0, 2);
    pkt.kind       = 0;
    pkt.count      = (2 * 128) / elem_bytes(pkt.dtype);
    pkt.beats      = 2;
    pkt.wire_beats = 2;
    pkt.last_bytes = 128;
    return pkt;
  endfunction

  task automatic stream_test();
    localparam int PACKETS = 300;
    real rate;
    adm_ready_pct  = 100;
    wr_ready_pct   = 100;
    write_pct      = 100;
    pipelined      = 1'b1;
    dec_delay_max  = 8;
    land_delay_max = 6;
    wait_drained(20000);

    timing_on = 1'b1;
    repeat (8) begin
      send_queue[0].push_back(make_three_beat());
      wait_drained(2000);
    end
    timing_on = 1'b0;
    if (request_gaps.size() != 8 || write_gaps.size() != 8) fail("lone packets not all timed");
    foreach (request_gaps[index]) begin
      if (request_gaps[index] != 1)
        fail($sformatf(
             "request %0d cycles after the header on the wire, expected 1", request_gaps[index]));
      if (write_gaps[index] != 1)
        fail($sformatf(
             "first payload beat %0d cycles after the decision, expected 1", write_gaps[index]));
    end
    $display(
        "stream: lone packets request 1 cycle after the wire, first beat 1 cycle after the decision");

    stream_on = 1'b1;
    for (int index = 0; index < PACKETS; index++) begin
      send_queue[0].push_back(make_three_beat());
    end
    wait_drained(20000);
    stream_on = 1'b0;
    check_counts("stream");
    rate = real'(stream_beats) / real'(stream_last - stream_first + 1);
    $display("stream: %0d beats of %0d three-beat packets in %0d cycles, %0.3f beats per cycle",
             stream_beats, PACKETS, stream_last - stream_first + 1, rate);
    if (stream_beats != 3 * PACKETS) fail("stream beats miscounted");
    if (stream_last - stream_first + 1 != stream_beats)
      fail("three-beat packets did not stream at one beat per cycle");
    drawn_stream();
  endtask

  // Decisions 7 to 16 cycles after the request, as on a busy engine, and
  // landed events 6 cycles after the last beat. After the first WARMUP packets
  // every beat must be taken in its own cycle.
  task automatic drawn_stream();
    localparam int PACKETS = 1200;
    localparam int WARMUP = 100;
    int window_first;
    int window_cycles;
    int window_beats;
    int stalls;
    int hold_sum;
    int holds;
    dec_delay_min  = 7;
    dec_delay_max  = 16;
    land_delay_max = 6;
    foreach (hold_count[index]) begin
      hold_count[index]   = 0;
      header_count[index] = 0;
    end
    foreach (request_cycle[tag]) begin
      request_cycle[tag].delete();
      header_cycle[tag].delete();
    end
    header_left.delete();
    drawn        = 1'b1;
    stream_beats = 0;
    window_first = -1;
    stream_on    = 1'b1;
    for (int index = 0; index < PACKETS; index++) begin
      send_queue[0].push_back(make_three_beat());
    end
    while (stream_beats < 3 * PACKETS) begin
      @(posedge clk);
      if (stream_beats >= 3 * WARMUP && window_first < 0) window_first = stream_last;
    end
    window_cycles = stream_last - window_first;
    window_beats  = stream_beats - 3 * WARMUP;
    wait_drained(20000);
    stream_on = 1'b0;
    drawn     = 1'b0;
    check_counts("drawn stream");

    hold_sum = 0;
    holds    = 0;
    foreach (hold_count[index]) begin
      hold_sum += index * hold_count[index];
      holds += hold_count[index];
      if (hold_count[index] > 0 || header_count[index] > 0) begin
        $display("drawn stream: %2d cycles, %4d packets from request to landed, %4d from header to landed",
                 index, hold_count[index], header_count[index]);
      end
    end
    if (holds != PACKETS) fail("drawn stream: landed events miscounted");
    stalls = window_cycles - window_beats;
    $display("drawn stream: request to landed %0d.%02d cycles on average", hold_sum / holds,
             ((hold_sum % holds) * 100) / holds);
    $display("drawn stream: %0d beats in %0d cycles after the first %0d packets, %0d credit-stall cycles",
             window_beats, window_cycles, WARMUP, stalls);
    if (stalls != 0)
      fail($sformatf("drawn stream: %0d cycles without a beat for want of credit", stalls));
  endtask

  task automatic expect_first_transfer();
    wait_link_up(5000);
    if (!(rx_tvalid && rx_tready)) fail("no transfer in the first cycle of link-ready");
  endtask

  // ---------------------------------------------------------------------------
  // Readies in the first cycle of a reset
  // ---------------------------------------------------------------------------
  // With the link up and traffic running, reset falls at a falling edge with a
  // beat offered. Receive ready and link-ready must be low before the next
  // rising edge, so that the beat is not taken at the reset edge.
  task automatic reset_first_cycle();
    fill(100, 1'b0, 1'b0, 32);
    repeat (150) @(posedge clk);
    if (!link_ready) fail("first reset cycle: link-ready low before the reset");
    @(negedge clk);
    #0.2;
    traffic_on = 1'b0;
    rst_n      = 1'b0;
    rx_tvalid  = 1'b1;
    #0.2;
    if (rx_tready || link_ready) begin
      fail($sformatf("first reset cycle: tready %b link-ready %b with a beat offered", rx_tready,
                     link_ready));
    end
    abandon();
    for (int vc = 0; vc < 2; vc++) begin
      while (send_queue[vc].size() > 0) void'(send_queue[vc].pop_front());
    end
    repeat (4) begin
      @(negedge clk);
      if (rx_tready || link_ready) fail("readies high in reset");
    end
    clear_models();
    @(negedge clk);
    traffic_on = 1'b1;
    offer_first_beat();
    rst_n = 1'b1;
    expect_first_transfer();
    fill(100, 1'b1, 1'b1, 32);
    wait_drained(200000);
    check_counts("first reset cycle");
    $display("first reset cycle: receive ready and link-ready low with the reset input");
  endtask

  initial begin
    int start;
    rx_tvalid       = 1'b0;
    rx_tdata        = '0;
    rx_tkeep        = '0;
    rx_tlast        = 1'b0;
    rx_tuser        = '0;
    rsp             = '0;
    landed_tag      = '0;
    stop_entry      = '0;
    traffic_on      = 1'b1;
    no_credit_ack   = 1'b0;
    adm_ready_pct   = 70;
    wr_ready_pct    = 80;
    dec_delay_max   = 8;
    land_delay_max  = 6;
    write_pct       = 70;
    random_stop_pct = 0;
    credits_back    = 0;
    beats_taken     = 0;
    stored_beats    = 0;
    finals          = 0;
    clear_models();

    // Reset, then a beat in the first cycle of link-ready
    enable = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    offer_first_beat();
    rst_n = 1'b1;
    expect_first_transfer();
    $display("reset: link-ready rose, first beat taken in its first cycle");

    if ($test$plusargs("stream")) begin
      stream_test();
      $display("TEST PASSED");
      $finish;
    end

    if ($test$plusargs("reset_first_cycle")) begin
      reset_first_cycle();
      $display("TEST PASSED");
      $finish;
    end

    // Random traffic with every port-level error
    fill(500, 1'b1, 1'b1, 32);
    wait_drained(200000);
    check_counts("random");
    if (finals == 0) fail("no parent's result became final");
    $display("random: %0d parent's results final, %0d notices passed to admission", finals,
             notice_requests);
    if (notice_requests == 0) fail("no notice reached admission");

    // Notices between results and contributions, good and malformed
    begin
      int notices_before;
      int malformed_before;
      notices_before   = notice_requests;
      malformed_before = exp_drop[DROP_MALFORMED];
      send_queue[1].push_back(make_notice(1, 0, 0));
      send_queue[1].push_back(make_kind(1, 1));
      send_queue[1].push_back(make_notice(1, 8191, 0));
      send_queue[1].push_back(make_notice(1, 1, 2));
      send_queue[1].push_back(make_notice(1, 7, 0));
      send_queue[0].push_back(make_notice(0, 0, 0));
      send_queue[0].push_back(make_kind(0, 0));
      send_queue[0].push_back(make_notice(0, 5, 1));
      wait_drained(20000);
      check_counts("notices");
      if (notice_requests - notices_before != 3)
        fail($sformatf(
             "%0d notices passed to admission, expected 3", notice_requests - notices_before));
      if (exp_drop[DROP_MALFORMED] - malformed_before != 3)
        fail("malformed notices were not all seen on the wire");
    end

    // Parents' results cut short by the next header, which must not become final
    begin
      int finals_before;
      finals_before = finals;
      write_pct     = 100;
      overwrite_all = 1'b1;
      for (int index = 0; index < 4; index++) begin
        pkt_t pkt;
        do pkt = make_kind(1, 1); while (pkt.beats < 2);
        pkt.err        = ERR_EARLY;
        pkt.err_at     = 0;
        pkt.wire_beats = 1;
        send_queue[1].push_back(pkt);
        send_queue[1].push_back(make_kind(1, 1));
      end
      wait_drained(20000);
      check_counts("cut results");
      write_pct     = 70;
      overwrite_all = 1'b0;
      if (finals - finals_before != 4)
        fail($sformatf(
             "%0d parent's results final after the cut ones, expected 4", finals - finals_before));
    end

    // A parent's result cut by link-ready falling while it is written, which
    // must not become final either
    begin
      int   finals_before;
      pkt_t pkt;
      finals_before  = finals;
      write_pct      = 100;
      overwrite_all  = 1'b1;
      pkt            = make_kind(1, 1);
      pkt.count      = (32 * 128) / elem_bytes(pkt.dtype);
      pkt.beats      = 32;
      pkt.wire_beats = 32;
      pkt.last_bytes = 128;
      send_queue[1].push_back(pkt);
      while (send_index[1] < 12) @(posedge clk);
      @(negedge clk);
      enable = 1'b0;
      @(posedge clk);
      @(negedge clk);
      traffic_on = 1'b0;
      abandon();
      repeat (100) @(posedge clk);
      @(negedge clk);
      traffic_on = 1'b1;
      enable     = 1'b1;
      wait_link_up(5000);
      wait_drained(20000);
      check_counts("result cut by link-down");
      write_pct     = 70;
      overwrite_all = 1'b0;
      if (finals != finals_before) fail("a parent's result cut by link-down became final");
    end

    // Back-to-back packets, no backpressure, decisions in a few cycles
    adm_ready_pct  = 100;
    wr_ready_pct   = 100;
    dec_delay_max  = 2;
    land_delay_max = 2;
    write_pct      = 100;
    for (int index = 0; index < 60; index++) begin
      pkt_t pkt;
      pkt            = make_packet(index % 2, 1'b0, 1'b0, 8);
      pkt.kind       = index % 2;
      pkt.count      = (8 * 128) / elem_bytes(pkt.dtype);
      pkt.beats      = 8;
      pkt.wire_beats = 8;
      pkt.last_bytes = 128;
      send_queue[index%2].push_back(pkt);
    end
    start = cycle;
    wait_drained(20000);
    $display("back-to-back: 60 packets of 9 beats, last payload beat stored after %0d cycles",
             last_store_cycle - start);
    if (last_store_cycle - start > 60 * 9 + 30) fail("back-to-back packets did not stream");
    check_counts("back-to-back");

    // Stop broadcasts on landing packets
    adm_ready_pct   = 80;
    wr_ready_pct    = 50;
    dec_delay_max   = 6;
    land_delay_max  = 4;
    write_pct       = 90;
    random_stop_pct = 30;
    fill(300, 1'b0, 1'b0, 32);
    wait_drained(200000);
    random_stop_pct = 0;
    check_counts("stop");
    if (got_drop[DROP_DISCARD] == 0) fail("no packet was stopped");

    // Beats without credit: two packets stall the head with the store held,
    // then header-only packets fill the FIFO so the credits end on a boundary
    wr_ready_pct = 0;
    write_pct    = 100;
    for (int index = 0; index < 42; index++) begin
      pkt_t pkt;
      pkt            = make_packet(0, 1'b0, 1'b0, 1);
      pkt.kind       = (index < 2) ? 0 : 2;
      pkt.wire_beats = (index < 2) ? 1 : 0;
      // A header-only packet may have been drawn with a count the payload
      // kinds refuse, so the two contributions get one full beat
      if (index < 2) begin
        pkt.count      = 128 / elem_bytes(pkt.dtype);
        pkt.beats      = 1;
        pkt.last_bytes = 128;
      end
      send_queue[0].push_back(pkt);
    end
    repeat (300) @(posedge clk);
    if (credit[0] != 0 || send_index[0] != 0) begin
      $display("credit %0d index %0d queued %0d", credit[0], send_index[0], send_queue[0].size());
      fail("contribution credits did not run out");
    end
    repeat (3) begin
      no_credit_ack = 1'b1;
      repeat (4) @(posedge clk);
    end
    wr_ready_pct = 80;
    wait_drained(100000);
    check_counts("no-credit");
    if (got_drop[DROP_NO_CREDIT] != 3) fail("no-credit beats not counted");

    // Link-ready drop in mid-traffic
    write_pct = 80;
    fill(200, 1'b1, 1'b1, 32);
    repeat (300) @(posedge clk);
    @(negedge clk);
    enable = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (link_ready || rx_tready) fail("link-ready did not fall with enable");
    traffic_on = 1'b0;
    abandon();
    for (int vc = 0; vc < 2; vc++) begin
      while (send_queue[vc].size() > 0) void'(send_queue[vc].pop_front());
    end
    repeat (300) @(posedge clk);
    if (link_ready) fail("link-ready rose while disabled");
    @(negedge clk);
    traffic_on = 1'b1;
    offer_first_beat();
    enable = 1'b1;
    expect_first_transfer();
    $display("link-down: link-ready rose again, first beat taken in its first cycle");
    fill(100, 1'b1, 1'b1, 32);
    wait_drained(200000);
    check_counts("link-down");

    // Engine reset in mid-traffic
    fill(200, 1'b1, 1'b1, 32);
    repeat (250) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    abandon();
    for (int vc = 0; vc < 2; vc++) begin
      while (send_queue[vc].size() > 0) void'(send_queue[vc].pop_front());
    end
    repeat (4) @(posedge clk);
    clear_models();
    @(negedge clk);
    if (link_ready) fail("link-ready high in reset");
    @(negedge clk);
    traffic_on = 1'b1;
    offer_first_beat();
    rst_n = 1'b1;
    expect_first_transfer();
    $display("reset in traffic: link-ready rose, first beat taken in its first cycle");
    fill(150, 1'b1, 1'b1, 32);
    wait_drained(200000);
    check_counts("after reset");

    $display("TEST PASSED");
    $finish;
  end

endmodule
