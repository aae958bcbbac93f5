// ============================================================================
// bkd_tb_tests_realign.svh : Format 2 realignment header rule
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Forged window with a refused header
// ============================================================================
// As txcrc_false_lock, but the forged window carries a header that no first
// flit has (+LOCK_HDR). The receiver of B must pass it by and realign on the
// sender's grid, so it counts no CRC error, and A replays what B missed.
task automatic test_realign_refused();
  int          beats;
  logic [15:0] header;
  logic [31:0] value;

  beats  = 2;
  header = 16'h5000;
  void'($value$plusargs("LOCK_BEATS=%d", beats));
  void'($value$plusargs("LOCK_HDR=%h", header));
  if (header == 16'h0000) finish_test(1'b0, "+LOCK_HDR must not be 0");
  f2_start(1'b1);
  start_sources(3, flits, 100);
  wait_drain(100000);
  wait_cycles(2000);

  g_link[0].u_channel.false_lock_hdr   = header;
  g_link[0].u_channel.false_lock_beats = beats;
  start_sources(3, 2 * flits, 100);
  wait_drain(200000);
  wait_cycles(2000);

  if (g_link[0].u_channel.false_locks != 1)
    finish_test(1'b0, "the channel found no window to forge");
  if (g_link[0].u_monitor.rx_off_grid != 0)
    finish_test(1'b0, "the reference receiver realigned on the refused window");
  if (g_link[1].u_monitor.rx_off_grid != 0)
    finish_test(1'b0, "the receiver of A realigned off the grid");
  if (g_link[0].u_monitor.rx_crc_bad != 0)
    finish_test(
        1'b0, $sformatf(
        "the reference receiver saw %0d CRC errors on the grid", g_link[0].u_monitor.rx_crc_bad));
  if (tx_check[0].replays == 0) finish_test(1'b0, "A did not replay the flits that B missed");

  // B counts CRC errors only after a lock off the grid
  apb_read(1, BKD_REG_CNT_CRC, value);
  $display("  side 1 CNT_CRC %0d", value);
  if (value != 0)
    finish_test(1'b0, $sformatf("side 1 CNT_CRC %0d, so it locked on the refused window", value));
endtask

// ============================================================================
// Realignment time
// ============================================================================
// A Format 2 realignment is decided in the beat that holds the last byte of
// the candidate's follower. Its first payload flit must reach B's FDI within
// this many lclk of that beat's RDI receive edge, which is the RDI to FDI
// bound of the interface specification, section 14.
localparam int REALIGN2_PIPELINE_LCLK = 6;

// Positions beyond S lanes in the deciding beat are held and presented with
// later groups, so a later flit of the realignment may reach the FDI one beat
// after the beat that completes it. The probed flits all lie inside that
// backlog window, and the stream runs one beat per lclk there.
localparam int REALIGN2_BACKLOG_LCLK = 1;

longint realign2_delivered    [logic [63:0]];
bit     realign2_watch = 1'b0;

// First FDI transfer at B of each key, keyed like the wire monitor's probes
always @(posedge clk) begin
  if (realign2_watch) begin
    for (int s = 0; s < STACKS; s++) begin
      if (fdi_pl_valid[1][s] && fdi_lp_ready[1][s]) begin
        for (int i = 0; i < S; i++)
        if (fdi_pl_lanes[1][s*S+i] && !realign2_delivered.exists(fdi_pl_data[1][s*W+i*512+64+:64]))
          realign2_delivered[fdi_pl_data[1][s*W+i*512+64+:64]] = cycle;
      end
    end
  end
end

// Matches the probes of A to B taken since the last call and returns how
// many were delivered
function automatic int realign2_check(string phase);
  int     matched;
  int     bound;
  longint latency;
  longint worst;
  matched = 0;
  worst   = 0;
  foreach (g_link[0].u_monitor.realign_probes[i]) begin
    if (realign2_delivered.exists(g_link[0].u_monitor.realign_probes[i].key)) begin
      latency = realign2_delivered[g_link[0].u_monitor.realign_probes[i].key] -
          g_link[0].u_monitor.realign_probes[i].ready_cycle;
      if (latency < 0) continue;
      matched++;
      if (latency > worst) worst = latency;
      bound = REALIGN2_PIPELINE_LCLK;
      if (g_link[0].u_monitor.realign_probes[i].index > 0) bound += REALIGN2_BACKLOG_LCLK;
      if (latency > bound)
        report_error($sformatf(
                     "%s: flit %0d of a realignment reaches the FDI %0d lclk after its beat, bound %0d",
                     phase,
                     g_link[0].u_monitor.realign_probes[i].index,
                     latency,
                     bound
                     ));
    end
  end
  $display("  %s: %0d realignments, %0d first flits timed, worst %0d lclk", phase,
           g_link[0].u_monitor.realign_count, matched, worst);
  if (matched == 0) report_error($sformatf("%s: no realignment was timed", phase));
  g_link[0].u_monitor.realign_probes.delete();
  g_link[0].u_monitor.realign_count = 0;
  realign2_delivered.delete();
  return matched;
endfunction

// Realignments of B's receiver after PDS of a sparse stream, after replays
// (retry on), after a retrain and after a LinkReset of stack 1, each timed
// from the beat of the follower's last byte to the FDI
task automatic test_realign2_time();
  bit retry;
  int retrains_before;
  int waited;
  int total;

  retry = !$test$plusargs("RETRY_OFF");
  f2_start(retry);
  realign2_watch                    = 1'b1;
  g_link[0].u_monitor.realign_watch = 1'b1;

  // Sparse stream
  total                             = flits;
  start_sources(1, total, 20);
  wait_drain(200000);
  wait_cycles(200);
  void'(realign2_check("after PDS"));

  // Replays
  if (retry) begin
    g_link[0].u_channel.error_every = 8;
    total += flits;
    start_sources(1, total, 100);
    wait_drain(400000);
    g_link[0].u_channel.error_every = 0;
    wait_cycles(200);
    void'(realign2_check("after replays"));
  end

  // Retrain
  retrains_before = u_phy.retrains;
  software_retrain(0);
  wait_retrain(retrains_before, "realignment retrain");
  total += flits;
  start_sources(1, total, 100);
  wait_drain(200000);
  wait_cycles(200);
  void'(realign2_check("after a retrain"));

  // Stack 1 LinkReset with the link idle
  if (STACKS == 2) begin
    set_request(0, 1, BKD_REQ_LINKRESET);
    state_request[1][1] = BKD_REQ_LINKRESET;
    waited              = 0;
    while (!(fdi_pl_state_sts[0][4+:4] == BKD_ST_LINKRESET &&
             fdi_pl_state_sts[1][4+:4] == BKD_ST_LINKRESET) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) finish_test(1'b0, "stack 1 not in LinkReset on both sides");
    set_request(0, 1, BKD_REQ_ACTIVE);
    state_request[1][1] = BKD_REQ_ACTIVE;
    wait_link_up(20000, "stack 1 restart");
    total += flits;
    start_sources(1, total, 100);
    wait_drain(200000);
    wait_cycles(200);
    void'(realign2_check("after a stack LinkReset"));
  end
  realign2_watch                    = 1'b0;
  g_link[0].u_monitor.realign_watch = 1'b0;
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_realign(input string name, output bit found);
  found = 1'b1;
  case (name)
    "realign_refused": test_realign_refused();
    "realign2_time":   test_realign2_time();
    default:           found = 1'b0;
  endcase
endtask
