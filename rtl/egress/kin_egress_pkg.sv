// =============================================================================
// kin_egress_pkg.sv : replicator and egress port types
// =============================================================================

package kin_egress_pkg;

  import kin_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The emit FIFO holds the jobs whose reads are issued. Six reading jobs
  // cover a read latency of 8 cycles in a run of one-beat results at two
  // cycles each. Header-only jobs (acknowledgements and notices) take the
  // EMIT_HEADER_ROOM places beyond them, so that they never shorten that lead.
  // Three started jobs cover the two cycles of the context lookup, so that
  // notices, which take one cycle each, follow each other without a gap.
  // verilog_format: off
  localparam int JOB_QUEUE_DEPTH  = 8;
  localparam int STARTED_DEPTH    = 3;
  localparam int EMIT_DEPTH       = 6;
  localparam int EMIT_HEADER_ROOM = 4;
  localparam int EMIT_SLOTS       = EMIT_DEPTH + EMIT_HEADER_ROOM;
  // Lookup, started and emit jobs of the queue, so that this never binds
  localparam int RUN_DEPTH        = 16;
  localparam int PORT_FIFO_DEPTH  = 2;
  localparam int CREDIT_W         = 8;
  localparam int ROUND_W          = $clog2(MAX_CHILDREN / NUM_PORTS);
  localparam int READS_W          = ROUND_W + 1;
  localparam int LAST_BYTES_W     = $clog2(KEEP_W);

  // Header child field, bits [60:56] of the header beat
  localparam int HDR_CHILD_LSB    = 56;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Job with its context, from the lookup to the end of the emit stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    kin_job_t                                job;
    logic [NCHILD_W-1:0]                     children;
    logic [MAX_CHILDREN-1:0][EXT_PORT_W-1:0] child_port;
    logic [CHILD_W-1:0]                      parent_child;
    logic [EXT_PORT_W-1:0]                   parent_port;
    logic [READS_W-1:0]                      reads;         // result reads, one per round
    logic [LAST_BYTES_W-1:0]                 last_bytes;    // 0 stands for a full last beat
  } kin_rep_job_t;

  // ---------------------------------------------------------------------------
  // Lane beat handed to the ports of a round together
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                                 header;
    logic                                 last;
    logic [NUM_PORTS-1:0][CHILD_W-1:0]    child;
    logic [NUM_PORTS-1:0][EXT_PORT_W-1:0] ext_port;
    logic [KEEP_W-1:0]                    keep;
    logic [BEAT_W-1:0]                    data;
  } kin_lane_beat_t;

  // ---------------------------------------------------------------------------
  // Beat held in an egress port FIFO
  // ---------------------------------------------------------------------------
  typedef struct packed {
    kin_tuser_t        tuser;
    logic              last;
    logic [KEEP_W-1:0] keep;
    logic [BEAT_W-1:0] data;
  } kin_tx_beat_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Each helper reads only some fields of its arguments
  /* verilator lint_off UNUSEDSIGNAL */
  // A cancel by entry spares multicasts, send-ups and acknowledgements up,
  // which are never dropped. A prepared job waits to absorb its tracker job.
  function automatic logic job_matches(input kin_job_t job, input logic by_group,
                                       input logic [ENTRY_W-1:0] entry);
    if (by_group) begin
      return job.entry[ENTRY_W-1:3] == entry[ENTRY_W-1:3];
    end
    return job.entry == entry && job.kind != JOB_MULTICAST && job.kind != JOB_UP &&
           job.kind != JOB_ACK_UP;
  endfunction

  // Valid bytes of the last payload beat modulo 128
  function automatic logic [LAST_BYTES_W-1:0] last_beat_bytes(input logic [COUNT_W-1:0] count,
                                                              input logic [2:0] dtype);
    logic [COUNT_W+1:0] bytes;
    bytes = {2'b00, count} << elem_size_log2(dtype);
    return bytes[LAST_BYTES_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
