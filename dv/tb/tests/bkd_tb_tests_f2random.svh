// ============================================================================
// bkd_tb_tests_f2random.svh : Format 2 random runs and partner model modes
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Draws
// ============================================================================
bit f2random_retry;

// With retry off nothing recovers the beats still on the channel when the
// RDI leaves Active, so every flit pending then may be lost
task automatic f2random_loss_watch();
  logic [3:0] last[2];
  last = '{BKD_ST_RESET, BKD_ST_RESET};
  forever begin
    @(posedge clk);
    for (int x = 0; x < 2; x++) begin
      if (last[x] == BKD_ST_ACTIVE && rdi_pl_state_sts[x] != BKD_ST_ACTIVE) begin
        mark_all_lossy();
      end
      last[x] = rdi_pl_state_sts[x];
    end
  end
endtask

function automatic logic [31:0] f2random_ctrl(int x);
  logic [31:0] value;
  value = format_ctrl(FORMAT2_ONLY, f2random_retry, 1'b1);
  value[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W] = 2'(half_mask[x]);
  return value;
endfunction

// Written while the PHY still trains, as in stress_configure
task automatic f2random_configure();
  int         lanes;
  logic [1:0] enabled;
  f2random_retry = 1'(pin_or_draw("RETRY", ($urandom_range(99, 0) < 70) ? 1 : 0));
  if (STACKS == 2) begin
    half_mask[0] = pin_or_draw("HALF_A", ($urandom_range(99, 0) < 25) ? $urandom_range(3, 1) : 0);
    half_mask[1] = pin_or_draw("HALF_B", ($urandom_range(99, 0) < 25) ? $urandom_range(3, 1) : 0);
  end
  lanes = pin_or_draw("LANES", $urandom_range(2, 0));
  fork
    apb_write(0, BKD_REG_CTRL, f2random_ctrl(0));
    apb_write(1, BKD_REG_CTRL, f2random_ctrl(1));
  join
  if (PARTNER == 1 && pin_or_draw("HOLDBACK", $urandom_range(99, 0) < 30)) begin
    int side;
    int lclk;
    side = $urandom_range(1, 0);
    lclk = $urandom_range(2000, 50);
    fork
      random_holdback(side, lclk);
    join_none
  end
  for (int x = 0; x < 2; x++)
    throttle_expect[x] = 2'(half_mask[1-x]) & ((STACKS == 2) ? 2'b11 : 2'b01);
  throttle_watch = (throttle_expect[0] != 0 || throttle_expect[1] != 0);
  fork
    f2_wire_watch(0);
    f2_wire_watch(1);
  join_none

  format_models(FMT_68B, f2random_retry);
  wait_format(FMT_68B, STACKS, 40000, "Format 2 bring-up");
  if (!lanes_wired())
    finish_test(1'b0, "fdi_pl_lanes and fdi_pl_protid are not connected to the FDI sinks");
  enabled = (STACKS == 2) ? 2'b11 : 2'b01;
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) source[x][s].lane_mix = lanes;
    expect_format_status(x, FMT_68B, f2random_retry, enabled);
    expect_register(x, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                    32'(throttle_expect[x]) << BKD_STATUS_THROTTLE_LSB, "STATUS");
  end
  if (!f2random_retry) begin
    fork
      f2random_loss_watch();
    join_none
  end
endtask

// A sink stall with retry off lasts at most four flit times, below the
// lossless bound, because an overflow is then uncorrectable
task automatic f2random_event(random_event_e kind);
  int stack;
  int lclk;
  if (kind != EV_STALL || f2random_retry) begin
    random_event(kind);
    return;
  end
  stack = $urandom_range(STACKS - 1, 0);
  lclk  = $urandom_range(4, 1) * flit_lclk();
  $display("[%0d] event %s, %0d lclk", cycle, kind.name(), lclk);
  @(negedge clk);
  sink[1][stack].hold = 1'b1;
  wait_cycles(lclk);
  @(negedge clk);
  sink[1][stack].hold = 1'b0;
  wait_cycles(100);
  random_trdy_on();
endtask

// ============================================================================
// Random run
// ============================================================================
task automatic test_random_f2();
  random_event_e kinds         [$];
  random_event_e pinned        [$];
  random_event_e kind;
  int            valid_percent;
  int            ready_percent;
  int            latency;
  int            gap;
  int            events;
  int            flits_max;

  f2random_configure();
  session_watch = 1'b1;

  flits_max     = 1000;
  void'($value$plusargs("FLITS_MAX=%d", flits_max));
  flits = pin_or_draw("FLITS", $urandom_range(flits_max, flits_max / 5));
  valid_percent = pin_or_draw("VALID", $urandom_range(100, 30));
  ready_percent = pin_or_draw("READY", f2random_retry ? $urandom_range(100, 50) : 100);
  random_trdy = pin_or_draw("TRDY", ($urandom_range(99, 0) < 50) ? $urandom_range(100, 60) : 100);
  error_every = pin_or_draw(
      "ERR", (f2random_retry && $urandom_range(99, 0) < 60) ? $urandom_range(400, 20) : 0);
  latency = pin_or_draw("LAT", $urandom_range(200, 4));
  random_parity = pin_or_draw(
      "PARITY", ($urandom_range(99, 0) < 40) ? (1 << $urandom_range($clog2(MODULES), 0)) : 0);
  gap = pin_or_draw("GAP", ($urandom_range(99, 0) < 20) ? $urandom_range(20, 1) : 0);
  events = $urandom_range(4, 0);
  for (int i = 0; i < events; i++) begin
    do
    kind = random_event_e'($urandom_range(EV_STALL, EV_PHY_RETRAIN));
    while (kind == EV_LINKRESET && STACKS == 1);
    kinds.push_back(kind);
  end
  if (PARTNER == 1 && random_parity == 0 && $urandom_range(99, 0) < 40)
    kinds.push_back(random_event_e'($urandom_range(EV_DISABLED, EV_L2)));
  if (pinned_events(pinned)) kinds = pinned;
  random_events = kinds.size();
  $display(
      "  random_f2: retry %0d lanes %0d half %0d %0d flits %0d valid %0d%% ready %0d%% trdy %0d%% error 1 in %0d latency %0d parity %0d gap %0d partner %0d events %p",
      f2random_retry, source[0][0].lane_mix, half_mask[0], half_mask[1], flits, valid_percent,
      ready_percent, random_trdy, error_every, latency, random_parity, gap, PARTNER, kinds);

  g_link[0].u_channel.latency = latency;
  g_link[1].u_channel.latency = latency;
  if (random_parity > 0) enable_parity(random_parity);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(ready_percent);
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) source[x][s].gap_cycles = gap;
  random_trdy_on();
  start_sources(3, flits, valid_percent);

  foreach (kinds[i]) begin
    wait_until_sent(0, 0, (i + 1) * flits / (kinds.size() + 1), 400000, "traffic");
    f2random_event(kinds[i]);
  end
  wait_drain(800000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  f2_wire_report();

  // End checks. In Format 2 a corrupted block can hold only fill or a beat
  // that the PHY drops, so a Nak is required only for a flit that reached
  // the reference receiver with a bad CRC.
  for (int x = 0; x < 2; x++) begin
    if (f2random_retry && monitor[x].rx_crc_bad > 0 && tx_check[1-x].nak_headers == 0)
      report_error($sformatf(
                   "%0d flits from side %0d arrived with a bad CRC, but side %0d sent no Nak",
                   monitor[x].rx_crc_bad,
                   x,
                   1 - x
                   ));
  end
  if (!f2random_retry && tx_check[0].replays + tx_check[1].replays != 0)
    report_error("replay with retry off");
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    if (error_every == 0) expect_register(x, BKD_REG_CNT_PARITY, '1, 0, "parity counter");
  end
endtask

// ============================================================================
// Partner model in Format 2 with parity or with retry off
// ============================================================================
int f2modes_parity_slots[2] = '{0, 0};

// Parity slots each side has sent, so that a run shows it crossed a window
task automatic f2modes_slot_count(int x);
  parity_slots slots;
  slots = new(0);
  forever begin
    @(posedge clk);
    if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE) begin
      slots.n = monitor[x].parity_n;
      slots.restart();
    end else if (rdi_lp_valid[x] && rdi_pl_trdy[x]) begin
      for (int lane = 0; lane < S; lane++) if (slots.next_slot()) f2modes_parity_slots[x]++;
    end
  end
endtask

// +RETRY_OFF and +PARITY_N select the mode, +ERR_N corrupts flits with retry
// on. With no errors the parity counters of both sides must stay at 0, and
// with errors and parity both must count, since a flip of bit 0 of a data
// byte breaks the parity of its group.
task automatic test_f2_modes();
  bit          retry;
  logic [31:0] status;
  retry = !$test$plusargs("RETRY_OFF");
  f2_start(retry, 1);
  fork
    f2modes_slot_count(0);
    f2modes_slot_count(1);
  join_none
  if (parity_n > 0) enable_parity(parity_n);
  if (!retry) error_every = 0;
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(retry ? 80 : 100);
  start_sources(3, flits, 90);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_STATUS, status);
    if (status[BKD_STATUS_RETRY_BIT] != retry ||
        status[BKD_STATUS_PAR_TX_BIT] != (parity_n > 0) ||
        status[BKD_STATUS_PAR_RX_BIT] != (parity_n > 0))
      report_error($sformatf("side %0d STATUS %08h: retry or parity not as set up", x, status));
    if (error_every == 0) expect_register(x, BKD_REG_CNT_PARITY, '1, 0, "parity counter");
    if (error_every > 0 && parity_n > 0)
      expect_counter_range(x, BKD_REG_CNT_PARITY, "parity", 1, 'hFFFF);
    if (error_every > 0 && tx_check[x].replays == 0)
      report_error($sformatf("side %0d never replayed", x));
    if (!retry && tx_check[x].replays != 0) report_error($sformatf("side %0d replayed", x));
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    for (int s = 0; s < STACKS; s++) begin
      if (dut_board[x][s].sent < flits || dut_board[x][s].matched != dut_board[x][s].sent ||
          model_board[x][s].matched != model_board[x][s].sent)
        report_error({"stream incomplete: ", dut_board[x][s].summary()});
    end
  end
  $display("  parity slots sent: %0d from A, %0d from B", f2modes_parity_slots[0],
           f2modes_parity_slots[1]);
  if (parity_n > 0 && (f2modes_parity_slots[0] == 0 || f2modes_parity_slots[1] == 0))
    report_error("a side sent no parity slot, the run is too short for one window");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_f2random(input string name, output bit found);
  found = 1'b1;
  case (name)
    "random_f2": test_random_f2();
    "f2_modes":  test_f2_modes();
    default:     found = 1'b0;
  endcase
endtask
