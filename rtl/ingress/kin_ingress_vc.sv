// =============================================================================
// kin_ingress_vc.sv : one virtual channel of an ingress port
// =============================================================================

module kin_ingress_vc
  import kin_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int VC    = 0,
    parameter int DEPTH = CONTRIB_FIFO_DEPTH,
    parameter int SLOTS = CONTRIB_LAND_SLOTS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // beats accepted by the port, one cycle after the wire
    input  logic                          i_beat_valid,
    input  logic                          i_beat_header,
    input  logic         [    BEAT_W-1:0] i_beat_data,
    input  logic         [    KEEP_W-1:0] i_beat_keep,
    input  logic                          i_beat_last,
    input  logic                          i_beat_poison,
    // header beat accepted on the wire, a cycle ahead of the beat
    input  logic                          i_wire_header,
    input  logic         [     HDR_W-1:0] i_wire_data,
    input  logic         [          15:0] i_wire_keep,
    input  logic                          i_wire_last,
    input  logic         [EXT_PORT_W-1:0] i_wire_ext_port,
    input  logic                          i_cut,
    output logic                          o_pop,
    output logic                          o_idle,
    // admission
    output logic                          o_adm_valid,
    input  logic                          i_adm_ready,
    output kin_adm_req_t                  o_adm_req,
    input  logic                          i_rsp_valid,
    input  kin_adm_rsp_t                  i_rsp,
    // store
    output logic                          o_wr_valid,
    input  logic                          i_wr_ready,
    output kin_wbeat_t                    o_wr_beat,
    input  logic                          i_landed_valid,
    input  logic         [LAND_TAG_W-1:0] i_landed_tag,
    output kin_landing_t [     SLOTS-1:0] o_landing,
    // stop broadcast
    input  logic                          i_stop_valid,
    input  logic                          i_stop_group,
    input  logic         [   ENTRY_W-1:0] i_stop_entry,
    // packet drops and late errors, one record at a time
    output logic                          o_event_valid,
    input  logic                          i_event_ready,
    output kin_drop_e                     o_event_reason,
    output logic                          o_event_late,
    output logic         [   ENTRY_W-1:0] o_event_entry,
    // parent's result landed clean
    output logic                          o_final_valid,
    output logic         [   ENTRY_W-1:0] o_final_entry
);

  // ---------------------------------------------------------------------------
  // Beat word layout in the credit FIFO
  // ---------------------------------------------------------------------------
  localparam int WORD_W = BEAT_W + KEEP_W + 3;
  localparam int RAM_DEPTH = 32;
  localparam int QUEUE_W = $bits(kin_adm_req_t);
  localparam int FILL_W = $clog2(DEPTH + 1);

  // Header check shared by the parse on entry and the head, so both agree
  function automatic logic malformed(input logic [HDR_W-1:0] header, input logic [15:0] keep,
                                     input logic last);
    // verilator lint_off UNUSEDSIGNAL
    // Reserved header fields are ignored
    kin_hdr_t hdr;
    // verilator lint_on UNUSEDSIGNAL
    logic     bad;
    logic     header_only;
    hdr = kin_hdr_t'(header);
    header_only = (hdr.kind == 2'(KIND_ACK)) || (hdr.kind == 2'(KIND_RETRY));
    bad = (hdr.magic != HDR_MAGIC) || (hdr.opcode > 2'd2) || (hdr.dtype > 3'd5) ||
        (!header_only && ((hdr.count == '0) || (hdr.count > max_count(hdr.dtype)))) ||
        (keep != 16'hffff) || (last != header_only);

    // Contributions and acknowledgements on VC 0, results and notices on VC 1
    if (VC == int'(VC_CONTRIB)) begin
      bad = bad || (hdr.kind == 2'(KIND_RESULT)) || (hdr.kind == 2'(KIND_RETRY));
    end else begin
      bad = bad || (hdr.kind == 2'(KIND_CONTRIB)) || (hdr.kind == 2'(KIND_ACK));
    end
    return bad;
  endfunction

  // Valid bytes of the last payload beat, 1 to 128
  function automatic logic [BYTES_W-1:0] last_bytes(input logic [COUNT_W-1:0] count,
                                                    input logic [2:0] dtype);
    logic [6:0] tail;
    tail = 7'(count << elem_size_log2(dtype));
    return (tail == '0) ? BYTES_W'(KEEP_W) : BYTES_W'(tail);
  endfunction

  // Landing tags rotate through the channel's own registers
  localparam int TAG_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  function automatic logic [TAG_W-1:0] next_tag(input logic [TAG_W-1:0] tag);
    return (tag == TAG_W'(SLOTS - 1)) ? '0 : tag + TAG_W'(1);
  endfunction

  function automatic logic [KEEP_W-1:0] keep_mask(input logic [BYTES_W-1:0] bytes);
    logic [KEEP_W-1:0] mask;
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      mask[byte_index] = (byte_index < int'(bytes));
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Credit FIFO
  // ---------------------------------------------------------------------------
  logic              head_valid;
  logic [WORD_W-1:0] head_word;
  logic              head_pop;
  logic              buffer_empty;

  logic [BEAT_W-1:0] head_data;
  logic [KEEP_W-1:0] head_keep;
  logic              head_last;
  logic              head_header;
  logic              head_poison;
  logic [FILL_W-1:0] buffer_count;

  kin_ingress_buffer #(
      .WIDTH    (WORD_W),
      .DEPTH    (DEPTH),
      .RAM_DEPTH(RAM_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .i_data ({i_beat_poison, i_beat_header, i_beat_last, i_beat_keep, i_beat_data}),
      .o_valid(head_valid),
      .o_data (head_word),
      .i_pop  (head_pop),
      .o_empty(buffer_empty),
      .o_count(buffer_count)
  );

  assign {head_poison, head_header, head_last, head_keep, head_data} = head_word;
  assign o_pop = head_pop && head_valid;

  // ---------------------------------------------------------------------------
  // Header parse on the wire
  // ---------------------------------------------------------------------------
  logic         parse_valid_r;
  kin_adm_req_t parse_req_r;
  kin_adm_req_t parse_req_nxt;
  logic         entry_bad;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved header fields are ignored
  kin_hdr_t     entry_hdr;
  // verilator lint_on UNUSEDSIGNAL

  assign entry_hdr = kin_hdr_t'(i_wire_data);
  assign entry_bad = malformed(i_wire_data, i_wire_keep, i_wire_last);

  always_comb begin
    parse_req_nxt          = '0;
    parse_req_nxt.port     = PORT_W'(PORT);
    parse_req_nxt.vc       = 1'(VC);
    parse_req_nxt.ext_port = i_wire_ext_port;
    parse_req_nxt.kind     = entry_hdr.kind;
    parse_req_nxt.opcode   = entry_hdr.opcode;
    parse_req_nxt.dtype    = entry_hdr.dtype;
    parse_req_nxt.group    = entry_hdr.group;
    parse_req_nxt.epoch    = entry_hdr.epoch;
    parse_req_nxt.seq      = entry_hdr.seq;
    parse_req_nxt.child    = entry_hdr.child;
    parse_req_nxt.count    = entry_hdr.count;
    parse_req_nxt.beats    = count_to_beats(entry_hdr.count, entry_hdr.dtype);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parse_valid_r <= 1'b0;
    end else begin
      parse_valid_r <= i_wire_header && !entry_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    parse_req_r <= parse_req_nxt;
  end

  // ---------------------------------------------------------------------------
  // Requests to admission
  // ---------------------------------------------------------------------------
  // Every queued header still has its header beat in the credit FIFO, so the
  // queue never holds more than DEPTH entries.
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_WAIT = 2'd1;
  localparam logic [1:0] SLOT_DROP = 2'd2;
  localparam logic [1:0] SLOT_LAND = 2'd3;

  logic                       queue_ready;
  logic                       queue_valid;
  logic         [ FILL_W-1:0] queue_count;
  kin_adm_req_t               queue_req;
  logic                       request_take;
  logic                       request_direct;
  logic                       request_ready;
  kin_adm_req_t               request;
  logic                       request_only;
  logic                       tag_free;
  logic                       order_ready;
  logic                       order_valid;
  logic         [ FILL_W-1:0] order_count;
  logic                       rsp_only;
  logic                       rsp_land;
  logic         [ FILL_W-1:0] only_decided_r;

  logic         [  TAG_W-1:0] request_tag_r;
  logic         [  TAG_W-1:0] decide_tag_r;
  logic         [  TAG_W-1:0] head_tag_r;

  logic         [        1:0] slot_state_r   [SLOTS];
  logic         [        1:0] slot_state_nxt [SLOTS];
  logic         [ENTRY_W-1:0] slot_entry_r   [SLOTS];
  logic         [ BANK_W-1:0] slot_bank_r    [SLOTS];
  logic                       slot_over_r    [SLOTS];
  logic                       slot_stop_r    [SLOTS];
  logic                       slot_stop_nxt  [SLOTS];
  logic                       slot_late_r    [SLOTS];
  logic                       slot_late_nxt  [SLOTS];
  logic                       slot_cut_r     [SLOTS];
  logic                       slot_cut_nxt   [SLOTS];
  logic                       slot_landed_r  [SLOTS];
  logic                       slot_landed_nxt[SLOTS];
  logic                       slot_fresh_r   [SLOTS];
  logic                       slot_fresh_nxt [SLOTS];

  // A parsed header that finds the queue empty is offered at once and queued
  // only if admission does not take it.
  kin_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(DEPTH)
  ) u_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(parse_valid_r && !request_direct),
      .o_ready(queue_ready),
      .i_data (parse_req_r),
      .o_valid(queue_valid),
      .i_ready(request_take && queue_valid),
      .o_data (queue_req),
      .o_count(queue_count)
  );

  assign request_ready = queue_valid || parse_valid_r;
  assign request = queue_valid ? queue_req : parse_req_r;
  assign request_only = (request.kind == 2'(KIND_ACK)) || (request.kind == 2'(KIND_RETRY));
  assign tag_free       = request_only || (slot_state_r[request_tag_r] == SLOT_FREE) ||
      ((slot_state_r[request_tag_r] == SLOT_LAND) && !o_landing[request_tag_r].valid);
  assign o_adm_valid = request_ready && tag_free;
  assign request_take = o_adm_valid && i_adm_ready;
  assign request_direct = request_take && !queue_valid;

  // Header-only packets never land, so they take no landing tag and an
  // acknowledgement never waits for an older packet to land. Decisions come
  // back in request order, and one bit per request marks those without a tag.
  kin_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(request_take),
      .o_ready(order_ready),
      .i_data (request_only),
      .o_valid(order_valid),
      .i_ready(i_rsp_valid),
      .o_data (rsp_only),
      .o_count(order_count)
  );

  assign rsp_land = i_rsp_valid && !rsp_only;

  always_comb begin
    o_adm_req                = request;
    o_adm_req.tag            = '0;
    o_adm_req.tag[TAG_W-1:0] = request_tag_r;
  end

  // ---------------------------------------------------------------------------
  // Head of the credit FIFO
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    HEAD_IDLE    = 2'd0,
    HEAD_WRITE   = 2'd1,
    HEAD_DISCARD = 2'd2,
    HEAD_HELD    = 2'd3
  } head_state_e;

  head_state_e                  head_state_r;
  head_state_e                  head_state_nxt;
  logic        [BEAT_IDX_W-1:0] beat_r;
  logic        [BEAT_IDX_W-1:0] beat_nxt;
  logic        [   BEATS_W-1:0] beats_r;
  logic        [   BEATS_W-1:0] beats_nxt;
  logic        [    KEEP_W-1:0] last_keep_r;
  logic        [    KEEP_W-1:0] last_keep_nxt;
  logic        [   CHILD_W-1:0] child_r;
  logic        [   CHILD_W-1:0] child_nxt;
  logic        [     TAG_W-1:0] head_tag_nxt;

  logic                         head_bad;
  logic                         head_only;
  logic                         head_only_pop;
  logic                         land_now;
  logic                         held_land;
  logic                         head_writes;
  logic        [   ENTRY_W-1:0] head_entry;
  logic                         head_stop;
  // verilator lint_off UNUSEDSIGNAL
  // The head takes only the child and the length from the header
  kin_hdr_t                     head_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                         head_cut;
  logic                         out_free;
  logic                         event_free;
  logic                         live_stop;
  logic                         expect_last;
  logic                         length_error;
  logic                         poison_error;

  // Output register toward the store
  logic                         wr_valid_r;
  kin_wbeat_t                   wr_beat_r;
  logic                         wr_load;
  kin_wbeat_t                   wr_beat_nxt;

  // Event record toward the port
  logic                         event_valid_r;
  kin_drop_e                    event_reason_r;
  logic                         event_late_r;
  logic        [   ENTRY_W-1:0] event_entry_r;
  logic                         event_load;
  kin_drop_e                    event_reason_nxt;
  logic                         event_late_nxt;
  logic        [   ENTRY_W-1:0] event_entry_nxt;

  // Slot updates from the head
  logic                         head_free_slot;
  logic                         head_take_slot;
  logic                         head_late_slot;
  logic                         head_cut_slot;

  // A header at the head leaves in the cycle its landing decision arrives
  assign land_now = rsp_land && (decide_tag_r == head_tag_r) && !slot_fresh_r[head_tag_r] &&
      (i_rsp.reason == DROP_NONE) && i_rsp.write;

  assign head_hdr = kin_hdr_t'(head_data[HDR_W-1:0]);
  assign head_bad = malformed(head_data[HDR_W-1:0], head_keep[15:0], head_last);
  assign head_only = (head_hdr.kind == 2'(KIND_ACK)) || (head_hdr.kind == 2'(KIND_RETRY));
  assign head_cut = i_cut && buffer_empty && !i_beat_valid;
  assign out_free = !wr_valid_r || i_wr_ready;
  assign event_free = !event_valid_r || i_event_ready;

  assign live_stop = i_stop_valid && (i_stop_group ?
      (i_stop_entry[ENTRY_W-1:3] == slot_entry_r[head_tag_r][ENTRY_W-1:3]) :
      (i_stop_entry == slot_entry_r[head_tag_r]));

  // A held header's first payload beat leaves in the cycle its landing
  // decision arrives, before the decision is registered in its slot, so the
  // beat takes the slot's fields from the decision. A stop in that cycle is
  // not seen, as for a header that leaves the head with its decision.
  assign held_land = (head_state_r == HEAD_HELD) && land_now;
  assign head_writes = (head_state_r == HEAD_WRITE) || held_land ||
      ((head_state_r == HEAD_HELD) && slot_fresh_r[head_tag_r] &&
       (slot_state_r[head_tag_r] == SLOT_LAND));
  assign head_entry = held_land ? i_rsp.entry : slot_entry_r[head_tag_r];
  assign head_stop = !held_land && (slot_stop_r[head_tag_r] || live_stop);

  assign expect_last = (beat_r == BEAT_IDX_W'(beats_r - BEATS_W'(1)));
  assign length_error = (head_last != expect_last) ||
      (head_keep != (expect_last ? last_keep_r : {KEEP_W{1'b1}}));
  assign poison_error = head_last && head_poison;

  always_comb begin
    head_state_nxt             = head_state_r;
    beat_nxt                   = beat_r;
    beats_nxt                  = beats_r;
    last_keep_nxt              = last_keep_r;
    child_nxt                  = child_r;
    head_tag_nxt               = head_tag_r;
    head_pop                   = 1'b0;
    wr_load                    = 1'b0;
    wr_beat_nxt                = '0;
    event_load                 = 1'b0;
    event_reason_nxt           = DROP_NONE;
    event_late_nxt             = 1'b0;
    event_entry_nxt            = head_entry;
    head_free_slot             = 1'b0;
    head_take_slot             = 1'b0;
    head_late_slot             = 1'b0;
    head_cut_slot              = 1'b0;
    head_only_pop              = 1'b0;

    wr_beat_nxt.port           = PORT_W'(PORT);
    wr_beat_nxt.vc             = 1'(VC);
    wr_beat_nxt.tag            = '0;
    wr_beat_nxt.tag[TAG_W-1:0] = head_tag_r;
    wr_beat_nxt.bank           = held_land ? i_rsp.bank : slot_bank_r[head_tag_r];
    wr_beat_nxt.overwrite      = held_land ? i_rsp.overwrite : slot_over_r[head_tag_r];
    wr_beat_nxt.entry          = head_entry;
    wr_beat_nxt.child          = child_r;
    wr_beat_nxt.beats          = beats_r;
    wr_beat_nxt.beat           = beat_r;
    wr_beat_nxt.data           = head_data;

    case (head_state_r)
      HEAD_IDLE: begin
        if (head_valid && !head_header) begin
          // Tail of a packet whose header was refused for want of credit
          head_pop = 1'b1;
        end else if (head_valid && head_bad) begin
          if (event_free) begin
            head_pop         = 1'b1;
            event_load       = 1'b1;
            event_reason_nxt = DROP_MALFORMED;
            if (!head_last) begin
              head_state_nxt = HEAD_DISCARD;
            end
          end
        end else if (head_valid && head_only) begin
          // Leaves in the cycle its decision arrives, or after
          if (only_decided_r != '0 || (i_rsp_valid && rsp_only)) begin
            head_pop      = 1'b1;
            head_only_pop = 1'b1;
          end
        end else if (head_valid && slot_fresh_r[head_tag_r] && slot_state_r[head_tag_r] == SLOT_DROP) begin
          head_pop       = 1'b1;
          head_free_slot = 1'b1;
          head_tag_nxt   = next_tag(head_tag_r);
          if (!head_last) begin
            head_state_nxt = HEAD_DISCARD;
          end
        end else if (head_valid && (land_now || (slot_fresh_r[head_tag_r] && slot_state_r[head_tag_r] == SLOT_LAND))) begin
          head_pop       = 1'b1;
          head_take_slot = 1'b1;
          head_state_nxt = HEAD_WRITE;
          beat_nxt       = '0;
          beats_nxt      = count_to_beats(head_hdr.count, head_hdr.dtype);
          last_keep_nxt  = keep_mask(last_bytes(head_hdr.count, head_hdr.dtype));
          child_nxt      = head_hdr.child;
        end else if (head_valid && slot_state_r[head_tag_r] == SLOT_WAIT) begin
          // Requested and not yet decided: the header leaves the FIFO and
          // waits here, so that the first payload beat is at the head when the
          // decision arrives
          head_pop       = 1'b1;
          head_state_nxt = HEAD_HELD;
          beat_nxt       = '0;
          beats_nxt      = count_to_beats(head_hdr.count, head_hdr.dtype);
          last_keep_nxt  = keep_mask(last_bytes(head_hdr.count, head_hdr.dtype));
          child_nxt      = head_hdr.child;
        end
      end

      HEAD_HELD: begin
        if (slot_fresh_r[head_tag_r] && slot_state_r[head_tag_r] == SLOT_DROP) begin
          head_free_slot = 1'b1;
          head_tag_nxt   = next_tag(head_tag_r);
          head_state_nxt = HEAD_DISCARD;
        end else if (head_writes) begin
          head_take_slot = 1'b1;
          head_state_nxt = HEAD_WRITE;
        end
      end

      // Payload beats below
      HEAD_WRITE: begin
      end

      HEAD_DISCARD: begin
        if (head_valid && head_header) begin
          head_state_nxt = HEAD_IDLE;
        end else if (head_valid) begin
          head_pop = 1'b1;
          if (head_last) begin
            head_state_nxt = HEAD_IDLE;
          end
        end else if (head_cut) begin
          head_state_nxt = HEAD_IDLE;
        end
      end

      default: head_state_nxt = HEAD_IDLE;
    endcase

    // Payload beats, from the cycle the landing decision is known
    if (head_writes) begin
      if (out_free && event_free) begin
        if ((head_valid && head_header) || (!head_valid && head_cut)) begin
          // Packet ended early: the next header is here or the link was cut
          wr_load          = 1'b1;
          wr_beat_nxt.stop = 1'b1;
          wr_beat_nxt.last = 1'b1;
          wr_beat_nxt.data = '0;
          event_load       = 1'b1;
          event_reason_nxt = DROP_LENGTH;
          event_late_nxt   = 1'b1;
          head_late_slot   = 1'b1;
          head_cut_slot    = 1'b1;
          head_tag_nxt     = next_tag(head_tag_r);
          head_state_nxt   = HEAD_IDLE;
        end else if (head_valid && head_stop) begin
          wr_load          = 1'b1;
          wr_beat_nxt.stop = 1'b1;
          wr_beat_nxt.last = 1'b1;
          wr_beat_nxt.data = '0;
          event_load       = 1'b1;
          event_reason_nxt = DROP_DISCARD;
          head_cut_slot    = 1'b1;
          head_pop         = 1'b1;
          head_tag_nxt     = next_tag(head_tag_r);
          head_state_nxt   = head_last ? HEAD_IDLE : HEAD_DISCARD;
        end else if (head_valid && (length_error || poison_error)) begin
          wr_load          = 1'b1;
          wr_beat_nxt.stop = 1'b1;
          wr_beat_nxt.last = 1'b1;
          wr_beat_nxt.data = '0;
          event_load       = 1'b1;
          event_reason_nxt = length_error ? DROP_LENGTH : DROP_POISON;
          event_late_nxt   = 1'b1;
          head_late_slot   = 1'b1;
          head_cut_slot    = 1'b1;
          head_pop         = 1'b1;
          head_tag_nxt     = next_tag(head_tag_r);
          head_state_nxt   = head_last ? HEAD_IDLE : HEAD_DISCARD;
        end else if (head_valid) begin
          wr_load          = 1'b1;
          wr_beat_nxt.last = expect_last;
          head_pop         = 1'b1;
          beat_nxt         = beat_r + BEAT_IDX_W'(1);
          // A written packet is counted as accepted once its last beat lands
          if (expect_last) begin
            event_load       = 1'b1;
            event_reason_nxt = DROP_NONE;
            head_tag_nxt     = next_tag(head_tag_r);
            head_state_nxt   = HEAD_IDLE;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_state_r <= HEAD_IDLE;
      head_tag_r   <= '0;
      beat_r       <= '0;
      beats_r      <= '0;
      child_r      <= '0;
      last_keep_r  <= '0;
    end else begin
      head_state_r <= head_state_nxt;
      head_tag_r   <= head_tag_nxt;
      beat_r       <= beat_nxt;
      beats_r      <= beats_nxt;
      child_r      <= child_nxt;
      last_keep_r  <= last_keep_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r    <= 1'b0;
      event_valid_r <= 1'b0;
    end else begin
      if (wr_load) begin
        wr_valid_r <= 1'b1;
      end else if (i_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      if (event_load) begin
        event_valid_r <= 1'b1;
      end else if (i_event_ready) begin
        event_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wr_beat_r <= wr_beat_nxt;
    end
    if (event_load) begin
      event_reason_r <= event_reason_nxt;
      event_late_r   <= event_late_nxt;
      event_entry_r  <= event_entry_nxt;
    end
  end

  assign o_wr_valid     = wr_valid_r;
  assign o_wr_beat      = wr_beat_r;
  assign o_event_valid  = event_valid_r;
  assign o_event_reason = event_reason_r;
  assign o_event_late   = event_late_r;
  assign o_event_entry  = event_entry_r;

  // ---------------------------------------------------------------------------
  // Landing slots
  // ---------------------------------------------------------------------------
  logic             stop_hit    [SLOTS];
  logic [TAG_W-1:0] landed_slot;

  assign landed_slot = i_landed_tag[TAG_W-1:0];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      stop_hit[slot] = i_stop_valid && (slot_state_r[slot] == SLOT_LAND) && (i_stop_group ?
          (i_stop_entry[ENTRY_W-1:3] == slot_entry_r[slot][ENTRY_W-1:3]) :
          (i_stop_entry == slot_entry_r[slot]));
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state_nxt[slot]  = slot_state_r[slot];
      slot_stop_nxt[slot]   = slot_stop_r[slot] || stop_hit[slot];
      slot_late_nxt[slot]   = slot_late_r[slot] && !stop_hit[slot];
      slot_cut_nxt[slot]    = slot_cut_r[slot];
      slot_landed_nxt[slot] = slot_landed_r[slot];
      slot_fresh_nxt[slot]  = slot_fresh_r[slot];
    end

    if (rsp_land) begin
      slot_stop_nxt[decide_tag_r]   = 1'b0;
      slot_late_nxt[decide_tag_r]   = 1'b0;
      slot_cut_nxt[decide_tag_r]    = 1'b0;
      slot_landed_nxt[decide_tag_r] = 1'b0;
      slot_fresh_nxt[decide_tag_r]  = 1'b1;
      if (i_rsp.reason == DROP_NONE && i_rsp.write) begin
        slot_state_nxt[decide_tag_r] = SLOT_LAND;
      end else begin
        slot_state_nxt[decide_tag_r] = SLOT_DROP;
      end
    end

    // The head owns a slot once, so a slot still landing for an older packet
    // is never taken for the packet now at the head.
    if (head_free_slot) begin
      slot_state_nxt[head_tag_r] = SLOT_FREE;
      slot_fresh_nxt[head_tag_r] = 1'b0;
    end

    if (head_take_slot) begin
      slot_fresh_nxt[head_tag_r] = 1'b0;
    end

    // A late packet keeps its landing register until the stop broadcast
    if (head_late_slot) begin
      slot_late_nxt[head_tag_r] = 1'b1;
    end

    if (head_cut_slot) begin
      slot_cut_nxt[head_tag_r] = 1'b1;
    end

    if (i_landed_valid) begin
      slot_landed_nxt[landed_slot] = 1'b1;
    end

    // A parent's result keeps its landing register one cycle more, until its
    // registered final event is raised, which the event queue bounds rely on.
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_state_r[slot] == SLOT_LAND && slot_landed_nxt[slot] && !slot_late_nxt[slot] &&
          !(slot_over_r[slot] && !slot_landed_r[slot])) begin
        slot_state_nxt[slot] = SLOT_FREE;
      end
    end

    // A register shown clear is taken again in the same cycle
    if (request_take && !request_only) begin
      slot_state_nxt[request_tag_r] = SLOT_WAIT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_tag_r <= '0;
      decide_tag_r  <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_state_r[slot]  <= SLOT_FREE;
        slot_stop_r[slot]   <= 1'b0;
        slot_late_r[slot]   <= 1'b0;
        slot_cut_r[slot]    <= 1'b0;
        slot_landed_r[slot] <= 1'b0;
        slot_fresh_r[slot]  <= 1'b0;
      end
    end else begin
      if (request_take && !request_only) begin
        request_tag_r <= next_tag(request_tag_r);
      end
      if (rsp_land) begin
        decide_tag_r <= next_tag(decide_tag_r);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_state_r[slot]  <= slot_state_nxt[slot];
        slot_stop_r[slot]   <= slot_stop_nxt[slot];
        slot_late_r[slot]   <= slot_late_nxt[slot];
        slot_cut_r[slot]    <= slot_cut_nxt[slot];
        slot_landed_r[slot] <= slot_landed_nxt[slot];
        slot_fresh_r[slot]  <= slot_fresh_nxt[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_land) begin
      slot_entry_r[decide_tag_r] <= i_rsp.entry;
      slot_bank_r[decide_tag_r]  <= i_rsp.bank;
      slot_over_r[decide_tag_r]  <= i_rsp.overwrite;
    end
  end

  // Header-only decisions back and not yet taken by the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      only_decided_r <= '0;
    end else begin
      only_decided_r <= only_decided_r + FILL_W'(i_rsp_valid && rsp_only) - FILL_W'(head_only_pop);
    end
  end

  // A landing register that the landed event frees is shown clear in the
  // event's cycle already. A late packet and a parent's result keep theirs
  // longer, and those are not cut short.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_landing[slot].valid = (slot_state_r[slot] == SLOT_LAND) &&
          !(i_landed_valid && i_landed_tag == LAND_TAG_W'(slot) && !slot_late_r[slot] &&
            !slot_over_r[slot]);
      o_landing[slot].entry = slot_entry_r[slot];
    end
  end

  // A parent's result is final only when it landed with every beat written
  logic               final_valid_r;
  logic [ENTRY_W-1:0] final_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= i_landed_valid && slot_over_r[landed_slot] && !slot_cut_r[landed_slot];
    end
  end

  always_ff @(posedge i_clk) begin
    final_entry_r <= slot_entry_r[landed_slot];
  end

  assign o_final_valid = final_valid_r;
  assign o_final_entry = final_entry_r;

  assign o_idle = buffer_empty && !i_beat_valid && !parse_valid_r && !queue_valid &&
      (head_state_r == HEAD_IDLE) && !wr_valid_r && !event_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      parse_valid_r && !request_direct |-> queue_ready);

  // Every queued request still has its header beat in the credit FIFO
  a_queue_behind_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count <= buffer_count);

  a_decision_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_land |-> slot_state_r[decide_tag_r] == SLOT_WAIT);

  // Every request in flight still has its header beat in the credit FIFO,
  // or is the held header's
  a_order_behind_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_count <= buffer_count + FILL_W'(head_state_r == HEAD_HELD));

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_take |-> order_ready);

  a_order_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> order_valid);

  a_only_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_only_pop |-> only_decided_r != '0 || (i_rsp_valid && rsp_only));

  a_only_below_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) only_decided_r <= buffer_count);

  a_tags_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(request_tag_r) < SLOTS && int'(decide_tag_r) < SLOTS && int'(head_tag_r) < SLOTS);

  a_landed_tag_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_landed_valid |-> int'(i_landed_tag) < SLOTS);

  a_landed_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_landed_valid |-> slot_state_r[landed_slot] == SLOT_LAND && !slot_landed_r[landed_slot]);

  a_final_holds_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_landed_valid && slot_over_r[landed_slot] && !slot_late_r[landed_slot] |=>
      slot_state_r[$past(
      landed_slot
  )] == SLOT_LAND);

  a_adm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_adm_valid && !i_adm_ready |=> o_adm_valid && $stable(
      o_adm_req
  ));

  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr_beat
  ));

  a_event_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_event_valid && !i_event_ready |=> o_event_valid && $stable(
      o_event_reason
  ) && $stable(
      o_event_entry
  ));

  a_header_only_never_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid && rsp_only |-> !i_rsp.write);

  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_load && !wr_beat_nxt.stop |-> {1'b0, wr_beat_nxt.beat} < beats_r);

  // A register shown clear early is free in the next cycle, or taken by a request
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_early_clear
    a_landing_clear_early :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_state_r[slot] == SLOT_LAND && !o_landing[slot].valid |=>
        slot_state_r[slot] == SLOT_FREE || slot_state_r[slot] == SLOT_WAIT);
  end

  if (VC == int'(VC_CONTRIB)) begin : g_contrib_checks
    a_no_final_on_contrib :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_final_valid);
  end
`endif

endmodule
