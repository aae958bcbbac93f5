// ============================================================================
// bkd_tb_tests_base.svh : Bring-up, traffic, latency and backpressure tests
// ============================================================================

task automatic test_bringup();
  wait_link_up(20000, "bring-up");
  for (int x = 0; x < 2; x++) begin
    check_status(x, FMT_STD_END);
    check_capabilities(x);
  end
  start_sources(3, 16, 100);
  wait_drain(20000);
endtask

// Sources wait for their own stack's Active and start at once, so the side
// that enters Active first sends while the other may still be finishing
// its sideband handshake. With +PARITY_N the parity set-up retrain runs in
// the middle of the traffic, over the same skewed sideband.
task automatic test_bringup_skew();
  logic [31:0] value;
  start_sources(3, flits, 100);
  wait_link_up(40000, "bring-up");
  if (parity_n > 0) begin
    wait_until_sent(0, 0, flits / 2, 100000, "traffic");
    enable_parity(parity_n);
  end
  wait_drain(100000);

  // No channel errors are injected, so every CRC error is a framing fault
  for (int x = 0; x < 2; x++) begin
    read_counter(x, BKD_REG_CNT_CRC, "CRC error", value);
    if (value != 0) report_error($sformatf("side %0d counted %0d CRC errors", x, value));
    read_counter(x, BKD_REG_CNT_PARITY, "parity error", value);
    if (value != 0) report_error($sformatf("side %0d counted %0d parity errors", x, value));
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  $display("  PHY retrains %0d, Retrain requested by A %0d and B %0d", u_phy.retrains,
           retrain_requested[0], retrain_requested[1]);
endtask

task automatic test_saturated();
  real share[2];
  wait_link_up(20000, "bring-up");
  if (fdi_pl_format[0] != expect_format[2:0])
    finish_test(1'b0, $sformatf("format %0d resolved, expected %0d", fdi_pl_format[0], expect_format
                ));
  if (parity_n > 0) enable_parity(parity_n);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  start_sources(3, flits, 100);
  while (!(source[0][0].sent >= flits / 8)) @(posedge clk);
  monitor[0].measure = 1'b1;
  monitor[1].measure = 1'b1;
  while (!(source[0][0].sent >= flits * 7 / 8)) @(posedge clk);
  monitor[0].measure = 1'b0;
  monitor[1].measure = 1'b0;

  // Shares are printed before the drain so that a later failure keeps them
  for (int x = 0; x < 2; x++) begin
    share[x] = 100.0 * monitor[x].payload_blocks /
        (S * (monitor[x].measure_cycles > 0 ? monitor[x].measure_cycles : 1));
    $display("  side %0d payload share of RDI beats %0.2f%% over %0d lclk", x, share[x],
             monitor[x].measure_cycles);
  end
  wait_drain(50000);
  for (int x = 0; x < 2; x++) begin
    if (share[x] < efficiency_min)
      finish_test(1'b0, $sformatf(
                  "side %0d payload share %0.2f%% below %0.1f%%", x, share[x], efficiency_min));
  end
endtask

task automatic test_random_bp();
  wait_link_up(20000, "bring-up");
  set_sinks(60);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      if (x == 0) sink[0][s].stall_every = 400;
      else sink[1][s].stall_every = 700;
      if (x == 0) sink[0][s].stall_length = 40;
      else sink[1][s].stall_length = 60;
    end
  end
  start_sources(3, flits, 70);
  wait_drain(400000);
endtask

