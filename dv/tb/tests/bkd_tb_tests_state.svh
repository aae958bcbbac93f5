// ============================================================================
// bkd_tb_tests_state.svh : Retrain, L1, LinkReset and exchange tests
// ============================================================================

// ============================================================================
// Timer counts
// ============================================================================
// The 8 ms exchange and Req timeouts are counted as 10 ms nominal, inside
// their 8 to 12 ms window
localparam longint TIMER_MIN_LCLK = 8 * LCLK_KHZ;
localparam longint TIMER_EXPIRY_LCLK = 10 * LCLK_KHZ;
localparam longint TIMER_MAX_LCLK = 12 * LCLK_KHZ;

// Expiry measured from the event that started the timer; the LinkError
// request follows the expiry by up to 4 lclk
function automatic void check_timer_expiry(string what, longint measured);
  if (measured < TIMER_MIN_LCLK)
    report_error($sformatf(
                 "%s expires after %0d lclk, under 8 ms (%0d)", what, measured, TIMER_MIN_LCLK));
  if (measured > TIMER_MAX_LCLK)
    report_error($sformatf(
                 "%s expires after %0d lclk, over 12 ms (%0d)", what, measured, TIMER_MAX_LCLK));
  if (measured < TIMER_EXPIRY_LCLK || measured > TIMER_EXPIRY_LCLK + 4)
    report_error(
        $sformatf(
        "%s expires after %0d lclk, the timer counts %0d", what, measured, TIMER_EXPIRY_LCLK));
endfunction

