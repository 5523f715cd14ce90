// =============================================================================
// tb_kin_bank.sv : bank testbench with a chain model
// =============================================================================

module tb_kin_bank;

  import kin_pkg::*;
  import kin_store_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int BANK_CHILD = 5;
  localparam int STAGE_DEPTH = 8;
  localparam int STREAMS = NUM_PORTS * NUM_VCS;
  localparam int WATCHDOG = 400000;
  // Cycles from the first request to the first beat, with margin
  localparam int B2B_LATENCY = 12;
  localparam int LAND_DEPTH = 3;
  // Cycles a landing may add to its beat count: lookup, the guessed quarter
  // of a first beat and the commit
  localparam int LAND_LATENCY = 8;
  // Payload beats behind a walker rate run, within the slots left free
  localparam int WALKER_PAYLOAD = 640;

  int unsigned seed;
  int          rounds;
  string       rate;
  bit          verbose;

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
    end
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic            [          1:0] wr_valid;
  kin_wbeat_t      [          1:0] wr_beat;
  logic            [          1:0] wr_pop;
  logic                            land_valid;
  kin_wbeat_t                      land_beat;
  logic                            land_pop;
  logic                            landed_valid;
  logic                            landed_ready;
  kin_landed_t                     landed;
  logic                            row_req_valid;
  logic                            row_req_ready;
  kin_row_req_t                    row_req;
  logic                            row_valid;
  logic                            row_ready;
  kin_row_beat_t                   row_beat;
  logic                            rwrite_valid;
  logic                            rwrite_ready;
  kin_rwrite_t                     rwrite;
  logic            [          1:0] rread_valid;
  logic            [          1:0] rread_ready;
  kin_rread_req_t  [          1:0] rread_req;
  logic            [          1:0] rbeat_valid;
  logic            [          1:0] rbeat_ready;
  kin_rread_beat_t [          1:0] rbeat;
  logic            [          1:0] rbeat_soon;
  logic                            free_valid;
  logic                            free_ready;
  kin_free_req_t                   free_req;
  logic                            free_done_valid;
  logic            [  ENTRY_W-1:0] free_done_entry;
  kin_credit_t                     credit;
  logic            [ACCOUNT_W-1:0] free_count;

  kin_bank u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_wr_valid       (wr_valid),
      .i_wr_beat        (wr_beat),
      .o_wr_pop         (wr_pop),
      .i_land_valid     (land_valid),
      .i_land_beat      (land_beat),
      .o_land_pop       (land_pop),
      .o_landed_valid   (landed_valid),
      .i_landed_ready   (landed_ready),
      .o_landed         (landed),
      .i_row_req_valid  (row_req_valid),
      .o_row_req_ready  (row_req_ready),
      .i_row_req        (row_req),
      .o_row_valid      (row_valid),
      .i_row_ready      (row_ready),
      .o_row_beat       (row_beat),
      .i_rwrite_valid   (rwrite_valid),
      .o_rwrite_ready   (rwrite_ready),
      .i_rwrite         (rwrite),
      .i_rread_valid    (rread_valid),
      .o_rread_ready    (rread_ready),
      .i_rread_req      (rread_req),
      .o_rbeat_valid    (rbeat_valid),
      .i_rbeat_ready    (rbeat_ready),
      .o_rbeat          (rbeat),
      .o_rbeat_soon     (rbeat_soon),
      .i_free_valid     (free_valid),
      .o_free_ready     (free_ready),
      .i_free_req       (free_req),
      .o_free_done_valid(free_done_valid),
      .o_free_done_entry(free_done_entry),
      .o_credit         (credit),
      .o_free_count     (free_count)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class packet_c;
    int                entry;
    int                child;
    int                beats;
    int                stream;
    int                tag;
    int                stop_at;
    bit                overwrite;
    bit                landed;
    logic [BEAT_W-1:0] data      [$];
  endclass

  // Chain data per entry and child, and result data per entry
  logic [BEAT_W-1:0] chain_data        [int] [int][$];
  logic [BEAT_W-1:0] result_data       [int] [$];
  int                kept_slots        [int] [$];
  int                model_allocated;
  int                entry_allocated   [int];
  int                charged           [int];
  int                returned          [int];
  int                fallbacks;
  int                rwrite_written;
  int                row_beats_seen;
  int                result_beats_seen;
  int                whole_beats_seen;
  int                max_stage;

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int child_of_row(input int row);
    return row * NUM_BANKS + BANK_CHILD;
  endfunction

  // ---------------------------------------------------------------------------
  // Payload feeder: per-stream packets into an in-order staging queue
  // ---------------------------------------------------------------------------
  packet_c    stream_q              [STREAMS] [         $];
  int         stream_pos            [STREAMS];
  // Indexed by the whole landing tag, of which the bench uses the first LAND_SLOTS
  bit         tag_busy              [STREAMS] [2**LAND_TAG_W];
  packet_c    tag_owner             [STREAMS] [2**LAND_TAG_W];
  kin_wbeat_t stage_q               [      $];
  kin_wbeat_t land_q                [      $];
  int         land_pops;
  int         land_writes;
  int         land_last_stream = -1;
  int         land_switches;
  int         payload_pops;
  int         payload_offered;
  int         payload_wait_reserved;
  int         payload_wait_slot;
  int         payload_wait_other;
  int         packets_out;
  bit         payload_full;

  function automatic kin_wbeat_t beat_of(input packet_c packet, input int index);
    kin_wbeat_t beat;
    beat           = '0;
    beat.port      = PORT_W'(packet.stream / NUM_VCS);
    beat.vc        = 1'(packet.stream % NUM_VCS);
    beat.tag       = LAND_TAG_W'(packet.tag);
    beat.bank      = BANK_W'(BANK_CHILD);
    beat.overwrite = packet.overwrite;
    beat.entry     = ENTRY_W'(packet.entry);
    beat.child     = CHILD_W'(packet.child);
    beat.beats     = BEATS_W'(packet.beats);
    beat.beat      = BEAT_IDX_W'(index);
    if (index == packet.stop_at) begin
      beat.stop = 1'b1;
      beat.last = 1'b1;
    end else begin
      beat.last = (index == packet.beats - 1);
      beat.data = packet.data[index];
    end
    return beat;
  endfunction

  task automatic send_packet(input packet_c packet);
    int free_tag;
    free_tag = -1;
    while (free_tag < 0) begin
      for (int tag = 0; tag < LAND_SLOTS; tag++) begin
        if (!tag_busy[packet.stream][tag] && free_tag < 0) begin
          free_tag = tag;
        end
      end
      if (free_tag < 0) begin
        @(posedge clk);
      end
    end
    packet.tag = free_tag;
    tag_busy[packet.stream][free_tag] = 1'b1;
    tag_owner[packet.stream][free_tag] = packet;
    if (!packet.overwrite) begin
      charged[packet.entry>>3] += packet.beats;
      model_allocated += (packet.stop_at >= 0) ? packet.stop_at : packet.beats;
      entry_allocated[packet.entry] += (packet.stop_at >= 0) ? packet.stop_at : packet.beats;
    end
    packets_out++;
    stream_q[packet.stream].push_back(packet);
    if (verbose)
      $display(
          "%0d: packet entry %0d child %0d beats %0d stream %0d tag %0d stop %0d overwrite %0d",
          cycle,
          packet.entry,
          packet.child,
          packet.beats,
          packet.stream,
          packet.tag,
          packet.stop_at,
          packet.overwrite
      );
  endtask

  function automatic void advance(input int stream);
    packet_c packet;
    int      last_index;
    packet     = stream_q[stream][0];
    last_index = (packet.stop_at >= 0) ? packet.stop_at : packet.beats - 1;
    if (stream_pos[stream] == last_index) begin
      stream_pos[stream] = 0;
      void'(stream_q[stream].pop_front());
    end else begin
      stream_pos[stream]++;
    end
  endfunction

  // Two payload beats a cycle at most, streams picked at random, order kept per
  // stream. Parent's results go to their own staging at up to one beat a cycle.
  always @(posedge clk) begin
    int popped;
    int pushed;
    if (rst_n) begin
      popped = int'(wr_pop[0]) + int'(wr_pop[1]);
      if (wr_pop[1] && !wr_pop[0]) fail("lane 1 popped alone");
      for (int index = 0; index < popped; index++) begin
        void'(stage_q.pop_front());
      end
      payload_pops += popped;
      // Lane 0 of the bank's held beats, where the write is decided
      if (u_dut.u_write.lane0_valid && !u_dut.lane_go[0] && !u_dut.u_write.lane0_stop) begin
        if (!u_dut.lane_grant[0] && u_dut.lane_request[0] &&
            (u_dut.lane_stall[0] || u_dut.stalled[u_dut.lane_quarter[0]]))
          payload_wait_reserved++;
        else if (!u_dut.lane_request[0]) payload_wait_slot++;
        else payload_wait_other++;
      end
      if (u_dut.u_write.lane0_valid) payload_offered++;
      if (land_pop) begin
        void'(land_q.pop_front());
        land_pops++;
      end
      if (u_dut.land_write) land_writes++;
      // Results of several streams interleave beat by beat, as the
      // round-robin of the result staging passes them
      if (land_q.size() < LAND_DEPTH) begin
        int waiting[$];
        int stream;
        waiting = {};
        for (int candidate = 0; candidate < STREAMS; candidate++) begin
          if (stream_q[candidate].size() != 0 && stream_q[candidate][0].overwrite) begin
            waiting.push_back(candidate);
          end
        end
        if (waiting.size() != 0) begin
          stream = (waiting.size() > 1) ? waiting[$urandom_range(waiting.size() - 1)] : waiting[0];
          if (land_last_stream >= 0 && stream != land_last_stream &&
              stream_pos[land_last_stream] != 0) begin
            land_switches++;
          end
          land_q.push_back(beat_of(stream_q[stream][0], stream_pos[stream]));
          advance(stream);
          land_last_stream = stream;
        end
      end
      // The rate runs keep the staging full from every stream with beats
      pushed = 0;
      for (
          int attempt = 0;
          attempt < (payload_full ? 4 * STREAMS : 4) && pushed < 2 && stage_q.size() < STAGE_DEPTH;
          attempt++
      ) begin
        int stream;
        stream = $urandom_range(STREAMS - 1);
        if (stream_q[stream].size() != 0 && !stream_q[stream][0].overwrite &&
            (payload_full || $urandom_range(99) < 80)) begin
          stage_q.push_back(beat_of(stream_q[stream][0], stream_pos[stream]));
          advance(stream);
          pushed++;
        end
      end
      if (stage_q.size() > max_stage) max_stage = stage_q.size();
    end
    wr_valid[0] <= (stage_q.size() > 0);
    wr_valid[1] <= (stage_q.size() > 1);
    wr_beat[0]  <= (stage_q.size() > 0) ? stage_q[0] : '0;
    wr_beat[1]  <= (stage_q.size() > 1) ? stage_q[1] : '0;
    land_valid  <= (land_q.size() > 0);
    land_beat   <= (land_q.size() > 0) ? land_q[0] : '0;
  end

  // ---------------------------------------------------------------------------
  // Landed events
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && landed_valid && landed_ready) begin
      int      stream;
      packet_c packet;
      stream = int'({landed.port, landed.vc});
      if (!tag_busy[stream][landed.tag]) begin
        fail($sformatf("landed event for idle tag %0d of stream %0d", landed.tag, stream));
      end
      packet = tag_owner[stream][landed.tag];
      if (stream_q[stream].size() != 0 && stream_q[stream][0] == packet) begin
        fail("landed before the last beat was sent");
      end
      tag_busy[stream][landed.tag] = 1'b0;
      packet.landed = 1'b1;
      packets_out--;
      if (packet.overwrite) begin
        if (packet.stop_at < 0) begin
          result_data[packet.entry] = packet.data;
        end
      end else if (packet.stop_at < 0) begin
        chain_data[packet.entry][packet.child] = packet.data;
      end
    end
    landed_ready <= ($urandom_range(99) < 85);
  end

  // ---------------------------------------------------------------------------
  // Credits and fallback count
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && credit.valid) begin
      returned[int'(credit.group)] += int'(credit.count);
    end
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (u_dut.alloc_take[lane] && u_dut.alloc_want[lane] && quarter_of(
                u_dut.alloc_slot[lane]
            ) != u_dut.alloc_pref[lane]) begin
          fallbacks++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  task automatic free_entry(input int entry, input kin_free_e mode);
    if (verbose) $display("%0d: free entry %0d mode %0d", cycle, entry, mode);
    @(negedge clk);
    free_req.mode  = mode;
    free_req.entry = ENTRY_W'(entry);
    free_valid     = 1'b1;
    do @(posedge clk); while (!free_ready);
    @(negedge clk);
    free_valid = 1'b0;
    do @(posedge clk); while (!(free_done_valid && int'(free_done_entry) == entry));
  endtask

  task automatic request_free(input int entry, input kin_free_e mode);
    @(negedge clk);
    free_req.mode  = mode;
    free_req.entry = ENTRY_W'(entry);
    free_valid     = 1'b1;
    do @(posedge clk); while (!free_ready);
    @(negedge clk);
    free_valid = 1'b0;
  endtask

  // Rows of one chunk, back to back, lockstep order checked beat by beat
  task automatic read_rows(input int entry, input int rows, input int beats, input bit keep);
    int expect_row;
    int expect_beat;
    if (verbose)
      $display("%0d: read entry %0d rows %0d beats %0d keep %0d", cycle, entry, rows, beats, keep);
    for (int row = 0; row < rows; row++) begin
      @(negedge clk);
      row_req.entry = ENTRY_W'(entry);
      row_req.child = CHILD_W'(child_of_row(row));
      row_req.beats = BEATS_W'(beats);
      row_req.keep  = keep && (row == 0);
      row_req.row   = 2'(row);
      row_req_valid = 1'b1;
      do @(posedge clk); while (!row_req_ready);
    end
    @(negedge clk);
    row_req_valid = 1'b0;
    if (keep) begin
      kept_slots[entry]  = {};
      result_data[entry] = chain_data[entry][child_of_row(0)];
    end
    expect_row  = 0;
    expect_beat = 0;
    while (expect_beat < beats) begin
      @(posedge clk);
      if (row_valid && row_ready) begin
        logic [BEAT_W-1:0] expected;
        expected = chain_data[entry][child_of_row(expect_row)][expect_beat];
        if (int'(row_beat.row) != expect_row || int'(row_beat.beat) != expect_beat ||
            row_beat.last != (expect_beat == beats - 1)) begin
          fail($sformatf(
               "row beat order: entry %0d got row %0d beat %0d, expected row %0d beat %0d",
               entry,
               row_beat.row,
               row_beat.beat,
               expect_row,
               expect_beat
               ));
        end
        if (row_beat.data !== expected) begin
          fail($sformatf("row data: entry %0d row %0d beat %0d", entry, expect_row, expect_beat));
        end
        if (keep && expect_row == 0) begin
          kept_slots[entry].push_back(int'(row_beat.slot));
        end
        row_beats_seen++;
        expect_row++;
        if (expect_row == rows) begin
          expect_row = 0;
          expect_beat++;
        end
      end
    end
    for (int row = 0; row < rows; row++) begin
      if (!(keep && row == 0)) begin
        model_allocated -= beats;
      end
      chain_data[entry].delete(child_of_row(row));
    end
  endtask

  bit full_ready;
  bit row_full_ready;

  always @(posedge clk) begin
    row_ready      <= row_full_ready || ($urandom_range(99) < 75);
    rbeat_ready[0] <= full_ready || ($urandom_range(99) < 70);
    rbeat_ready[1] <= full_ready || ($urandom_range(99) < 90);
  end

  // A lane's early flag promises a beat in the next cycle unless one is taken
  logic [1:0] soon_kept;
  int         soon_promises;

  always @(posedge clk) begin
    if (!rst_n) begin
      soon_kept <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (soon_kept[lane] && !rbeat_valid[lane]) begin
          fail($sformatf("result lane %0d: no beat offered after its early flag", lane));
        end
        soon_promises += int'(soon_kept[lane]);
      end
      soon_kept <= rbeat_soon & ~(rbeat_valid & rbeat_ready);
    end
  end

  // In-place result, beat by beat into the kept slots
  int written_beats[int];

  task automatic write_beat(input int entry, input int beat, input logic [BEAT_W-1:0] value);
    @(negedge clk);
    rwrite.entry = ENTRY_W'(entry);
    rwrite.slot  = SLOT_W'(kept_slots[entry][beat]);
    rwrite.beat  = BEAT_IDX_W'(beat);
    rwrite.last  = (beat == kept_slots[entry].size() - 1);
    rwrite.data  = value;
    rwrite_valid = 1'b1;
    do @(posedge clk); while (!rwrite_ready);
    written_beats[entry] = beat + 1;
    @(negedge clk);
    rwrite_valid = 1'b0;
  endtask

  task automatic write_result(input int entry, input logic [BEAT_W-1:0] data[$]);
    written_beats[entry] = 0;
    for (int beat = 0; beat < kept_slots[entry].size(); beat++) begin
      while ($urandom_range(99) < 30) @(posedge clk);
      write_beat(entry, beat, data[beat]);
      rwrite_written = beat + 1;
    end
  endtask

  // Cycles of the first and last beat of each lane's last result read, and
  // the beats written when its beat 0 was taken
  int read_first   [2];
  int read_last    [2];
  int read_written [2];

  task automatic read_result(input int entry, input int beats, input int lane,
                             input logic [BEAT_W-1:0] expected[$], input bit whole = 1'b0);
    int beat;
    if (verbose)
      $display("%0d: result read entry %0d lane %0d beats %0d whole %0d", cycle, entry, lane, beats,
               whole);
    @(negedge clk);
    rread_req[lane].entry = ENTRY_W'(entry);
    rread_req[lane].beats = BEATS_W'(beats);
    rread_req[lane].lane  = 1'(lane);
    rread_req[lane].whole = whole;
    rread_valid[lane]     = 1'b1;
    do @(posedge clk); while (!rread_ready[lane]);
    @(negedge clk);
    rread_valid[lane] = 1'b0;
    beat = 0;
    while (beat < beats) begin
      @(posedge clk);
      if (rbeat_valid[lane] && rbeat_ready[lane]) begin
        if (int'(rbeat[lane].beat) != beat || rbeat[lane].last != (beat == beats - 1) ||
            int'(rbeat[lane].lane) != lane) begin
          fail($sformatf("result beat order: entry %0d lane %0d beat %0d", entry, lane, beat));
        end
        if (written_beats.exists(entry) && beat >= written_beats[entry]) begin
          fail($sformatf(
               "result read passed the write: entry %0d lane %0d beat %0d, %0d beats written",
               entry,
               lane,
               beat,
               written_beats[entry]
               ));
        end
        if (whole && written_beats.exists(entry) && written_beats[entry] < beats) begin
          fail($sformatf("whole result read before its write ended: entry %0d lane %0d beat %0d",
                         entry, lane, beat));
        end
        whole_beats_seen += int'(whole);
        if (rbeat[lane].data !== expected[beat]) begin
          fail($sformatf("result data: entry %0d lane %0d beat %0d", entry, lane, beat));
        end
        if (beat == 0) begin
          read_first[lane]   = cycle;
          read_written[lane] = written_beats.exists(entry) ? written_beats[entry] : beats;
        end
        read_last[lane] = cycle;
        result_beats_seen++;
        beat++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Chunk helpers
  // ---------------------------------------------------------------------------
  typedef struct {
    int entry;
    int rows;
    int beats;
    bit discard;
    bit keep;
  } chunk_t;

  // Fresh entries only; a used entry is cleared as at group install
  int next_group;

  function automatic chunk_t new_chunk(input int max_rows, input int max_beats);
    chunk_t chunk;
    chunk.entry   = (next_group << 3) | $urandom_range(7);
    next_group    = (next_group + 1) % NUM_GROUPS;
    chunk.rows    = $urandom_range(1, max_rows);
    chunk.beats   = $urandom_range(1, max_beats);
    chunk.discard = ($urandom_range(99) < 15);
    chunk.keep    = !chunk.discard && ($urandom_range(99) < 60);
    return chunk;
  endfunction

  // One contribution per row, one of them stopped when the chunk is discarded
  task automatic send_chunk(input chunk_t chunk);
    int stopped_row;
    stopped_row = chunk.discard ? $urandom_range(chunk.rows - 1) : -1;
    entry_allocated[chunk.entry] = 0;
    for (int row = 0; row < chunk.rows; row++) begin
      packet_c packet;
      packet           = new();
      packet.entry     = chunk.entry;
      packet.child     = child_of_row(row);
      packet.beats     = chunk.beats;
      packet.stream    = $urandom_range(STREAMS - 1);
      packet.overwrite = 1'b0;
      packet.stop_at   = (row == stopped_row) ? $urandom_range(chunk.beats - 1) : -1;
      for (int beat = 0; beat < chunk.beats; beat++) begin
        packet.data.push_back(random_beat());
      end
      send_packet(packet);
    end
  endtask

  task automatic wait_landed();
    while (packets_out != 0) @(posedge clk);
  endtask

  task automatic wait_quiet(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic check_free_count(input string where);
    wait_quiet(40);
    if (int'(free_count) != BANK_SLOTS - model_allocated) begin
      fail($sformatf(
           "%s: free count %0d, model %0d", where, free_count, BANK_SLOTS - model_allocated));
    end
  endtask

  // Reads, results, landing results and frees of one batch of chunks
  task automatic finish_chunks(input chunk_t chunks[$]);
    foreach (chunks[index]) begin
      chunk_t chunk;
      chunk = chunks[index];
      if (chunk.discard) begin
        free_entry(chunk.entry, FREE_ENTRY);
        for (int row = 0; row < chunk.rows; row++) begin
          chain_data[chunk.entry].delete(child_of_row(row));
        end
        model_allocated -= entry_allocated[chunk.entry];
        continue;
      end
      read_rows(chunk.entry, chunk.rows, chunk.beats, chunk.keep);
      if (chunk.keep) begin
        logic [BEAT_W-1:0] data [$];
        int                lane;
        lane = $urandom_range(1);
        for (int beat = 0; beat < chunk.beats; beat++) begin
          data.push_back(random_beat());
        end
        fork
          write_result(chunk.entry, data);
          begin
            // start once beat 0 is in, as the replicator does
            rwrite_written = 0;
            while (rwrite_written == 0) @(posedge clk);
            read_result(chunk.entry, chunk.beats, lane, data, 1'($urandom_range(1)));
          end
        join
        result_data[chunk.entry] = data;

        // Parent's result over the retained partial
        if ($urandom_range(99) < 50) begin
          packet_c packet;
          packet           = new();
          packet.entry     = chunk.entry;
          packet.child     = 0;
          packet.beats     = chunk.beats;
          packet.stream    = $urandom_range(NUM_PORTS - 1) * NUM_VCS + 1;
          packet.overwrite = 1'b1;
          packet.stop_at   = -1;
          for (int beat = 0; beat < chunk.beats; beat++) begin
            packet.data.push_back(random_beat());
          end
          send_packet(packet);
          while (!packet.landed) @(posedge clk);
          read_result(chunk.entry, chunk.beats, 1 - lane, packet.data);
        end

        free_entry(chunk.entry, FREE_RESULT);
        model_allocated -= chunk.beats;
      end
    end
  endtask

  // Short results read back to back on one lane, one request offered per cycle
  task automatic back_to_back_reads(input int lane, input int count, input int max_beats);
    chunk_t chunks      [$];
    int     total_beats;
    int     first_cycle;
    int     last_cycle;
    int     accepted;
    total_beats = 0;
    for (int index = 0; index < count; index++) begin
      chunk_t chunk;
      chunk         = new_chunk(1, max_beats);
      chunk.discard = 1'b0;
      chunk.keep    = 1'b1;
      total_beats += chunk.beats;
      free_entry(chunk.entry, FREE_CLEAR);
      send_chunk(chunk);
      chunks.push_back(chunk);
    end
    wait_landed();
    foreach (chunks[index]) begin
      logic [BEAT_W-1:0] data[$];
      read_rows(chunks[index].entry, 1, chunks[index].beats, 1'b1);
      for (int beat = 0; beat < chunks[index].beats; beat++) data.push_back(random_beat());
      write_result(chunks[index].entry, data);
      result_data[chunks[index].entry] = data;
    end

    full_ready = 1'b1;
    repeat (2) @(posedge clk);
    first_cycle = cycle;
    last_cycle  = cycle;
    accepted    = 0;
    fork
      begin
        foreach (chunks[index]) begin
          @(negedge clk);
          rread_req[lane].entry = ENTRY_W'(chunks[index].entry);
          rread_req[lane].beats = BEATS_W'(chunks[index].beats);
          rread_req[lane].lane  = 1'(lane);
          rread_valid[lane]     = 1'b1;
          do @(posedge clk); while (!rread_ready[lane]);
          accepted++;
        end
        @(negedge clk);
        rread_valid[lane] = 1'b0;
      end
      begin
        foreach (chunks[index]) begin
          int beat;
          beat = 0;
          while (beat < chunks[index].beats) begin
            @(posedge clk);
            if (rbeat_valid[lane] && rbeat_ready[lane]) begin
              if (int'(rbeat[lane].beat) != beat ||
                  rbeat[lane].last != (beat == chunks[index].beats - 1)) begin
                fail($sformatf(
                     "back-to-back result order: entry %0d beat %0d", chunks[index].entry, beat));
              end
              if (rbeat[lane].data !== result_data[chunks[index].entry][beat]) begin
                fail($sformatf(
                     "back-to-back result data: entry %0d beat %0d", chunks[index].entry, beat));
              end
              result_beats_seen++;
              beat++;
              last_cycle = cycle;
            end
          end
        end
      end
    join
    full_ready = 1'b0;
    $display("back-to-back reads on lane %0d: %0d results, %0d beats in %0d cycles", lane, count,
             total_beats, last_cycle - first_cycle);
    if (accepted != count || last_cycle - first_cycle > total_beats + B2B_LATENCY) begin
      fail($sformatf(
           "back-to-back reads took %0d cycles for %0d beats, limit %0d",
           last_cycle - first_cycle,
           total_beats,
           total_beats + B2B_LATENCY
           ));
    end

    foreach (chunks[index]) begin
      free_entry(chunks[index].entry, FREE_RESULT);
      model_allocated -= chunks[index].beats;
    end
  endtask

  // Parent's results of full length land while contributions of other streams
  // keep the payload lanes busy
  task automatic land_beside_contributions(input int count);
    chunk_t kept[$];
    chunk_t busy[$];
    for (int index = 0; index < count; index++) begin
      chunk_t chunk;
      chunk         = new_chunk(1, 1);
      chunk.beats   = MAX_BEATS;
      chunk.discard = 1'b0;
      chunk.keep    = 1'b1;
      free_entry(chunk.entry, FREE_CLEAR);
      send_chunk(chunk);
      kept.push_back(chunk);
    end
    wait_landed();
    foreach (kept[index]) begin
      logic [BEAT_W-1:0] data[$];
      read_rows(kept[index].entry, 1, kept[index].beats, 1'b1);
      for (int beat = 0; beat < kept[index].beats; beat++) data.push_back(random_beat());
      write_result(kept[index].entry, data);
      result_data[kept[index].entry] = data;
    end

    for (int index = 0; index < count; index++) begin
      chunk_t chunk;
      chunk         = new_chunk(CHAINS_MAX, MAX_BEATS);
      chunk.discard = 1'b0;
      chunk.keep    = 1'b0;
      free_entry(chunk.entry, FREE_CLEAR);
      busy.push_back(chunk);
    end

    foreach (kept[index]) begin
      packet_c packet;
      int      start_cycle;
      int      start_writes;
      int      start_payload;
      int      taken;
      send_chunk(busy[index]);
      packet           = new();
      packet.entry     = kept[index].entry;
      packet.child     = 0;
      packet.beats     = kept[index].beats;
      packet.stream    = (index % NUM_PORTS) * NUM_VCS + 1;
      packet.overwrite = 1'b1;
      packet.stop_at   = -1;
      for (int beat = 0; beat < packet.beats; beat++) packet.data.push_back(random_beat());
      start_writes = land_writes;
      send_packet(packet);
      while (land_writes == start_writes) @(posedge clk);
      start_cycle = cycle - 1;
      start_payload = payload_pops;
      payload_offered = 0;
      payload_wait_reserved = 0;
      payload_wait_slot = 0;
      payload_wait_other = 0;
      while (land_writes - start_writes < packet.beats) @(posedge clk);
      taken = cycle - start_cycle;
      $display("result of %0d beats landed in %0d cycles beside %0d payload beats", packet.beats,
               taken, payload_pops - start_payload);
      $display(
          "payload head waiting %0d of %0d cycles: reserved quarter %0d, no request %0d, other %0d",
          payload_wait_reserved + payload_wait_slot + payload_wait_other, payload_offered,
          payload_wait_reserved, payload_wait_slot, payload_wait_other);
      if (taken > packet.beats + LAND_LATENCY) begin
        fail($sformatf("landing of %0d beats took %0d cycles", packet.beats, taken));
      end
      if (payload_pops == start_payload ||
          2 * (payload_wait_reserved + payload_wait_slot + payload_wait_other) > payload_offered) begin
        fail("payload lanes waited most of the landing");
      end
      while (!packet.landed) @(posedge clk);
      result_data[kept[index].entry] = packet.data;
      read_result(kept[index].entry, kept[index].beats, index % 2, packet.data);
    end
    wait_landed();
    finish_chunks(busy);
    foreach (kept[index]) begin
      free_entry(kept[index].entry, FREE_RESULT);
      model_allocated -= kept[index].beats;
    end
  endtask

  // Results of two entries written in one interleave, as a direct result
  // overtakes the tail of a combined one, each read from its beat 0 on while
  // a parent's result lands and another result is released in the same bank
  function automatic chunk_t kept_chunk(input int min_beats, input int max_beats);
    chunk_t chunk;
    chunk         = new_chunk(1, 1);
    chunk.beats   = $urandom_range(min_beats, max_beats);
    chunk.discard = 1'b0;
    chunk.keep    = 1'b1;
    return chunk;
  endfunction

  task automatic interleaved_results(input int count);
    int interleaved;
    int held_beats;
    interleaved = 0;
    held_beats = 0;
    for (int round = 0; round < count; round++) begin
      chunk_t            combined;
      chunk_t            direct;
      chunk_t            single;
      chunk_t            landing;
      chunk_t            released;
      chunk_t            chunks     [$];
      logic [BEAT_W-1:0] data       [int] [$];
      int                order      [$];
      int                tail       [$];
      int                lead;
      packet_c           parent;

      // Combined result A, direct results B then X, landing C, released D
      combined = kept_chunk(8, MAX_BEATS);
      direct   = kept_chunk(4, MAX_BEATS);
      single   = kept_chunk(1, 1);
      landing  = kept_chunk(1, MAX_BEATS);
      released = kept_chunk(1, MAX_BEATS);
      chunks.push_back(combined);
      chunks.push_back(direct);
      chunks.push_back(single);
      chunks.push_back(landing);
      chunks.push_back(released);
      foreach (chunks[index]) begin
        free_entry(chunks[index].entry, FREE_CLEAR);
        send_chunk(chunks[index]);
      end
      wait_landed();
      foreach (chunks[index]) begin
        read_rows(chunks[index].entry, 1, chunks[index].beats, 1'b1);
        for (int beat = 0; beat < chunks[index].beats; beat++) begin
          data[chunks[index].entry].push_back(random_beat());
        end
      end
      write_result(landing.entry, data[landing.entry]);
      write_result(released.entry, data[released.entry]);

      // A0 then B0, a run of B with A held, then both at random
      lead = $urandom_range(2, 4);
      order.push_back(combined.entry);
      for (int beat = 0; beat < lead; beat++) order.push_back(direct.entry);
      for (int beat = 1; beat < combined.beats; beat++) tail.push_back(combined.entry);
      for (int beat = lead; beat < direct.beats; beat++) tail.push_back(direct.entry);
      tail.shuffle();
      foreach (tail[index]) order.push_back(tail[index]);

      parent           = new();
      parent.entry     = landing.entry;
      parent.child     = 0;
      parent.beats     = landing.beats;
      parent.stream    = $urandom_range(NUM_PORTS - 1) * NUM_VCS + 1;
      parent.overwrite = 1'b1;
      parent.stop_at   = -1;
      for (int beat = 0; beat < parent.beats; beat++) parent.data.push_back(random_beat());

      written_beats[combined.entry] = 0;
      written_beats[direct.entry]   = 0;
      written_beats[single.entry]   = 0;
      full_ready = 1'b1;
      fork
        begin
          int next_beat[int];
          int direct_done;
          next_beat[combined.entry] = 0;
          next_beat[direct.entry]   = 0;
          direct_done               = 0;
          foreach (order[index]) begin
            int entry;
            entry = order[index];
            while ($urandom_range(99) < 20) @(posedge clk);
            write_beat(entry, next_beat[entry], data[entry][next_beat[entry]]);
            next_beat[entry]++;
            if (entry == direct.entry && next_beat[entry] == direct.beats) begin
              // X follows B on the direct path, possibly before A ends
              write_beat(single.entry, 0, data[single.entry][0]);
              direct_done = 1;
            end
            if (direct_done == 1 && next_beat[combined.entry] < combined.beats) begin
              interleaved++;
              direct_done = 2;
            end
            if (entry == direct.entry && next_beat[combined.entry] == 1) held_beats++;
          end
        end
        begin
          while (written_beats[combined.entry] == 0) @(posedge clk);
          read_result(combined.entry, combined.beats, 0, data[combined.entry], 1'b1);
        end
        begin
          while (written_beats[direct.entry] == 0) @(posedge clk);
          read_result(direct.entry, direct.beats, 1, data[direct.entry]);
        end
        begin
          send_packet(parent);
          while (!parent.landed) @(posedge clk);
        end
        begin
          free_entry(released.entry, FREE_RESULT);
          model_allocated -= released.beats;
        end
      join
      full_ready = 1'b0;

      read_result(single.entry, 1, round % 2, data[single.entry]);
      read_result(landing.entry, landing.beats, 1 - round % 2, parent.data);
      foreach (chunks[index]) begin
        if (chunks[index].entry != released.entry) begin
          free_entry(chunks[index].entry, FREE_RESULT);
          model_allocated -= chunks[index].beats;
        end
        written_beats.delete(chunks[index].entry);
      end
    end
    $display("interleaved results: %0d rounds, %0d with B and X done before A, %0d beats of B with A held",
             count, interleaved, held_beats);
    if (interleaved == 0) fail("no direct result finished inside a combined one");
    if (held_beats == 0) fail("no direct beat was written while a combined result was held");
  endtask

  // Parents' results of three entries land at once from three streams, so
  // their beats interleave in the result staging
  task automatic interleaved_landings(input int count);
    int start_switches;
    start_switches = land_switches;
    for (int round = 0; round < count; round++) begin
      chunk_t  chunks [$];
      packet_c parents[$];
      int      ports  [$];
      for (int index = 0; index < 3; index++) begin
        chunk_t chunk;
        chunk = kept_chunk(2, MAX_BEATS);
        free_entry(chunk.entry, FREE_CLEAR);
        send_chunk(chunk);
        chunks.push_back(chunk);
      end
      wait_landed();
      for (int port = 0; port < NUM_PORTS; port++) ports.push_back(port);
      ports.shuffle();
      foreach (chunks[index]) begin
        logic [BEAT_W-1:0] data[$];
        packet_c           parent;
        read_rows(chunks[index].entry, 1, chunks[index].beats, 1'b1);
        for (int beat = 0; beat < chunks[index].beats; beat++) data.push_back(random_beat());
        write_result(chunks[index].entry, data);
        parent           = new();
        parent.entry     = chunks[index].entry;
        parent.child     = 0;
        parent.beats     = chunks[index].beats;
        parent.stream    = ports[index] * NUM_VCS + 1;
        parent.overwrite = 1'b1;
        parent.stop_at   = -1;
        for (int beat = 0; beat < parent.beats; beat++) parent.data.push_back(random_beat());
        parents.push_back(parent);
      end

      // Queued in one cycle, so the feeder sees all three from the start
      foreach (parents[index]) send_packet(parents[index]);
      foreach (parents[index]) while (!parents[index].landed) @(posedge clk);

      foreach (chunks[index]) begin
        read_result(chunks[index].entry, chunks[index].beats, index % 2, parents[index].data);
        free_entry(chunks[index].entry, FREE_RESULT);
        model_allocated -= chunks[index].beats;
        written_beats.delete(chunks[index].entry);
      end
    end
    $display("interleaved landings: %0d rounds of three, %0d switches between streams mid-result",
             count, land_switches - start_switches);
    if (land_switches == start_switches) fail("no landing was interleaved with another");
  endtask

  // ---------------------------------------------------------------------------
  // Result packets beside the row reader
  // ---------------------------------------------------------------------------
  // Result beats offered one a cycle, as the write-back queue does, or one in
  // two or three cycles, as when a bank holds two chains of each row
  task automatic stream_result(input int entry, input logic [BEAT_W-1:0] data[$], input bit slow);
    int beat;
    written_beats[entry] = 0;
    beat = 0;
    @(negedge clk);
    while (beat < kept_slots[entry].size()) begin
      if (slow && beat != 0) begin
        rwrite_valid = 1'b0;
        repeat ($urandom_range(1, 2)) @(negedge clk);
      end
      rwrite.entry = ENTRY_W'(entry);
      rwrite.slot  = SLOT_W'(kept_slots[entry][beat]);
      rwrite.beat  = BEAT_IDX_W'(beat);
      rwrite.last  = (beat == kept_slots[entry].size() - 1);
      rwrite.data  = data[beat];
      rwrite_valid = 1'b1;
      @(posedge clk);
      if (rwrite_ready) begin
        beat++;
        written_beats[entry] = beat;
        rwrite_written       = beat;
      end
      @(negedge clk);
    end
    rwrite_valid = 1'b0;
  endtask

  // Results of 32 beats read on both lanes with the reader always ready, while
  // the row reader walks an entry of four chains in the same bank, so its
  // quarters cross those of the results at every row. With behind set, one
  // result is written while it is read, and it loses quarters to the row
  // reader. It is offered one beat per cycle, or slower from beat 1 on when
  // slow is set. Every packet must take 32 cycles from beat 0.
  task automatic results_beside_rows(input int count, input bit behind, input bit slow);
    int    row_beats;
    int    row_cycles;
    int    early;
    int    broken;
    int    worst;
    string what;
    what   = !behind ? "results beside rows" : slow ? "result read behind a slow write beside rows" :
        "result read behind its write beside rows";
    early      = 0;
    broken     = 0;
    worst      = 0;
    row_beats  = 0;
    row_cycles = 0;
    for (int round = 0; round < count; round++) begin
      chunk_t            results [2];
      chunk_t            rows;
      logic [BEAT_W-1:0] data    [2]   [$];
      int                delay   [2];
      int                reads;

      reads = behind ? 1 : 2;
      for (int lane = 0; lane < reads; lane++) begin
        results[lane] = kept_chunk(MAX_BEATS, MAX_BEATS);
        free_entry(results[lane].entry, FREE_CLEAR);
        send_chunk(results[lane]);
        delay[lane] = $urandom_range(7);
      end
      rows         = new_chunk(1, 1);
      rows.rows    = CHAINS_MAX;
      rows.beats   = MAX_BEATS;
      rows.discard = 1'b0;
      rows.keep    = 1'b0;
      free_entry(rows.entry, FREE_CLEAR);
      send_chunk(rows);
      wait_landed();
      for (int lane = 0; lane < reads; lane++) begin
        read_rows(results[lane].entry, 1, MAX_BEATS, 1'b1);
        for (int beat = 0; beat < MAX_BEATS; beat++) data[lane].push_back(random_beat());
        if (!behind) write_result(results[lane].entry, data[lane]);
      end
      if (behind) written_beats[results[0].entry] = 0;

      full_ready     = 1'b1;
      row_full_ready = 1'b1;
      fork
        begin
          int seen;
          int first;
          seen = 0;
          fork
            read_rows(rows.entry, rows.rows, rows.beats, 1'b0);
            while (seen < rows.rows * rows.beats) begin
              @(posedge clk);
              if (row_valid && row_ready) begin
                if (seen == 0) first = cycle;
                seen++;
                if (seen == rows.rows * rows.beats) row_cycles += cycle - first + 1;
              end
            end
          join
          row_beats += seen;
        end
        begin
          if (behind) stream_result(results[0].entry, data[0], slow);
        end
        begin
          if (behind) begin
            // start once beat 0 is in, as the replicator does
            while (written_beats[results[0].entry] == 0) @(posedge clk);
          end else begin
            repeat (delay[0]) @(posedge clk);
          end
          read_result(results[0].entry, MAX_BEATS, 0, data[0]);
        end
        begin
          if (!behind) begin
            repeat (delay[1]) @(posedge clk);
            read_result(results[1].entry, MAX_BEATS, 1, data[1]);
          end
        end
      join
      full_ready     = 1'b0;
      row_full_ready = 1'b0;

      for (int lane = 0; lane < reads; lane++) begin
        int gap;
        gap = read_last[lane] - read_first[lane] + 1 - MAX_BEATS;
        if (read_written[lane] < MAX_BEATS) early++;
        if (gap > 0) broken++;
        if (gap > worst) worst = gap;
        if (verbose) begin
          $display("%0d: %s, lane %0d: %0d cycles from beat 0, %0d beats written at beat 0", cycle,
                   what, lane, gap + MAX_BEATS, read_written[lane]);
        end
        free_entry(results[lane].entry, FREE_RESULT);
        model_allocated -= MAX_BEATS;
        written_beats.delete(results[lane].entry);
      end
    end
    $display("%s: %0d rounds, %0d packets longer than %0d cycles, %0d cycles above at most, %0d read while written",
             what, count, broken, MAX_BEATS, worst, early);
    // Reported only: the row reader yields to begun result reads
    $display("%s: row reader %0d beats in %0d cycles from its first beat to its last", what, row_beats,
             row_cycles);
    if (broken != 0) fail($sformatf("%s: %0d packets with an idle cycle", what, broken));
    if (behind && !slow && early == 0) begin
      fail($sformatf("%s: no result was read while it was written", what));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rates beside payload at full rate
  // ---------------------------------------------------------------------------
  int    lane_writes;
  int    lanes_offered;
  int    walker_frees;
  bit    payload_sent;
  string missed       [$];

  // The window closes when the payload thread has nothing left to stage
  bit measuring;
  int window_cycles;
  int window_writes;

  int first_free;
  int last_free;

  always @(posedge clk) begin
    if (rst_n) begin
      lane_writes += int'(u_dut.lane_write[0]) + int'(u_dut.lane_write[1]);
      if (wr_valid == 2'b11) lanes_offered++;
      if (u_dut.free_valid[FREE_WALKER]) begin
        walker_frees++;
        if (first_free < 0) first_free = cycle;
        last_free = cycle;
      end
      if (measuring && payload_sent && wr_valid != 2'b11) measuring = 1'b0;
      if (measuring) begin
        window_cycles++;
        window_writes += int'(u_dut.lane_write[0]) + int'(u_dut.lane_write[1]);
      end
    end
  end

  // Contributions of other entries, enough to keep both lanes busy for the
  // whole measurement, sent from their own thread
  task automatic start_payload(output chunk_t busy[$], input int budget);
    int beats;
    busy  = {};
    beats = 0;
    while (beats < budget) begin
      chunk_t chunk;
      chunk         = new_chunk(CHAINS_MAX, MAX_BEATS);
      chunk.discard = 1'b0;
      chunk.keep    = 1'b0;
      beats += chunk.rows * chunk.beats;
      free_entry(chunk.entry, FREE_CLEAR);
      busy.push_back(chunk);
    end
    payload_sent = 1'b0;
    payload_full = 1'b1;
    fork
      begin
        foreach (busy[index]) send_chunk(busy[index]);
        payload_sent = 1'b1;
      end
    join_none
    while (stage_q.size() < STAGE_DEPTH) @(posedge clk);
  endtask

  task automatic finish_payload(input chunk_t busy[$]);
    while (!payload_sent) @(posedge clk);
    payload_full = 1'b0;
    wait_landed();
    finish_chunks(busy);
  endtask

  // Payload offered on both lanes in 95% of the window, or the figure does
  // not count
  task automatic check_payload(input string what, input int offered, input int writes,
                               input int cycles);
    $display("%s: payload offered on both lanes in %0d of %0d cycles, %0.2f beats written per cycle",
             what, offered, cycles, real'(writes) / real'(cycles));
    if (offered * 100 < cycles * 95) fail($sformatf("%s: payload ran dry in the window", what));
  endtask

  // Kept chains of full results, read as the tree does, ready for write-back
  task automatic kept_results(input int count, output chunk_t kept[$]);
    kept = {};
    for (int index = 0; index < count; index++) begin
      chunk_t chunk;
      chunk = kept_chunk(MAX_BEATS, MAX_BEATS);
      free_entry(chunk.entry, FREE_CLEAR);
      send_chunk(chunk);
      kept.push_back(chunk);
    end
    wait_landed();
    foreach (kept[index]) read_rows(kept[index].entry, 1, kept[index].beats, 1'b1);
  endtask

  // Result beats offered back to back, one a cycle, as the write-back queue
  // does when its head is for this bank
  task automatic rwrite_rate(input int count, input bit busy);
    chunk_t            kept    [$];
    chunk_t            traffic [$];
    logic [BEAT_W-1:0] data    [int] [$];
    int                beats;
    int                start;
    int                first;
    int                last;
    int                offered;
    int                writes;
    string             what;

    what = busy ? "result writes beside payload" : "result writes, no payload";
    kept_results(count, kept);
    beats = 0;
    foreach (kept[index]) begin
      for (int beat = 0; beat < kept[index].beats; beat++) begin
        data[kept[index].entry].push_back(random_beat());
      end
      written_beats[kept[index].entry] = 0;
      beats += kept[index].beats;
    end
    if (busy) start_payload(traffic, 3 * beats);

    @(negedge clk);
    offered = lanes_offered;
    writes  = lane_writes;
    start   = cycle;
    first   = -1;
    foreach (kept[index]) begin
      for (int beat = 0; beat < kept[index].beats; beat++) begin
        rwrite.entry = ENTRY_W'(kept[index].entry);
        rwrite.slot  = SLOT_W'(kept_slots[kept[index].entry][beat]);
        rwrite.beat  = BEAT_IDX_W'(beat);
        rwrite.last  = (beat == kept[index].beats - 1);
        rwrite.data  = data[kept[index].entry][beat];
        rwrite_valid = 1'b1;
        do @(posedge clk); while (!rwrite_ready);
        if (first < 0) first = cycle;
        last = cycle;
        written_beats[kept[index].entry] = beat + 1;
        @(negedge clk);
      end
    end
    offered = lanes_offered - offered;
    writes  = lane_writes - writes;
    start   = cycle - start;
    rwrite_valid = 1'b0;

    $display("%s: %0d beats of %0d results taken in %0d cycles, %0.3f beats per cycle", what,
             beats, count, last - first + 1, real'(beats) / real'(last - first + 1));
    if (busy) check_payload(what, offered, writes, start);

    foreach (kept[index]) begin
      read_result(kept[index].entry, kept[index].beats, index % 2, data[kept[index].entry]);
      written_beats.delete(kept[index].entry);
    end
    if (busy) finish_payload(traffic);
    foreach (kept[index]) begin
      free_entry(kept[index].entry, FREE_RESULT);
      model_allocated -= kept[index].beats;
    end
    check_free_count(what);
    if (busy && last - first + 1 > beats) begin
      missed.push_back($sformatf("%s: %0d beats took %0d cycles, target one beat per cycle", what,
                                 beats, last - first + 1));
    end
  endtask

  // Walks of results and of whole entries back to back. The rate counts
  // every cycle from the first request to the last done.
  task automatic walker_rate(input int results, input int entries, input bit busy);
    chunk_t kept   [$];
    chunk_t held   [$];
    chunk_t traffic[$];
    int     slots;
    int     first;
    int     last;
    int     frees;
    string  what;

    what = busy ? "walker beside payload" : "walker, no payload";
    kept_results(results, kept);
    slots = 0;
    foreach (kept[index]) begin
      logic [BEAT_W-1:0] data[$];
      for (int beat = 0; beat < kept[index].beats; beat++) data.push_back(random_beat());
      write_result(kept[index].entry, data);
      written_beats.delete(kept[index].entry);
      slots += kept[index].beats;
    end
    for (int index = 0; index < entries; index++) begin
      chunk_t chunk;
      chunk         = new_chunk(CHAINS_MAX, MAX_BEATS);
      chunk.rows    = CHAINS_MAX;
      chunk.discard = 1'b0;
      chunk.keep    = 1'b0;
      free_entry(chunk.entry, FREE_CLEAR);
      send_chunk(chunk);
      held.push_back(chunk);
      slots += chunk.rows * chunk.beats;
    end
    wait_landed();
    if (busy) start_payload(traffic, WALKER_PAYLOAD);

    frees         = walker_frees;
    first         = cycle;
    window_cycles = 0;
    window_writes = 0;
    first_free    = -1;
    measuring     = 1'b1;
    // Requests back to back, each taken as soon as the walker is ready
    fork
      begin
        foreach (kept[index]) request_free(kept[index].entry, FREE_RESULT);
        foreach (held[index]) request_free(held[index].entry, FREE_ENTRY);
      end
      begin
        int done;
        done = 0;
        while (done < kept.size() + held.size()) begin
          @(posedge clk);
          if (free_done_valid) done++;
        end
      end
    join
    foreach (kept[index]) model_allocated -= kept[index].beats;
    foreach (held[index]) begin
      for (int row = 0; row < held[index].rows; row++) begin
        chain_data[held[index].entry].delete(child_of_row(row));
      end
      model_allocated -= entry_allocated[held[index].entry];
    end
    last      = cycle;
    measuring = 1'b0;
    frees     = walker_frees - frees;

    $display("%s: %0d slots of %0d results and %0d entries freed in %0d cycles %s, %0.3f slots per cycle",
             what, frees, results, entries, last - first, "from the first request",
             real'(frees) / real'(last - first));
    $display("%s: %0d slots freed in %0d cycles from the first free to the last, %0.3f slots per cycle",
             what, frees, last_free - first_free + 1,
             real'(frees) / real'(last_free - first_free + 1));
    if (frees != slots) fail($sformatf("%s: %0d slots freed, %0d held", what, frees, slots));
    if (busy) begin
      $display("%s: %0.2f payload beats written per cycle", what,
               real'(window_writes) / real'(window_cycles));
      if (first + window_cycles < last_free) begin
        fail($sformatf("%s: payload ran dry %0d cycles into the walk", what, window_cycles));
      end
      finish_payload(traffic);
    end
    check_free_count(what);
    if (busy && frees < last_free - first_free + 1) begin
      missed.push_back($sformatf("%s: %0d slots freed in %0d cycles, target one slot per cycle",
                                 what, frees, last_free - first_free + 1));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Last free slots in one quarter
  // ---------------------------------------------------------------------------
  // Every slot is held by a one-beat kept chain, and kept chains of one quarter
  // are then freed a few at a time, so that quarter holds every free slot.
  // Charged chains of two and more beats must land there whatever quarter
  // their beats prefer.
  localparam int LAND_LIMIT = 2000;

  int held_entries[QUARTERS][$];
  bit held_entry  [int];

  task automatic land_within(input int limit, input string what);
    int start;
    start = cycle;
    while (packets_out != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: %0d packets not landed after %0d cycles, %0d slots free", what,
                       packets_out, limit, free_count));
      end
    end
  endtask

  // One-beat kept chains, each filed under the quarter of its slot
  task automatic hold_one_beat(input int count, input string what);
    chunk_t batch[$];
    for (int index = 0; index < count; index++) begin
      chunk_t chunk;
      do chunk = kept_chunk(1, 1); while (held_entry.exists(chunk.entry));
      free_entry(chunk.entry, FREE_CLEAR);
      send_chunk(chunk);
      batch.push_back(chunk);
    end
    land_within(LAND_LIMIT + 4 * count, what);
    foreach (batch[index]) begin
      int entry;
      entry = batch[index].entry;
      read_rows(entry, 1, 1, 1'b1);
      held_entries[quarter_of(SLOT_W'(kept_slots[entry][0]))].push_back(entry);
      held_entry[entry] = 1'b1;
    end
    check_free_count(what);
  endtask

  task automatic release_held(input int quarter, input int count);
    for (int index = 0; index < count; index++) begin
      int entry;
      if (held_entries[quarter].size() == 0) fail($sformatf("quarter %0d has no held chain", quarter));
      entry = held_entries[quarter].pop_front();
      free_entry(entry, FREE_RESULT);
      held_entry.delete(entry);
      kept_slots.delete(entry);
      result_data.delete(entry);
      model_allocated -= 1;
    end
  endtask

  function automatic int slots_free();
    return BANK_SLOTS - model_allocated;
  endfunction

  // Contributions of the given lengths, one row each unless rows is larger
  function automatic chunk_t charged_chunk(input int rows, input int beats);
    chunk_t chunk;
    do chunk = new_chunk(1, 1); while (held_entry.exists(chunk.entry));
    chunk.rows    = rows;
    chunk.beats   = beats;
    chunk.discard = 1'b0;
    chunk.keep    = 1'b0;
    return chunk;
  endfunction

  typedef chunk_t chunk_q_t[$];

  function automatic chunk_q_t charged_chunks(input int rows, input int lengths[$]);
    chunk_q_t batch;
    batch = {};
    foreach (lengths[index]) batch.push_back(charged_chunk(rows, lengths[index]));
    return batch;
  endfunction

  // Entries are cleared first, so that the walker is free when they are sent
  task automatic clear_charged(input chunk_t batch[$], input string what);
    int slots;
    slots = 0;
    foreach (batch[index]) slots += batch[index].rows * batch[index].beats;
    if (slots > slots_free()) begin
      fail($sformatf("%s: %0d slots charged with %0d free", what, slots, slots_free()));
    end
    foreach (batch[index]) free_entry(batch[index].entry, FREE_CLEAR);
  endtask

  task automatic send_charged(input chunk_t batch[$]);
    foreach (batch[index]) send_chunk(batch[index]);
  endtask

  task automatic read_charged(input chunk_t batch[$]);
    foreach (batch[index]) read_rows(batch[index].entry, batch[index].rows, batch[index].beats, 1'b0);
  endtask

  task automatic land_charged(input chunk_t batch[$], input string what);
    clear_charged(batch, what);
    send_charged(batch);
    land_within(LAND_LIMIT, what);
    check_free_count(what);
    read_charged(batch);
  endtask

  task automatic last_slots(input int quarter);
    chunk_t batch[$];
    chunk_t first[$];
    chunk_t second[$];
    string  what;
    int     start_fallbacks;

    start_fallbacks = fallbacks;
    release_held(quarter, 2);
    $display("quarter %0d: %0d slots free, all in the quarter", quarter, slots_free());

    // Two free slots, a two-beat chain opened with each preferred quarter
    for (int round = 0; round < 2 * QUARTERS; round++) begin
      what = $sformatf("quarter %0d, two slots, chain %0d", quarter, round);
      land_charged(charged_chunks(1, {2}), what);
      if (slots_free() != 2) fail($sformatf("%s: %0d slots free after the read", what, slots_free()));
    end

    // Eight free slots, filled by one chain and by several at once
    release_held(quarter, 6);
    for (int beats = 3; beats <= 8; beats++) begin
      land_charged(charged_chunks(1, {beats}), $sformatf("quarter %0d, chain of %0d", quarter, beats));
    end
    land_charged(charged_chunks(1, {4, 4}), $sformatf("quarter %0d, two chains of 4", quarter));
    land_charged(charged_chunks(1, {2, 2, 2, 2}), $sformatf("quarter %0d, four chains of 2", quarter));
    land_charged(charged_chunks(2, {4}), $sformatf("quarter %0d, two rows of 4", quarter));
    land_charged(charged_chunks(1, {5, 3}), $sformatf("quarter %0d, chains of 5 and 3", quarter));

    // The walker frees slots of the quarter while a chain fills the others
    what  = $sformatf("quarter %0d, chain of 8 beside the walker", quarter);
    first = charged_chunks(1, {8});
    clear_charged(first, what);
    fork
      send_charged(first);
      release_held(quarter, 4);
    join
    land_within(LAND_LIMIT, what);
    check_free_count(what);

    // The row reader frees the first chain while the next fills the walker's
    what   = $sformatf("quarter %0d, chain of 4 beside the row reader", quarter);
    second = charged_chunks(1, {4});
    clear_charged(second, what);
    fork
      read_charged(first);
      begin
        send_charged(second);
        land_within(LAND_LIMIT, what);
      end
    join
    check_free_count(what);
    read_charged(second);

    // Twelve free slots, in chains of every length up to 12 that fit
    land_charged(charged_chunks(1, {12}), $sformatf("quarter %0d, chain of 12", quarter));
    land_charged(charged_chunks(1, {7, 5}), $sformatf("quarter %0d, chains of 7 and 5", quarter));
    batch = charged_chunks(3, {2});
    batch.push_back(charged_chunk(2, 3));
    land_charged(batch, $sformatf("quarter %0d, rows of 2 and 3", quarter));

    if (slots_free() != 12) fail($sformatf("quarter %0d: %0d slots free at the end", quarter, slots_free()));
    if (fallbacks == start_fallbacks) fail($sformatf("quarter %0d: no allocation left its preferred quarter", quarter));
    $display("quarter %0d: every chain landed and read back, %0d fallbacks", quarter,
             fallbacks - start_fallbacks);
  endtask

  // Random rounds cut by a reset while packets are in flight. The model starts
  // again empty, and the bank must come back with every slot free.
  task automatic reset_mid_traffic();
    int cut;
    int dropped_packets;
    int dropped_beats;
    cut = $urandom_range(300, 3000);
    fork
      begin
        chunk_t batch   [$];
        chunk_t previous[$];
        forever begin
          int budget;
          batch  = {};
          budget = 0;
          while (budget < 400) begin
            chunk_t chunk;
            chunk = new_chunk(CHAINS_MAX, MAX_BEATS);
            budget += chunk.rows * chunk.beats;
            free_entry(chunk.entry, FREE_CLEAR);
            batch.push_back(chunk);
          end
          fork
            begin
              foreach (batch[index]) send_chunk(batch[index]);
              wait_landed();
            end
            finish_chunks(previous);
          join
          previous = batch;
        end
      end
      begin
        repeat (cut) @(posedge clk);
        while (packets_out == 0 || stage_q.size() == 0) @(posedge clk);
      end
    join_any
    disable fork;

    @(negedge clk);
    rst_n           = 1'b0;
    dropped_packets = packets_out;
    dropped_beats   = stage_q.size() + land_q.size();
    row_req_valid   = 1'b0;
    rwrite_valid    = 1'b0;
    rread_valid     = '0;
    free_valid      = 1'b0;
    full_ready      = 1'b0;
    foreach (stream_q[stream]) begin
      stream_q[stream]   = {};
      stream_pos[stream] = 0;
      foreach (tag_busy[stream][tag]) tag_busy[stream][tag] = 1'b0;
    end
    stage_q          = {};
    land_q           = {};
    land_last_stream = -1;
    packets_out      = 0;
    model_allocated  = 0;
    entry_allocated.delete();
    chain_data.delete();
    result_data.delete();
    kept_slots.delete();
    written_beats.delete();
    for (int group = 0; group < NUM_GROUPS; group++) begin
      charged[group]  = 0;
      returned[group] = 0;
    end
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset after %0d cycles of traffic: %0d packets in flight, %0d staged beats dropped",
             cut, dropped_packets, dropped_beats);
    check_free_count("after reset in mid-traffic");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    chunk_t batch[$];
    chunk_t previous[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("rate=%s", rate)) rate = "";
    void'($urandom(seed));

    rst_n         = 1'b0;
    cycle         = 0;
    wr_valid      = '0;
    wr_beat       = '0;
    land_valid    = 1'b0;
    land_beat     = '0;
    land_pops     = 0;
    land_writes   = 0;
    payload_pops  = 0;
    row_req_valid = 1'b0;
    row_req       = '0;
    rwrite_valid  = 1'b0;
    rwrite        = '0;
    rread_valid   = '0;
    rread_req     = '0;
    free_valid    = 1'b0;
    free_req      = '0;
    landed_ready  = 1'b1;
    full_ready    = 1'b0;
    row_full_ready = 1'b0;
    payload_full  = 1'b0;
    next_group    = 1;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      charged[group]  = 0;
      returned[group] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Rate runs only
    if (rate != "") begin
      if (rate == "rwrite") begin
        rwrite_rate(6, 1'b0);
        rwrite_rate(6, 1'b1);
      end else if (rate == "walker") begin
        walker_rate(4, 1, 1'b0);
        walker_rate(4, 1, 1'b1);
      end else begin
        fail($sformatf("unknown rate run %s", rate));
      end
      foreach (missed[index]) $display("missed: %s", missed[index]);
      if (missed.size() != 0) fail($sformatf("%0d rate targets missed", missed.size()));
      $display("TEST PASSED");
      $finish;
    end

    // Every slot held, then the last free slots in quarter 1 and in quarter 3
    if ($test$plusargs("last_slots")) begin
      hold_one_beat(BANK_SLOTS, "bank held by one-beat chains");
      if (slots_free() != 0) fail("slots left free after the fill");
      foreach (held_entries[quarter]) begin
        if (held_entries[quarter].size() != QUARTER_SLOTS) begin
          fail($sformatf("quarter %0d holds %0d chains", quarter, held_entries[quarter].size()));
        end
      end
      last_slots(1);
      hold_one_beat(slots_free(), "quarter 1 held again");
      last_slots(3);
      foreach (held_entries[quarter]) release_held(quarter, held_entries[quarter].size());
      check_free_count("after the last slots");
      if (int'(free_count) != BANK_SLOTS) fail("slots left allocated at the end");
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (charged[group] != returned[group]) begin
          fail($sformatf(
               "group %0d: %0d slots charged, %0d returned", group, charged[group], returned[group]));
        end
      end
      $display("row beats %0d, fallbacks %0d, cycles %0d", row_beats_seen, fallbacks, cycle);
      $display("TEST PASSED");
      $finish;
    end

    // Directed: one chain of every length, single row, kept and read back
    for (int beats = 1; beats <= MAX_BEATS; beats++) begin
      chunk_t chunk;
      chunk = new_chunk(1, 1);
      chunk.beats   = beats;
      chunk.discard = 1'b0;
      chunk.keep    = (beats % 2 == 0);
      free_entry(chunk.entry, FREE_CLEAR);
      send_chunk(chunk);
      batch.push_back(chunk);
    end
    wait_landed();
    check_free_count("after directed writes");
    finish_chunks(batch);
    check_free_count("after directed reads");
    batch = {};

    // Short results back to back, one beat per cycle after the first
    back_to_back_reads(0, 16, 1);
    back_to_back_reads(1, 16, 2);
    check_free_count("after back-to-back reads");

    // Parent's results landing at one beat per cycle beside contributions
    land_beside_contributions(4);
    check_free_count("after landing beside contributions");

    // Two results open at once in the bank
    interleaved_results(8);
    check_free_count("after interleaved results");

    // Result packets against the row reader, whole and behind their write
    results_beside_rows(12, 1'b0, 1'b0);
    results_beside_rows(24, 1'b1, 1'b0);
    results_beside_rows(12, 1'b1, 1'b1);
    check_free_count("after results beside rows");

    // Parents' results of three streams landing together
    interleaved_landings(6);
    check_free_count("after interleaved landings");

    // Random rounds: writes of one batch beside reads of the previous one
    for (int round = 0; round < rounds; round++) begin
      int budget;
      batch  = {};
      budget = 0;
      while (budget < 400) begin
        chunk_t chunk;
        chunk = new_chunk(CHAINS_MAX, MAX_BEATS);
        budget += chunk.rows * chunk.beats;
        free_entry(chunk.entry, FREE_CLEAR);
        batch.push_back(chunk);
      end
      fork
        begin
          foreach (batch[index]) send_chunk(batch[index]);
          wait_landed();
        end
        finish_chunks(previous);
      join
      previous = batch;
      $display("round %0d: cycle %0d, free %0d, fallbacks %0d", round, cycle, free_count,
               fallbacks);
    end
    finish_chunks(previous);
    check_free_count("after random rounds");

    // Reset in mid-traffic, then the fill below on the reset bank
    reset_mid_traffic();

    // Fill every slot, so quarters run dry and allocation falls back
    batch = {};
    begin
      int budget;
      budget = 0;
      while (budget < BANK_SLOTS) begin
        chunk_t chunk;
        chunk = new_chunk(1, MAX_BEATS);
        if (budget + chunk.beats > BANK_SLOTS) chunk.beats = BANK_SLOTS - budget;
        chunk.discard = 1'b0;
        budget += chunk.beats;
        free_entry(chunk.entry, FREE_CLEAR);
        batch.push_back(chunk);
      end
      foreach (batch[index]) send_chunk(batch[index]);
      wait_landed();
      check_free_count("bank full");
      finish_chunks(batch);
    end
    check_free_count("after fill");

    if (fallbacks == 0) fail("no full-quarter fallback was exercised");
    if (whole_beats_seen == 0) fail("no whole result read was exercised");
    if (soon_promises == 0) fail("no early flag of a result lane was exercised");
    if (int'(free_count) != BANK_SLOTS) fail("slots left allocated at the end");
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (charged[group] != returned[group]) begin
        fail($sformatf(
             "group %0d: %0d slots charged, %0d returned", group, charged[group], returned[group]));
      end
    end

    $display("row beats %0d, result beats %0d (%0d of whole reads), early flags kept %0d, fallbacks %0d, peak staging %0d, cycles %0d",
             row_beats_seen, result_beats_seen, whole_beats_seen, soon_promises, fallbacks, max_stage,
             cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
