// ============================================================================
// bkd_tb_tests_progress.svh : L1 entry behind a Nak that nothing clears
// ============================================================================
// verilog_syntax: parse-as-module-body

// Side A's receiver is left with a Nak scheduled after side B has sent its
// last flit, so A repeats the Nak in NOPs for as long as the link is Active.
// Both sides are then asked for L1. +F2 runs Format 2 instead of the format
// of +FORMAT, and +PARITY_N turns parity on first.

// ============================================================================
// Set-up
// ============================================================================
task automatic progress_start();
  int progress_format;
  progress_format = $test$plusargs("F2") ? FMT_68B : expect_format;
  if (progress_format == FMT_68B) f2_start(1'b1);
  wait_link_up(40000, "bring-up");
  if (fdi_pl_format[0] != 3'(progress_format) || fdi_pl_format[1] != 3'(progress_format))
    finish_test(1'b0, $sformatf(
                "Formats %0d and %0d resolved, %0d asked for",
                fdi_pl_format[0],
                fdi_pl_format[1],
                progress_format
                ));
  if (parity_n > 0) enable_parity(parity_n);
endtask

task automatic progress_wait_l1(int limit, string what);
  int waited;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) && waited < limit)
  begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    finish_test(1'b0, $sformatf(
                "%s: RDI not in L1 %0d lclk after the request (RDI %h %h, stacks %h %h)",
                what,
                limit,
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));
endtask

// ============================================================================
// Test
// ============================================================================
// After the traffic has drained, A sends a burst and B another, and one
// flit each way can be corrupted once a number of flits has passed intact.
// In Format 2 the loss from B must fall on the third flit position after a
// PDS or later, because realignment passes the first two by without a Nak
// when either is bad. Either way A's receiver is left with a
// Nak after B's last flit, so A repeats it for as long as the link is Active
// while its retry buffer is empty. Both sides are then asked for L1.
//   +BURST     flits in A's burst
//   +B_BURST   flits in B's burst
//   +A_SKIP    flits from A that pass before the corrupted ones, -1 for none
//   +A_FLITS   flits from A corrupted after those
//   +B_SKIP    flits from B that pass before the corrupted one
//   +TRDY      rdi_pl_trdy share while L1 is asked for
task automatic test_l1_nak_only();
  int naks_before;
  int corrupted_before[2];
  int burst;
  int burst_b;
  int skip_a;
  int skip_b;
  int flits_a;
  int trdy;

  progress_start();
  burst   = 1;
  burst_b = 0;
  skip_a  = -1;
  skip_b  = 1;
  flits_a = 1;
  trdy    = 100;
  void'($value$plusargs("BURST=%d", burst));
  void'($value$plusargs("B_BURST=%d", burst_b));
  void'($value$plusargs("A_SKIP=%d", skip_a));
  void'($value$plusargs("B_SKIP=%d", skip_b));
  void'($value$plusargs("A_FLITS=%d", flits_a));
  void'($value$plusargs("TRDY=%d", trdy));
  start_sources(3, flits, 100);
  wait_drain(100000);
  wait_cycles(2000);

  // Burst from A with a loss each way. The flipped bit lies in byte 20, away
  // from the Format 2 header, where a flip can read as a PDS.
  corrupted_before[0]             = g_link[0].u_channel.flits_corrupted;
  corrupted_before[1]             = g_link[1].u_channel.flits_corrupted;
  g_link[0].u_channel.force_at    = 8 * 20;
  g_link[1].u_channel.force_at    = 8 * 20;
  g_link[0].u_channel.force_skip  = (skip_a >= 0) ? skip_a : 0;
  g_link[1].u_channel.force_skip  = skip_b;
  g_link[0].u_channel.force_flits = (skip_a >= 0) ? flits_a : 0;
  g_link[1].u_channel.force_flits = 1;
  source[0][0].limit              = source[0][0].sent + burst;
  source[1][0].limit              = source[1][0].sent + burst_b;
  wait_drain(100000);
  wait_cycles(2000);
  g_link[0].u_channel.force_at = -1;
  g_link[1].u_channel.force_at = -1;
  if (g_link[0].u_channel.flits_corrupted != corrupted_before[0] + ((skip_a >= 0) ? flits_a : 0) ||
      g_link[1].u_channel.flits_corrupted != corrupted_before[1] + 1)
    finish_test(1'b0, $sformatf(
                "%0d and %0d flits corrupted from A and B, expected %0d and 1",
                g_link[0].u_channel.flits_corrupted - corrupted_before[0],
                g_link[1].u_channel.flits_corrupted - corrupted_before[1],
                (skip_a >= 0) ? flits_a : 0
                ));

  // A must still be repeating its Nak, which is the state under test
  naks_before = tx_check[0].nak_headers;
  wait_cycles(200);
  if (tx_check[0].nak_headers == naks_before)
    finish_test(1'b0, "side A sends no Nak NOPs, so the state under test was not reached");
  $display("[%0d] side A repeats its Nak, %0d Nak headers so far", cycle, tx_check[0].nak_headers);

  // Both sides to L1, then out again with one more round of traffic
  g_link[0].u_channel.trdy_percent = trdy;
  g_link[1].u_channel.trdy_percent = trdy;
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
  progress_wait_l1(20000, "L1 behind a repeated Nak");
  wait_cycles(200);
  g_link[0].u_channel.trdy_percent = 100;
  g_link[1].u_channel.trdy_percent = 100;
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  wait_link_up(40000, "L1 exit");
  resume_sources(source[0][0].sent + 20);
  wait_drain(100000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_progress(input string name, output bit found);
  found = 1'b1;
  case (name)
    "l1_nak_only": test_l1_nak_only();
    default:       found = 1'b0;
  endcase
endtask
