// ============================================================================
// bkd_tb_tests_parity_stall.svh : Stall requests near a parity window end
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Transmit slot position
// ============================================================================
// Block slots presented by each side since its RDI entered Active, numbered
// as in the interface specification, section 8.3
longint ps_slots [2] = '{0, 0};
int     ps_n = 0;

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE || !adapter_rst_n[x]) ps_slots[x] = 0;
    else if (rdi_lp_valid[x] && rdi_pl_trdy[x]) ps_slots[x] += S;
  end
end

function automatic longint ps_period();
  return 1025 * ps_n;
endfunction

// Parity window of the next slot of side x
function automatic int ps_window(int x);
  return int'(ps_slots[x] / ps_period());
endfunction

// Data blocks left in that window before its parity slots, 0 on a parity slot
function automatic int ps_distance(int x);
  longint rest;
  rest = ps_slots[x] % ps_period();
  return (rest >= 1024 * ps_n) ? 0 : int'(1024 * ps_n - rest);
endfunction

// Data blocks sent since Active entry
function automatic longint ps_data_blocks(int x);
  longint rest;
  rest = ps_slots[x] % ps_period();
  return (ps_slots[x] / ps_period()) * 1024 * ps_n + ((rest < 1024 * ps_n) ? rest : 1024 * ps_n);
endfunction

// ============================================================================
// Stall acknowledge watch
// ============================================================================
// Counts the lclk with rdi_pl_trdy high from the stall request to the
// acknowledge and records where side A's stream stood at the request
bit ps_watch = 1'b0;
int ps_bound = 0;
bit ps_open                  [2] = '{1'b0, 1'b0};
int ps_waited                [2] = '{0, 0};
int ps_worst                 [2] = '{0, 0};
int ps_acks                  [2] = '{0, 0};
int ps_request_window = -1;
int ps_request_distance = -1;

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (!ps_watch || !adapter_rst_n[x]) begin
      ps_open[x] = 1'b0;
    end else if (rdi_pl_stallreq[x] && !rdi_lp_stallack[x]) begin
      if (!ps_open[x]) begin
        ps_open[x]   = 1'b1;
        ps_waited[x] = 0;
        if (x == 0) begin
          ps_request_window   = ps_window(0);
          ps_request_distance = ps_distance(0);
        end
      end
      if (rdi_pl_trdy[x]) ps_waited[x]++;
      if (ps_waited[x] == ps_bound + 1)
        report_error($sformatf(
                     "side %0d: no stall acknowledge within %0d lclk, request with side A %0d data blocks before the end of window %0d, lclk %0d",
                     x,
                     ps_bound,
                     ps_request_distance,
                     ps_request_window,
                     cycle
                     ));
    end else if (ps_open[x]) begin
      ps_open[x] = 1'b0;
      if (rdi_lp_stallack[x]) begin
        ps_acks[x]++;
        if (ps_waited[x] > ps_worst[x]) ps_worst[x] = ps_waited[x];
      end
    end
  end
end

// ============================================================================
// Stall bound with parity and N below S
// ============================================================================
// A flit boundary lies on a beat boundary when the grid has moved by a
// multiple of G = min(S, 4) blocks. Each window moves it by N, so it is back
// after G/gcd(N, G) window ends, which are 1025*N/S beats apart. The request
// can come up to one window before the first of those ends, and the bound of
// the stream without parity (9 lclk at most) is added with some margin.
function automatic int ps_grid_blocks();
  return (S < 4) ? S : 4;
endfunction

function automatic int ps_return_windows();
  int g;
  int n;
  g = ps_grid_blocks();
  n = ps_n;
  while (n != 0) begin
    int t;
    t = g % n;
    g = n;
    n = t;
  end
  return ps_grid_blocks() / g;
endfunction

function automatic int ps_stall_bound();
  int window_beats;
  window_beats = (1025 * ps_n + S - 1) / S;
  return (ps_return_windows() + 1) * window_beats + 16;
endfunction

