// =============================================================================
// tb_kin_ingress.sv : eight-port ingress testbench at full size
// =============================================================================

module tb_kin_ingress;
  import kin_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int WATCHDOG = 100000;
  localparam int PACKETS = 120;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;

  always #1 clk = !clk;

  logic            [      P-1:0]                              rx_tvalid;
  logic            [      P-1:0]                              rx_tready;
  logic            [      P-1:0][ BEAT_W-1:0]                 rx_tdata;
  logic            [      P-1:0][ KEEP_W-1:0]                 rx_tkeep;
  logic            [      P-1:0]                              rx_tlast;
  kin_tuser_t      [      P-1:0]                              rx_tuser;
  logic            [      P-1:0][        1:0]                 rx_credit;
  logic            [      P-1:0]                              link_ready;
  logic            [      P-1:0]                              link_up;
  logic            [      P-1:0][        1:0]                 adm_valid;
  logic            [      P-1:0][        1:0]                 adm_ready;
  kin_adm_req_t    [      P-1:0][        1:0]                 adm_req;
  logic            [      P-1:0][        1:0]                 rsp_valid;
  kin_adm_rsp_t    [      P-1:0][        1:0]                 rsp;
  logic            [      P-1:0][        1:0]                 wr_valid;
  logic            [      P-1:0][        1:0]                 wr_ready;
  kin_wbeat_t      [      P-1:0][        1:0]                 wr_beat;
  logic            [      P-1:0][        1:0]                 landed_valid;
  logic            [      P-1:0][        1:0][LAND_TAG_W-1:0] landed_tag;
  kin_landing_t    [      P-1:0][        1:0][LAND_SLOTS-1:0] landing;
  logic                                                       stop_valid;
  logic                                                       stop_group;
  logic            [ENTRY_W-1:0]                              stop_entry;
  logic            [      P-1:0]                              late_valid;
  logic            [      P-1:0][ENTRY_W-1:0]                 late_entry;
  logic            [      P-1:0]                              final_valid;
  logic            [      P-1:0][ENTRY_W-1:0]                 final_entry;
  kin_drop_event_t [      P-1:0][        1:0]                 drop;

  kin_ingress u_dut (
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
  // Traffic: every port sends contributions of 1 to 8 beats on VC 0 and
  // results on VC 1, the two VCs interleaved beat by beat
  // ---------------------------------------------------------------------------
  typedef struct {
    int port;
    int vc;
    int id;
    int beats;
    int group;
    int seq;
    int child;
  } pkt_t;

  pkt_t send_queue[P][2][$];
  int send_index[P][2];
  int credit[P][2];
  bit link_seen[P];
  pkt_t req_expect[P][2][$];
  pkt_t dec_queue[P][2][$];
  pkt_t store_expect[P][2][$];
  int sent_beat[P][2];
  int land_due[P][2][$];
  int land_tag[P][2][$];
  int beats_taken[P];
  int credits_back[P];
  int accepted[P];
  int accepted_total;
  int beats_stored[P];
  int packets_done;

  function automatic logic [BEAT_W-1:0] payload(input int id, input int beat);
    logic [BEAT_W-1:0] data;
    for (int word = 0; word < BEAT_W / 32; word++)
    data[word*32+:32] = 32'(id * 977 + beat * 31 + word);
    return data;
  endfunction

  function automatic logic [HDR_W-1:0] header_of(input pkt_t pkt);
    kin_hdr_t hdr;
    hdr             = '0;
    hdr.magic       = HDR_MAGIC;
    hdr.kind        = 2'(pkt.vc);
    hdr.dtype       = 3'(DT_FP32);
    hdr.group       = 10'(pkt.group);
    hdr.seq         = 16'(pkt.seq);
    hdr.child       = 5'(pkt.child);
    hdr.count       = 13'(pkt.beats * 32);
    hdr.reserved_hi = 51'(pkt.id);
    return hdr;
  endfunction

  always @(negedge clk) begin
    for (int port = 0; port < P; port++) begin
      int choice;
      bit can[2];
      rx_tvalid[port] = 1'b0;
      for (int vc = 0; vc < 2; vc++) begin
        can[vc] = link_ready[port] && send_queue[port][vc].size() > 0 && credit[port][vc] > 0;
      end
      choice = can[0] && can[1] ? $urandom_range(0, 1) : can[0] ? 0 : can[1] ? 1 : -1;
      if (choice >= 0 && $urandom_range(0, 9) != 0) begin
        pkt_t pkt;
        int   index;
        pkt = send_queue[port][choice][0];
        index = send_index[port][choice];
        rx_tvalid[port] = 1'b1;
        rx_tuser[port] = '{poison: 1'b0, ext_port: 6'(port * 4 + choice), vc: 1'(choice)};
        rx_tkeep[port] = '1;
        if (index == 0) begin
          rx_tdata[port]            = payload(pkt.id, 77);
          rx_tdata[port][HDR_W-1:0] = header_of(pkt);
          rx_tlast[port]            = 1'b0;
        end else begin
          rx_tdata[port] = payload(pkt.id, index - 1);
          rx_tlast[port] = (index == pkt.beats);
        end
      end
    end
  end

  // Parent's results landed in the cycle before, whose final events are due
  logic [P-1:0] landed_result_r = '0;

  // Admission, store and landed models
  always @(negedge clk) begin
    for (int port = 0; port < P; port++) begin
      for (int vc = 0; vc < 2; vc++) begin
        adm_ready[port][vc]    = ($urandom_range(0, 3) != 0);
        wr_ready[port][vc]     = ($urandom_range(0, 4) != 0);
        rsp_valid[port][vc]    = 1'b0;
        landed_valid[port][vc] = 1'b0;
        if (dec_queue[port][vc].size() > 0 && $urandom_range(0, 2) == 0) begin
          pkt_t pkt;
          pkt                     = dec_queue[port][vc][0];
          rsp_valid[port][vc]     = 1'b1;
          rsp[port][vc].reason    = DROP_NONE;
          rsp[port][vc].write     = 1'b1;
          rsp[port][vc].overwrite = (vc == 1);
          rsp[port][vc].entry     = ENTRY_W'({pkt.group[9:0], pkt.seq[2:0]});
          rsp[port][vc].bank      = BANK_W'(pkt.child % 8);
        end
        if (land_due[port][vc].size() > 0 && land_due[port][vc][0] <= cycle) begin
          landed_valid[port][vc] = 1'b1;
          landed_tag[port][vc]   = LAND_TAG_W'(land_tag[port][vc][0]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < P; port++) begin
        if (link_ready[port] && !link_seen[port]) begin
          credit[port][0] = CONTRIB_FIFO_DEPTH;
          credit[port][1] = RESULT_FIFO_DEPTH;
        end
        link_seen[port] = link_ready[port];
        if (final_valid[port] != landed_result_r[port]) fail("final event missing or extra");
        landed_result_r[port] = landed_valid[port][1];
        for (int side = 0; side < 2; side++) begin
          if (drop[port][side].valid && drop[port][side].reason != DROP_NONE)
            fail($sformatf("port %0d dropped a well-formed packet", port));
          if (drop[port][side].valid && drop[port][side].reason == DROP_NONE) accepted[port]++;
        end
        if (late_valid[port]) fail("late error on clean traffic");
        for (int vc = 0; vc < 2; vc++) begin
          if (rx_credit[port][vc]) begin
            credit[port][vc]++;
            credits_back[port]++;
          end
          if (adm_valid[port][vc] && adm_ready[port][vc]) begin
            pkt_t pkt;
            if (req_expect[port][vc].size() == 0) fail("request without a header");
            pkt = req_expect[port][vc].pop_front();
            if (adm_req[port][vc].port != PORT_W'(port) || adm_req[port][vc].vc != 1'(vc) ||
                adm_req[port][vc].group != 10'(pkt.group) ||
                adm_req[port][vc].ext_port != 6'(port * 4 + vc) ||
                adm_req[port][vc].beats != 6'(pkt.beats)) begin
              fail($sformatf("port %0d vc %0d request differs", port, vc));
            end
            dec_queue[port][vc].push_back(pkt);
          end
          if (rsp_valid[port][vc]) begin
            store_expect[port][vc].push_back(dec_queue[port][vc].pop_front());
          end
          if (wr_valid[port][vc] && wr_ready[port][vc]) begin
            pkt_t pkt;
            if (store_expect[port][vc].size() == 0) fail("store beat without a decision");
            pkt = store_expect[port][vc][0];
            if (wr_beat[port][vc].port != PORT_W'(port) || wr_beat[port][vc].vc != 1'(vc) ||
                wr_beat[port][vc].bank != BANK_W'(pkt.child % 8)) begin
              fail($sformatf("port %0d vc %0d beat routed wrong", port, vc));
            end
            if (wr_beat[port][vc].stop) fail("stop beat without a stop broadcast");
            if (wr_beat[port][vc].data != payload(
                    pkt.id, sent_beat[port][vc]
                ) || wr_beat[port][vc].beat != 5'(sent_beat[port][vc])) begin
              fail($sformatf("port %0d vc %0d payload differs", port, vc));
            end
            beats_stored[port]++;
            sent_beat[port][vc]++;
            if (wr_beat[port][vc].last) begin
              land_due[port][vc].push_back(cycle + $urandom_range(1, 4));
              land_tag[port][vc].push_back(int'(wr_beat[port][vc].tag));
              void'(store_expect[port][vc].pop_front());
              sent_beat[port][vc] = 0;
              packets_done++;
            end
          end
          if (landed_valid[port][vc]) begin
            void'(land_due[port][vc].pop_front());
            void'(land_tag[port][vc].pop_front());
          end
        end
        if (rx_tvalid[port] && rx_tready[port]) begin
          int vc;
          vc = int'(rx_tuser[port].vc);
          if (credit[port][vc] == 0) fail("testbench sent without credit");
          credit[port][vc]--;
          beats_taken[port]++;
          if (send_index[port][vc] == 0) req_expect[port][vc].push_back(send_queue[port][vc][0]);
          if (rx_tlast[port]) begin
            void'(send_queue[port][vc].pop_front());
            send_index[port][vc] = 0;
          end else begin
            send_index[port][vc]++;
          end
        end
      end
    end
  end

  initial begin
    int id;
    int waited;
    bit busy;
    stop_valid   = 1'b0;
    stop_group   = 1'b0;
    stop_entry   = '0;
    rx_tdata     = '0;
    rx_tkeep     = '0;
    rx_tlast     = '0;
    rx_tuser     = '0;
    rsp          = '0;
    landed_tag   = '0;
    packets_done = 0;
    id           = 1;
    for (int port = 0; port < P; port++) begin
      link_seen[port]    = 1'b0;
      beats_taken[port]  = 0;
      credits_back[port] = 0;
      accepted[port]     = 0;
      beats_stored[port] = 0;
      for (int vc = 0; vc < 2; vc++) begin
        credit[port][vc]     = 0;
        send_index[port][vc] = 0;
        sent_beat[port][vc]  = 0;
        for (int index = 0; index < PACKETS / 2; index++) begin
          pkt_t pkt;
          pkt.port  = port;
          pkt.vc    = vc;
          pkt.id    = id;
          pkt.beats = $urandom_range(1, 8);
          pkt.group = $urandom_range(0, 1023);
          pkt.seq   = $urandom_range(0, 65535);
          pkt.child = $urandom_range(0, 31);
          id++;
          send_queue[port][vc].push_back(pkt);
        end
      end
    end

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;

    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG - 10) fail("traffic did not drain");
      busy = 1'b0;
      for (int port = 0; port < P; port++) begin
        for (int vc = 0; vc < 2; vc++) begin
          if (send_queue[port][vc].size() > 0 || store_expect[port][vc].size() > 0 ||
              dec_queue[port][vc].size() > 0 || land_due[port][vc].size() > 0)
            busy = 1'b1;
        end
      end
    end while (busy);
    repeat (20) @(posedge clk);

    for (int port = 0; port < P; port++) begin
      if (credits_back[port] != beats_taken[port])
        fail($sformatf("port %0d credits %0d of %0d", port, credits_back[port], beats_taken[port]));
      for (int vc = 0; vc < 2; vc++) begin
        for (int tag = 0; tag < LAND_SLOTS; tag++) begin
          if (landing[port][vc][tag].valid) fail("landing register left valid");
        end
      end
    end
    $display("eight ports: %0d packets stored in %0d cycles", packets_done, cycle);
    if (packets_done != P * PACKETS) fail("packets missing");
    accepted_total = 0;
    foreach (accepted[port]) accepted_total += accepted[port];
    if (accepted_total != packets_done)
      fail($sformatf("%0d packets counted as accepted of %0d", accepted_total, packets_done));
    $display("TEST PASSED");
    $finish;
  end

endmodule
