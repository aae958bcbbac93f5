// ============================================================================
// bkd_tb_tests_retry.svh : Replay, sequence number and Nak timing tests
// ============================================================================

task automatic wait_replays(int count, string what);
  int waited;
  waited = 0;
  while (tx_check[0].replays < count && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(1'b0, $sformatf(
                "%s: side 0 replays %0d, expected %0d", what, tx_check[0].replays, count));
endtask

// Every B to A flit is lost for a while after A's last flit leaves, so A
// loses the Acks of its tail and must recover through its replay timer
task automatic test_lost_ack();
  int replays_before;
  wait_link_up(20000, "bring-up");
  source[0][0].limit  = flits;
  source[0][0].enable = 1'b1;
  while (tx_check[0].new_flits < flits) @(posedge clk);
  replays_before                  = tx_check[0].replays;
  g_link[1].u_channel.error_every = 1;
  wait_cycles(400 / S);
  g_link[1].u_channel.error_every = 0;
  wait_drain(20000);
  for (int waited = 0; tx_check[0].unacked != 0; waited++) begin
    if (waited > 20000) finish_test(1'b0, "tail of side A never acknowledged");
    @(posedge clk);
  end
  if (tx_check[0].replays == replays_before) finish_test(1'b0, "no replay after the lost Acks");
  if (u_phy.retrains != 0)
    finish_test(1'b0, $sformatf("%0d retrains after a lost Ack", u_phy.retrains));
endtask

task automatic test_seq_wrap();
  int full;
  wait_link_up(20000, "bring-up");
  if (slow_latency == 0) slow_latency = (RETRY_DEPTH + 64) * 4 / S;
  g_link[1].u_channel.latency = slow_latency;
  start_sources(1, flits, 100);
  start_sources(2, flits / 8, 50);

  // With +WRAP_NAK the flit after number 250 is corrupted, so the replay
  // of a full buffer runs across the wrap
  if ($test$plusargs("WRAP_NAK")) begin
    while (tx_check[0].newest_seq < 250) @(posedge clk);
    g_link[0].u_channel.force_flits = 1;
  end
  wait_drain(800000);
  full = (RETRY_DEPTH < MAX_UNACKED) ? RETRY_DEPTH : MAX_UNACKED;
  $display("  side 0 wrapped %0d times, at most %0d unacknowledged at a wrap, buffer %0d",
           tx_check[0].wraps, tx_check[0].wrap_unacked_max, full);
  $display("  side 0 full with the window across the wrap %0d times", tx_check[0].full_across_wrap);
  if ($test$plusargs("WRAP_NAK") && tx_check[0].replays == 0)
    finish_test(1'b0, "no replay across the wrap");
  if (tx_check[0].wraps == 0) finish_test(1'b0, "sequence number never wrapped");
  if (tx_check[0].full_across_wrap == 0)
    finish_test(1'b0, "the buffer never filled with its window across the wrap");
  if (tx_check[0].max_unacked < full - 4)
    finish_test(
        1'b0, $sformatf(
        "buffer never filled: at most %0d unacknowledged of %0d", tx_check[0].max_unacked, full));
endtask

task automatic test_nak_replay_retrain();
  int replays_before;
  int replayed_before;
  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 20000, "traffic");

  // First Nak, then a corrupted flit inside the replay it starts
  replays_before                  = tx_check[0].replays;
  g_link[0].u_channel.force_flits = 1;
  wait_replays(replays_before + 1, "first replay");
  replayed_before = tx_check[0].replayed_flits;
  while (tx_check[0].replayed_flits < replayed_before + 2) @(posedge clk);
  g_link[0].u_channel.force_flits = 1;

  // Retrain inside the second replay
  wait_replays(replays_before + 2, "replay after the Nak inside a replay");
  replayed_before = tx_check[0].replayed_flits;
  while (tx_check[0].replayed_flits < replayed_before + 2) @(posedge clk);
  u_phy.request_retrain();
  wait_retrain(0, "retrain inside the second replay");
  wait_drain(20000);
  if (g_link[0].u_channel.flits_corrupted != 2)
    finish_test(1'b0, $sformatf(
                "channel corrupted %0d flits, expected 2", g_link[0].u_channel.flits_corrupted));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic test_replay_limit();
  logic [31:0] value       [2];
  int          waited;
  bit          forever_bad;
  forever_bad = $test$plusargs("BAD_FOREVER");
  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  g_link[0].u_channel.error_every = 1;

  if (!forever_bad) begin
    waited = 0;
    while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    g_link[0].u_channel.error_every = 0;
    if (waited >= 50000) finish_test(1'b0, "no Retrain with every flit corrupted");
    if (!retrain_requested[0]) report_error("side A did not request the Retrain");
    $display("  RDI left Active %0d lclk after the channel went bad, %0d replays", waited,
             tx_check[0].replays);
    wait_link_up(20000, "recovery");
    wait_drain(100000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end else begin
    link_errors_allowed = 1;
    waited              = 0;
    while (u_phy.link_errors == 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) finish_test(1'b0, "no LinkError with a channel that stays bad");
    $display("  LinkError after %0d retrains, requested at lclk %0d by A and %0d by B",
             u_phy.retrains, first_linkerror[0], first_linkerror[1]);
    for (int x = 0; x < 2; x++) begin
      apb_read(x, BKD_REG_UE_STATUS, value[x]);
      $display("  side %0d UE_STATUS %08h", x, value[x]);
      if (first_linkerror[x] >= 0 &&
          (first_linkerror[1-x] < 0 || first_linkerror[x] <= first_linkerror[1-x]) &&
          !value[x][BKD_UE_RETRAIN_LIM])
        report_error($sformatf("side %0d requested LinkError without UE RETRAIN_LIM", x));
    end
    if (!value[0][BKD_UE_RETRAIN_LIM] && !value[1][BKD_UE_RETRAIN_LIM])
      report_error("UE RETRAIN_LIM set on neither side");
    if (u_phy.retrains < 2)
      report_error($sformatf("only %0d retrains before LinkError", u_phy.retrains));
    g_link[0].u_channel.error_every = 0;
    for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) source[x][s].enable = 1'b0;
    waited = 0;
    while (rdi_pl_state_sts[0] != BKD_ST_RESET && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) finish_test(1'b0, "RDI did not return to Reset after LinkError");
    wait_cycles(2);
  end
endtask

function automatic bit [7:0] seq_prev(bit [7:0] n);
  return (n == 8'd1) ? 8'd255 : n - 8'd1;
endfunction

task automatic wait_unacked_zero(int x, int limit, string what);
  int waited;
  waited = 0;
  while (tx_check[x].unacked != 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    finish_test(1'b0, $sformatf(
                "%s: side %0d still has %0d flits unacknowledged", what, x, tx_check[x].unacked));
endtask

task automatic read_replay_counter(int x, output logic [31:0] value);
  apb_read(x, BKD_REG_CNT_REPLAY, value);
endtask

// Exactly one replay of side A since the counts given, on the wire and in
// the replay counter, then the streams drain
task automatic expect_one_replay(logic [31:0] count_before, int replays_before);
  logic [31:0] count_after;
  read_replay_counter(0, count_after);
  $display("  side 0 CNT_REPLAY %0d before, %0d after", count_before, count_after);
  if (tx_check[0].replays - replays_before != 1)
    report_error($sformatf(
                 "%0d replays on the wire, expected 1", tx_check[0].replays - replays_before));
  if (count_after - count_before != 1)
    report_error($sformatf("CNT_REPLAY rose by %0d, expected 1", count_after - count_before));
  wait_drain(20000);
endtask

// Side A sends two flits and the first is corrupted, while every flit from
// B to A is corrupted, so only the replay timer of A can recover the loss.
// The corruption of B to A ends at the first replay of A, or earlier when
// the caller ends it. The flits from B in flight at that point are already
// corrupted, so the first clean Nak lands a channel latency later.
task automatic tail_loss_round(output longint sent_at, output longint replay_at,
                               output longint nak_at);
  int       naks_before;
  int       replays_before;
  int       new_before;
  int       corrupted_before;
  int       waited;
  bit [7:0] lost_seq;

  wait_unacked_zero(0, 20000, "before the tail loss");

  // A keeps sending Nak NOPs after an earlier round until it accepts a
  // flit, and one of them would take the corruption meant for the lost flit
  if (rx_model[0].nak_scheduled) begin
    source[1][0].limit  = source[1][0].sent + 1;
    source[1][0].enable = 1'b1;
    waited              = 0;
    while (rx_model[0].nak_scheduled && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) finish_test(1'b0, "Nak of an earlier round never cleared at A");
  end
  wait_cycles(40);

  // Lost flit, then one more
  naks_before      = monitor[0].nak_rx_cycles.size();
  replays_before   = monitor[0].replay_tx_cycles.size();
  new_before       = tx_check[0].new_flits;
  corrupted_before = g_link[0].u_channel.flits_corrupted;
  @(negedge clk);
  g_link[0].u_channel.force_flits = 1;
  source[0][0].limit              = source[0][0].sent + 2;
  source[0][0].enable             = 1'b1;
  while (tx_check[0].new_flits == new_before) @(posedge clk);
  g_link[1].u_channel.error_every = 1;
  lost_seq                        = tx_check[0].newest_seq;
  sent_at                         = tx_check[0].sent_cycle[lost_seq];
  waited                          = 0;
  while (tx_check[0].new_flits < new_before + 2 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 1000) finish_test(1'b0, "the flit after the lost one was not sent");
  wait_cycles(30);
  if (g_link[0].u_channel.flits_corrupted != corrupted_before + 1 ||
      rx_model[1].expect_seq != lost_seq)
    finish_test(1'b0, $sformatf(
                "flit %0d was not the one lost (corrupted %0d, B expects %0d)",
                lost_seq,
                g_link[0].u_channel.flits_corrupted - corrupted_before,
                rx_model[1].expect_seq
                ));

  // Timeout, with the Nak held back
  waited = 0;
  while (monitor[0].replay_tx_cycles.size() == replays_before && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "no replay after the tail loss");
  g_link[1].u_channel.error_every = 0;
  replay_at                       = monitor[0].replay_tx_cycles[replays_before];
  wait_unacked_zero(0, 20000, "after the tail loss");
  nak_at = -1;
  if (monitor[0].nak_rx_cycles.size() > naks_before) nak_at = monitor[0].nak_rx_cycles[naks_before];
  $display("  flit %0d lost, sent at %0d, first replay at %0d (%0d later), first Nak at A %0d",
           lost_seq, sent_at, replay_at, replay_at - sent_at, nak_at);
  $display("  side 0 replays in this round %0d",
           monitor[0].replay_tx_cycles.size() - replays_before);
endtask

// The timeout replay starts first and the Nak of the same loss crosses it
task automatic test_timeout_nak();
  logic   [31:0] count_before;
  longint        sent_at;
  longint        replay_at;
  longint        nak_at;
  int            replays_before;
  wait_link_up(20000, "bring-up");
  read_replay_counter(0, count_before);
  replays_before = tx_check[0].replays;
  tail_loss_round(sent_at, replay_at, nak_at);
  if (nak_at < 0) finish_test(1'b0, "window missed: no Nak reached A after the timeout replay");
  if (nak_at <= replay_at)
    finish_test(1'b0, $sformatf(
                "window missed: Nak at %0d, not after the timeout replay at %0d", nak_at, replay_at
                ));
  $display("  window hit: the Nak lands %0d lclk after the timeout replay left A",
           nak_at - replay_at);
  expect_one_replay(count_before, replays_before);
endtask

// A first round measures the timeout after a tail loss. The second round
// releases the Nak so that it reaches the replay decision in the cycle in
// which the timer reaches 375. +NAK_LEAD is the lclk from the end of the
// corruption to that decision. B sends its Nak NOPs every few lclk, so
// +NAK_DELAY adds lclk to the B to A latency at the same moment to move
// the first clean Nak between two of them. With +NAK_EARLY the Nak is due
// one lclk ahead of the timer instead, and its replay must be the only one.
task automatic test_nak_at_timeout();
  logic   [31:0] count_before;
  longint        sent_at;
  longint        replay_at;
  longint        nak_at;
  longint        timeout_lclk;
  longint        expected_at;
  int            lead;
  int            delay;
  int            early;
  int            replays_before;
  early = $test$plusargs("NAK_EARLY") ? 1 : 0;
  wait_link_up(20000, "bring-up");
  tail_loss_round(sent_at, replay_at, nak_at);
  timeout_lclk = replay_at - sent_at;

  lead         = 20;
  delay        = 0;
  void'($value$plusargs("NAK_LEAD=%d", lead));
  void'($value$plusargs("NAK_DELAY=%d", delay));
  read_replay_counter(0, count_before);
  replays_before = tx_check[0].replays;
  wait_unacked_zero(0, 20000, "before the timed round");
  wait_cycles(40);

  // The lost flit goes out within a few lclk of the source start, so the
  // stop time is taken from the moment it is seen on the wire
  fork
    begin
      longint stop_at;
      int     new_before;
      new_before = tx_check[0].new_flits;
      while (tx_check[0].new_flits == new_before) @(posedge clk);
      stop_at = tx_check[0].sent_cycle[tx_check[0].newest_seq] + timeout_lclk - lead;
      while (cycle < stop_at) @(posedge clk);
      g_link[1].u_channel.latency += delay;
      g_link[1].u_channel.error_every = 0;
    end
  join_none
  tail_loss_round(sent_at, replay_at, nak_at);
  expected_at = sent_at + timeout_lclk - early;

  // The Nak takes 9 lclk from the receive port to the RDI output register,
  // and the monitor sees that register one lclk later
  $display("  timeout replay due at %0d, replay at %0d, Nak at A %0d (decision at %0d)",
           expected_at + early, replay_at, nak_at, nak_at + 10);
  if (nak_at < 0) finish_test(1'b0, "window missed: no Nak reached A");
  if (nak_at + 10 != expected_at)
    finish_test(1'b0, $sformatf(
                "window missed: the Nak reaches the replay decision %0d lclk from the timeout, adjust +NAK_LEAD",
                nak_at + 10 - expected_at - early
                ));
  $display("  window hit: the Nak reaches the replay decision %0d lclk before the timer", early);
  if (replay_at != expected_at)
    report_error($sformatf("replay at %0d, due at %0d", replay_at, expected_at));
  expect_one_replay(count_before, replays_before);
endtask

// B has a Nak scheduled for a lost flit of A when the PHY retrains, and
// every flit from B to A is corrupted until then, so A first learns of the
// Nak from the NOP that ends its handshake
task automatic test_handshake_nak_repeat();
  logic   [31:0] count_before;
  logic   [31:0] count_after;
  int            new_before;
  int            naks_before;
  int            replays_before;
  int            retrains_before;
  int            waited;
  longint        replay_at;
  int            copies;
  wait_link_up(20000, "bring-up");
  source[0][0].limit  = 8;
  source[0][0].enable = 1'b1;
  wait_drain(20000);
  wait_unacked_zero(0, 20000, "before the loss");
  wait_cycles(40);

  // Lost flit and three more, Naks from B held back
  new_before = tx_check[0].new_flits;
  @(negedge clk);
  g_link[0].u_channel.force_flits = 1;
  source[0][0].limit              = source[0][0].sent + 4;
  while (tx_check[0].new_flits == new_before) @(posedge clk);
  g_link[1].u_channel.error_every = 1;
  waited                          = 0;
  while ((tx_check[0].new_flits < new_before + 4 || !rx_model[1].nak_scheduled) &&
         waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 2000) finish_test(1'b0, "B never scheduled a Nak for the lost flit");
  wait_cycles(20);
  if (g_link[0].u_channel.flits_corrupted != 1)
    finish_test(1'b0, $sformatf(
                "%0d flits of A corrupted, expected 1", g_link[0].u_channel.flits_corrupted));

  // Retrain with the Nak still scheduled at B
  read_replay_counter(0, count_before);
  replays_before  = monitor[0].replay_tx_cycles.size();
  retrains_before = u_phy.retrains;
  if (replays_before != 0 || tx_check[0].unacked != 4)
    finish_test(1'b0, $sformatf(
                "A replayed %0d times or holds %0d flits before the retrain",
                replays_before,
                tx_check[0].unacked
                ));
  u_phy.request_retrain();
  while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE) @(posedge clk);
  g_link[1].u_channel.error_every = 0;
  naks_before                     = monitor[0].nak_rx_cycles.size();
  wait_retrain(retrains_before, "retrain with a Nak scheduled");
  wait_unacked_zero(0, 20000, "after the retrain");
  wait_drain(20000);

  if (monitor[0].replay_tx_cycles.size() == replays_before)
    finish_test(1'b0, "no replay after the handshake");
  replay_at = monitor[0].replay_tx_cycles[replays_before];
  copies    = 0;
  foreach (monitor[0].nak_rx_cycles[i])
    if (i >= naks_before && monitor[0].nak_rx_cycles[i] > replay_at) copies++;
  $display(
      "  handshake replay at %0d, %0d Naks reached A after the Active entry, %0d after the replay",
      replay_at, monitor[0].nak_rx_cycles.size() - naks_before, copies);
  if (monitor[0].nak_rx_cycles.size() == naks_before || monitor[0].nak_rx_cycles[naks_before] > replay_at)
    finish_test(1'b0, "window missed: the handshake of A did not end on a Nak");
  if (copies == 0)
    finish_test(1'b0, "window missed: no copy of the Nak crossed the handshake replay");
  $display("  window hit: the handshake ended on a Nak and %0d copies followed the replay", copies);

  read_replay_counter(0, count_after);
  $display("  side 0 CNT_REPLAY %0d before the retrain, %0d after", count_before, count_after);
  if (monitor[0].replay_tx_cycles.size() - replays_before != 1)
    report_error($sformatf(
                 "%0d replays on the wire after the retrain, expected 1",
                 monitor[0].replay_tx_cycles.size() - replays_before
                 ));
  if (count_after - count_before != 1)
    report_error(
        $sformatf(
        "CNT_REPLAY rose by %0d, expected 1 (the handshake replay)", count_after - count_before));
  if (retrain_requested[0]) report_error("side A requested a Retrain");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// REPLAY_LIMIT of 1 with one replay counted, then a PHY retrain under
// saturated traffic. A count kept over the Active entry, or a counted
// handshake replay, turns the next Nak into a Retrain request.
task automatic test_retrain_unsent_flit();
  logic [31:0] value;
  int          replays_before;
  int          retrains_before;
  int          unsent;
  int          waited;
  wait_link_up(20000, "bring-up");
  apb_read(0, BKD_REG_RETRY_CTRL, value);
  value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] = 4'd1;
  apb_write(0, BKD_REG_RETRY_CTRL, value);
  expect_register(0, BKD_REG_RETRY_CTRL, 32'hF << BKD_RETRY_CTRL_REPLAY_LIMIT_LSB,
                  32'd1 << BKD_RETRY_CTRL_REPLAY_LIMIT_LSB, "RETRY_CTRL");
  start_sources(1, flits, 100);
  wait_until_sent(0, 0, flits / 8, 20000, "traffic");

  // One counted replay
  replays_before                  = tx_check[0].replays;
  g_link[0].u_channel.force_flits = 1;
  wait_replays(replays_before + 1, "Nak replay");
  wait_cycles(100);
  if (retrain_requested[0]) finish_test(1'b0, "side A requested Retrain after one replay");

  // PHY retrain in saturated traffic
  retrains_before = u_phy.retrains;
  u_phy.request_retrain();
  while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE) @(posedge clk);
  wait_cycles(4);
  unsent = -tx_check[0].new_flits;
  for (int s = 0; s < STACKS; s++) unsent += source[0][s].sent;
  $display("  RDI left Active with %0d flits taken from the FDI and not yet sent", unsent);
  if (unsent == 0) finish_test(1'b0, "window missed: no flit was waiting when the RDI left Active");
  wait_retrain(retrains_before, "PHY retrain");
  retrain_requested[0] = 1'b0;
  retrain_requested[1] = 1'b0;

  // The next Nak must replay, not escalate
  wait_cycles(50);
  replays_before                  = tx_check[0].replays;
  g_link[0].u_channel.force_flits = 1;
  wait_replays(replays_before + 1, "Nak replay after the retrain");
  waited = 0;
  while (!sources_done() && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  wait_drain(50000);
  wait_cycles(200);
  if (retrain_requested[0]) report_error("side A requested Retrain after the link returned");
  if (u_phy.retrains != retrains_before + 1)
    report_error($sformatf("%0d retrains, expected 1", u_phy.retrains - retrains_before));
  read_counter(0, BKD_REG_CNT_REPLAY, "replay", value);
  expect_register(0, BKD_REG_STATUS, BKD_STATUS_RDI_STS_W'('1) << BKD_STATUS_RDI_STS_LSB,
                  BKD_ST_ACTIVE << BKD_STATUS_RDI_STS_LSB, "STATUS");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ==========================================================================
// Ack during a timeout replay
// ==========================================================================
// Payload flits of A in transmit order. A forward jump is a payload flit
// whose number lies more than one ahead of the previous payload flit, which
// an Ack purging during a replay causes. Such a flit must be explicit.
bit       jump_watch = 1'b0;
int       jump_flits = 0;
bit [7:0] jump_prev_seq;
bit       jump_prev_explicit;
int       jumps_end = 0;
int       jumps_shorten = 0;
int       jumps_end_hit = 0;
int       jumps_shorten_hit = 0;
int       jump_new_before = 0;

always @(posedge clk) begin
  int total;
  int ahead;
  total = tx_check[0].new_flits + tx_check[0].replayed_flits;
  if (jump_watch && total != jump_flits && jump_flits != 0) begin
    ahead = seq_behind(jump_prev_seq, tx_check[0].prev_seq);
    if (ahead >= 2 && ahead < 128) begin
      if (tx_check[0].new_flits != jump_new_before) begin
        jumps_end++;
        if (jump_prev_explicit) jumps_end_hit++;
      end else begin
        jumps_shorten++;
        if (jump_prev_explicit) jumps_shorten_hit++;
      end
      $display("[%0d] side 0 jumps from %0d (%0s) to %0d (%0s), %0s", cycle, jump_prev_seq,
               jump_prev_explicit ? "explicit" : "implicit", tx_check[0].prev_seq,
               tx_check[0].prev_explicit ? "explicit" : "implicit",
               tx_check[0].new_flits != jump_new_before ? "new flit" : "replayed flit");
      if (!tx_check[0].prev_explicit)
        report_error(
            $sformatf(
            "flit %0d follows flit %0d with an implicit number", tx_check[0].prev_seq, jump_prev_seq
            ));
    end
  end
  if (total != jump_flits) begin
    jump_flits         = total;
    jump_prev_seq      = tx_check[0].prev_seq;
    jump_prev_explicit = tx_check[0].prev_explicit;
    jump_new_before    = tx_check[0].new_flits;
  end
end

// One round: every B to A flit is corrupted while A sends a spaced burst,
// so no Ack reaches A and its timer replays the burst. The corruption ends
// when the replay starts. With the A to B latency at 100 flit times, B has
// taken in only part of the burst when its first clean Ack leaves, so the
// Ack purges ahead of the replay and could shorten it. With the normal
// latency B holds the whole burst, and its Ack could end the replay. Whether
// purged flits are still replayed is left to the design, so the round
// checks that the Ack lands ahead of the replay, not that the replay skips.
int ack_rounds_hit = 0;

task automatic ack_replay_round(bit shorten);
  logic [31:0] count_before;
  logic [31:0] count_after;
  int          base_latency;
  int          replays_before;
  int          replayed_before;
  int          unacked_at_start;
  int          burst;
  int          waited;
  int          left;
  int          replayed;
  wait_unacked_zero(0, 20000, "before the round");
  wait_cycles(flit_cycles(20));
  read_replay_counter(0, count_before);

  // Burst of 80 flits, one per 4 flit times, done well ahead of the timeout
  base_latency = g_link[0].u_channel.latency;
  if (shorten) g_link[0].u_channel.latency = flit_cycles(100);
  burst                           = 80;
  replays_before                  = monitor[0].replay_tx_cycles.size();
  g_link[1].u_channel.error_every = 1;
  wait_cycles(2);
  source[0][0].gap_cycles    = flit_cycles(3);
  source[0][0].valid_percent = 100;
  source[0][0].limit         = source[0][0].sent + burst;
  source[0][0].enable        = 1'b1;

  waited                     = 0;
  while (monitor[0].replay_tx_cycles.size() == replays_before && waited < flit_cycles(
      3000
  )) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= flit_cycles(3000)) finish_test(1'b0, "no timeout replay of the burst");
  g_link[1].u_channel.error_every = 0;
  unacked_at_start                = tx_check[0].unacked;
  replayed_before                 = tx_check[0].replayed_flits - 1;

  // New flits wait behind the replay
  source[0][0].gap_cycles         = 0;
  source[0][0].limit              = source[0][0].sent + 20;

  // First purge after the replay started
  waited                          = 0;
  while (tx_check[0].unacked == unacked_at_start && waited < flit_cycles(
      1000
  )) begin
    @(posedge clk);
    waited++;
  end
  left     = tx_check[0].unacked;
  replayed = tx_check[0].replayed_flits - replayed_before;
  $display(
      "  %0s round: timeout replay at %0d of %0d flits, first Ack leaves %0d after %0d replayed",
      shorten ? "shorten" : "end", monitor[0].replay_tx_cycles[replays_before], unacked_at_start,
      left, replayed);
  if (!shorten && left == 0 && replayed < unacked_at_start) ack_rounds_hit++;
  else if (shorten && left > 0 && left < unacked_at_start - replayed) ack_rounds_hit++;
  else
    finish_test(1'b0, $sformatf(
                "window missed: the first Ack left %0d of %0d flits after %0d replayed",
                left,
                unacked_at_start,
                replayed
                ));

  wait_until_sent(0, 0, source[0][0].limit, flit_cycles(20000), "after the replay");
  wait_unacked_zero(0, flit_cycles(20000), "after the round");
  g_link[0].u_channel.latency = base_latency;
  read_replay_counter(0, count_after);
  if (count_after - count_before != 1)
    report_error($sformatf(
                 "%0s round: CNT_REPLAY rose by %0d, expected 1 (the timeout replay), replays on the wire at %p",
                 shorten ? "shorten" : "end",
                 count_after - count_before,
                 monitor[0].replay_tx_cycles[replays_before:$]
                 ));
endtask

task automatic test_ack_ends_replay();
  logic [31:0] count_before;
  logic [31:0] count_after;
  int          rounds;
  wait_link_up(20000, "bring-up");
  rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));

  // B keeps a little payload going, so that A mostly has an Ack to send
  source[1][0].valid_percent = 10;
  source[1][0].limit         = 1000000;
  source[1][0].enable        = 1'b1;
  wait_cycles(200);
  read_replay_counter(0, count_before);
  jump_watch = 1'b1;
  for (int round = 0; round < rounds; round++) begin
    ack_replay_round(1'b0);
    ack_replay_round(1'b1);
  end
  jump_watch         = 1'b0;
  source[1][0].limit = source[1][0].sent;
  wait_drain(50000);

  read_replay_counter(0, count_after);
  $display("  %0d of %0d rounds had the Ack land ahead of the replay", ack_rounds_hit, 2 * rounds);
  $display("  replays ended by an Ack %0d (%0d right after an explicit flit), shortened %0d (%0d)",
           jumps_end, jumps_end_hit, jumps_shorten, jumps_shorten_hit);
  $display("  side 0 CNT_REPLAY rose by %0d over %0d rounds", count_after - count_before,
           2 * rounds);
  if (count_after - count_before != 2 * rounds)
    report_error($sformatf(
                 "CNT_REPLAY rose by %0d, expected one timeout replay per round (%0d)",
                 count_after - count_before,
                 2 * rounds
                 ));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ==========================================================================
// Escalation and handshake spacing
// ==========================================================================
// Every A to B flit is corrupted until the RDI leaves Active, and the PHY
// serves a Retrain request only after +RETRAIN_SERVE lclk. The replays go
// on while the request waits, but the escalation must stop at the one
// Retrain, so the link recovers without LinkError.
task automatic test_retrain_late();
  int waited;
  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  g_link[0].u_channel.error_every = 1;

  waited                          = 0;
  while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  g_link[0].u_channel.error_every = 0;
  if (waited >= 100000) finish_test(1'b0, "the RDI never left Active with every flit corrupted");
  $display("  Retrain requested by A at %0d, RDI left Active at %0d, %0d replays on the wire",
           first_retrain_request[0], cycle, tx_check[0].replays);
  if (u_phy.link_errors != 0)
    finish_test(
        1'b0, $sformatf(
        "LinkError while the Retrain request waited (%0d lclk)", cycle - first_retrain_request[0]));
  if (first_retrain_request[0] < 0 || cycle - first_retrain_request[0] < retrain_serve)
    finish_test(1'b0, "window missed: the Retrain was not held back by the PHY");
  wait_link_up(20000, "recovery");
  wait_drain(200000);
  if (u_phy.retrains != 1) report_error($sformatf("%0d retrains, expected 1", u_phy.retrains));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// Handshake NOPs counted where the RDI takes them, with rdi_pl_trdy low at
// random from reset (+TRDY_START) and a PHY skew at every Active entry, so
// that the early side sends several of them. +F2 runs Format 2, whose
// stream is cut here with the reference stream model, and +PARITY_N turns
// parity on with its own retrain before the counted retrains. With
// +LONG_HS every flit from A to B is lost across one more PHY retrain, so
// B's handshake runs past its timeout and goes on while its Retrain request
// waits (+RETRAIN_SERVE), long enough to meet parity groups.
task automatic test_handshake_spacing();
  int     retrains;
  int     long_nops;
  int     long_need;
  bit     format2;
  int     hs_nops   [2];
  longint hs_gap_min[2];
  longint hs_last   [2];
  retrains = 3;
  void'($value$plusargs("RETRAINS=%d", retrains));
  format2 = $test$plusargs("F2");
  for (int x = 0; x < 2; x++) begin
    hs_nops[x]    = 0;
    hs_gap_min[x] = -1;
    hs_last[x]    = -1;
  end

  // Format 2 handshake NOPs, timed by the beat that holds their header
  if (format2) begin
    for (int x = 0; x < 2; x++) begin
      fork
        automatic int side = x;
        begin
          parity_slots slots;
          f2_tx_stream stream;
          f2_unit_t    unit;
          hdr_t        h;
          slots  = new(0);
          stream = new();
          forever begin
            @(posedge clk);
            if (rdi_pl_state_sts[side] != BKD_ST_ACTIVE || !adapter_rst_n[side] ||
                fdi_pl_format[side] != FMT_68B) begin
              slots.n = monitor[side].parity_n;
              slots.restart();
              stream.restart();
              hs_last[side] = -1;
            end else if (rdi_lp_valid[side] && rdi_pl_trdy[side]) begin
              for (int lane = 0; lane < S; lane++)
              if (!slots.next_slot()) stream.block(rdi_lp_data[side][lane*512+:512], cycle);
              stream.end_beat();
              stream.errors.delete();
              while (stream.done.size() > 0) begin
                unit = stream.done.pop_front();
                h    = hdr_decode(unit.hdr);
                if (unit.kind != F2_FLIT || h.protid != 2'b00 || !h.stack_id) continue;
                if (hs_last[side] >= 0 &&
                    (hs_gap_min[side] < 0 || unit.cycle - hs_last[side] < hs_gap_min[side]))
                  hs_gap_min[side] = unit.cycle - hs_last[side];
                hs_last[side] = unit.cycle;
                hs_nops[side]++;
              end
            end
          end
        end
      join_none
    end
    f2_start(1'b1);
  end else begin
    wait_link_up(40000, "bring-up");
  end
  if (parity_n > 0) enable_parity(parity_n);

  start_sources(3, flits, 100);
  for (int i = 0; i < retrains; i++) begin
    wait_until_sent(0, 0, (i + 1) * flits / (retrains + 2), 100000, "traffic");
    u_phy.request_retrain();
    wait_retrain(i + ((parity_n > 0) ? 1 : 0), "PHY retrain");
  end
  wait_drain(200000);

  if ($test$plusargs("LONG_HS")) begin
    int retrains_before;
    int waited;
    retrains_before                 = u_phy.retrains;
    long_nops                       = format2 ? hs_nops[1] : tap_hs_nops[1];
    g_link[0].u_channel.error_every = 1;
    u_phy.request_retrain();
    wait_retrain(retrains_before, "PHY retrain ahead of the long handshake");
    waited = 0;
    while (rdi_lp_state_req[1] != BKD_REQ_RETRAIN && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    while (rdi_pl_state_sts[1] == BKD_ST_ACTIVE && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    g_link[0].u_channel.error_every = 0;
    if (waited >= 40000)
      finish_test(1'b0, "window missed: side 1 left no handshake by its own Retrain");
    // A 256-byte NOP takes 4 data slots and a Format 2 NOP at least 2, so
    // this many NOPs reach the first parity group at 1024*N data slots
    long_need = (format2 ? 512 : 256) * ((parity_n > 0) ? parity_n : 1);
    long_nops = (format2 ? hs_nops[1] : tap_hs_nops[1]) - long_nops;
    $display("  side 1: %0d handshake NOPs in the long handshake, %0d needed", long_nops,
             long_need);
    if (long_nops < long_need)
      finish_test(1'b0, $sformatf(
                  "window missed: %0d handshake NOPs in the long handshake", long_nops));
    wait_link_up(40000, "recovery after the long handshake");
    wait_cycles(2000);
  end

  if (!format2) begin
    for (int x = 0; x < 2; x++) begin
      hs_nops[x]    = tap_hs_nops[x];
      hs_gap_min[x] = tap_hs_gap_min[x];
    end
  end
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d: %0d handshake NOPs taken by the RDI, closest two %0d lclk apart", x,
             hs_nops[x], hs_gap_min[x]);
    if (hs_gap_min[x] < 0)
      finish_test(1'b0, $sformatf("window missed: side %0d sent no two handshake NOPs in a row", x
                  ));
    if (hs_gap_min[x] < flit_cycles(4))
      report_error($sformatf(
                   "side %0d: handshake NOPs %0d lclk apart at the RDI, below 4 flit times (%0d)",
                   x,
                   hs_gap_min[x],
                   flit_cycles(
                       4
                   )
                   ));
  end
endtask
