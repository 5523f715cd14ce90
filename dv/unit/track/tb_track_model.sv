// =============================================================================
// tb_track_model.sv : reference rules of the chunk tracker
// =============================================================================

// The reference model works in int on purpose, so width changes are not flagged here
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package tb_track_model;

  import kin_pkg::*;

  typedef enum int {
    M_COLLECT,
    M_DISCARD,
    M_ISSUED,
    M_PARTIAL,
    M_OVERWRITE,
    M_FINAL,
    M_DONE,
    M_TIMED_OUT
  } m_state_e;

  typedef struct {
    int unsigned seq;
    m_state_e    state;
    bit          marked;
    bit [31:0]   seen;
    bit [31:0]   stored;
    bit          count_valid;
    int unsigned count;
    int unsigned epoch;
    int unsigned start;
  } m_entry_t;

  typedef enum int {
    MOP_PORT,
    MOP_RES_START,
    MOP_FINAL,
    MOP_RELEASE,
    MOP_LATE,
    MOP_SWEEP,
    MOP_DISCARD_END,
    MOP_INIT,
    MOP_PROBE,
    MOP_RESEND,
    MOP_EXPIRE
  } m_op_e;

  // What one operation must produce
  typedef struct {
    bit          charge;
    bit          follow;
    bit          notice;
    bit          mark;
    bit          give;
    kin_drop_e   reason;
    bit          write;
    bit          overwrite;
    int unsigned bank;
    bit          cand;
    bit          job_up;
    kin_job_e    job_up_kind;
    bit          job_down;
    kin_job_e    job_down_kind;
    int unsigned job_child;
    bit          free_result;
    bit          discard;
    bit          stop_only;
    bit          release_op;
    bit          result_final;
    bit          timeout;
    bit          expire_wait;
    bit          probe_busy;
  } m_out_t;

  function automatic int unsigned m_result_child(int unsigned seq, int unsigned group,
                                                 int unsigned children);
    /* verilator no_inline_task */
    int unsigned spread = (seq + group) % 8;
    int unsigned width = (children >= 8) ? 8 : children;
    return spread % width;
  endfunction

  function automatic bit [31:0] m_mask(int unsigned children);
    /* verilator no_inline_task */
    return (children >= 32) ? 32'hFFFF_FFFF : ((32'd1 << children) - 32'd1);
  endfunction

  // One decision, from the view the rules give the operation
  function automatic m_out_t m_decide(
      input m_op_e op, input kin_adm_req_t req, input int unsigned op_seq,
      input int unsigned op_epoch, input kin_ctx_t ctx, input int unsigned group,
      input int unsigned entry_low, input int unsigned now, input bit aborting,
      input bit [1:0] job_room, input bit up_busy, input bit discard_slot, input bit due,
      input bit charge_pending, input bit mark_room, inout m_entry_t view);
    /* verilator no_inline_task */
    m_out_t           out;
    bit        [31:0] own;
    bit        [31:0] mask;
    int               diff;
    bit               group_ok;
    kin_drop_e        group_reason;

    out = '{
        charge: 0,
        follow: 0,
        notice: 0,
        mark: 0,
        give: 0,
        reason: DROP_NONE,
        write: 0,
        overwrite: 0,
        bank: 0,
        cand: 0,
        job_up: 0,
        job_up_kind: JOB_UP,
        job_down: 0,
        job_down_kind: JOB_MULTICAST,
        job_child: 0,
        free_result: 0,
        discard: 0,
        stop_only: 0,
        release_op: 0,
        result_final: 0,
        timeout: 0,
        expire_wait: 0,
        probe_busy: 0
    };
    out.bank = req.child % 8;
    own = 32'd1 << req.child;
    mask = m_mask(ctx.children);
    diff = int'(16'(op_seq - view.seq));
    if (diff >= 32768) diff -= 65536;

    case (op)
      MOP_PORT: begin
        group_ok     = 1;
        group_reason = DROP_NONE;
        if (ctx.state != GS_ACTIVE) begin
          group_ok = 0;
          group_reason = DROP_UNKNOWN_GROUP;
        end else if (req.epoch != ctx.epoch) begin
          group_ok = 0;
          group_reason = DROP_EPOCH;
        end else if (req.opcode != 2'(ctx.opcode) || req.dtype != 3'(ctx.dtype)) begin
          group_ok = 0;
          group_reason = DROP_BAD_FIELD;
        end else if (req.kind == 2'(KIND_RESULT) || req.kind == 2'(KIND_RETRY)) begin
          if (ctx.root) begin
            group_ok = 0;
            group_reason = DROP_UNEXPECTED;
          end else if (req.ext_port != ctx.parent_port || req.child != ctx.parent_child) begin
            group_ok = 0;
            group_reason = DROP_BAD_FIELD;
          end
        end else if (req.child >= ctx.children || req.ext_port != ctx.child_port[req.child]) begin
          group_ok = 0;
          group_reason = DROP_BAD_FIELD;
        end

        if (!group_ok) begin
          out.reason = group_reason;
        end else if (diff < 0) begin
          out.reason = DROP_STALE;
        end else if (diff != 0) begin
          out.reason = DROP_OVERRUN;
        end else if (req.kind == 2'(KIND_CONTRIB)) begin
          bit before_all = ((view.seen & mask) == mask);
          view.seen |= own;
          out.release_op = !before_all && ((view.seen & mask) == mask) && !aborting;
          case (view.state)
            M_COLLECT: begin
              if (view.stored & own) out.reason = DROP_DUPLICATE;
              else if (view.count_valid && view.count != req.count) out.reason = DROP_COUNT;
              else begin
                // The first contribution admitted charges the whole chunk and
                // fixes its count, and the timeout runs from it
                out.write = 1;
                if (!view.count_valid) begin
                  out.charge       = 1;
                  view.start       = now;
                  view.count_valid = 1;
                  view.count       = req.count;
                end else begin
                  out.follow = charge_pending;
                end
                view.stored |= own;
                // A notice is sent only if the answer refuses, which the write decides
                if ((out.charge || out.follow) && !aborting) out.notice = 1;
              end
            end
            M_DISCARD, M_TIMED_OUT: out.reason = DROP_DISCARD;
            // A replay request even when no job can be queued. A resend waits
            // for the upward jobs of the entry and for two time units after
            // the last resend, whose time the partial keeps in start.
            M_PARTIAL: begin
              out.reason = DROP_REPLAY;
              if (job_room[0] && !aborting && !up_busy && ((now + 8192 - view.start) % 8192) >= 2) begin
                out.job_up = 1;
                out.job_up_kind = JOB_RESEND;
                view.start = now;
              end
            end
            M_FINAL: begin
              out.reason = DROP_REPLAY;
              if (job_room[1] && !aborting) begin
                out.job_down = 1;
                out.job_down_kind = JOB_REPLAY;
                out.job_child = req.child;
              end
            end
            default:   out.reason = DROP_DUPLICATE;
          endcase
        end else if (req.kind == 2'(KIND_RESULT)) begin
          case (view.state)
            M_PARTIAL: begin
              if (up_busy) out.reason = DROP_DUPLICATE;
              else if (view.count != req.count) out.reason = DROP_COUNT;
              else begin
                out.write     = 1;
                out.overwrite = 1;
                out.bank      = m_result_child(entry_low, group, ctx.children);
                view.state    = M_OVERWRITE;
              end
            end
            M_OVERWRITE: out.reason = DROP_DUPLICATE;
            default: out.reason = DROP_UNEXPECTED;
          endcase
        end else if (req.kind == 2'(KIND_RETRY)) begin
          if (view.state != M_PARTIAL) out.reason = DROP_UNEXPECTED;
          else if (view.marked || !mark_room) out.reason = DROP_DUPLICATE;
          else begin
            view.marked = 1;
            out.mark    = 1;
          end
        end else begin
          if (view.state == M_FINAL && !(view.stored & own)) begin
            view.stored |= own;
            if ((view.stored & mask) == mask) begin
              view.state      = M_DONE;
              out.free_result = !aborting;
            end
          end else if (view.state == M_FINAL || view.state == M_DONE) out.reason = DROP_DUPLICATE;
          else out.reason = DROP_UNEXPECTED;
        end
      end

      MOP_RES_START: begin
        if (view.state == M_ISSUED) begin
          if (ctx.root) begin
            view.state = M_FINAL;
            view.stored = 0;
            out.job_down = !aborting;
            out.job_down_kind = JOB_MULTICAST;
            out.result_final = 1;
          end else begin
            // The first resend is not held back
            view.state = M_PARTIAL;
            view.start = (now + 8192 - 2) % 8192;
            out.job_up = !aborting;
            out.job_up_kind = JOB_UP;
          end
        end
      end

      MOP_FINAL: begin
        if (view.state == M_OVERWRITE) begin
          view.state = M_FINAL;
          view.stored = 0;
          out.job_up = !aborting;
          out.job_up_kind = JOB_ACK_UP;
          out.job_down = !aborting;
          out.job_down_kind = JOB_MULTICAST;
          out.result_final = 1;
        end
      end

      MOP_RELEASE: begin
        if (diff == 0 && (view.state == M_FINAL || view.state == M_DONE)) begin
          out.free_result  = (view.state == M_FINAL) && !aborting;
          view.seq         = (view.seq + 8) % 65536;
          view.state       = M_COLLECT;
          view.marked      = 0;
          view.seen        = 0;
          view.stored      = 0;
          view.count_valid = 0;
        end
      end

      MOP_LATE: begin
        out.discard = 1;
        if (!aborting && view.state inside {M_COLLECT, M_ISSUED, M_OVERWRITE, M_TIMED_OUT}) begin
          out.give   = view.count_valid;
          view.state = M_DISCARD;
        end else out.stop_only = 1;
      end

      // A timed-out chunk offered again takes the sweep's second branch
      MOP_SWEEP, MOP_EXPIRE: begin
        if (op == MOP_SWEEP && ctx.state == GS_ACTIVE && !aborting && ctx.timeout != 0 && view.state == M_COLLECT &&
            view.stored != 0 && (view.stored & mask) != mask && ((now - view.start) % 8192) > ctx.timeout &&
            (discard_slot || due)) begin
          view.state      = discard_slot ? M_DISCARD : M_TIMED_OUT;
          out.discard     = discard_slot;
          out.give        = discard_slot;
          out.timeout     = 1;
          out.expire_wait = !discard_slot;
        end else if (ctx.state == GS_ACTIVE && !aborting && view.state == M_TIMED_OUT) begin
          if (discard_slot) begin
            view.state  = M_DISCARD;
            out.discard = 1;
            out.give    = 1;
          end else out.expire_wait = 1;
        end
      end

      MOP_DISCARD_END: begin
        if (view.state == M_DISCARD) begin
          view.state = M_COLLECT;
          view.stored = 0;
          view.count_valid = 0;
        end
      end

      MOP_INIT: begin
        view = '{
            seq: op_seq,
            state: M_COLLECT,
            marked: 0,
            seen: 0,
            stored: 0,
            count_valid: 0,
            count: 0,
            epoch: op_epoch,
            start: now
        };
      end

      // The resend marked by a notice, once its delay is over
      MOP_RESEND: begin
        if (diff == 0) begin
          view.marked = 0;
          if (view.state == M_PARTIAL && job_room[0] && !aborting && ctx.state == GS_ACTIVE) begin
            out.job_up      = 1;
            out.job_up_kind = JOB_RESEND;
            view.start      = now;
          end
        end
      end

      // An abort's scan gives back what a charged chunk still collecting never wrote
      default: begin
        out.probe_busy = (view.state == M_COLLECT) ? view.count_valid :
            !(view.state inside {M_FINAL, M_DONE});
        out.give = aborting && view.count_valid && (view.state inside {M_COLLECT, M_TIMED_OUT});
      end
    endcase
    return out;
  endfunction

endpackage
