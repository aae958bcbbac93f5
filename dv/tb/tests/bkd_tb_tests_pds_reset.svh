// ============================================================================
// bkd_tb_tests_pds_reset.svh : Format 2 beats in flight at RDI Reset entry
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Receive record near each Reset entry
// ============================================================================
// The lclk of the last stall request, and per side the lclk of the last beat
// taken while the registered RDI status is Active, of the last PDS that the
// reference receiver found in those beats, and of the last entry of the RDI
// to Reset with the state it left. The PDS counts of the wire monitors are
// read on the falling edge, once the monitors have handled the rising one.
longint       pr_beat_cycle        [2] = '{-1, -1};
longint       pr_pds_cycle         [2] = '{-1, -1};
longint       pr_reset_cycle       [2] = '{-1, -1};
longint       pr_stall_cycle = -1;
logic         pr_stall_last = 1'b0;
logic   [3:0] pr_reset_from        [2] = '{BKD_ST_RESET, BKD_ST_RESET};
int           pr_resets            [2] = '{0, 0};
int           pr_pds_seen          [2] = '{0, 0};
logic   [3:0] pr_sts_last          [2] = '{BKD_ST_RESET, BKD_ST_RESET};

always @(posedge clk) begin
  if (rdi_pl_stallreq[0] && !pr_stall_last) pr_stall_cycle = cycle;
  pr_stall_last = rdi_pl_stallreq[0];
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_valid[x] && adapter_rst_n[x] && pr_sts_last[x] == BKD_ST_ACTIVE)
      pr_beat_cycle[x] = cycle;
    if (rdi_pl_state_sts[x] == BKD_ST_RESET && pr_sts_last[x] != BKD_ST_RESET) begin
      pr_reset_cycle[x] = cycle;
      pr_reset_from[x]  = pr_sts_last[x];
      pr_resets[x]++;
    end
    pr_sts_last[x] = rdi_pl_state_sts[x];
  end
end

