// =============================================================================
// kin_tracker_classify.sv : tracker entry update for one lane operation
// =============================================================================

module kin_tracker_classify
  import kin_pkg::*;
  import kin_track_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  kin_lane_op_t                    i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kin_entry_t                      i_entry,
    input  logic                            i_group_ok,
    input  kin_drop_e                       i_group_reason,
    input  logic                            i_ctx_active,
    input  logic                            i_root,
    input  logic         [MAX_CHILDREN-1:0] i_child_mask,
    input  logic         [      BANK_W-1:0] i_result_bank,
    input  logic         [   TIMEOUT_W-1:0] i_timeout,
    input  logic         [      TIME_W-1:0] i_now,
    input  logic                            i_aborting,
    input  logic         [             1:0] i_extra_ok,
    input  logic                            i_up_busy,
    input  logic                            i_charge_pending,
    input  logic                            i_mark_ok,
    output kin_entry_t                      o_entry,
    output logic                            o_charge,
    output logic                            o_follow,
    output logic                            o_notice,
    output logic                            o_mark,
    output logic                            o_give,
    output kin_drop_e                       o_reason,
    output logic                            o_write,
    output logic                            o_overwrite,
    output logic         [      BANK_W-1:0] o_bank,
    output logic                            o_state_write,
    output logic                            o_stored_write,
    output logic                            o_count_write,
    output logic                            o_own_set,
    output logic         [             1:0] o_job_valid,
    output kin_job_e                        o_job_kind_up,
    output kin_job_e                        o_job_kind_down,
    output logic         [             1:0] o_extra_take,
    output logic                            o_free_valid,
    output logic                            o_discard_valid,
    output logic                            o_discard_stop_only,
    output logic                            o_release_valid,
    output logic                            o_result_final,
    output logic                            o_timeout,
    output logic                            o_expire_wait,
    output logic                            o_probe_busy,
    output logic                            o_anomaly
);

  // Time units between two resends for retransmissions
  localparam int RESEND_SPACING = 2;

  logic         [MAX_CHILDREN-1:0] own;
  logic         [       SEQ_W-1:0] seq_diff;
  logic                            seq_match;
  logic                            seq_stale;
  logic                            all_seen_before;
  logic                            all_seen_after;
  logic                            all_stored_before;
  logic         [      TIME_W-1:0] elapsed;
  logic                            resend_spaced;
  /* verilator lint_off UNUSEDSIGNAL */
  kin_adm_req_t                    req;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req               = i_op.req;
  assign own               = {{(MAX_CHILDREN - 1) {1'b0}}, 1'b1} << req.child;
  assign seq_diff          = i_op.seq - i_entry.seq;
  assign seq_match         = (seq_diff == '0);
  assign seq_stale         = seq_diff[SEQ_W-1];
  assign elapsed           = i_now - i_entry.start;
  assign resend_spaced     = (elapsed >= TIME_W'(RESEND_SPACING));

  assign all_seen_before   = ((i_entry.seen & i_child_mask) == i_child_mask);
  assign all_seen_after    = (((i_entry.seen | own) & i_child_mask) == i_child_mask);
  assign all_stored_before = ((i_entry.stored & i_child_mask) == i_child_mask);

  always_comb begin
    o_entry             = i_entry;
    o_charge            = 1'b0;
    o_follow            = 1'b0;
    o_notice            = 1'b0;
    o_mark              = 1'b0;
    o_give              = 1'b0;
    o_reason            = DROP_NONE;
    o_write             = 1'b0;
    o_overwrite         = 1'b0;
    o_bank              = req.child[BANK_W-1:0];
    o_state_write       = 1'b0;
    o_stored_write      = 1'b0;
    o_count_write       = 1'b0;
    o_own_set           = 1'b0;
    o_job_valid         = '0;
    o_job_kind_up       = JOB_UP;
    o_job_kind_down     = JOB_MULTICAST;
    o_extra_take        = '0;
    o_free_valid        = 1'b0;
    o_discard_valid     = 1'b0;
    o_discard_stop_only = 1'b0;
    o_release_valid     = 1'b0;
    o_result_final      = 1'b0;
    o_timeout           = 1'b0;
    o_expire_wait       = 1'b0;
    o_probe_busy        = 1'b0;
    o_anomaly           = 1'b0;

    case (i_op.op)

      // -----------------------------------------------------------------------
      // Header from a port
      // -----------------------------------------------------------------------
      LOP_PORT: begin
        if (!i_group_ok) begin
          o_reason = i_group_reason;
        end else if (seq_stale) begin
          o_reason = DROP_STALE;
        end else if (!seq_match) begin
          o_reason = DROP_OVERRUN;
        end else begin
          case (req.kind)

            // Contribution
            2'(KIND_CONTRIB): begin
              o_entry.seen = i_entry.seen | own;
              o_release_valid = !all_seen_before && all_seen_after && !i_aborting;
              case (i_entry.state)
                ES_COLLECT: begin
                  if ((i_entry.stored & own) != '0) begin
                    o_reason = DROP_DUPLICATE;
                  end else if (i_entry.count_valid && i_entry.count != req.count) begin
                    o_reason = DROP_COUNT;
                  end else begin
                    // Taken as stored here, so a younger request sees it before the charge answers
                    o_write        = 1'b1;
                    o_own_set      = 1'b1;
                    o_entry.stored = i_entry.stored | own;
                    if (!i_entry.count_valid) begin
                      o_charge            = 1'b1;
                      o_entry.count_valid = 1'b1;
                      o_entry.count       = req.count;
                      o_entry.start       = i_now;
                    end else begin
                      o_follow = i_charge_pending;
                    end
                    // The notice's place is taken at the write, and only if
                    // the charge is refused
                    if ((o_charge || o_follow) && !i_aborting) begin
                      o_notice        = 1'b1;
                      o_job_kind_down = JOB_RETRY;
                    end
                  end
                end
                ES_DISCARD, ES_TIMED_OUT: o_reason = DROP_DISCARD;

                // Retransmissions are replay requests whether or not a job is queued.
                // The partial keeps its last resend's time in start, and the
                // next resend waits two units, so that the parent's answer to
                // that copy is not refused under a resend.
                ES_PARTIAL: begin
                  o_reason = DROP_REPLAY;
                  if (i_extra_ok[0] && !i_aborting && !i_up_busy && resend_spaced) begin
                    o_job_valid[0]  = 1'b1;
                    o_job_kind_up   = JOB_RESEND;
                    o_extra_take[0] = 1'b1;
                    o_entry.start   = i_now;
                  end
                end
                ES_FINAL: begin
                  o_reason = DROP_REPLAY;
                  if (i_extra_ok[1] && !i_aborting) begin
                    o_job_valid[1]  = 1'b1;
                    o_job_kind_down = JOB_REPLAY;
                    o_extra_take[1] = 1'b1;
                  end
                end
                default: o_reason = DROP_DUPLICATE;
              endcase
            end

            // Result from the parent, landing over the retained partial
            2'(KIND_RESULT): begin
              case (i_entry.state)
                // An upward job of the entry may still read the partial
                ES_PARTIAL: begin
                  if (i_up_busy) begin
                    o_reason = DROP_DUPLICATE;
                  end else if (i_entry.count != req.count) begin
                    o_reason = DROP_COUNT;
                  end else begin
                    o_write       = 1'b1;
                    o_overwrite   = 1'b1;
                    o_bank        = i_result_bank;
                    o_entry.state = ES_OVERWRITE;
                    o_state_write = 1'b1;
                  end
                end
                ES_OVERWRITE: o_reason = DROP_DUPLICATE;
                default:      o_reason = DROP_UNEXPECTED;
              endcase
            end

            // Retry notice from the parent: mark the partial for a delayed resend
            2'(KIND_RETRY): begin
              if (i_entry.state != ES_PARTIAL) begin
                o_reason = DROP_UNEXPECTED;
              end else if (i_entry.marked || !i_mark_ok) begin
                o_reason = DROP_DUPLICATE;
              end else begin
                o_entry.marked = 1'b1;
                o_mark         = 1'b1;
              end
            end

            // Acknowledgement of a retained result
            default: begin
              if (i_entry.state == ES_FINAL && (i_entry.stored & own) == '0) begin
                o_own_set      = 1'b1;
                o_entry.stored = i_entry.stored | own;
                if (((i_entry.stored | own) & i_child_mask) == i_child_mask) begin
                  o_entry.state = ES_DONE;
                  o_state_write = 1'b1;
                  o_free_valid  = !i_aborting;
                end
              end else if (i_entry.state == ES_FINAL || i_entry.state == ES_DONE) begin
                o_reason = DROP_DUPLICATE;
              end else begin
                o_reason = DROP_UNEXPECTED;
              end
            end
          endcase
        end
      end

      // -----------------------------------------------------------------------
      // Result beat 0 written
      // -----------------------------------------------------------------------
      LOP_RES_START: begin
        if (i_entry.state == ES_ISSUED) begin
          o_state_write = 1'b1;
          if (i_root) begin
            o_entry.state  = ES_FINAL;
            o_entry.stored = '0;
            o_stored_write = 1'b1;
            o_job_valid[1] = !i_aborting;
            o_result_final = 1'b1;
          end else begin
            // The first resend is not held back
            o_entry.state  = ES_PARTIAL;
            o_entry.start  = i_now - TIME_W'(RESEND_SPACING);
            o_job_valid[0] = !i_aborting;
          end
        end else begin
          o_anomaly = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Parent's result landed clean
      // -----------------------------------------------------------------------
      LOP_FINAL: begin
        if (i_entry.state == ES_OVERWRITE) begin
          o_entry.state  = ES_FINAL;
          o_entry.stored = '0;
          o_state_write  = 1'b1;
          o_stored_write = 1'b1;
          o_job_valid    = {2{!i_aborting}};
          o_job_kind_up  = JOB_ACK_UP;
          o_result_final = 1'b1;
        end else begin
          o_anomaly = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Release of s - 4 once every child is seen for s
      // -----------------------------------------------------------------------
      LOP_RELEASE: begin
        if (seq_match) begin
          if (i_entry.state == ES_FINAL || i_entry.state == ES_DONE) begin
            o_free_valid        = (i_entry.state == ES_FINAL) && !i_aborting;
            o_entry.seq         = i_entry.seq + SEQ_W'(2 * CHUNK_WINDOW);
            o_entry.state       = ES_COLLECT;
            o_entry.marked      = 1'b0;
            o_entry.seen        = '0;
            o_entry.stored      = '0;
            o_entry.count_valid = 1'b0;
            o_state_write       = 1'b1;
            o_stored_write      = 1'b1;
            o_count_write       = 1'b1;
          end else begin
            o_anomaly = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Late error: discard the chunk, or stop only
      // -----------------------------------------------------------------------
      LOP_LATE: begin
        o_discard_valid = 1'b1;
        if (!i_aborting && (i_entry.state == ES_COLLECT || i_entry.state == ES_ISSUED ||
                            i_entry.state == ES_OVERWRITE || i_entry.state == ES_TIMED_OUT)) begin
          o_entry.state = ES_DISCARD;
          o_state_write = 1'b1;
          o_give        = i_entry.count_valid;
        end else begin
          o_discard_stop_only = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Timeout sweep
      // -----------------------------------------------------------------------
      // A due sweep that finds every discard slot taken still times the chunk
      // out, and recovery offers it again as soon as a slot may be free.
      // A collecting word with every child stored belongs to an operation
      // still in flight whose write completes the chunk, so the sweep leaves it.
      // A timed-out chunk offered again for a discard slot takes the second
      // branch, which it shares with the sweep
      LOP_SWEEP, LOP_EXPIRE: begin
        if (i_op.op == LOP_SWEEP && i_ctx_active && !i_aborting && i_timeout != '0 &&
            i_entry.state == ES_COLLECT &&
            i_entry.stored != '0 && !all_stored_before && elapsed > TIME_W'(i_timeout) &&
            (i_op.resv[RES_DISC] || i_op.due)) begin
          o_entry.state   = i_op.resv[RES_DISC] ? ES_DISCARD : ES_TIMED_OUT;
          o_state_write   = 1'b1;
          o_discard_valid = i_op.resv[RES_DISC];
          o_give          = i_op.resv[RES_DISC];
          o_timeout       = 1'b1;
          o_expire_wait   = !i_op.resv[RES_DISC];
        end else if (i_ctx_active && !i_aborting && i_entry.state == ES_TIMED_OUT) begin
          o_entry.state   = i_op.resv[RES_DISC] ? ES_DISCARD : ES_TIMED_OUT;
          o_state_write   = i_op.resv[RES_DISC];
          o_discard_valid = i_op.resv[RES_DISC];
          o_give          = i_op.resv[RES_DISC];
          o_expire_wait   = !i_op.resv[RES_DISC];
        end
      end

      // -----------------------------------------------------------------------
      // Discarded chunk freed, collect again at the same sequence
      // -----------------------------------------------------------------------
      // The seen bitmap stays, so the chunk cannot raise its release twice
      LOP_DISCARD_END: begin
        if (i_entry.state == ES_DISCARD) begin
          o_entry.state       = ES_COLLECT;
          o_entry.stored      = '0;
          o_entry.count_valid = 1'b0;
          o_state_write       = 1'b1;
          o_stored_write      = 1'b1;
          o_count_write       = 1'b1;
        end else begin
          o_anomaly = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Group install
      // -----------------------------------------------------------------------
      LOP_INIT: begin
        o_entry.seq         = i_op.seq;
        o_entry.state       = ES_COLLECT;
        o_entry.marked      = 1'b0;
        o_entry.seen        = '0;
        o_entry.stored      = '0;
        o_entry.count_valid = 1'b0;
        o_entry.count       = '0;
        o_entry.epoch       = i_op.epoch;
        o_entry.start       = i_now;
        o_state_write       = 1'b1;
        o_stored_write      = 1'b1;
        o_count_write       = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Retire check
      // -----------------------------------------------------------------------
      // An abort reads every entry here and gives back what a charged chunk
      // still collecting never wrote. A chunk left empty by a discard or a
      // refused charge keeps its seen bitmap but holds no charge, and it must
      // not hold back a retire, or a chunk that its children never send again
      // would keep the group for ever.
      LOP_PROBE: begin
        o_probe_busy = (i_entry.state == ES_COLLECT) ? i_entry.count_valid :
            (i_entry.state != ES_FINAL && i_entry.state != ES_DONE);
        o_give = i_aborting && i_entry.count_valid &&
            (i_entry.state == ES_COLLECT || i_entry.state == ES_TIMED_OUT);
      end

      // -----------------------------------------------------------------------
      // Resend delay over
      // -----------------------------------------------------------------------
      // An abort drops the group's marks, and the group check here covers a
      // retire that is still checking
      LOP_RESEND: begin
        if (seq_match) begin
          o_entry.marked = 1'b0;
          if (i_entry.state == ES_PARTIAL && i_extra_ok[0] && !i_aborting) begin
            o_job_valid[0]  = i_ctx_active;
            o_job_kind_up   = JOB_RESEND;
            o_extra_take[0] = i_ctx_active;
            o_entry.start   = i_now;
          end
        end
      end

      default: ;
    endcase
  end

endmodule