// ============================================================================
// Stack LinkReset
// ============================================================================
// With +BOTH_SIDES the protocol layers of both sides take the stack down
// and bring it back together; otherwise only side A does
task automatic test_stack_linkreset();
  int sent_before;
  int progress_limit;
  int waited;
  bit both_sides;
  wait_link_up(20000, "bring-up");
  session_watch = 1'b1;
  if (error_every == 0) error_every = 40;
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 1, flits / 4, 50000, "traffic");

  both_sides = $test$plusargs("BOTH_SIDES");
  set_request(0, 1, BKD_REQ_LINKRESET);
  if (both_sides) state_request[1][1] = BKD_REQ_LINKRESET;
  waited = 0;
  while (session_closures[1] == 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(
        1'b0, $sformatf(
        "stack 1 LinkReset not reached (A %h B %h)", fdi_pl_state_sts[0], fdi_pl_state_sts[1]));
  if (fdi_pl_state_sts[0][4+:4] != BKD_ST_LINKRESET)
    report_error($sformatf(
                 "side A stack 1 in state %h, expected LinkReset", fdi_pl_state_sts[0][4+:4]));

  // Stack 0 keeps running while stack 1 is down. A replayed flit that is
  // lost again is sent once more only by the replay timer, because the Nak
  // for it repeats the stored number, so the window allows two timer
  // replays of a full retry buffer before stack 0 must move.
  sent_before    = source[0][0].sent;
  progress_limit = flit_cycles(2 * (BKD_REPLAY_TIMEOUT + window_full())) + 200;
  waited         = 0;
  while (source[0][0].sent < sent_before + 16 && waited < progress_limit) begin
    @(posedge clk);
    waited++;
  end
  if (source[0][0].sent < sent_before + 16)
    report_error($sformatf(
                 "stack 0 stopped during the stack 1 LinkReset, %0d flits sent in %0d lclk",
                 source[0][0].sent - sent_before,
                 waited
                 ));
  else $display("  stack 0 sent 16 flits %0d lclk into the stack 1 LinkReset", waited);
  if (waited < 400) wait_cycles(400 - waited);
  if (fdi_pl_state_sts[0][0+:4] != BKD_ST_ACTIVE || fdi_pl_state_sts[1][0+:4] != BKD_ST_ACTIVE)
    report_error("stack 0 left Active during the stack 1 LinkReset");

  set_request(0, 1, BKD_REQ_ACTIVE);
  state_request[1][1] = BKD_REQ_ACTIVE;
  wait_link_up(20000, "stack 1 restart");
  wait_drain(200000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  if (dut_board[0][1].matched == 0 || source[0][1].sent <= stale_at_close[0][1])
    report_error("stack 1 new session carried no flit");
  if (u_phy.active_entries - u_phy.retrains != 1)
    report_error($sformatf("RDI brought up %0d times", u_phy.active_entries));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic test_linkreset_stale();
  int waited;
  bit both_sides;
  wait_link_up(20000, "bring-up");
  session_watch = 1'b1;
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  // Stack 1 of B stops taking flits, its FIFO fills and its flits and the
  // stack 0 flits behind them are discarded and replayed
  @(negedge clk);
  sink[1][1].hold = 1'b1;
  wait_cycles(100);
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 32'd1 << BKD_CE_OVERFLOW,
                  "CE_STATUS with stack 1 stalled");

  both_sides = $test$plusargs("BOTH_SIDES");
  set_request(0, 0, BKD_REQ_LINKRESET);
  if (both_sides) state_request[1][0] = BKD_REQ_LINKRESET;
  waited = 0;
  while (session_closures[0] == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 2000) finish_test(1'b0, "stack 0 LinkReset not reached");
  if (stale_at_close[0][0] == 0)
    finish_test(1'b0, "no stack 0 flit of A was pending at the LinkReset");

  // Stack 0 asks for Active again, which must wait for its old flits
  wait_cycles(50);
  set_request(0, 0, BKD_REQ_ACTIVE);
  state_request[1][0] = BKD_REQ_ACTIVE;
  repeat (100) begin
    @(posedge clk);
    if (fdi_pl_state_sts[0][0+:4] == BKD_ST_ACTIVE)
      report_error("side A stack 0 Active while its old flits are unacknowledged");
  end

  @(negedge clk);
  sink[1][1].hold = 1'b0;
  wait_link_up(20000, "stack 0 restart");
  wait_drain(200000);
  if (u_phy.active_entries != 1 || u_phy.stall_count != 0)
    report_error(
        $sformatf(
        "RDI left Active (%0d entries, %0d stalls)", u_phy.active_entries, u_phy.stall_count));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic test_retrain_no_loss();
  int sent_before[2][2];
  int waited;
  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);

  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  u_phy.request_retrain();
  wait_retrain(0, "PHY retrain");
  wait_until_sent(0, 0, flits / 2, 50000, "traffic");
  software_retrain(1);
  wait_retrain(1, "software retrain");
  wait_drain(100000);
  if (!retrain_requested[1]) report_error("side B never requested the software Retrain");

  // L1 with the link idle, left with traffic waiting
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) && waited < 20000)
  begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000)
    finish_test(1'b0, $sformatf(
                "L1 not entered: RDI %h %h, stacks %h %h",
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      if (fdi_pl_state_sts[x][s*4+:4] != BKD_ST_L1)
        report_error($sformatf(
                     "side %0d stack %0d in state %h during L1", x, s, fdi_pl_state_sts[x][s*4+:4]
                     ));
      sent_before[x][s]  = source[x][s].sent;
      source[x][s].limit = source[x][s].sent + flits / 4;
    end
  end
  wait_cycles(200);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++)
      if (source[x][s].sent != sent_before[x][s])
        report_error($sformatf("side %0d stack %0d took a flit in L1", x, s));
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  wait_link_up(20000, "L1 exit");
  wait_drain(100000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic test_handshake_skew();
  logic [31:0] status;
  logic [31:0] mask;
  if ($test$plusargs("HS_CORRUPT")) g_link[0].u_channel.force_flits = 1;
  wait_link_up(40000, "bring-up");
  $display("  first beat from B at A %0d, first handshake NOP of A %0d, first flit of A %0d",
           first_rx_beat[0], monitor[0].first_hs_tx, monitor[0].first_tx);
  if (first_rx_beat[0] < 0 || monitor[0].first_hs_tx >= 0 &&
      first_rx_beat[0] >= monitor[0].first_hs_tx)
    finish_test(1'b0, "skew did not bring B's handshake NOP to A before A's handshake");
  if ($test$plusargs("HS_CORRUPT")) begin
    if (monitor[0].first_hs_tx != monitor[0].first_tx)
      finish_test(1'b0, "the first flit of A was not a handshake NOP");
    if (g_link[0].u_channel.flits_corrupted != 1)
      finish_test(1'b0, "A's handshake NOP was not corrupted");
  end

  // 128 handshake flits at one per four flit times is 512 flit times
  hold_quiet(flit_cycles(800), "after bring-up");
  mask = BKD_STATUS_RDI_STS_W'('1) << BKD_STATUS_RDI_STS_LSB |
      BKD_STATUS_LSM_W'('1) << BKD_STATUS_LSM0_LSB;
  status = BKD_ST_ACTIVE << BKD_STATUS_RDI_STS_LSB | BKD_ST_ACTIVE << BKD_STATUS_LSM0_LSB;
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_STATUS, mask, status, "STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  start_sources(3, flits, 100);
  wait_drain(50000);
endtask

// The exchange timer of A restarts on each AdvCap stall from B; B holds
// its advertisement back, and the sideband line from B holds its second
// stall so that it arrives one lclk before the timeout, or never
task automatic test_pex_stall();
  logic   [31:0] value;
  longint        last;
  longint        expiry;
  longint        target;
  bit            expire;
  int            waited;
  expire                       = $test$plusargs("EXPIRE");
  expiry                       = TIMER_EXPIRY_LCLK;
  value                        = ctrl_value(FORMAT3_ONLY);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
  apb_write(1, BKD_REG_CTRL, value);

  waited = 0;
  while (stall_arrivals[0].size() == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) finish_test(1'b0, "no AdvCap stall reached A");
  g_link[1].u_sideband.hold = 1'b1;
  last                      = stall_arrivals[0][0];

  if (!expire) begin
    // Arrival is seen one lclk after the release
    target = last + expiry - 1;
    while (cycle < target - 1) @(posedge clk);
    g_link[1].u_sideband.hold = 1'b0;
    while (stall_arrivals[0].size() < 2 && cycle < target + 10) @(posedge clk);
    g_link[1].u_sideband.hold = 1'b1;
    if (stall_arrivals[0].size() < 2 || stall_arrivals[0][1] != target)
      finish_test(1'b0, $sformatf(
                  "second stall arrived at %0d, wanted %0d",
                  stall_arrivals[0].size() < 2 ? -1 : stall_arrivals[0][1],
                  target
                  ));
    $display("  stalls reached A at lclk %0d and %0d, %0d lclk apart", last, stall_arrivals[0][1],
             stall_arrivals[0][1] - last);
    wait_cycles(100);
    if (first_linkerror[0] >= 0) finish_test(1'b0, "A requested LinkError");
    expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    expect_register(0, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PEX_DONE_BIT, 0, "STATUS");
    value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
    apb_write(1, BKD_REG_CTRL, value);
    g_link[1].u_sideband.hold = 1'b0;
    wait_link_up(20000, "bring-up after the hold-back");
    start_sources(3, flits, 100);
    wait_drain(50000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end else begin
    link_errors_allowed = 1;
    while (first_linkerror[0] < 0 && cycle < last + 2 * expiry) @(posedge clk);
    if (first_linkerror[0] < 0) finish_test(1'b0, "no LinkError after the exchange timeout");
    $display("  LinkError requested %0d lclk after the last stall (the timer counts %0d lclk)",
             first_linkerror[0] - last, expiry);
    check_timer_expiry("the exchange timer", first_linkerror[0] - last);
    expect_register(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT, 32'd1 << BKD_UE_PEX_TIMEOUT,
                    "UE_STATUS");
    expect_register(1, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT, 0, "UE_STATUS");
  end
endtask

// Exchange timeout on A, then its first-error log and interrupt, held
// until software clears the logged status bit
task automatic test_error_log();
  logic [31:0] logged;
  logic [31:0] status;
  if (!$test$plusargs("EXPIRE")) finish_test(1'b0, "error_log runs with +EXPIRE");
  test_pex_stall();

  logged                                 = '0;
  logged[BKD_LOG_VALID_BIT]              = 1'b1;
  logged[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] = BKD_LOG_ERR_W'(BKD_UE_PEX_TIMEOUT);
  for (int pass = 0; pass < 2; pass++) begin
    expect_register(0, BKD_REG_UE_LOG, '1, logged, "UE_LOG");
    expect_register(0, BKD_REG_IRQ_STATUS, 32'h3, 32'd1 << BKD_IRQ_STATUS_UE_BIT, "IRQ_STATUS");
    if (irq[0] !== 1'b1) report_error("side 0 irq low with an unmasked UE status bit");
    wait_cycles(200);
  end
  expect_register(1, BKD_REG_UE_LOG, '1, 0, "UE_LOG");
  if (irq[1] !== 1'b0) report_error("side 1 irq high with no unmasked status bit");

  // Clearing the logged bit releases the log and drops the interrupt
  apb_read(0, BKD_REG_UE_STATUS, status);
  apb_write(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT);
  wait_cycles(2);
  expect_register(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT, 0, "UE_STATUS");
  if (status == (32'd1 << BKD_UE_PEX_TIMEOUT)) begin
    expect_register(0, BKD_REG_UE_LOG, '1, 0, "UE_LOG");
    expect_register(0, BKD_REG_IRQ_STATUS, 32'h3, 0, "IRQ_STATUS");
    if (irq[0] !== 1'b0) report_error("side 0 irq high after its only status bit was cleared");
  end else begin
    report_error($sformatf("side 0 UE_STATUS %08h, only PEX_TIMEOUT expected", status));
  end
endtask

// LinkMgmt Req LinkReset or Disabled of stack 1, sent and received, per side
bit     linkreset_watch = 1'b0;
longint linkreset_sent         [2] = '{-1, -1};
longint linkreset_seen         [2] = '{-1, -1};
always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (linkreset_watch && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x] &&
        rdi_lp_sb_data[x][31:24] == BKD_SB_LM_REQ_S1 &&
        (rdi_lp_sb_data[x][23:16] == 8'(BKD_ST_LINKRESET) ||
         rdi_lp_sb_data[x][23:16] == 8'(BKD_ST_DISABLED)) && linkreset_sent[x] < 0)
      linkreset_sent[x] = cycle;
    if (linkreset_watch && rdi_pl_sb_valid[x] && rdi_pl_sb_data[x][31:24] == BKD_SB_LM_REQ_S1 &&
        (rdi_pl_sb_data[x][23:16] == 8'(BKD_ST_LINKRESET) ||
         rdi_pl_sb_data[x][23:16] == 8'(BKD_ST_DISABLED)) && linkreset_seen[x] < 0)
      linkreset_seen[x] = cycle;
  end
end

// With +DISABLED side A asks for Disabled while B asks for LinkReset, and
// Disabled must win on both sides
task automatic test_linkreset_crossing();
  int         waited;
  logic [3:0] final_state;
  logic [3:0] request_a;
  final_state = $test$plusargs("DISABLED") ? BKD_ST_DISABLED : BKD_ST_LINKRESET;
  request_a   = $test$plusargs("DISABLED") ? BKD_REQ_DISABLED : BKD_REQ_LINKRESET;
  wait_link_up(20000, "bring-up");
  session_watch = 1'b1;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 1, flits / 4, 50000, "traffic");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");

  // Both protocol layers in the same cycle
  linkreset_watch = 1'b1;
  @(negedge clk);
  state_request[0][1] = request_a;
  state_request[1][1] = BKD_REQ_LINKRESET;
  waited              = 0;
  while (!(fdi_pl_state_sts[0][4+:4] == final_state &&
           fdi_pl_state_sts[1][4+:4] == final_state) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(1'b0, $sformatf(
                "stack 1 not in state %h on both sides (A %h B %h)",
                final_state,
                fdi_pl_state_sts[0][4+:4],
                fdi_pl_state_sts[1][4+:4]
                ));

  // Let the crossing responses arrive
  wait_cycles(500);
  $display("  Req sent by A at %0d, seen by A at %0d, sent by B at %0d, seen by B at %0d",
           linkreset_sent[0], linkreset_seen[0], linkreset_sent[1], linkreset_seen[1]);
  for (int x = 0; x < 2; x++) begin
    if (linkreset_sent[x] < 0 || linkreset_seen[x] < 0 || linkreset_seen[x] <= linkreset_sent[x])
      finish_test(1'b0, $sformatf(
                  "window missed: side %0d did not send its Req before the partner's arrived", x));
  end
  $display("  window hit: the two Reqs crossed on the sideband");
  for (int x = 0; x < 2; x++) begin
    if (fdi_pl_state_sts[x][4+:4] != final_state)
      report_error(
          $sformatf(
          "side %0d stack 1 left state %h (state %h)", x, final_state, fdi_pl_state_sts[x][4+:4]));
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
    expect_register(x, BKD_REG_STATUS, BKD_STATUS_LSM_W'('1) << BKD_STATUS_LSM1_LSB,
                    final_state << BKD_STATUS_LSM1_LSB, "STATUS");
  end

  // Back to Active and drain
  @(negedge clk);
  state_request[0][1] = BKD_REQ_ACTIVE;
  state_request[1][1] = BKD_REQ_ACTIVE;
  wait_link_up(20000, "stack 1 restart");

  // A crossed response kept by either LSM must not take stack 1 down again
  repeat (500) begin
    @(posedge clk);
    if (!stacks_active(0) || !stacks_active(1))
      finish_test(
          1'b0, $sformatf(
          "stack states %h and %h after the restart", fdi_pl_state_sts[0], fdi_pl_state_sts[1]));
  end
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ==========================================================================
// LSM and RDI ordering
// ==========================================================================
// Sideband messages that reach a side while its own RDI is not Active, and
// Rsps Active among them that carry the side's next Active entry count
int early_req_active[2] = '{0, 0};
int early_rsp_active[2] = '{0, 0};
int early_rsp_next  [2] = '{0, 0};
always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (order_watch && rdi_pl_sb_valid[x] && rdi_pl_state_sts[x] != BKD_ST_ACTIVE &&
        rdi_pl_sb_data[x][23:16] == 8'(BKD_ST_ACTIVE)) begin
      if (rdi_pl_sb_data[x][31:24] == BKD_SB_LM_REQ_S0 ||
          rdi_pl_sb_data[x][31:24] == BKD_SB_LM_REQ_S1)
        early_req_active[x]++;
      if (rdi_pl_sb_data[x][31:24] == BKD_SB_LM_RSP_S0 ||
          rdi_pl_sb_data[x][31:24] == BKD_SB_LM_RSP_S1) begin
        early_rsp_active[x]++;
        if (rdi_pl_sb_data[x][15:0] == 16'((lm_entries[x] + 1) % 256)) early_rsp_next[x]++;
        $display("[%0d] side %0d takes %08h with its RDI %h after %0d Active entries", cycle, x,
                 rdi_pl_sb_data[x], rdi_pl_state_sts[x], lm_entries[x]);
      end
    end
  end
end

// Stack 1 waits in LinkReset on both sides, and both protocol layers then
// ask for it. The line from A to B takes 2 lclk and the line back 100, and
// the PHY starts a Retrain once B has sent LM Rsp Active for A's Req. That
// Rsp reaches A in Retrain, and B, which the PHY returns to Active 300 lclk
// before A (+SKEW=-300), sends its Req of the next period into A's Retrain
// as well. A must drop the Rsp without an error and keep the Req. B's Rsp of
// the next period cannot reach A before A's RDI is Active, because it
// answers A's Req of that period, so the test checks that none does. No LSM
// may be Active unless its registered RDI status is Active, and each must
// enter Active after a whole exchange in the new period.
task automatic test_active_ordering();
  int waited;
  wait_link_up(40000, "bring-up");
  session_watch = 1'b1;
  order_watch   = 1'b1;
  repair_watch  = 1'b1;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 1, flits / 8, 50000, "traffic");

  set_request(0, 1, BKD_REQ_LINKRESET);
  state_request[1][1] = BKD_REQ_LINKRESET;
  waited              = 0;
  while (!(fdi_pl_state_sts[0][4+:4] == BKD_ST_LINKRESET &&
           fdi_pl_state_sts[1][4+:4] == BKD_ST_LINKRESET) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "stack 1 not in LinkReset on both sides");
  wait_cycles(100);
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);

  // Stack 1 asked for, then the Retrain right behind B's Rsp
  g_link[0].u_sideband.latency = 2;
  g_link[1].u_sideband.latency = 100;
  set_request(0, 1, BKD_REQ_ACTIVE);
  state_request[1][1] = BKD_REQ_ACTIVE;
  waited              = 0;
  while (!(rdi_lp_sb_valid[1] && rdi_pl_sb_ready[1] &&
           rdi_lp_sb_data[1][31:16] == {BKD_SB_LM_RSP_S1, 8'(BKD_ST_ACTIVE)}) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "B sent no LM Rsp Active for stack 1");
  u_phy.request_retrain();

  wait_link_up(40000, "stack 1 restart");
  wait_drain(200000);
  $display("  LM Req Active seen by A outside Active %0d, LM Rsp Active %0d", early_req_active[0],
           early_rsp_active[0]);
  if (early_rsp_next[0] > 0 || early_rsp_next[1] > 0)
    report_error($sformatf(
                 "%0d and %0d LM Rsp Active of the next Active period reached A and B before their RDIs",
                 early_rsp_next[0],
                 early_rsp_next[1]
                 ));
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS SB_UNEXP");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  if (early_rsp_active[0] == 0 || early_req_active[0] == 0)
    finish_test(1'b0, "window missed: B's Rsp and Req did not both reach A in Retrain");
  $display("  window hit: B's Rsp of the period left and Req of the next reached A in Retrain");
endtask

// Parity on both sides, then a software retrain while the sideband from B
// to A holds every message for +HOLD lclk. Neither side may ask for Retrain
// exit before the answer to its ParityFeature Req has arrived.
// The request level lags the RDI by a few lclk on Retrain entry, so Active
// counts as a Retrain exit request only from the third lclk in Retrain.
longint parity_answer_at  [2] = '{-1, -1};
longint exit_request_at   [2] = '{-1, -1};
int     retrain_lclk      [2] = '{0, 0};
bit     exit_watch = 1'b0;
always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    retrain_lclk[x] = (rdi_pl_state_sts[x] == BKD_ST_RETRAIN) ? retrain_lclk[x] + 1 : 0;
    if (exit_watch && rdi_pl_sb_valid[x] && rdi_pl_sb_data[x][31:24] == BKD_SB_PARITY &&
        (rdi_pl_sb_data[x][23:16] == BKD_SB_SUB_PAR_ACK ||
         rdi_pl_sb_data[x][23:16] == BKD_SB_SUB_PAR_NAK) && parity_answer_at[x] < 0)
      parity_answer_at[x] = cycle;
    if (exit_watch && retrain_lclk[x] > 2 && rdi_lp_state_req[x] == BKD_REQ_ACTIVE &&
        exit_request_at[x] < 0)
      exit_request_at[x] = cycle;
  end
end

task automatic test_exit_ordering();
  logic [31:0] value;
  logic [31:0] status_mask;
  int          hold;
  int          retrains_before;
  hold = 3000;
  void'($value$plusargs("HOLD=%d", hold));
  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_CTRL, value);
    value[BKD_CTRL_PAR_EN_BIT]                  = 1'b1;
    value[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = 3'd1;
    apb_write(x, BKD_REG_CTRL, value);
    monitor[x].parity_n = 1;
  end
  g_link[0].u_channel.parity_n = 1;
  g_link[1].u_channel.parity_n = 1;

  // Sideband from B held across the Retrain entry
  retrains_before              = u_phy.retrains;
  exit_watch                   = 1'b1;
  g_link[1].u_sideband.hold    = 1'b1;
  software_retrain(0);
  while (rdi_pl_state_sts[0] != BKD_ST_RETRAIN) @(posedge clk);
  wait_cycles(hold);
  if (exit_request_at[0] >= 0 || exit_request_at[1] >= 0)
    report_error($sformatf(
                 "Retrain exit requested at %0d and %0d with the parity answers held back",
                 exit_request_at[0],
                 exit_request_at[1]
                 ));
  g_link[1].u_sideband.hold = 1'b0;
  wait_retrain(retrains_before, "retrain with parity answers held");
  $display("  parity answer reached A at %0d and B at %0d, Retrain exit asked at %0d and %0d",
           parity_answer_at[0], parity_answer_at[1], exit_request_at[0], exit_request_at[1]);
  for (int x = 0; x < 2; x++) begin
    if (parity_answer_at[x] < 0) report_error($sformatf("side %0d got no parity answer", x));
    else if (exit_request_at[x] <= parity_answer_at[x])
      report_error($sformatf(
                   "side %0d asked for Retrain exit at %0d, its parity answer came at %0d",
                   x,
                   exit_request_at[x],
                   parity_answer_at[x]
                   ));
  end
  status_mask = (32'd1 << BKD_STATUS_PAR_TX_BIT) | (32'd1 << BKD_STATUS_PAR_RX_BIT);
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_STATUS, status_mask, status_mask, "STATUS");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    check_parity_counters(x, 0, 0);
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// The protocol layers of B take every stack to LinkReset, and the protocol
// layer of A raises LinkError in the cycle the last LSM of B enters it.
// LinkError wins, so both RDIs and every LSM end in LinkError.
task automatic test_linkerror_priority();
  int waited;
  bit all_linkreset;
  link_errors_allowed = 1;
  wait_link_up(20000, "bring-up");
  order_watch = 1'b1;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  @(negedge clk);
  for (int s = 0; s < STACKS; s++) state_request[1][s] = BKD_REQ_LINKRESET;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    all_linkreset = 1'b1;
    for (int s = 0; s < STACKS; s++)
    if (fdi_pl_state_sts[1][s*4+:4] != BKD_ST_LINKRESET) all_linkreset = 1'b0;
  end while (!all_linkreset && waited < 5000);
  if (waited >= 5000) finish_test(1'b0, "B's stacks did not reach LinkReset");
  linkerror_request[0][0] = 1'b1;
  $display("  A raised LinkError at %0d, with B's stacks %h and RDIs %h and %h", cycle,
           fdi_pl_state_sts[1], rdi_pl_state_sts[0], rdi_pl_state_sts[1]);

  // LinkError held by the protocol layer of A
  wait_cycles(50);
  repeat (200) begin
    @(posedge clk);
    for (int x = 0; x < 2; x++) begin
      if (rdi_pl_state_sts[x] != BKD_ST_LINKERROR)
        finish_test(1'b0, $sformatf(
                    "side %0d RDI in state %h, not LinkError", x, rdi_pl_state_sts[x]));
      for (int s = 0; s < STACKS; s++)
      if (fdi_pl_state_sts[x][s*4+:4] != BKD_ST_LINKERROR)
        finish_test(
            1'b0, $sformatf(
            "side %0d stack %0d in state %h, not LinkError", x, s, fdi_pl_state_sts[x][s*4+:4]));
    end
  end
  $display("  both RDIs and every LSM in LinkError");

  // Release and restart from Reset
  @(negedge clk);
  linkerror_request[0][0] = 1'b0;
  for (int s = 0; s < STACKS; s++) state_request[1][s] = BKD_REQ_ACTIVE;
  wait_link_up(40000, "restart after LinkError");
  wait_drain(200000);
  if (u_phy.link_errors != 1)
    report_error($sformatf("%0d LinkError entries, expected 1", u_phy.link_errors));
endtask

// ==========================================================================
// Unexpected sideband messages
// ==========================================================================
// LM Rsp words with no local Req outstanding are put on A's sideband input.
// Each must be dropped, set CE SB_UNEXP and its log, and raise the
// interrupt only while the bit is unmasked. An LM Rsp Active counts as
// unexpected only when it carries A's present Active entry count.
task automatic expect_unexpected(logic [31:0] word, bit unmasked);
  logic [31:0] logged;
  logic [ 3:0] states_before;
  int          sent_before;
  states_before = fdi_pl_state_sts[0][3:0];
  sent_before   = 0;
  for (int s = 0; s < STACKS; s++) sent_before += source[0][s].sent;
  inject_sideband(0, word);
  wait_cycles(4);
  logged                                 = '0;
  logged[BKD_LOG_VALID_BIT]              = 1'b1;
  logged[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] = BKD_LOG_ERR_W'(BKD_CE_SB_UNEXP);
  expect_register(0, BKD_REG_CE_STATUS, '1, 32'd1 << BKD_CE_SB_UNEXP, "CE_STATUS");
  expect_register(0, BKD_REG_CE_LOG, '1, logged, "CE_LOG");
  expect_register(0, BKD_REG_IRQ_STATUS, 32'h3, unmasked ? 32'd1 << BKD_IRQ_STATUS_CE_BIT : 0,
                  "IRQ_STATUS");
  if (irq[0] !== unmasked)
    report_error($sformatf("irq %b with SB_UNEXP set and %0smasked", irq[0], unmasked ? "un" : ""));
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
  if (!stacks_active(0) || !stacks_active(1))
    report_error($sformatf(
                 "stack states %h and %h after an unexpected message",
                 fdi_pl_state_sts[0],
                 fdi_pl_state_sts[1]
                 ));

  // Clear, then the log is released and the interrupt falls
  apb_write(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP);
  wait_cycles(2);
  expect_register(0, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
  expect_register(0, BKD_REG_CE_LOG, '1, 0, "CE_LOG");
  if (irq[0] !== 1'b0) report_error("irq high after SB_UNEXP was cleared");
endtask

// A word that must be dropped without an error or a state change
task automatic expect_dropped(logic [31:0] word, string what);
  logic [3:0] states_before[2];
  for (int x = 0; x < 2; x++) states_before[x] = fdi_pl_state_sts[x][3:0];
  inject_sideband(0, word);
  wait_cycles(4);
  expect_register(0, BKD_REG_CE_STATUS, '1, 0, {"CE_STATUS after ", what});
  expect_register(0, BKD_REG_CE_LOG, '1, 0, {"CE_LOG after ", what});
  if (irq[0] !== 1'b0) report_error({"irq high after ", what});
  for (int x = 0; x < 2; x++)
    if (fdi_pl_state_sts[x][3:0] != states_before[x])
      report_error($sformatf(
                   "side %0d stack 0 moved from %h to %h after %s",
                   x,
                   states_before[x],
                   fdi_pl_state_sts[x][3:0],
                   what
                   ));
endtask

// A sideband message from A in answer to an injected one
int lm_sent_by_a = 0;
bit lm_watch = 1'b0;
always @(posedge clk) begin
  if (lm_watch && rdi_lp_sb_valid[0] && rdi_pl_sb_ready[0] &&
      rdi_lp_sb_data[0][31:24] >= BKD_SB_LM_REQ_S0 && rdi_lp_sb_data[0][31:24] <= BKD_SB_LM_RSP_S1)
    lm_sent_by_a++;
end

task automatic test_sb_unexpected();
  logic [31:0] word;
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");

  // Rsp Active of stack 0 from the period before, dropped without an error
  lm_watch = 1'b1;
  word     = {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'((lm_entries[0] + 255) % 256)};
  expect_dropped(word, "earlier Rsp Active in Active");

  // Rsp Active of stack 0 and the present period, masked
  word = {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)};
  expect_unexpected(word, 1'b0);

  // Rsp L1 of the last stack, with SB_UNEXP unmasked
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET & ~(32'd1 << BKD_CE_SB_UNEXP));
  word = {(STACKS == 2) ? BKD_SB_LM_RSP_S1 : BKD_SB_LM_RSP_S0, 8'(BKD_ST_L1), 16'h0000};
  expect_unexpected(word, 1'b1);
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET);
  wait_cycles(200);
  lm_watch = 1'b0;
  if (lm_sent_by_a != 0)
    report_error($sformatf("A sent %0d LinkMgmt messages after the unexpected ones", lm_sent_by_a));
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// Two LM Rsps meet stack 0 of A in Retrain. A Rsp Active there answers a
// Req that the Retrain abandoned and is dropped without an error, also with
// the count of the period just left. A Rsp LinkReset answers no Req of an
// LSM in Retrain and is unexpected. The PHY's training delay is raised so
// that both arrive before the RDI returns to Active.
task automatic test_sb_unexpected_retrain();
  logic [31:0] word;
  int          waited;
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  expect_register(0, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");

  // Catch stack 0 of A in Retrain
  u_phy.retrain_cycles = 400;
  software_retrain(0);
  waited = 0;
  while (fdi_pl_state_sts[0][3:0] != BKD_ST_RETRAIN && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "stack 0 of A never entered Retrain");

  // Rsp Active of the period just left
  word = {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)};
  inject_sideband(0, word);
  wait_cycles(4);
  expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0,
                  "CE_STATUS SB_UNEXP after Rsp Active in Retrain");

  // Rsp LinkReset with no LinkReset Req out
  word = {BKD_SB_LM_RSP_S0, 8'(BKD_ST_LINKRESET), 16'h0000};
  inject_sideband(0, word);
  wait_cycles(4);
  expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 32'd1 << BKD_CE_SB_UNEXP,
                  "CE_STATUS SB_UNEXP after Rsp LinkReset in Retrain");
  if (rdi_pl_state_sts[0] != BKD_ST_RETRAIN || fdi_pl_state_sts[0][3:0] != BKD_ST_RETRAIN)
    finish_test(1'b0, $sformatf(
                "window missed: A left Retrain before the checks (RDI %h, stack 0 %h)",
                rdi_pl_state_sts[0],
                fdi_pl_state_sts[0][3:0]
                ));

  // The link comes back and the streams finish exactly
  wait_link_up(50000, "Active after the Retrain");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask
