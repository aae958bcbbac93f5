// ============================================================================
// bkd_tb_tests_wide.svh : Replay timer tests of the flit time
// ============================================================================

// ============================================================================
// Replay timer against the flit time
// ============================================================================
// A sends while the B to A latency keeps every Ack away past the timeout,
// so the timer alone replays. With +TIMER_FILL=0 A sends one flit and then
// nothing, so its beats hold no flit. With +TIMER_FILL=1 A sends single
// flits back to back, so its beats hold one flit each at 512 bytes. The
// timer counts each flit time once either way, so the replay leaves 375
// flit times after the first flit, plus the pipeline. A timer that counted
// a beat with one flit once would take 375 lclk at 512 bytes instead.
task automatic test_wide_timer();
  logic   [31:0] count_before;
  logic   [31:0] count_after;
  int            fill;
  int            burst;
  int            replays_before;
  int            base_latency;
  int            waited;
  int            spread;
  int            lower;
  int            upper;
  bit     [ 7:0] first_seq;
  longint        sent_at;
  longint        replay_at;
  fill = 0;
  void'($value$plusargs("TIMER_FILL=%d", fill));
  wait_link_up(20000, "bring-up");
  wait_unacked_zero(0, 20000, "before the burst");
  wait_cycles(40);
  read_replay_counter(0, count_before);
  replays_before              = monitor[0].replay_tx_cycles.size();

  // No Ack comes back before the timer expires, and the Acks of the first
  // flits are back before a second timeout could fall due
  base_latency                = g_link[1].u_channel.latency;
  g_link[1].u_channel.latency = flit_cycles(375) + 100;
  burst                       = (fill == 0) ? 1 : ((window_full() < 172) ? window_full() - 2 : 170);
  source[0][0].valid_percent  = 100;
  source[0][0].pair_percent   = 0;
  source[0][0].gap_cycles     = 0;
  source[0][0].limit          = source[0][0].sent + burst;
  source[0][0].enable         = 1'b1;
  while (tx_check[0].unacked == 0) @(posedge clk);
  first_seq = tx_check[0].oldest_unacked;
  sent_at   = tx_check[0].sent_cycle[first_seq];

  waited    = 0;
  while (monitor[0].replay_tx_cycles.size() == replays_before && waited < flit_cycles(
      3000
  )) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= flit_cycles(3000)) finish_test(1'b0, "no timeout replay");
  replay_at = monitor[0].replay_tx_cycles[replays_before];
  spread    = int'(replay_at - sent_at);
  lower     = flit_cycles(375);
  upper     = flit_cycles(375) + 12;
  $display(
      "  %0d flits from %0d, one flit per transfer, first at lclk %0d, timeout replay at %0d, %0d lclk later (%0d to %0d allowed)",
      burst, first_seq, sent_at, replay_at, spread, lower, upper);
  if (spread < lower || spread > upper)
    report_error(
        $sformatf(
        "timeout replay %0d lclk after the first flit, expected %0d to %0d", spread, lower, upper));
  if (fill == 1 && tx_check[0].new_flits < burst)
    finish_test(1'b0, "window missed: the burst was not sent");

  // The adapter purges a few lclk after the Ack reaches its RDI, and the
  // retry checker's bound takes the latency of that moment
  wait_unacked_zero(0, 20000, "after the timeout replay");
  wait_cycles(20);
  g_link[1].u_channel.latency = base_latency;
  wait_drain(20000);
  read_replay_counter(0, count_after);
  $display("  side 0 CNT_REPLAY %0d before, %0d after", count_before, count_after);
  if (count_after - count_before != 1)
    report_error($sformatf("CNT_REPLAY rose by %0d, expected 1", count_after - count_before));
  if (u_phy.retrains != 0) report_error($sformatf("%0d retrains", u_phy.retrains));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_wide(input string name, output bit found);
  found = 1'b1;
  case (name)
    "wide_timer": test_wide_timer();
    default:      found = 1'b0;
  endcase
endtask
