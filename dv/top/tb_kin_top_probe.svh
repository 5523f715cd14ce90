// =============================================================================
// tb_kin_top_probe.svh : cycle of each step on the latency path
// =============================================================================

// Each step keeps the first cycle it is seen after the probe is armed. Cycles
// count clock edges as the port driver and monitor do, so a step seen at edge N
// happened in the cycle that ended there.
localparam int PROBE_STEPS = 19;

string probe_names[PROBE_STEPS] = '{
    "adm", "rsp", "cand", "land_set", "wr", "landed", "land_clear", "drain", "pick", "issue",
    "row_req", "row_beat", "dp", "rwrite", "res_start", "prep_load", "rread", "port_push", "job"
};

longint             probe_cycle = 0;
longint             probe_at       [PROBE_STEPS];
bit                 probe_on = 1'b0;
bit                 probe_express;
bit                 probe_land_seen;
logic [ENTRY_W-1:0] probe_entry;

task automatic probe_arm(input int entry);
  foreach (probe_at[step]) probe_at[step] = -1;
  probe_entry     = ENTRY_W'(entry);
  probe_express   = 1'b0;
  probe_land_seen = 1'b0;
  probe_on        = 1'b1;
endtask

function automatic void probe_mark(input int step, input bit seen);
  if (seen && probe_at[step] < 0) probe_at[step] = probe_cycle;
endfunction

always @(posedge clk) begin
  bit named;
  probe_cycle++;
  if (probe_on) begin
    named = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int s = 0; s < LAND_SLOTS; s++) begin
          if (dut.landing[p][v][s].valid && dut.landing[p][v][s].entry == probe_entry) named = 1'b1;
        end
      end
    end
    if (named) probe_land_seen = 1'b1;

    probe_mark(0, |(dut.adm_valid & dut.adm_ready));
    probe_mark(1, |dut.rsp_valid);
    probe_mark(2, (dut.cand_valid[0] && dut.cand[0].entry == probe_entry) ||
                  (dut.cand_valid[1] && dut.cand[1].entry == probe_entry));
    probe_mark(3, named);
    probe_mark(4, |(dut.wr_valid & dut.wr_ready));
    probe_mark(5, |dut.landed_valid);
    probe_mark(6, probe_land_seen && !named);
    probe_mark(7, (dut.u_reduce.u_scheduler.drain_valid[0] &&
                   dut.u_reduce.u_scheduler.drain_entry[0] == probe_entry) ||
                  (dut.u_reduce.u_scheduler.drain_valid[1] &&
                   dut.u_reduce.u_scheduler.drain_entry[1] == probe_entry));
    if (dut.u_reduce.u_scheduler.pick_valid && dut.u_reduce.u_scheduler.pick_entry == probe_entry &&
        probe_at[8] < 0) begin
      probe_express = dut.u_reduce.u_scheduler.express;
    end
    probe_mark(8, dut.u_reduce.u_scheduler.pick_valid &&
                  dut.u_reduce.u_scheduler.pick_entry == probe_entry);
    probe_mark(9, dut.u_reduce.u_scheduler.push && dut.u_reduce.u_scheduler.read_entry_r == probe_entry);
    probe_mark(10, |(dut.row_req_valid & dut.row_req_ready));
    probe_mark(11, |(dut.row_valid & dut.row_ready));
    probe_mark(12, dut.u_reduce.u_sequencer.o_dp_valid);
    probe_mark(13, |(dut.rwrite_valid & dut.rwrite_ready));
    probe_mark(14, dut.res_start_valid && dut.res_start_entry == probe_entry);
    probe_mark(15, dut.u_egress.u_replicator.g_lane[0].u_lane.prep_load ||
                   dut.u_egress.u_replicator.g_lane[1].u_lane.prep_load);
    probe_mark(16, |(dut.rread_valid & dut.rread_ready));
    probe_mark(17, |dut.u_egress.u_replicator.g_lane[0].u_lane.o_push ||
                   |dut.u_egress.u_replicator.g_lane[1].u_lane.o_push);
    probe_mark(18, |(dut.job_valid & dut.job_ready));
  end
end

// One line per case, each step as its cycle less the cycle of the last beat
task automatic probe_report(input int children, input int beats, input longint last, input longint first);
  string line;
  probe_on = 1'b0;
  line = $sformatf("path: %0d children, %0d beats, %s issue:", children, beats,
                   probe_express ? "express" : "arbitrated");
  foreach (probe_at[step]) begin
    if (probe_at[step] < 0) line = {line, $sformatf(" %s=none", probe_names[step])};
    else line = {line, $sformatf(" %s=%0d", probe_names[step], probe_at[step] - last)};
  end
  line = {line, $sformatf(" first_beat=%0d", first - last)};
  $display("%s", line);
endtask