always @(negedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (monitor[1-x].rx_pds != pr_pds_seen[x]) begin
      pr_pds_seen[x]  = monitor[1-x].rx_pds;
      pr_pds_cycle[x] = cycle - 1;
    end
  end
end

// ============================================================================
// LinkReset to Reset with Format 2 beats in flight
// ============================================================================
// Both sides send Format 2 flits with gaps drawn per round, so each stream
// pauses with PDS. The protocol layer of one side, A in even rounds and B in
// odd ones, takes every stack to LinkReset. The side that asks keeps its LSMs
// Active until the partner's Rsp arrives, so its stream runs up to the stall,
// which closes it with a PDS and fill. The same protocol layer asks for
// Active again +ASK lclk (0 to 8 if not given) after its LSMs are in
// LinkReset and the PHY has raised the stall, so the PHY takes the RDI from
// LinkReset to Reset after a dwell of 0 to 2 lclk. The channels hold +LAT
// lclk of beats, and the PHY changes the state only once neither holds more
// than the round's trim, so the beats taken last are still in the receive
// pipeline at the Reset entry. The beats left over are dropped. Rounds step
// the trim from 0 to +TRIM_MAX for each asking side, then the dwell, for
// 6*(TRIM_MAX+1) rounds unless +ROUNDS is given.
//
// The FDI and the reference receiver must deliver every flit in order with
// none duplicated or altered, and lose only flits still pending at a Reset
// entry. Each side must have taken a PDS at most 2 lclk before a Reset
// entry in some round, which lies well inside the unpacker's stages
// (interface specification, section 14).
int unsigned pr_stream = bkd_seed("pds_reset");

task automatic test_pds_reset();
  bit     retry;
  int     rounds;
  int     trim_max;
  int     trim;
  int     dwell;
  int     ask;
  int     ask_fixed;
  int     asker;
  int     reach;
  int     waited;
  int     resets_before;
  int     stalls_before;
  int     late;
  int     near          [2] = '{0, 0};
  int     tight         [2] = '{0, 0};
  int     best          [2] = '{-1, -1};
  longint distance      [2];
  longint last_beat     [2];

  retry     = !$test$plusargs("RETRY_OFF");
  trim_max  = (S == 1) ? 6 : (S == 2) ? 3 : 2;
  ask_fixed = -1;
  void'($value$plusargs("TRIM_MAX=%d", trim_max));
  void'($value$plusargs("ASK=%d", ask_fixed));
  rounds = 6 * (trim_max + 1);
  void'($value$plusargs("ROUNDS=%d", rounds));

  reach = 2;
  late  = 0;

  f2_start(retry);
  repair_drain = 1'b1;
  start_sources(3, 1 << 20, 100);
  wait_until_sent(0, 0, 40, 50000, "traffic");

  for (int round = 0; round < rounds; round++) begin
    asker = round % 2;
    trim  = (round / 2) % (trim_max + 1);
    dwell = (round / (2 * trim_max + 2)) % 3;
    ask   = (ask_fixed >= 0) ? ask_fixed : bkd_range(pr_stream, 8, 0);
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) source[x][s].gap_cycles = bkd_range(pr_stream, 10, 0);
    end
    wait_cycles(bkd_range(pr_stream, 300, 120));

    // LinkReset, and the stall toward it. The partner's LSM answers and
    // enters LinkReset first, so the stall can come before the asking side's
    // LSMs follow on the Rsp.
    repair_drain_trim[0] = trim;
    repair_drain_trim[1] = trim;
    u_phy.dwell_cycles   = dwell;
    resets_before        = pr_resets[0];
    stalls_before        = u_phy.stall_count;
    @(negedge clk);
    link_set_requests(asker, BKD_REQ_LINKRESET);
    waited = 0;
    while (!(link_all_stacks(
        asker, BKD_ST_LINKRESET
    ) && u_phy.stall_count > stalls_before) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000)
      finish_test(1'b0, $sformatf(
                  "round %0d: no LinkReset with a stall (A %h B %h, %0d stalls)",
                  round,
                  fdi_pl_state_sts[0],
                  fdi_pl_state_sts[1],
                  u_phy.stall_count - stalls_before
                  ));

    // Active again while the PHY still delivers
    wait_cycles(ask);
    @(negedge clk);
    if (u_phy.phase != u_phy.P_STALL) late++;
    link_set_requests(asker, BKD_REQ_ACTIVE);

    waited = 0;
    while (pr_resets[0] == resets_before && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000)
      finish_test(1'b0, $sformatf(
                  "round %0d: RDI Reset not reached (RDI %h and %h)",
                  round,
                  rdi_pl_state_sts[0],
                  rdi_pl_state_sts[1]
                  ));
    @(negedge clk);

    // Where the last beats and PDS lie against the Reset entry
    for (int x = 0; x < 2; x++) begin
      if (pr_reset_from[x] != BKD_ST_LINKRESET)
        finish_test(1'b0, $sformatf(
                    "round %0d: side %0d RDI entered Reset from %h, not LinkReset",
                    round,
                    x,
                    pr_reset_from[x]
                    ));
      distance[x]  = pr_reset_cycle[x] - pr_pds_cycle[x];
      last_beat[x] = pr_reset_cycle[x] - pr_beat_cycle[x];
      if (distance[x] <= reach) near[x]++;
      if (last_beat[x] <= reach) tight[x]++;
      if (best[x] < 0 || distance[x] < best[x]) best[x] = int'(distance[x]);
    end
    $display(
        "[%0d] round %0d: side %0d asks, trim %0d dwell %0d ask %0d, stall at %0d, LinkReset at %0d, Reset at %0d and %0d, last PDS %0d and %0d lclk and last beat %0d and %0d lclk before it",
        cycle, round, asker, trim, dwell, ask, pr_stall_cycle, repair_exit_cycle[0],
        pr_reset_cycle[0], pr_reset_cycle[1], distance[0], distance[1], last_beat[0], last_beat[1]);

    wait_format(FMT_68B, STACKS, 40000, $sformatf("round %0d: return from Reset", round));
    if (error_count > 0) break;
  end

  // Quiet link, then every flit sent since the last Reset delivered
  repair_drain       = 1'b0;
  u_phy.change_hold  = 1'b0;
  u_phy.dwell_cycles = 8;
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) source[x][s].gap_cycles = 0;
  repair_stop_sources();
  wait_drain(200000);

  // The stimulus must have placed a PDS in the receive pipeline
  for (int x = 0; x < 2; x++) begin
    $display(
        "  side %0d: %0d rounds with a PDS and %0d with a beat within %0d lclk of the Reset entry, nearest PDS %0d lclk",
        x, near[x], tight[x], reach, best[x]);
    if (near[x] == 0)
      finish_test(
          1'b0, $sformatf(
          "side %0d took no PDS within %0d lclk of a Reset entry, nearest %0d", x, reach, best[x]));
  end
  $display("  %0d of %0d Active requests came after the RDI had left Active", late, rounds);
  if (late > rounds / 2)
    finish_test(
        1'b0, $sformatf(
        "the RDI had left Active before the Active request in %0d of %0d rounds", late, rounds));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_pds_reset(input string name, output bit found);
  found = 1'b1;
  case (name)
    "pds_reset": test_pds_reset();
    default:     found = 1'b0;
  endcase
endtask
