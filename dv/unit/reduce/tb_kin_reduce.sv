// =============================================================================
// tb_kin_reduce.sv : scheduler and sequencer testbench with bank models
// =============================================================================

module tb_kin_reduce;

  import kin_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int NUM_LANDING = NUM_PORTS * NUM_VCS * LAND_SLOTS;
  localparam longint WATCHDOG = 400000;
  localparam longint BANK_LATENCY = 3;
  localparam int BANK_OUT_DEPTH = 4;
  localparam int WINDOW = 4;
  localparam int NOISE_GROUP = 1000;

  int unsigned     seed;
  int unsigned     random_chunks;
  int unsigned     max_beats;
  string           phase;

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================
  logic            i_clk = 1'b0;
  logic            i_rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) cycle <= cycle + 1;

  logic          [            1:0] cand_valid;
  kin_chunk_t    [            1:0] cand;
  logic                            withdraw_valid;
  logic          [    ENTRY_W-1:0] withdraw_entry;
  kin_landing_t  [NUM_LANDING-1:0] landing;
  logic                            hold;
  logic                            idle;
  logic          [  NUM_BANKS-1:0] row_req_valid;
  logic          [  NUM_BANKS-1:0] row_req_ready;
  kin_row_req_t  [  NUM_BANKS-1:0] row_req;
  logic          [  NUM_BANKS-1:0] row_valid;
  logic          [  NUM_BANKS-1:0] row_ready;
  kin_row_beat_t [  NUM_BANKS-1:0] row_beat;
  logic          [  NUM_BANKS-1:0] rwrite_valid;
  logic          [  NUM_BANKS-1:0] rwrite_ready;
  kin_rwrite_t   [  NUM_BANKS-1:0] rwrite;
  logic                            res_start_valid;
  logic          [    ENTRY_W-1:0] res_start_entry;
  logic                            res_done_valid;
  logic          [    ENTRY_W-1:0] res_done_entry;
  logic                            prep_valid;
  kin_prep_t                       prep;

  kin_reduce u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cand_valid     (cand_valid),
      .i_cand           (cand),
      .i_withdraw_valid (withdraw_valid),
      .i_withdraw_entry (withdraw_entry),
      .i_landing        (landing),
      .i_hold           (hold),
      .o_idle           (idle),
      .o_row_req_valid  (row_req_valid),
      .i_row_req_ready  (row_req_ready),
      .o_row_req        (row_req),
      .i_row_valid      (row_valid),
      .o_row_ready      (row_ready),
      .i_row_beat       (row_beat),
      .o_rwrite_valid   (rwrite_valid),
      .i_rwrite_ready   (rwrite_ready),
      .o_rwrite         (rwrite),
      .o_res_start_valid(res_start_valid),
      .o_res_start_entry(res_start_entry),
      .o_res_done_valid (res_done_valid),
      .o_res_done_entry (res_done_entry),
      .o_prep_valid     (prep_valid),
      .o_prep           (prep)
  );

  // ===========================================================================
  // Failure and watchdog
  // ===========================================================================
  function automatic void fail(input string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  always @(posedge i_clk) begin
    if (cycle > WATCHDOG) begin
      fail("watchdog expired");
    end
  end

  // ===========================================================================
  // Chunks
  // ===========================================================================
  typedef enum int {
    CH_FREE,
    CH_PENDING,
    CH_ISSUED,
    CH_DONE,
    CH_WITHDRAWN,
    CH_LOST
  } chunk_state_e;

  class chunk_c;
    int                           id;
    int                           group;
    int                           seq;
    int                           entry;
    int                           children;
    int                           count;
    int                           beats;
    int                           result_bank;
    kin_op_e                      opcode;
    chunk_state_e                 state;
    int                           slots         [MAX_CHILDREN] [MAX_BEATS];
    logic            [BEAT_W-1:0] expect_beat   [   MAX_BEATS];
    int                           requests;
    int                           requests_due;
    int                           next_write;
    longint unsigned              cand_cycle;
    longint unsigned              last_named;
    longint unsigned              first_request;
    longint unsigned              first_write;
    bit                           started;
    bit                           root;
    bit                           prepared;
  endclass

  chunk_c              chunks          [        $];
  chunk_c              by_entry        [int];
  int                  group_open      [int];
  int                  group_next_seq  [int];
  int                  withdrawn_count;
  int                  lost_count;
  int                  done_count;

  // ---------------------------------------------------------------------------
  // Bank slots
  // ---------------------------------------------------------------------------
  logic   [BEAT_W-1:0] bank_mem        [NUM_BANKS] [BANK_SLOTS];
  int                  bank_free       [NUM_BANKS] [         $];

  function automatic int alloc_slot(input int bank);
    int pick;
    int slot;
    if (bank_free[bank].size() == 0) begin
      fail($sformatf("bank %0d model out of slots", bank));
    end
    pick = $urandom_range(bank_free[bank].size() - 1);
    slot = bank_free[bank][pick];
    bank_free[bank].delete(pick);
    return slot;
  endfunction

  function automatic void free_chunk_slots(input chunk_c chunk, input bit keep_result);
    for (int child = 0; child < chunk.children; child++) begin
      if (!(keep_result && child == chunk.result_bank)) begin
        for (int beat = 0; beat < chunk.beats; beat++) begin
          if (chunk.slots[child][beat] >= 0) begin
            bank_free[child%NUM_BANKS].push_back(chunk.slots[child][beat]);
            chunk.slots[child][beat] = -1;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // INT32 operators and the expected result
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] apply_op(input kin_op_e opcode, input logic [31:0] a,
                                           input logic [31:0] b);
    case (opcode)
      OP_MIN:  return ($signed(a) < $signed(b)) ? a : b;
      OP_MAX:  return ($signed(a) > $signed(b)) ? a : b;
      default: return a + b;
    endcase
  endfunction

  function automatic chunk_c make_chunk(input int group, input int seq, input int children,
                                        input int beats_wanted, input kin_op_e opcode);
    chunk_c chunk = new();
    int     valid_bytes;
    chunk.id           = chunks.size();
    chunk.group        = group;
    chunk.seq          = seq & 32'hFFFF;
    chunk.entry        = group * ENTRIES_PER_GROUP + (seq % ENTRIES_PER_GROUP);
    chunk.children     = children;
    chunk.count        = (beats_wanted - 1) * 32 + $urandom_range(32, 1);
    chunk.beats        = (chunk.count * 4 + 127) / 128;
    chunk.result_bank  = ((chunk.seq + group) % 8) % ((children < 8) ? children : 8);
    chunk.opcode       = opcode;
    chunk.state        = CH_FREE;
    chunk.requests     = 0;
    chunk.requests_due = children;
    chunk.next_write   = 0;
    chunk.started      = 1'b0;
    chunk.root         = 1'($urandom_range(1));
    chunk.prepared     = 1'b0;
    for (int child = 0; child < MAX_CHILDREN; child++) begin
      for (int beat = 0; beat < MAX_BEATS; beat++) begin
        chunk.slots[child][beat] = -1;
      end
    end

    // Operands in the banks
    for (int child = 0; child < children; child++) begin
      for (int beat = 0; beat < chunk.beats; beat++) begin
        logic [BEAT_W-1:0] data;
        int slot;
        for (int word = 0; word < BEAT_W / 32; word++) begin
          data[word*32+:32] = $urandom();
        end
        slot = alloc_slot(child % NUM_BANKS);
        chunk.slots[child][beat] = slot;
        bank_mem[child%NUM_BANKS][slot] = data;
      end
    end

    // Expected result, bytes past the count zero
    for (int beat = 0; beat < chunk.beats; beat++) begin
      valid_bytes = (beat == chunk.beats - 1) ? chunk.count * 4 - 128 * (chunk.beats - 1) : 128;
      for (int lane = 0; lane < BEAT_W / 32; lane++) begin
        logic [31:0] acc;
        acc = bank_mem[0][chunk.slots[0][beat]][lane*32+:32];
        for (int child = 1; child < children; child++) begin
          acc = apply_op(opcode, acc,
                         bank_mem[child%NUM_BANKS][chunk.slots[child][beat]][lane*32+:32]);
        end
        chunk.expect_beat[beat][lane*32+:32] = (lane * 4 < valid_bytes) ? acc : 32'h0;
      end
    end
    chunks.push_back(chunk);
    return chunk;
  endfunction

  // ===========================================================================
  // Landing registers
  // ===========================================================================
  longint unsigned land_clear_at[NUM_LANDING];
  bit              land_owned   [NUM_LANDING];
  kin_landing_t    land_next    [NUM_LANDING];

  // Every process edits land_next; the registers follow at the falling edge
  always @(negedge i_clk) begin
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      landing[reg_index] <= land_next[reg_index];
    end
  end

  // Landing registers of a chunk, set now and cleared after a delay
  task automatic claim_landing(input int entry, input int delay);
    for (int tries = 0; tries < 4 * NUM_LANDING; tries++) begin
      int reg_index = $urandom_range(NUM_LANDING - 1);
      if (!land_owned[reg_index]) begin
        land_owned[reg_index]      = 1'b1;
        land_clear_at[reg_index]   = cycle + 1 + longint'(delay);
        land_next[reg_index].valid = 1'b1;
        land_next[reg_index].entry = ENTRY_W'(entry);
        break;
      end
    end
  endtask

  bit noise_on;

  always @(posedge i_clk) begin
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      if (land_owned[reg_index] && cycle >= land_clear_at[reg_index]) begin
        land_owned[reg_index]      = 1'b0;
        land_next[reg_index].valid = 1'b0;
        // Sometimes the port reuses the register at once for an unrelated packet
        if (noise_on && $urandom_range(3) == 0) begin
          claim_landing(NOISE_GROUP * ENTRIES_PER_GROUP + $urandom_range(8 * 20 - 1),
                        $urandom_range(20));
        end
      end
    end
  end

  // Last cycle any landing register named each chunk
  always @(posedge i_clk) begin
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      if (landing[reg_index].valid && by_entry.exists(int'(landing[reg_index].entry))) begin
        by_entry[int'(landing[reg_index].entry)].last_named = cycle;
      end
    end
  end

  // ===========================================================================
  // Candidate driver, up to two per cycle
  // ===========================================================================
  chunk_c      send_queue     [$];
  int unsigned land_delay_max;

  always @(posedge i_clk) begin
    cand_valid <= '0;
    for (int lane = 0; lane < 2; lane++) begin
      int pick;
      // Candidate lane k carries only entries with bit 0 equal to k
      pick = -1;
      foreach (send_queue[index]) begin
        if (pick < 0 && send_queue[index].entry % 2 == lane) pick = index;
      end
      if (pick >= 0 && $urandom_range(2) != 0) begin
        automatic chunk_c chunk = send_queue[pick];
        int               registers;
        send_queue.delete(pick);
        cand_valid[lane]       <= 1'b1;
        cand[lane].entry       <= ENTRY_W'(chunk.entry);
        cand[lane].seq         <= SEQ_W'(chunk.seq);
        cand[lane].count       <= COUNT_W'(chunk.count);
        cand[lane].beats       <= BEATS_W'(chunk.beats);
        cand[lane].children    <= NCHILD_W'(chunk.children);
        cand[lane].opcode      <= chunk.opcode;
        cand[lane].dtype       <= DT_INT32;
        cand[lane].root        <= chunk.root;
        cand[lane].result_bank <= BANK_W'(chunk.result_bank);
        chunk.state           = CH_PENDING;
        chunk.cand_cycle      = cycle;
        chunk.last_named      = cycle;
        by_entry[chunk.entry] = chunk;
        // Packets of the chunk still landing
        registers             = (land_delay_max == 0) ? 0 : $urandom_range(3);
        for (int index = 0; index < registers; index++) begin
          claim_landing(chunk.entry, $urandom_range(land_delay_max));
        end
      end
    end
  end

  // ===========================================================================
  // Bank models
  // ===========================================================================
  typedef struct {
    int entry;
    int child;
    int row;
  } request_t;

  typedef struct {
    kin_row_beat_t   beat;
    longint unsigned ready_at;
  } out_beat_t;

  request_t    bank_requests [NUM_BANKS] [$];
  out_beat_t   bank_out      [NUM_BANKS] [$];
  int          bank_beat     [NUM_BANKS];
  int          bank_row      [NUM_BANKS];
  int unsigned stall_percent;

  // Rows of one chunk held by a bank
  function automatic int bank_rows(input chunk_c chunk, input int bank);
    int rows = 0;
    for (int child = bank; child < chunk.children; child += NUM_BANKS) begin
      rows++;
    end
    return rows;
  endfunction

  function automatic bit stall();
    return $urandom_range(99) < stall_percent;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_req_ready <= '0;
      row_valid     <= '0;
      rwrite_ready  <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        // -------------------------------------------------------------------
        // Row requests
        // -------------------------------------------------------------------
        if (row_req_valid[bank] && row_req_ready[bank]) begin
          automatic kin_row_req_t req = row_req[bank];
          chunk_c chunk;
          automatic int child = int'(req.child);
          if (!by_entry.exists(int'(req.entry))) begin
            fail($sformatf("bank %0d: row request for unknown entry %0d", bank, req.entry));
          end
          chunk = by_entry[int'(req.entry)];
          if (chunk.state != CH_PENDING && chunk.state != CH_ISSUED) begin
            fail($sformatf("row request for chunk %0d in state %s", chunk.id, chunk.state.name()));
          end
          if (chunk.requests == 0) begin
            if (chunk.last_named >= cycle) begin
              fail($sformatf("chunk %0d issued while a landing register names it", chunk.id));
            end
            chunk.first_request = cycle;
          end
          chunk.state = CH_ISSUED;
          chunk.requests++;
          if (child % NUM_BANKS != bank || child >= chunk.children || int'(req.row) != child / NUM_BANKS ||
              int'(req.beats) != chunk.beats ||
              req.keep != (child == chunk.result_bank)) begin
            fail($sformatf(
                 "bad row request chunk %0d bank %0d child %0d row %0d beats %0d keep %0d",
                 chunk.id,
                 bank,
                 child,
                 req.row,
                 req.beats,
                 req.keep
                 ));
          end
          bank_requests[bank].push_back('{entry: int'(req.entry), child: child,
                                        row: int'(req.row)});
        end
        row_req_ready[bank] <= !stall();

        // -------------------------------------------------------------------
        // Beats out: rows of one chunk interleaved beat by beat
        // -------------------------------------------------------------------
        if (row_valid[bank] && row_ready[bank]) begin
          void'(bank_out[bank].pop_front());
        end
        if (bank_requests[bank].size() > 0 && bank_out[bank].size() < BANK_OUT_DEPTH && !stall()) begin
          automatic chunk_c chunk = by_entry[bank_requests[bank][0].entry];
          automatic int rows = bank_rows(chunk, bank);
          if (bank_requests[bank].size() >= rows) begin
            automatic int child = bank_requests[bank][bank_row[bank]].child;
            out_beat_t out;
            if (bank_requests[bank][bank_row[bank]].entry != chunk.entry) begin
              fail("bank model: rows of two chunks mixed");
            end
            out.beat.slot = SLOT_W'(chunk.slots[child][bank_beat[bank]]);
            out.beat.beat = BEAT_IDX_W'(bank_beat[bank]);
            out.beat.row  = 2'(bank_requests[bank][bank_row[bank]].row);
            out.beat.last = (bank_beat[bank] == chunk.beats - 1);
            out.beat.data = bank_mem[bank][chunk.slots[child][bank_beat[bank]]];
            out.ready_at  = cycle + BANK_LATENCY;
            bank_out[bank].push_back(out);
            if (bank_row[bank] == rows - 1) begin
              bank_row[bank] = 0;
              if (bank_beat[bank] == chunk.beats - 1) begin
                bank_beat[bank] = 0;
                for (int row = 0; row < rows; row++) begin
                  void'(bank_requests[bank].pop_front());
                end
              end else begin
                bank_beat[bank]++;
              end
            end else begin
              bank_row[bank]++;
            end
          end
        end
        if (bank_out[bank].size() > 0 && cycle + 1 >= bank_out[bank][0].ready_at) begin
          row_valid[bank] <= 1'b1;
          row_beat[bank]  <= bank_out[bank][0].beat;
        end else begin
          row_valid[bank] <= 1'b0;
        end

        // -------------------------------------------------------------------
        // Result writes
        // -------------------------------------------------------------------
        if (rwrite_valid[bank] && rwrite_ready[bank]) begin
          automatic kin_rwrite_t write = rwrite[bank];
          chunk_c chunk;
          automatic int beat = int'(write.beat);
          if (!by_entry.exists(int'(write.entry))) begin
            fail($sformatf("result write for unknown entry %0d", write.entry));
          end
          chunk = by_entry[int'(write.entry)];
          if (chunk.state != CH_ISSUED || bank != chunk.result_bank) begin
            fail($sformatf("result write of chunk %0d to bank %0d", chunk.id, bank));
          end
          if (beat != chunk.next_write || write.last != (beat == chunk.beats - 1)) begin
            fail($sformatf("chunk %0d result beat %0d out of order", chunk.id, beat));
          end
          if (int'(write.slot) != chunk.slots[chunk.result_bank][beat]) begin
            fail($sformatf(
                 "chunk %0d beat %0d written to slot %0d, result child slot %0d",
                 chunk.id,
                 beat,
                 write.slot,
                 chunk.slots[chunk.result_bank][beat]
                 ));
          end
          if (write.data !== chunk.expect_beat[beat]) begin
            for (int lane = 0; lane < BEAT_W / 32; lane++) begin
              if (write.data[lane*32+:32] !== chunk.expect_beat[beat][lane*32+:32]) begin
                $display("  lane %0d got %h expected %h", lane, write.data[lane*32+:32],
                         chunk.expect_beat[beat][lane*32+:32]);
              end
            end
            fail($sformatf(
                 "chunk %0d (n %0d op %s) beat %0d result mismatch",
                 chunk.id,
                 chunk.children,
                 chunk.opcode.name(),
                 beat
                 ));
          end
          if (beat == 0) begin
            chunk.first_write = cycle;
          end
          bank_mem[bank][write.slot] = write.data;
          chunk.next_write++;
        end
        rwrite_ready[bank] <= !stall();
      end
    end
  end

  // ===========================================================================
  // Result events
  // ===========================================================================
  always @(posedge i_clk) begin
    if (i_rst_n && res_start_valid) begin
      automatic
      chunk_c
      chunk = by_entry.exists(
          int'(res_start_entry)
      ) ? by_entry[int'(res_start_entry)] : null;
      // Beat 0 was written in the cycle before
      if (chunk == null || chunk.started || chunk.next_write == 0 ||
          chunk.first_write != cycle - 1) begin
        fail($sformatf("res_start for entry %0d out of place", res_start_entry));
      end
      if (!chunk.prepared) begin
        fail($sformatf("res_start for entry %0d with no prepared job", res_start_entry));
      end
      chunk.started = 1'b1;
    end
    if (i_rst_n && res_done_valid) begin
      automatic
      chunk_c
      chunk = by_entry.exists(
          int'(res_done_entry)
      ) ? by_entry[int'(res_done_entry)] : null;
      if (chunk == null || chunk.next_write != chunk.beats - 1 || !rwrite[chunk.result_bank].last ||
          !(rwrite_valid[chunk.result_bank] && rwrite_ready[chunk.result_bank])) begin
        fail($sformatf("res_done for entry %0d out of place", res_done_entry));
      end
    end
  end

  // One prepared job per issued chunk, before its first result beat
  always @(posedge i_clk) begin
    if (i_rst_n && prep_valid) begin
      automatic
      chunk_c
      chunk = by_entry.exists(
          int'(prep.entry)
      ) ? by_entry[int'(prep.entry)] : null;
      if (chunk == null || chunk.prepared || chunk.started) begin
        fail($sformatf("prepared job for entry %0d out of place", prep.entry));
      end
      if (int'(prep.seq) != chunk.seq || int'(prep.count) != chunk.count ||
          int'(prep.beats) != chunk.beats || prep.opcode != chunk.opcode || prep.dtype != DT_INT32 ||
          prep.root != chunk.root || int'(prep.bank) != chunk.result_bank) begin
        fail($sformatf("prepared job for entry %0d has wrong fields", prep.entry));
      end
      chunk.prepared = 1'b1;
    end
  end

  // Completion is seen one cycle after the last write
  always @(posedge i_clk) begin
    foreach (chunks[index]) begin
      automatic chunk_c chunk = chunks[index];
      // Result-start follows beat 0 by a cycle, so a one-beat chunk waits for it
      if (chunk.state == CH_ISSUED && chunk.next_write == chunk.beats && chunk.started) begin
        if (chunk.requests != chunk.requests_due) begin
          fail($sformatf(
               "chunk %0d done with %0d row requests of %0d",
               chunk.id,
               chunk.requests,
               chunk.requests_due
               ));
        end
        chunk.state = CH_DONE;
        done_count++;
        free_chunk_slots(chunk, 1'b0);
        by_entry.delete(chunk.entry);
        group_open[chunk.group]--;
      end
    end
  end

  // ===========================================================================
  // Pass monitor
  // ===========================================================================
  int unsigned passes;

  always @(posedge i_clk) begin
    if (i_rst_n && u_dut.u_datapath.i_valid) begin
      passes++;
    end
  end

  // Cycle trace of the issue path, with +trace
  bit trace_on;

  always @(posedge i_clk) begin
    if (trace_on && i_rst_n) begin
      $display("%0d take %0d grp %0d pick %0d ent %0d push %0d disp %0d fire %0d heads %b pv %0d",
               cycle, u_dut.u_scheduler.take, u_dut.u_scheduler.arb_group,
               u_dut.u_scheduler.pick_valid, u_dut.u_scheduler.pick_entry, u_dut.u_scheduler.push,
               u_dut.u_sequencer.dispatch, u_dut.u_sequencer.fire, u_dut.u_sequencer.align_valid,
               u_dut.u_sequencer.pass_valid);
    end
  end

  // ===========================================================================
  // Helpers for the phases
  // ===========================================================================
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic wait_done(input string phase);
    int limit = 0;
    while (done_count + withdrawn_count + lost_count != chunks.size() || send_queue.size() != 0) begin
      @(posedge i_clk);
      if (++limit > 100000) begin
        fail($sformatf(
             "%s: %0d of %0d chunks finished", phase, done_count + withdrawn_count, chunks.size()));
      end
    end
    wait_cycles(4);
    if (!idle) begin
      fail($sformatf("%s: not idle after the last result", phase));
    end
  endtask

  function automatic chunk_c new_chunk(input int group, input int children, input int beats,
                                       input kin_op_e opcode);
    chunk_c chunk;
    if (!group_next_seq.exists(group)) begin
      group_next_seq[group] = $urandom_range(32'hFFFF);
      group_open[group]     = 0;
    end
    chunk = make_chunk(group, group_next_seq[group], children, beats, opcode);
    group_next_seq[group] = (group_next_seq[group] + 1) & 32'hFFFF;
    group_open[group]++;
    return chunk;
  endfunction

  task automatic withdraw(input chunk_c chunk);
    @(posedge i_clk);
    withdraw_valid <= 1'b1;
    withdraw_entry <= ENTRY_W'(chunk.entry);
    @(posedge i_clk);
    withdraw_valid <= 1'b0;
    chunk.state = CH_WITHDRAWN;
    withdrawn_count++;
    // The stop broadcast closes the chunk's landing packets
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      if (land_owned[reg_index] && int'(land_next[reg_index].entry) == chunk.entry) begin
        land_clear_at[reg_index] = cycle + 1;
      end
    end
  endtask

  // The entry of a withdrawn chunk is reused only once nothing of it is left
  task automatic retire_withdrawn();
    wait_cycles(60);
    foreach (chunks[index]) begin
      chunk_c chunk = chunks[index];
      if (chunk.state == CH_WITHDRAWN && by_entry.exists(
              chunk.entry
          ) && by_entry[chunk.entry] == chunk) begin
        free_chunk_slots(chunk, 1'b0);
        by_entry.delete(chunk.entry);
        group_open[chunk.group]--;
      end
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  // Unloaded latency, landing to first result write, for 1 to 8 children
  task automatic phase_latency();
    chunk_c chunk;
    stall_percent = 0;
    land_delay_max = 0;
    chunk = new_chunk(3, 8, 4, OP_SUM);
    send_queue.push_back(chunk);
    wait (send_queue.size() == 0);
    @(posedge i_clk);
    claim_landing(chunk.entry, 20);
    wait_done("latency");
    $display("latency: landing register clear to first result write %0d cycles",
             chunk.first_write - chunk.last_named);
    $display("latency: landing register clear to first row request %0d cycles",
             chunk.first_request - chunk.last_named);
  endtask

  // Random traffic with stalls, landing delays and withdraws
  task automatic phase_random(input int total);
    int sent = 0;
    stall_percent  = 20;
    land_delay_max = 40;
    noise_on       = 1'b1;
    while (sent < total) begin
      int group = $urandom_range(63) * 13 % NUM_GROUPS;
      if ((group_open.exists(
              group
          ) && group_open[group] >= WINDOW) || by_entry.size() + send_queue.size() >= 24) begin
        @(posedge i_clk);
        continue;
      end
      begin
        int children = ($urandom_range(3) == 0) ? $urandom_range(32, 9) : $urandom_range(8, 1);
        kin_op_e opcode = kin_op_e'($urandom_range(2));
        chunk_c chunk = new_chunk(group, children, $urandom_range(max_beats, 1), opcode);
        send_queue.push_back(chunk);
        sent++;
      end
      // Withdraw a chunk that is still landing now and then
      if ($urandom_range(15) == 0) begin
        foreach (chunks[index]) begin
          if (chunks[index].state == CH_PENDING && chunks[index].last_named + 1 >= cycle &&
              chunks[index].cand_cycle + 2 < cycle) begin
            withdraw(chunks[index]);
            break;
          end
        end
      end
      if ($urandom_range(3) == 0) begin
        wait_cycles($urandom_range(6));
      end
    end
    wait_done("random");
    noise_on = 1'b0;
    retire_withdrawn();
  endtask

  // Round-robin across groups and oldest first within a group, with hold
  task automatic phase_fairness();
    int groups[$];
    int order[$];
    chunk_c held[$];
    chunk_c victim;
    stall_percent  = 0;
    land_delay_max = 0;
    hold <= 1'b1;
    for (int index = 0; index < 12; index++) begin
      groups.push_back(index * 83 % NUM_GROUPS);
    end
    for (int round = 0; round < 3; round++) begin
      foreach (groups[index]) begin
        chunk_c chunk = new_chunk(groups[index], 8, 1, OP_SUM);
        held.push_back(chunk);
        send_queue.push_back(chunk);
      end
    end
    wait (send_queue.size() == 0);
    wait_cycles(20);
    if (!idle) begin
      fail("fairness: not idle under hold");
    end

    // A ready chunk withdrawn under hold never issues
    victim = held[groups.size()];
    withdraw(victim);
    wait_cycles(5);
    hold <= 1'b0;

    // Issue order from bank 0 row requests (child 0 of every chunk)
    fork
      begin
        while (order.size() < held.size() - 1) begin
          @(posedge i_clk);
          if (row_req_valid[0] && row_req_ready[0]) begin
            order.push_back(int'(row_req[0].entry));
          end
        end
      end
    join
    wait_done("fairness");
    for (int index = 0; index < order.size(); index++) begin
      int group = order[index] / ENTRIES_PER_GROUP;
      // Every window of one round holds each group at most once
      for (
          int other = index + 1; other < order.size() && other < index + groups.size() - 1; other++
      ) begin
        if (order[other] / ENTRIES_PER_GROUP == group) begin
          fail($sformatf("fairness: group %0d issued twice within one round", group));
        end
      end
    end
    // Oldest first within each group
    foreach (groups[g_index]) begin
      int last_seq = -1;
      foreach (order[index]) begin
        if (order[index] / ENTRIES_PER_GROUP == groups[g_index]) begin
          int seq = -1;
          foreach (held[h_index]) begin
            if (held[h_index].entry == order[index] && held[h_index].state == CH_DONE) begin
              seq = held[h_index].seq;
            end
          end
          if (last_seq >= 0 && ((seq - last_seq) & 32'hFFFF) >= 32'h8000) begin
            fail($sformatf(
                 "fairness: group %0d issued seq %0d after %0d", groups[g_index], seq, last_seq));
          end
          last_seq = seq;
        end
      end
    end
    if (victim.requests != 0) begin
      fail("withdrawn chunk was issued");
    end
    retire_withdrawn();
    $display("fairness: %0d chunks of %0d groups issued in round-robin order", order.size(),
             groups.size());
  endtask

  // One-beat chunks back to back: the tree sees one pass per cycle
  // One-beat chunks whose landing registers clear one per cycle with nothing
  // else ready issue in consecutive cycles
  task automatic phase_express_chain();
    int count = 24;
    int unsigned first_pass;
    longint unsigned start;
    longint unsigned stop;
    chunk_c chain[$];
    stall_percent  = 0;
    land_delay_max = 0;
    for (int index = 0; index < count; index++) begin
      chunk_c chunk = new_chunk(300 + index * 3, $urandom_range(8, 1), 1, OP_SUM);
      chain.push_back(chunk);
      claim_landing(chunk.entry, 80 + index);
    end
    foreach (chain[index]) send_queue.push_back(chain[index]);
    first_pass = passes;
    wait (send_queue.size() == 0);
    if (passes != first_pass) fail("express chain: a chunk issued before its landing cleared");
    wait (passes != first_pass);
    start = cycle;
    wait (passes == first_pass + count);
    stop = cycle;
    wait_done("express chain");
    $display("express chain: %0d one-beat chunks in %0d cycles of passes", count, stop - start + 1);
    if (stop - start + 1 != longint'(count)) begin
      fail($sformatf("express chain: %0d passes took %0d cycles", count, stop - start + 1));
    end
  endtask

  task automatic phase_back_to_back();
    int count = 48;
    int unsigned first_pass;
    longint unsigned start;
    longint unsigned stop;
    stall_percent  = 0;
    land_delay_max = 0;
    hold <= 1'b1;
    for (int index = 0; index < count; index++) begin
      // Four chunks of one group among single ones
      int group = (index < 4) ? 500 : 200 + index * 7;
      chunk_c chunk = new_chunk(group, $urandom_range(8, 1), 1, OP_SUM);
      send_queue.push_back(chunk);
    end
    wait (send_queue.size() == 0);
    wait_cycles(20);
    first_pass = passes;
    hold <= 1'b0;
    wait (passes != first_pass);
    start = cycle;
    wait (passes == first_pass + count);
    stop = cycle;
    wait_done("back to back");
    $display("back to back: %0d one-beat chunks in %0d cycles of passes", count, stop - start + 1);
    if (stop - start + 1 != longint'(count)) begin
      fail($sformatf("back to back: %0d passes took %0d cycles", count, stop - start + 1));
    end
  endtask

  // Hold in mid-traffic: issues stop, idle rises and stays
  task automatic phase_hold();
    int rows_after = 0;
    int done_before = done_count;
    stall_percent  = 10;
    land_delay_max = 10;
    for (int index = 0; index < 40; index++) begin
      chunk_c chunk = new_chunk(600 + index, $urandom_range(16, 1), $urandom_range(6, 1), OP_MAX);
      send_queue.push_back(chunk);
    end
    wait_cycles(30);
    hold <= 1'b1;
    wait_cycles(8);
    begin
      int limit = 0;
      while (!idle) begin
        @(posedge i_clk);
        if (++limit > 2000) begin
          fail("hold: idle never rose");
        end
      end
    end
    for (int index = 0; index < 50; index++) begin
      @(posedge i_clk);
      if (!idle) begin
        fail("hold: idle dropped under hold");
      end
      if ((row_req_valid & row_req_ready) != '0) begin
        rows_after++;
      end
    end
    if (rows_after != 0) begin
      fail("hold: row requests while idle under hold");
    end
    $display("hold: idle under hold with %0d of 40 chunks finished", done_count - done_before);
    hold <= 1'b0;
    wait_done("hold");
  endtask

  // Reset in mid-traffic: the block comes back idle and takes a candidate in the
  // first cycle after reset
  task automatic phase_reset();
    chunk_c chunk;
    stall_percent  = 10;
    land_delay_max = 10;
    for (int index = 0; index < 30; index++) begin
      send_queue.push_back(new_chunk(
                           700 + index, $urandom_range(16, 1), $urandom_range(4, 1), OP_SUM));
    end
    wait_cycles(90);
    i_rst_n <= 1'b0;
    @(posedge i_clk);

    // Everything in flight is lost with the reset
    send_queue.delete();
    foreach (chunks[index]) begin
      if (chunks[index].state inside {CH_FREE, CH_PENDING, CH_ISSUED}) begin
        chunks[index].state = CH_LOST;
        lost_count++;
        free_chunk_slots(chunks[index], 1'b0);
        by_entry.delete(chunks[index].entry);
        group_open[chunks[index].group]--;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_requests[bank].delete();
      bank_out[bank].delete();
      bank_beat[bank] = 0;
      bank_row[bank]  = 0;
    end
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      land_owned[reg_index] = 1'b0;
      land_next[reg_index]  = '0;
    end
    wait_cycles(4);

    // A candidate in the first cycle after reset
    chunk = new_chunk(760, 8, 2, OP_SUM);
    send_queue.push_back(chunk);
    stall_percent = 0;
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    if (!idle) begin
      fail("reset: not idle in the first cycle after reset");
    end
    wait_done("reset");
    if (chunk.state != CH_DONE) begin
      fail("reset: chunk sent after reset did not finish");
    end
    $display("reset: %0d chunks lost in mid-traffic, chunk after reset done", lost_count);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("chunks=%d", random_chunks)) random_chunks = 300;
    if (!$value$plusargs("max_beats=%d", max_beats)) max_beats = 8;
    trace_on = $test$plusargs("trace");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int slot = 0; slot < BANK_SLOTS; slot++) begin
        bank_free[bank].push_back(slot);
      end
      bank_beat[bank] = 0;
      bank_row[bank]  = 0;
    end
    for (int reg_index = 0; reg_index < NUM_LANDING; reg_index++) begin
      land_owned[reg_index] = 1'b0;
      land_next[reg_index]  = '0;
    end
    cand_valid     = '0;
    cand           = '0;
    withdraw_valid = 1'b0;
    withdraw_entry = '0;
    hold           = 1'b0;
    noise_on       = 1'b0;
    stall_percent  = 0;
    land_delay_max = 0;

    wait_cycles(5);
    i_rst_n <= 1'b1;
    wait_cycles(5);

    if (!$value$plusargs("phase=%s", phase)) phase = "all";
    if (phase == "all" || phase == "latency") begin
      phase_latency();
    end
    if (phase == "all" || phase == "express_chain") begin
      phase_express_chain();
    end
    if (phase == "all" || phase == "back_to_back") begin
      phase_back_to_back();
    end
    if (phase == "all" || phase == "fairness") begin
      phase_fairness();
    end
    if (phase == "all" || phase == "hold") begin
      phase_hold();
    end
    if (phase == "all" || phase == "reset") begin
      phase_reset();
    end
    if (phase == "all" || phase == "random") begin
      phase_random(int'(random_chunks));
      max_beats = MAX_BEATS;
      phase_random(int'(random_chunks) / 4);
    end
    if (chunks.size() == 0) begin
      fail($sformatf("phase %s ran no chunk", phase));
    end

    $display("chunks %0d done %0d withdrawn %0d lost %0d passes %0d cycles %0d", chunks.size(),
             done_count, withdrawn_count, lost_count, passes, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
