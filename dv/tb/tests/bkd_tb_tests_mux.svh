// ============================================================================
// bkd_tb_tests_mux.svh : Stack multiplexing and 50% throttle tests
// ============================================================================

// ============================================================================
// Wire watch of the 256-byte formats
// ============================================================================
// The harness tap checks the throttle on every flit. This watch counts the
// positions where the rule has work to do, so that a run can fail when its
// stimulus never reached them: a replayed flit of a throttled stack whose
// previous payload flit was of the same stack, and the first payload flit
// after a pause when the flit just before the pause was of that stack.
int mux_wire_throttled[2] = '{0, 0};
int mux_wire_replayed[2] = '{0, 0};
int mux_wire_replay_tight[2] = '{0, 0};
int mux_wire_restart_tight[2] = '{0, 0};
int mux_wire_restart_loose[2] = '{0, 0};
bit mux_wire_seen[2][logic [63:0]];

task automatic mux_wire_watch(int x);
  parity_slots        slots;
  flit_t              flit;
  int                 blocks;
  int                 last_stack;
  int                 last_payload;
  int                 before_pause;
  bit                 paused;
  hdr_t               h;
  logic        [63:0] key;
  bit                 replayed;
  slots        = new(0);
  blocks       = 0;
  last_stack   = -1;
  last_payload = -1;
  before_pause = -1;
  paused       = 1'b0;
  forever begin
    @(posedge clk);
    if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE || !adapter_rst_n[x] ||
        fdi_pl_format[x] < FMT_STD_END || fdi_pl_format[x] > FMT_LAT_FULL) begin
      slots.n = monitor[x].parity_n;
      slots.restart();
      blocks       = 0;
      last_stack   = -1;
      last_payload = -1;
      paused       = 1'b0;
      continue;
    end
    if (!rdi_lp_valid[x] && blocks == 0) begin
      paused       = 1'b1;
      before_pause = last_stack;
    end
    if (!(rdi_lp_valid[x] && rdi_pl_trdy[x])) continue;

    for (int lane = 0; lane < S; lane++) begin
      if (slots.next_slot()) continue;
      flit[blocks*512+:512] = rdi_lp_data[x][lane*512+:512];
      blocks++;
      if (blocks < 4) continue;
      blocks = 0;

      // NOPs end a run of one stack
      h      = hdr_decode(flit_hdr(int'(fdi_pl_format[x]), flit));
      if (h.protid == 2'b00) begin
        last_stack = -1;
        continue;
      end

      // Payloads are random, so a payload seen before is a replayed flit
      key                   = flit_key(fdi_view(int'(fdi_pl_format[x]), flit));
      replayed              = mux_wire_seen[x].exists(key);
      mux_wire_seen[x][key] = 1'b1;
      if (throttle_expect[x][h.stack_id]) begin
        mux_wire_throttled[x]++;
        if (replayed) mux_wire_replayed[x]++;
        if (replayed && last_payload == int'(h.stack_id)) mux_wire_replay_tight[x]++;
        if (paused && before_pause == int'(h.stack_id)) mux_wire_restart_tight[x]++;
        else if (paused && last_payload == int'(h.stack_id)) mux_wire_restart_loose[x]++;
      end
      paused       = 1'b0;
      last_stack   = int'(h.stack_id);
      last_payload = int'(h.stack_id);
    end
  end
endtask

// The watch must see every beat from reset, because at 64 and 128 bytes
// a watch started inside a flit would cut the stream at the wrong beat
initial begin
  string name;
  if ($value$plusargs("TEST=%s", name) && (name == "mux" || name == "mux_pause")) begin
    fork
      mux_wire_watch(0);
      mux_wire_watch(1);
    join_none
  end
end

function automatic void mux_wire_report();
  for (int x = 0; x < 2; x++)
  $display(
      "  side %0d wire: throttled flits %0d, replayed %0d (%0d behind their own stack), restarts behind their own stack %0d directly and %0d across a NOP",
      x,
      mux_wire_throttled[x],
      mux_wire_replayed[x],
      mux_wire_replay_tight[x],
      mux_wire_restart_tight[x],
      mux_wire_restart_loose[x]
  );
endfunction

// ============================================================================
// Dispatch
// ============================================================================
// +MUX picks the test of this group that +TEST=mux runs
task automatic test_mux();
  string variant;
  variant = "share";
  void'($value$plusargs("MUX=%s", variant));
  case (variant)
    "share":           mux_share();
    "rx_stall":        mux_rx_stall(1'b0);
    "f2_rx_stall":     mux_rx_stall(1'b1);
    "stack_linkreset": mux_stack_linkreset();
    "goodput":         mux_goodput();
    default:           finish_test(1'b0, {"unknown +MUX=", variant});
  endcase
endtask

// ============================================================================
// Shares and throttle
// ============================================================================
// Stacks of both sides saturated, or one of them idle with +IDLE_STACK,
// with the throttle set by +HALF_A and +HALF_B. The tap checks the
// throttle on every flit. The payload share and the split between stacks
// are measured over the middle three quarters of the traffic.
// +SPARSE_STACK sends that stack's flits in +SPARSE_PCT percent of lclk
// only, so a lone flit of it lands between flits of the other stack, and
// the share and split checks are left out. +REPLAY_SPLIT asks for at least
// one replayed pair split by a NOP and one replay from an odd flit.
task automatic mux_share();
  real    share          [2];
  real    stack_share    [2] [2];
  real    expected       [2];
  int     idle_stack;
  int     busy_stack;
  int     active_stacks;
  int     sparse_stack;
  int     sparse_percent;
  longint total;
  wait_link_up(20000, "bring-up");
  idle_stack     = -1;
  sparse_stack   = -1;
  sparse_percent = 5;
  void'($value$plusargs("IDLE_STACK=%d", idle_stack));
  void'($value$plusargs("SPARSE_STACK=%d", sparse_stack));
  void'($value$plusargs("SPARSE_PCT=%d", sparse_percent));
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
      source[x][s].limit         = (s == sparse_stack) ? flits / 8 : flits;
      source[x][s].valid_percent = (s == sparse_stack) ? sparse_percent : 100;
      source[x][s].pair_percent  = (s == sparse_stack) ? 0 : 100;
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
    if (sparse_stack >= 0) begin
      if (tap_stack_flits[x][sparse_stack] == 0)
        report_error($sformatf("side %0d: no flit of sparse stack %0d measured", x, sparse_stack));
      continue;
    end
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
  mux_wire_report();
  for (int x = 0; x < 2; x++)
    $display(
        "  side %0d: replays %0d, from an odd flit %0d, replayed flits split by a NOP %0d",
        x,
        tx_check[x].replays,
        tx_check[x].replay_odd_starts,
        tx_check[x].replay_splits
    );
  if (error_every > 0 && tx_check[0].replays + tx_check[1].replays == 0)
    finish_test(1'b0, "no replay with corrupted flits");
  if ($test$plusargs("REPLAY_SPLIT")) begin
    for (int x = 0; x < 2; x++) begin
      if (throttle_expect[x] == 0) continue;
      if (tx_check[x].replay_splits == 0)
        report_error($sformatf("side %0d: no replayed pair split by a NOP", x));
      if (tx_check[x].replay_odd_starts == 0)
        report_error($sformatf("side %0d: no replay started at an odd flit", x));
    end
  end

  // A throttled replay run must reach a replayed flit behind its own stack
  for (int x = 0; x < 2; x++) begin
    if (throttle_expect[x] != 0 && mux_wire_throttled[x] == 0)
      report_error($sformatf("side %0d: no throttled flit reached the wire watch", x));
    if (error_every > 0 && throttle_expect[x] != 0 && mux_wire_replay_tight[x] == 0)
      report_error($sformatf(
                   "side %0d: no replayed flit followed a flit of its own throttled stack", x));
  end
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
  source[0][0].gap_cycles = flit_cycles(12);
  source[0][0].limit      = flits;
  source[0][0].enable     = 1'b1;
  wait_drain(200000);
  $display("  side 0 restarted stack 0 after a pause %0d times, throttle broken %0d times",
           tap_restarts[0], tap_breaks[0]);
  mux_wire_report();
  if (tap_restarts[0] < flits / 2)
    finish_test(1'b0, $sformatf(
                "window missed: only %0d restarts with the stack last sent", tap_restarts[0]));

  // A NOP before the pause meets the rule by itself, so at least one pause
  // must follow a stack 0 flit directly
  if (mux_wire_restart_tight[0] == 0) report_error("no pause followed a stack 0 flit directly");
  read_counter(0, BKD_REG_CNT_REPLAY, "replay", value);
  if (value != 0) report_error("replays without errors");
endtask

// ============================================================================
// Receive stalls
// ============================================================================
// Stall bound in flit times at the rate B advertises for stack 0
function automatic int mux_stall_bound(bit format2);
  if (!throttle_expect[0][0]) return 5;
  return format2 ? 10 : 12;
endfunction

task automatic mux_sink_stall(int lclk);
  @(negedge clk);
  sink[1][0].hold = 1'b1;
  wait_cycles(lclk);
  @(negedge clk);
  sink[1][0].hold = 1'b0;
endtask

// Side A stack 0 alone at its full rate into side B, whose sink stalls for
// the bound three times with the source stopped between stalls. At 100% the
// bound is also split over two stalls with the arrivals running between,
// since the FIFO does not recover there. Then a stall far past the bound,
// with stack 1 running too, must be recovered by replay.
task automatic mux_rx_stall(bit format2);
  int          stall_flits;
  int          bound;
  int          first;
  logic [31:0] value;
  if (STACKS != 2) finish_test(1'b0, "rx_stall needs STACKS = 2");
  if (format2) begin
    f2_mux_start(2);
  end else begin
    wait_link_up(20000, "bring-up");
    expect_register(0, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                    32'(throttle_expect[0]) << BKD_STATUS_THROTTLE_LSB, "STATUS");
  end
  stall_flits = mux_stall_bound(format2);
  void'($value$plusargs("STALL_FLITS=%d", stall_flits));
  bound = flit_cycles_within(stall_flits);
  $display("  stall of %0d flit times (%0d lclk), bound %0d flit times", stall_flits, bound,
           mux_stall_bound(format2));

  // Within the bound
  source[0][0].limit         = 1 << 30;
  source[0][0].valid_percent = 100;
  source[0][0].enable        = 1'b1;
  wait_cycles(20);
  ready_low_max[1][0] = 0;
  for (int round = 0; round < 4; round++) begin
    if (round == 3 && throttle_expect[0][0]) break;
    wait_cycles(80);
    if (round < 3) begin
      mux_sink_stall(bound);
    end else begin
      first = bound / 2;
      mux_sink_stall(first);
      wait_cycles(flit_cycles(8));
      mux_sink_stall(bound - first);
    end
    source[0][0].enable = 1'b0;
    wait_cycles(60);
    source[0][0].enable = 1'b1;
  end

  // Every flit of the stalled stack delivered, none replayed
  source[0][0].limit = source[0][0].sent;
  wait_drain(20000);
  $display("  sink of B stack 0 held ready low for at most %0d lclk", ready_low_max[1][0]);
  $display("  %s", dut_board[0][0].summary());
  if (ready_low_max[1][0] != bound)
    finish_test(1'b0, $sformatf("sink stalled %0d lclk, wanted %0d", ready_low_max[1][0], bound));
  if (tx_check[0].replays != 0)
    report_error($sformatf("%0d replays after stalls of %0d lclk", tx_check[0].replays, bound));
  expect_register(0, BKD_REG_CNT_REPLAY, '1, 0, "replay counter after stalls within the bound");
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 0, "CE_STATUS");

  // Far past the bound, with stack 1 running beside
  source[0][0].limit         = source[0][0].sent + flits;
  source[0][1].limit         = flits / 2;
  source[0][1].valid_percent = 50;
  source[0][1].enable        = 1'b1;
  wait_cycles(40);
  mux_sink_stall(50 * bound);
  wait_drain(200000);
  apb_read(0, BKD_REG_CNT_REPLAY, value);
  $display("  side 0 replay counter %0d after a stall of %0d lclk", value, 50 * bound);
  if (value == 0) report_error("no replay after a stall far past the bound");
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 32'd1 << BKD_CE_OVERFLOW,
                  "CE_STATUS");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  if (u_phy.link_errors != 0) report_error("LinkError after the long stall");
  if (format2) begin
    f2_wire_report();
    f2_mux_delivered(-1);
  end else begin
    mux_wire_report();
  end
endtask

// ============================================================================
// Stack LinkReset and goodput
// ============================================================================
// The LinkReset test of one stack, with the channel errors and the
// throttle checked to have reached the wire
task automatic mux_stack_linkreset();
  test_stack_linkreset();
  mux_wire_report();
  for (int x = 0; x < 2; x++) begin
    if ((x == 0 ? g_link[0].u_channel.flits_corrupted : g_link[1].u_channel.flits_corrupted) == 0)
      report_error($sformatf("channel %0d corrupted no flit", x));
    if (tx_check[x].replays == 0) report_error($sformatf("side %0d never replayed", x));
    if (throttle_expect[x] != 0 && mux_wire_throttled[x] == 0)
      report_error($sformatf("side %0d: no throttled flit reached the wire watch", x));
  end
  if (session_closures[0] != 0) report_error("stack 0 session closed");
  if (session_closures[1] != 1)
    report_error($sformatf("stack 1 session closed %0d times", session_closures[1]));
endtask

// The goodput test, with the Ack round trip checked to be at least the
// 100 lclk of the target
task automatic mux_goodput();
  longint mean;
  test_goodput();
  for (int x = 0; x < 2; x++) begin
    mean = tx_check[x].round_trips > 0 ? tx_check[x].round_trip_sum / tx_check[x].round_trips : 0;
    $display("  side %0d Ack round trip mean %0d lclk over %0d flits", x, mean,
             tx_check[x].round_trips);
    if (mean < 100) report_error($sformatf("side %0d Ack round trip %0d lclk, under 100", x, mean));
  end
endtask
