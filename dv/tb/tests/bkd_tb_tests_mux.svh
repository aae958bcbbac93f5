// ============================================================================
// bkd_tb_tests_mux.svh : Stack multiplexing and 50% throttle tests
// ============================================================================

// Stacks of both sides saturated, or one of them idle with +IDLE_STACK,
// with the throttle set by +HALF_A and +HALF_B. The tap checks the
// throttle on every flit. The payload share and the split between stacks
// are measured over the middle three quarters of the traffic.
task automatic test_mux();
  real    share         [2];
  real    stack_share   [2] [2];
  real    expected      [2];
  int     idle_stack;
  int     busy_stack;
  int     active_stacks;
  longint total;
  wait_link_up(20000, "bring-up");
  idle_stack = -1;
  void'($value$plusargs("IDLE_STACK=%d", idle_stack));
  busy_stack    = (idle_stack == 0) ? 1 : 0;
  active_stacks = (idle_stack >= 0) ? 1 : STACKS;
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                    32'(throttle_expect[x]) << BKD_STATUS_THROTTLE_LSB, "STATUS");
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;

  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      if (s == idle_stack) continue;
      source[x][s].limit         = flits;
      source[x][s].valid_percent = 100;
      source[x][s].enable        = 1'b1;
    end
  end
  while (!(source[0][busy_stack].sent >= flits / 8)) @(posedge clk);
  monitor[0].measure = 1'b1;
  monitor[1].measure = 1'b1;
  while (!(source[0][busy_stack].sent >= flits * 7 / 8)) @(posedge clk);
  monitor[0].measure = 1'b0;
  monitor[1].measure = 1'b0;

  // A lone throttled stack can fill only every other flit position
  for (int x = 0; x < 2; x++) begin
    share[x] = 100.0 * monitor[x].payload_blocks /
        (S * (monitor[x].measure_cycles > 0 ? monitor[x].measure_cycles : 1));
    total = tap_stack_flits[x][0] + tap_stack_flits[x][1];
    for (int s = 0; s < 2; s++)
    stack_share[x][s] = 100.0 * tap_stack_flits[x][s] / (total > 0 ? total : 1);
    expected[x] = (active_stacks == 1 && throttle_expect[x][busy_stack]) ? 50.0 : 100.0;
    $display("  side %0d payload share %0.2f%% (ceiling %0.0f%%), stack 0 %0.1f%% stack 1 %0.1f%%",
             x, share[x], expected[x], stack_share[x][0], stack_share[x][1]);
  end
  wait_drain(200000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;

  for (int x = 0; x < 2; x++) begin
    if (share[x] > expected[x] + 0.5)
      report_error($sformatf(
                   "side %0d payload share %0.2f%% above %0.0f%%", x, share[x], expected[x]));
    if (error_every == 0 && share[x] < expected[x] * efficiency_min / 100.0)
      report_error($sformatf(
                   "side %0d payload share %0.2f%% below %0.1f%% of %0.0f%%",
                   x,
                   share[x],
                   efficiency_min,
                   expected[x]
                   ));
    if (active_stacks == 2 && (stack_share[x][0] < 45.0 || stack_share[x][0] > 55.0))
      report_error($sformatf(
                   "side %0d stacks share the link %0.1f%% to %0.1f%%",
                   x,
                   stack_share[x][0],
                   stack_share[x][1]
                   ));
    if (active_stacks == 1 && tap_stack_flits[x][idle_stack] != 0)
      report_error($sformatf("side %0d sent flits of idle stack %0d", x, idle_stack));
  end
  if (error_every > 0 && tx_check[0].replays + tx_check[1].replays == 0)
    finish_test(1'b0, "no replay with corrupted flits");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// Single flits of stack 0 with pauses between them, throttled. The flit
// after each pause must not follow the stack 0 flit before it.
task automatic test_mux_pause();
  logic [31:0] value;
  wait_link_up(20000, "bring-up");
  if (!throttle_expect[0][0])
    finish_test(1'b0, "mux_pause needs stack 0 throttled from A (+HALF_B=1)");
  expect_register(0, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                  32'(throttle_expect[0]) << BKD_STATUS_THROTTLE_LSB, "STATUS");
  source[0][0].gap_cycles = 12 * flit_lclk();
  source[0][0].limit      = flits;
  source[0][0].enable     = 1'b1;
  wait_drain(200000);
  $display("  side 0 restarted stack 0 after a pause %0d times, throttle broken %0d times",
           tap_restarts[0], tap_breaks[0]);
  if (tap_restarts[0] < flits / 2)
    finish_test(1'b0, $sformatf(
                "window missed: only %0d restarts with the stack last sent", tap_restarts[0]));
  read_counter(0, BKD_REG_CNT_REPLAY, "replay", value);
  if (value != 0) report_error("replays without errors");
endtask