task automatic test_crc_errors();
  logic [31:0] value;
  wait_link_up(20000, "bring-up");
  if (error_every == 0) error_every = 20;

  // Directed single-bit flips in early beats of both directions, in bytes
  // that the CRCs cover
  g_link[0].u_channel.corrupt_beat(g_link[0].u_channel.beats_sent + 3, 20);
  g_link[1].u_channel.corrupt_beat(g_link[1].u_channel.beats_sent + 5, S * 256 + 3);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  for (int x = 0; x < 2; x++) begin
    if ((x == 0 ? g_link[0].u_channel.flits_corrupted : g_link[1].u_channel.flits_corrupted) == 0)
      finish_test(1'b0, $sformatf("channel %0d corrupted no flit", x));
    if (tx_check[x].replays == 0) finish_test(1'b0, $sformatf("side %0d never replayed", x));
    if (tx_check[1-x].nak_headers == 0)
      finish_test(1'b0, $sformatf("side %0d never sent a Nak", 1 - x));
    read_counter(x, BKD_REG_CNT_REPLAY, "replay", value);
    if (value == 0) report_error($sformatf("side %0d replay counter is 0", x));
    read_counter(x, BKD_REG_CNT_NAK_RX, "Nak received", value);
    if (value == 0) report_error($sformatf("side %0d Nak-received counter is 0", x));
    read_counter(x, BKD_REG_CNT_NAK_TX, "Nak sent", value);
    if (value == 0) report_error($sformatf("side %0d Nak-sent counter is 0", x));
    read_counter(x, BKD_REG_CNT_CRC, "CRC error", value);
    if (value == 0) report_error($sformatf("side %0d CRC error counter is 0", x));
  end
endtask

int unsigned reset_mid_stream = bkd_seed("test_reset_mid");

task automatic test_reset_mid();
  logic [31:0] value;
  logic [31:0] expect_ctrl;
  int          sent_before;
  link_errors_allowed = 4;
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 90);
  while (!(source[0][0].sent >= flits / 4)) @(posedge clk);
  wait_cycles(bkd_range(reset_mid_stream, 7, 0));

  // Reset of side A in mid-traffic. Stack 0 of side A offers a flit through
  // the reset and after it, which must not be taken before the stack is
  // Active again.
  @(negedge clk);
  adapter_rst_n[0]   = 1'b0;
  source[0][0].offer = 1'b1;
  mark_all_lossy();
  sent_before = source[0][0].sent;
  repeat (16) @(negedge clk);
  adapter_rst_n[0] = 1'b1;

  // First cycle after release: APB write, then a readback
  expect_ctrl      = ctrl_value(FORMAT3_ONLY);
  apb_write(0, BKD_REG_CTRL, expect_ctrl);
  apb_read(0, BKD_REG_CTRL, value);
  if ((value & BKD_CTRL_RW_MASK) != (expect_ctrl & BKD_CTRL_RW_MASK))
    report_error(
        $sformatf(
        "CTRL reads %08h after the write at reset release, expected %08h", value, expect_ctrl));

  while (fdi_pl_state_sts[0][3:0] != BKD_ST_ACTIVE) begin
    if (fdi_pl_ready[0][0] && !finished)
      report_error("side A stack 0 takes an FDI transfer before it is Active after reset");
    @(posedge clk);
  end
  source[0][0].offer = 1'b0;
  if (source[0][0].sent != sent_before)
    report_error("side A FDI accepted a flit before the link came back");

  wait_link_up(100000, "restart after reset");
  check_status(0, FMT_STD_END);
  check_status(1, FMT_STD_END);
  wait_drain(400000);
  if (u_phy.link_errors == 0) finish_test(1'b0, "reset of side A did not restart the link");
endtask

// The 512-byte build has bounds of its own, 5 and 8 lclk
task automatic test_latency();
  int limit_tx;
  int limit_rx;
  limit_tx = (RDI_BYTES == 512) ? 5 : 4;
  limit_rx = (RDI_BYTES == 512) ? 8 : 6;
  wait_link_up(20000, "bring-up");
  if (fdi_pl_format[0] != FMT_LAT_FULL[2:0] || fdi_pl_format[1] != FMT_LAT_FULL[2:0])
    finish_test(1'b0, $sformatf(
                "format %0d resolved, latency is specified in Format 6", fdi_pl_format[0]));
  wait_cycles(200);
  fdi_to_rdi_max            = 0;
  rdi_to_fdi_max            = 0;
  latency_samples           = 0;
  source[0][0].gap_cycles   = 80;
  source[0][0].limit        = 20;
  source[0][0].pair_percent = 50;
  source[0][0].enable       = 1'b1;
  wait_drain(20000);
  $display("  FDI to RDI %0d lclk, RDI to FDI %0d lclk, %0d samples", fdi_to_rdi_max,
           rdi_to_fdi_max, latency_samples);
  if (latency_samples < 20)
    finish_test(1'b0, $sformatf("only %0d latency samples", latency_samples));
  if (fdi_to_rdi_max > limit_tx)
    finish_test(1'b0, $sformatf("FDI to RDI %0d lclk, limit %0d", fdi_to_rdi_max, limit_tx));
  if (rdi_to_fdi_max > limit_rx)
    finish_test(1'b0, $sformatf("RDI to FDI %0d lclk, limit %0d", rdi_to_fdi_max, limit_rx));
endtask

task automatic test_idle_reverse();
  real share;
  wait_link_up(20000, "bring-up");
  start_sources(1, flits, 100);
  while (!(source[0][0].sent >= flits / 8)) @(posedge clk);
  monitor[0].measure = 1'b1;
  while (!(source[0][0].sent >= flits * 7 / 8)) @(posedge clk);
  monitor[0].measure = 1'b0;
  wait_drain(50000);
  share = 100.0 * monitor[0].payload_blocks /
      (S * (monitor[0].measure_cycles > 0 ? monitor[0].measure_cycles : 1));
  $display("  side 0 payload share %0.2f%% over %0d lclk, at most %0d of %0d unacknowledged",
           share, monitor[0].measure_cycles, tx_check[0].max_unacked, window_full());
  if (share < efficiency_min)
    finish_test(1'b0, $sformatf("side 0 payload share %0.2f%% below %0.1f%%", share, efficiency_min
                ));
  if (tx_check[0].max_unacked >= window_full())
    finish_test(1'b0, $sformatf(
                "retry buffer of side 0 filled (%0d unacknowledged)", tx_check[0].max_unacked));
  if (tx_check[1].new_flits != 0)
    finish_test(1'b0, $sformatf("side 1 sent %0d payload flits", tx_check[1].new_flits));
  if (tx_check[1].nop_flits - tx_check[1].hs_nops == 0) finish_test(1'b0, "side 1 sent no Ack NOP");
  if (tx_check[0].replays != 0)
    finish_test(1'b0, $sformatf("side 0 replayed %0d times", tx_check[0].replays));
  expect_register(0, BKD_REG_CNT_REPLAY, '1, 0, "replay counter");
endtask

task automatic test_rx_backpressure();
  int          bound;
  logic [31:0] value;
  wait_link_up(20000, "bring-up");
  bound = flit_cycles_within(5);
  void'($value$plusargs("STALL_LCLK=%d", bound));
  expect_register(0, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                  32'(throttle_expect[0]) << BKD_STATUS_THROTTLE_LSB, "STATUS");

  // Within the bound, one stack at the advertised rate
  source[0][0].limit         = flits;
  source[0][0].valid_percent = 100;
  source[0][0].enable        = 1'b1;
  wait_cycles(20);
  ready_low_max[1][0] = 0;
  for (int round = 0; round < 3; round++) begin
    wait_cycles(80);
    @(negedge clk);
    sink[1][0].hold = 1'b1;
    wait_cycles(bound);
    @(negedge clk);
    sink[1][0].hold     = 1'b0;
    source[0][0].enable = 1'b0;
    wait_cycles(60);
    source[0][0].enable = 1'b1;
  end
  wait_until_sent(0, 0, flits / 2, 50000, "traffic");
  wait_cycles(100);
  $display("  sink of B stack 0 held ready low for at most %0d lclk", ready_low_max[1][0]);
  if (ready_low_max[1][0] != bound)
    finish_test(1'b0, $sformatf("sink stalled %0d lclk, wanted %0d", ready_low_max[1][0], bound));
  if (tx_check[0].replays != 0)
    report_error($sformatf("%0d replays after stalls of %0d lclk", tx_check[0].replays, bound));
  expect_register(0, BKD_REG_CNT_REPLAY, '1, 0, "replay counter after stalls within the bound");
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 0, "CE_STATUS");

  // Far past the bound
  @(negedge clk);
  sink[1][0].hold = 1'b1;
  wait_cycles(50 * bound);
  @(negedge clk);
  sink[1][0].hold = 1'b0;
  wait_drain(100000);
  apb_read(0, BKD_REG_CNT_REPLAY, value);
  $display("  side 0 replay counter %0d after a stall of %0d lclk", value, 50 * bound);
  if (value == 0) report_error("no replay after a stall far past the bound");
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 32'd1 << BKD_CE_OVERFLOW,
                  "CE_STATUS");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ==========================================================================
// Goodput
// ==========================================================================
// Both directions saturated. The payload share is measured first without
// errors over +FREE_FLITS flits per stack, then with one flit in +ERR_N
// corrupted over +FLITS more, each over the middle three quarters of its
// phase. The ratio of the two shares is the goodput against error-free.
task automatic measure_share(int from, int to, output real share[2]);
  for (int x = 0; x < 2; x++) begin
    monitor[x].payload_blocks = 0;
    monitor[x].measure_cycles = 0;
  end
  while (source[0][0].sent < from) @(posedge clk);
  monitor[0].measure = 1'b1;
  monitor[1].measure = 1'b1;
  while (source[0][0].sent < to) @(posedge clk);
  monitor[0].measure = 1'b0;
  monitor[1].measure = 1'b0;
  for (int x = 0; x < 2; x++)
    share[x] = 100.0 * monitor[x].payload_blocks /
        (S * (monitor[x].measure_cycles > 0 ? monitor[x].measure_cycles : 1));
endtask

task automatic test_goodput();
  real share_free     [2];
  real share_errors   [2];
  real ratio          [2];
  real goodput_min;
  real gbn_goodput;
  int  gbn_round_trip;
  int  gbn_flight;
  int  free_flits;
  int  corrupt_min;
  int  corrupted      [2];
  free_flits     = 4000;
  goodput_min    = 85.0;
  corrupt_min    = 30;
  gbn_round_trip = 0;
  void'($value$plusargs("FREE_FLITS=%d", free_flits));
  void'($value$plusargs("MIN_CORRUPT=%d", corrupt_min));
  if (error_every == 0) error_every = 1000;

  // With +GBN_RTT the go-back-N calculation takes the smallest of twice the
  // round trip in lclk, RETRY_DEPTH and 254 as the flits in flight, each of
  // which a corrupted flit sends again, and the floor is 95% of its goodput
  // unless +GOODPUT_MIN is given
  if ($value$plusargs("GBN_RTT=%d", gbn_round_trip)) begin
    gbn_flight = 2 * gbn_round_trip;
    if (RETRY_DEPTH < gbn_flight) gbn_flight = RETRY_DEPTH;
    if (MAX_UNACKED < gbn_flight) gbn_flight = MAX_UNACKED;
    gbn_goodput = 100.0 / (1.0 + real'(gbn_flight) / error_every);
    goodput_min = 0.95 * gbn_goodput;
    $display(
        "  go-back-N: %0d flits in flight at a %0d-lclk round trip, one flit in %0d lost, goodput %0.2f%%",
        gbn_flight, gbn_round_trip, error_every, gbn_goodput);
  end
  void'($value$plusargs("GOODPUT_MIN=%f", goodput_min));
  wait_link_up(20000, "bring-up");
  start_sources(3, free_flits + flits, 100);

  // Error-free phase
  measure_share(free_flits / 8, free_flits * 7 / 8, share_free);
  while (source[0][0].sent < free_flits) @(posedge clk);

  // Phase with corrupted flits
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  corrupted[0]                    = g_link[0].u_channel.flits_corrupted;
  corrupted[1]                    = g_link[1].u_channel.flits_corrupted;
  measure_share(free_flits + flits / 8, free_flits + flits * 7 / 8, share_errors);
  corrupted[0]                    = g_link[0].u_channel.flits_corrupted - corrupted[0];
  corrupted[1]                    = g_link[1].u_channel.flits_corrupted - corrupted[1];
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;

  for (int x = 0; x < 2; x++) begin
    ratio[x] = 100.0 * share_errors[x] / (share_free[x] > 0.0 ? share_free[x] : 1.0);
    $display(
        "  side %0d: share %0.2f%% error-free, %0.2f%% with errors, goodput %0.2f%%, %0d flits corrupted, Ack round trip mean %0d lclk",
        x, share_free[x], share_errors[x], ratio[x], corrupted[x],
        tx_check[x].round_trips > 0 ? tx_check[x].round_trip_sum / tx_check[x].round_trips : 0);
  end
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    if (corrupted[x] < corrupt_min)
      report_error($sformatf(
                   "side %0d: only %0d flits corrupted in the measurement, %0d needed",
                   x,
                   corrupted[x],
                   corrupt_min
                   ));
    if (ratio[x] < goodput_min)
      report_error($sformatf("side %0d goodput %0.2f%% below %0.1f%%", x, ratio[x], goodput_min));
  end
endtask
