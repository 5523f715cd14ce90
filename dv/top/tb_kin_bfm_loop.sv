// =============================================================================
// tb_kin_bfm_loop.sv : switch-port driver looped into the port monitor
// =============================================================================

module tb_kin_bfm_loop;

  import kin_pkg::*;
  import kin_model_pkg::*;
  import kin_bfm_pkg::*;

  localparam int PACKETS       = 400;
  localparam int RETURN_CYCLES = 3;

  logic               clk;
  logic               rst_n;
  logic               link_ready;
  logic               tvalid;
  logic               tready;
  logic [BEAT_W-1:0]  tdata;
  logic [KEEP_W-1:0]  tkeep;
  logic               tlast;
  kin_tuser_t         tuser;
  logic [NUM_VCS-1:0] rx_credit;
  logic [NUM_VCS-1:0] tx_credit;
  longint             cycle;

  kin_driver_state    drv;
  kin_monitor_state   mon;
  kin_packet          sent[NUM_VCS][$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > 200000) kin_fail("watchdog");
  end

  kin_port_driver driver (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .o_tvalid     (tvalid),
    .i_tready     (tready),
    .o_tdata      (tdata),
    .o_tkeep      (tkeep),
    .o_tlast      (tlast),
    .o_tuser      (tuser),
    .i_credit     (rx_credit),
    .i_link_ready (link_ready)
  );

  kin_port_monitor monitor (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_tvalid     (tvalid),
    .o_tready     (),
    .i_tdata      (tdata),
    .i_tkeep      (tkeep),
    .i_tlast      (tlast),
    .i_tuser      (tuser),
    .o_credit     (tx_credit),
    .i_link_ready (link_ready)
  );

  // Receive side of an ideal engine: every beat taken, its credit returned
  assign tready = link_ready;

  logic [NUM_VCS-1:0] return_line[RETURN_CYCLES];
  always @(posedge clk) begin
    logic [NUM_VCS-1:0] taken;
    taken = '0;
    if (tvalid && tready) taken[tuser.vc] = 1'b1;
    for (int i = RETURN_CYCLES - 1; i > 0; i--) return_line[i] <= return_line[i-1];
    return_line[0] <= taken;
  end
  assign rx_credit = link_ready ? return_line[RETURN_CYCLES-1] : '0;

  initial begin
    int checked;
    cycle = 0;
    rst_n = 1'b0;
    link_ready = 1'b0;
    foreach (return_line[i]) return_line[i] = '0;
    drv = new(0);
    mon = new(0);
    driver.state  = drv;
    monitor.state = mon;
    drv.idle_percent = 20;
    drv.round_trip   = 80;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    link_ready <= 1'b1;

    for (int i = 0; i < PACKETS; i++) begin
      kin_packet packet;
      packet = new();
      packet.hdr.kind   = ($urandom_range(1) == 0) ? KIND_CONTRIB : KIND_RESULT;
      packet.hdr.dtype  = $urandom_range(5);
      packet.hdr.opcode = $urandom_range(2);
      packet.hdr.group  = $urandom();
      packet.hdr.seq    = $urandom();
      packet.hdr.child  = $urandom();
      packet.hdr.count  = $urandom_range(max_elements(packet.hdr.dtype), 1);
      packet.vc         = (packet.hdr.kind == KIND_RESULT) ? VC_RESULT : VC_CONTRIB;
      packet.ext_port   = $urandom_range(63);
      fill_payload(packet, 1'b0);
      packet.finish();
      drv.send(packet);
      sent[packet.vc].push_back(packet);
    end

    checked = 0;
    while (checked < PACKETS) begin
      @(negedge clk);
      while (mon.received.size() != 0) begin
        kin_packet seen;
        kin_packet want;
        seen = mon.received.pop_front();
        want = sent[seen.vc].pop_front();
        if (seen.hdr !== want.hdr || seen.ext_port != want.ext_port || seen.payload != want.payload) begin
          kin_fail($sformatf("packet %0d differs: %s against %s", checked, seen.describe(), want.describe()));
        end
        checked++;
      end
    end
    if (drv.credit_stall_cycles == 0) kin_fail("the driver never waited for a credit");
    if (drv.no_credit_beats != 0) kin_fail("driver sent a beat without credit");
    $display("loopback: %0d packets, %0d beats, %0d credit stall cycles", checked,
             drv.beats_sent[0] + drv.beats_sent[1], drv.credit_stall_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