// ============================================================================
// Helpers
// ============================================================================
// Largest legal N up to the one asked for (interface specification, section 8.3)
function automatic int ps_legal_n(int n);
  if (n >= 4 && MODULES >= 4) return 4;
  if (n >= 2 && MODULES >= 2) return 2;
  return 1;
endfunction

// Side A's stream idles once stack 0 has sent its flits and rdi_lp_valid
// stays low for longer than the channel latency
task automatic ps_wait_idle(string what);
  int quiet;
  int waited;
  quiet  = 0;
  waited = 0;
  while (quiet < 32 && waited < 100000) begin
    @(posedge clk);
    waited++;
    if (source[0][0].sent < source[0][0].limit || rdi_lp_valid[0]) quiet = 0;
    else quiet++;
  end
  if (waited >= 100000) finish_test(1'b0, {what, ": side A never went idle"});
endtask

task automatic ps_send(int count, string what);
  source[0][0].limit = source[0][0].sent + count;
  ps_wait_idle(what);
endtask

// The PHY's Retrain, or L1 asked for by every protocol layer, then Active again
task automatic ps_leave_active(bit to_l1, string what);
  int retrains_before;
  int waited;

  // The PHY changes state only once the acknowledged stream has left the
  // line, so that a quick acknowledge loses no flit with retry off
  u_phy.change_hold = 1'b1;
  fork
    begin
      wait (rdi_lp_stallack[0] && rdi_lp_stallack[1]);
      wait_cycles(link_latency + 4);
      u_phy.change_hold = 1'b0;
    end
  join_none

  if (!to_l1) begin
    retrains_before = u_phy.retrains;
    u_phy.request_retrain();
    wait_retrain(retrains_before, what);
    return;
  end

  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) &&
         waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000)
    finish_test(1'b0, $sformatf(
                "%s: L1 not entered, RDI %h %h", what, rdi_pl_state_sts[0], rdi_pl_state_sts[1]));
  wait_cycles(20);
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  wait_link_up(20000, {what, ", L1 exit"});
endtask

// ============================================================================
// Stall request near a parity window end
// ============================================================================
// Parity with N below S and side A's stack 0 as the only source. Each round
// puts side A's stream at a distance from the end of window +WINDOW, from
// +FAR down to +NEAR data blocks in steps of +STEP, and then asks for a
// stall by a PHY Retrain or, with +L1, by L1. Without +SATURATED the source
// sends just enough flits for its last one to end there, and the request
// follows at once. With +SATURATED the request is made as the running
// stream passes there. The stop or the request must lie within the last
// +CRITICAL data blocks of the window.
task automatic test_parity_stall();
  bit     retry;
  bit     to_l1;
  bit     saturated;
  bit     format2;
  int     requested_n;
  int     window;
  int     far;
  int     near;
  int     step;
  int     critical;
  int     rounds;
  int     distances     [$];
  longint target;
  longint start_blocks;
  int     stop_window;
  int     stop_distance;
  int     waited;
  int     count;
  real    ratio;
  string  what;

  retry       = !$test$plusargs("RETRY_OFF");
  to_l1       = $test$plusargs("L1");
  saturated   = $test$plusargs("SATURATED");
  format2     = $test$plusargs("F2");
  requested_n = 1;
  window      = 0;
  far         = 56;
  near        = 4;
  step        = 4;
  critical    = (RDI_BYTES == 512) ? 72 : 64;
  void'($value$plusargs("PAR_N=%d", requested_n));
  void'($value$plusargs("WINDOW=%d", window));
  void'($value$plusargs("FAR=%d", far));
  void'($value$plusargs("NEAR=%d", near));
  void'($value$plusargs("STEP=%d", step));
  void'($value$plusargs("CRITICAL=%d", critical));

  ps_n = ps_legal_n(requested_n);
  if (ps_n >= S) finish_test(1'b0, $sformatf("N = %0d is not below S = %0d", ps_n, S));
  if ((window * ps_n) % ps_grid_blocks() != 0)
    finish_test(1'b0, $sformatf(
                "window %0d starts off the beat grid, the stream cannot idle in it", window));
  ps_bound          = ps_stall_bound();
  u_phy.stall_limit = ps_bound + 1000;
  $display("  N %0d, window %0d, distances %0d to %0d step %0d, critical %0d, bound %0d lclk",
           ps_n, window, far, near, step, critical, ps_bound);

  stall_start(format2, retry);
  enable_parity(ps_n);
  source[0][0].limit         = 0;
  source[0][0].valid_percent = 100;
  source[0][0].pair_percent  = 100;
  source[0][0].enable        = 1'b1;
  ps_watch                   = 1'b1;
  ratio                      = format2 ? 68.0 / 64.0 : 4.0;

  rounds                     = 0;
  for (int distance = far; distance >= near; distance -= step) begin
    what =
        $sformatf("round %0d, %0d blocks before the end of window %0d", rounds, distance, window);
    target = longint'(window) * 1024 * ps_n + 1024 * ps_n - distance;
    ps_request_window = -1;
    ps_request_distance = -1;

    if (saturated) begin
      // The PHY raises the request two lclk after it is asked, two beats on
      source[0][0].limit = 1 << 30;
      while (!(ps_window(
          0
      ) == window && ps_distance(
          0
      ) <= distance + 2 * S) && !finished) begin
        if (ps_window(0) > window)
          finish_test(1'b0, {what, ": the stream passed the window before the request"});
        @(posedge clk);
      end
    end else begin
      // Most of the way at once, stopping short of the last blocks of the window
      start_blocks = ps_data_blocks(0);
      count        = int'((target - critical - 16 - start_blocks) / ratio);
      if (count > 0) begin
        ps_send(count, what);
        ratio = real'(ps_data_blocks(0) - start_blocks) / count;
      end

      // The rest in one batch, sized by the blocks a flit took. The stop is
      // where side A has presented its last flit, and the request follows at
      // once, because the stream may go on with NOP flits.
      count = int'((target - ps_data_blocks(0) - (format2 ? 4 + S : 0)) / ratio + 0.5);
      if (count < 1) count = 1;
      source[0][0].limit = source[0][0].sent + count;
      waited             = 0;
      while ((source[0][0].sent < source[0][0].limit ||
              tx_check[0].new_flits < source[0][0].sent) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) finish_test(1'b0, {what, ": side A did not send its flits"});
      stop_window   = ps_window(0);
      stop_distance = ps_distance(0);
      if (stop_window != window || stop_distance > critical)
        finish_test(1'b0, $sformatf(
                    "%s: the stream stopped %0d data blocks before the end of window %0d, outside the last %0d of window %0d",
                    what,
                    stop_distance,
                    stop_window,
                    critical,
                    window
                    ));
      distances.push_back(stop_distance);
    end

    $display("[%0d] %s: stall requested at slot %0d, %0d data blocks before the end of window %0d",
             cycle, what, ps_slots[0], ps_distance(0), ps_window(0));
    ps_leave_active(to_l1, what);
    if (saturated) begin
      if (ps_request_window != window || ps_request_distance > critical)
        finish_test(1'b0, $sformatf(
                    "%s: the request fell %0d data blocks before the end of window %0d, outside the last %0d of window %0d",
                    what,
                    ps_request_distance,
                    ps_request_window,
                    critical,
                    window
                    ));
      distances.push_back(ps_request_distance);
    end
    if (!saturated) wait_drain(20000);
    rounds++;
  end

  // Every round acknowledged on both sides
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d: %0d stalls acknowledged, at most %0d lclk, bound %0d", x, ps_acks[x],
             ps_worst[x], ps_bound);
    if (ps_acks[x] < rounds)
      report_error($sformatf("side %0d acknowledged %0d of %0d stalls", x, ps_acks[x], rounds));
  end
  if (rounds == 0) finish_test(1'b0, "no round between +FAR and +NEAR");
  $display("  request distances %p", distances);

  ps_watch = 1'b0;
  repair_stop_sources();
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_parity_stall(input string name, output bit found);
  found = 1'b1;
  case (name)
    "parity_stall": test_parity_stall();
    default:        found = 1'b0;
  endcase
endtask
