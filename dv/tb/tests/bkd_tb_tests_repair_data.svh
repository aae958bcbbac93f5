// ============================================================================
// bkd_tb_tests_repair_data.svh : Data path tests at state changes
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// RDI exit record
// ============================================================================
// The PHY holds a stall that is acknowledged until neither channel holds
// more than its trim of beats, so the last beats taken arrive in the lclk
// before the state change. Beats left over are dropped at the change.
bit repair_drain = 1'b0;
int repair_drain_trim   [2] = '{0, 0};
always @(negedge clk) begin
  if (repair_drain)
    u_phy.change_hold = g_link[0].u_channel.line.size() > repair_drain_trim[0] ||
        g_link[1].u_channel.line.size() > repair_drain_trim[1];
end

// For each side, the lclk of the last exit from Active, the reference
// receiver's G at that point, and the exits with a beat in the lclk before
int           repair_exits      [2] = '{0, 0};
int           repair_tight_exits[2] = '{0, 0};
longint       repair_exit_cycle [2] = '{-1, -1};
longint       repair_entry_cycle[2] = '{-1, -1};
bit     [7:0] repair_exit_good  [2];
logic   [3:0] repair_sts_last   [2] = '{BKD_ST_RESET, BKD_ST_RESET};
bit           repair_valid_last [2] = '{1'b0, 1'b0};

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE && repair_sts_last[x] == BKD_ST_ACTIVE) begin
      repair_exits[x]++;
      if (repair_valid_last[x]) repair_tight_exits[x]++;
      repair_exit_cycle[x] = cycle;
      repair_exit_good[x]  = rx_model[x].good_seq;
    end
    if (rdi_pl_state_sts[x] == BKD_ST_ACTIVE && repair_sts_last[x] != BKD_ST_ACTIVE)
      repair_entry_cycle[x] = cycle;
    repair_sts_last[x]   = rdi_pl_state_sts[x];
    repair_valid_last[x] = rdi_pl_valid[x];
  end
end

// ============================================================================
// Set-up
// ============================================================================
int unsigned repair_stream = bkd_seed("repair_data");

task automatic repair_start(bit retry);
  format_configure(6'(1 << (expect_format - 1)), retry, 1'b1);
  for (int x = 0; x < 2; x++) monitor[x].retry = retry;
  g_link[0].u_channel.header_offset = hdr_offset(expect_format);
  g_link[1].u_channel.header_offset = hdr_offset(expect_format);
  wait_format(expect_format, STACKS, 40000, "bring-up");
  for (int x = 0; x < 2; x++)
    expect_format_status(x, expect_format, retry, (STACKS == 2) ? 2'b11 : 2'b01);
endtask

task automatic repair_write_replay_limit(int x, int limit);
  logic [31:0] value;
  apb_read(x, BKD_REG_RETRY_CTRL, value);
  value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] = 4'(limit);
  apb_write(x, BKD_REG_RETRY_CTRL, value);
endtask

task automatic repair_wait_exit(int x, int exits_before, int limit, string what);
  int waited;
  waited = 0;
  while (repair_exits[x] <= exits_before && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) finish_test(1'b0, $sformatf("%s: side %0d RDI never left Active", what, x));
endtask

task automatic repair_stop_sources();
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent;
endtask

// ============================================================================
// Beats on the line at a Retrain
// ============================================================================
// Both directions saturated. The PHY retrains several times and changes the
// state in the lclk after the last beat on either channel, so beats taken
// while the RDI is Active reach the receiver right up to the change. With
// retry off every flit must still be delivered, and with retry on the first
// Ack or Nak that a side sends after the Retrain must name the last number
// it had taken.
task automatic test_repair_retrain_beats();
  int       retrains;
  int       exits_before;
  bit       retry;
  bit       found;
  bit [7:0] named;
  retry    = !$test$plusargs("RETRY_OFF");
  retrains = 6;
  void'($value$plusargs("RETRAINS=%d", retrains));
  repair_start(retry);
  for (int x = 0; x < 2; x++) tx_check[x].record = 1'b1;
  repair_drain = 1'b1;
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  for (int round = 0; round < retrains; round++) begin
    wait_cycles(bkd_range(repair_stream, 120, 40));
    exits_before = repair_exits[0];
    u_phy.request_retrain();
    repair_wait_exit(0, exits_before, 20000, "retrain");
    wait_link_up(40000, "retrain exit");
    wait_cycles(flit_cycles(40));
    $display("[%0d] round %0d: RDI left Active at %0d and %0d, G %0d and %0d", cycle, round,
             repair_exit_cycle[0], repair_exit_cycle[1], repair_exit_good[0], repair_exit_good[1]);
    if (!retry) continue;

    // First Ack or Nak of each side after the Retrain
    for (int x = 0; x < 2; x++) begin
      found = 1'b0;
      foreach (tx_check[x].headers[i]) begin
        if (!found && tx_check[x].headers[i].cycle > repair_exit_cycle[x]) begin
          found = 1'b1;
          named = tx_check[x].headers[i].good;
        end
      end
      if (!found)
        finish_test(1'b0, $sformatf("round %0d: side %0d sent no Ack after the Retrain", round, x));
      if (named != repair_exit_good[x])
        report_error($sformatf(
                     "round %0d: side %0d names %0d in its first Ack after the Retrain, it had taken up to %0d",
                     round,
                     x,
                     named,
                     repair_exit_good[x]
                     ));
    end
  end

  // The stimulus must have placed a beat right before the change
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d: %0d exits from Active, %0d with a beat in the lclk before", x,
             repair_exits[x], repair_tight_exits[x]);
    if (repair_tight_exits[x] == 0)
      finish_test(1'b0, $sformatf("side %0d never received a beat right before the change", x));
  end
  repair_drain      = 1'b0;
  u_phy.change_hold = 1'b0;
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    if (rx_model[x].discards != 0 && !retry)
      report_error($sformatf("the reference receiver of side %0d discarded flits", x));
  end
endtask

// ============================================================================
// CRC-bad flit whose header reads zero
// ============================================================================
// Retry off: a stack 0 payload flit of A with header 1040h loses both set
// bits, and B must report UE CRC and LinkError. Retry on: the first NOP of A
// with Ack 0 (header 2000h) loses its set bit, and B must count the CRC
// error, set CE CRC and send a Nak.
task automatic test_repair_zero_header();
  bit          retry;
  int          waited;
  int          naks_before;
  logic [15:0] header;
  logic [31:0] value;
  retry = !$test$plusargs("RETRY_OFF");
  if (!retry) link_errors_allowed = 1;
  header = retry ? 16'h2000 : 16'h1040;
  g_link[0].u_channel.header_match.push_back(header);
  g_link[0].u_channel.header_xor.push_back(header);
  repair_start(retry);
  naks_before = tx_check[1].nak_headers;

  if (!retry) begin
    start_sources(3, flits, 100);
    waited = 0;
    while (g_link[0].u_channel.headers_matched == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) finish_test(1'b0, "A sent no stack 0 flit with header 1040h");
    waited = 0;
    while (u_phy.link_errors == 0 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    $display("[%0d] header 1040h cleared, LinkErrors %0d", cycle, u_phy.link_errors);
    expect_register(1, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_CRC, 32'd1 << BKD_UE_CRC, "UE_STATUS");
    if (first_linkerror[1] < 0) report_error("side B did not raise rdi_lp_linkerror");
    if (waited >= 4000) finish_test(1'b0, "no LinkError after the CRC-bad flit");
    wait_format(expect_format, STACKS, 40000, "restart after LinkError");
    wait_drain(200000);
  end else begin
    waited = 0;
    while (g_link[0].u_channel.headers_matched == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) finish_test(1'b0, "A sent no NOP with header 2000h");
    wait_cycles(flit_cycles(40) + link_latency);
    $display("[%0d] header 2000h cleared", cycle);
    expect_register(1, BKD_REG_CNT_CRC, '1, 1, "CNT_CRC");
    expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_CRC, 32'd1 << BKD_CE_CRC, "CE_STATUS");
    if (tx_check[1].nak_headers == naks_before) report_error("side B sent no Nak");
    start_sources(3, flits, 100);
    wait_drain(200000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  if (g_link[0].u_channel.headers_matched != 1)
    report_error($sformatf("%0d headers cleared, expected 1", g_link[0].u_channel.headers_matched));
endtask

// ============================================================================
// Replay timer at the edge of a Retrain
// ============================================================================
// Every flit is corrupted both ways, so only the replay timers replay, once
// a period. The Retrain is placed so that the RDI status changes an offset
// of lclk before the next timeout replay would reach the wire, one round per
// offset from +SHIFT_FROM to +SHIFT_TO, which brings the expiry to every lclk
// around the exit. The channels are clean from the change on. After the
// Retrain a side must send only marked NOPs until an Ack or Nak arrives,
// which the transmit checker enforces, and then exactly one replay.
task automatic test_repair_timer_retrain();
  int     shift_from;
  int     shift_to;
  int     lead;
  int     period;
  int     replays_before[2];
  int     seen;
  longint due;
  shift_from = 0;
  shift_to   = 12;
  void'($value$plusargs("SHIFT_FROM=%d", shift_from));
  void'($value$plusargs("SHIFT_TO=%d", shift_to));
  lead = 16;
  repair_start(1'b1);
  for (int x = 0; x < 2; x++) repair_write_replay_limit(x, 15);
  start_sources(3, 1 << 20, 100);
  wait_until_sent(0, 0, 20, 50000, "traffic");

  for (int shift = shift_from; shift <= shift_to; shift++) begin
    g_link[0].u_channel.error_every = 1;
    g_link[1].u_channel.error_every = 1;

    // Period from two timeout replays of side A
    seen                            = monitor[0].replay_tx_cycles.size();
    while (monitor[0].replay_tx_cycles.size() < seen + 3) begin
      @(posedge clk);
      if (cycle > 4 * watchdog_cycles) break;
    end
    period = int'(monitor[0].replay_tx_cycles[seen+2] - monitor[0].replay_tx_cycles[seen+1]);
    if (period < flit_cycles_within(375) || period > flit_cycles(375) + 20)
      finish_test(1'b0, $sformatf("timeout replays %0d lclk apart", period));
    due = monitor[0].replay_tx_cycles[seen+2] + period;

    // Stall early, then the state change in lclk due - shift
    while (cycle < due - shift - lead) @(posedge clk);
    @(negedge clk);
    u_phy.change_hold = 1'b1;
    u_phy.request_retrain();
    while (cycle < due - shift - 1) @(negedge clk);
    if (u_phy.phase != u_phy.P_STALL)
      finish_test(1'b0, $sformatf("shift %0d: stall not pending at lclk %0d", shift, cycle));
    u_phy.change_hold               = 1'b0;
    g_link[0].u_channel.error_every = 0;
    g_link[1].u_channel.error_every = 0;
    @(posedge clk);
    @(negedge clk);
    $display("[%0d] shift %0d: RDI left Active, next timeout replay due at %0d (period %0d)",
             cycle, shift, due, period);
    if (rdi_pl_state_sts[0] == BKD_ST_ACTIVE)
      finish_test(1'b0, $sformatf("shift %0d: the stall did not end", shift));
    for (int x = 0; x < 2; x++) replays_before[x] = tx_check[x].replays;

    // One replay each after the handshake, and none after it on the clean
    // channel for most of a timer period
    wait_link_up(40000, "retrain exit");
    wait_cycles(flit_cycles(300));
    for (int x = 0; x < 2; x++) begin
      if (tx_check[x].replays - replays_before[x] != 1)
        report_error($sformatf(
                     "shift %0d: side %0d replayed %0d times after the Retrain, expected 1",
                     shift,
                     x,
                     tx_check[x].replays - replays_before[x]
                     ));
    end
    if (error_count > 0) break;
  end

  repair_stop_sources();
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Stall under rdi_pl_trdy backpressure
// ============================================================================
// Saturated sources, rdi_pl_trdy high in 30 to 60% of lclk, and a PHY
// retrain at random points. The acknowledge must follow the request within
// one flit time plus the two beats in flight, counting only lclk with
// rdi_pl_trdy high. The request and acknowledge registers add one lclk each,
// as in the 9 lclk of the 512-byte row.
int repair_stall_open         [2] = '{0, 0};
int repair_stall_count        [2] = '{0, 0};
int repair_stall_beats        [2] = '{0, 0};
int repair_stall_worst        [2] = '{0, 0};
int repair_stalls_seen        [2] = '{0, 0};
int repair_stall_bound = 0;
bit repair_stall_watch = 1'b0;

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (!repair_stall_watch || !adapter_rst_n[x]) begin
      repair_stall_open[x] = 0;
    end else if (rdi_pl_stallreq[x] && !rdi_lp_stallack[x]) begin
      if (!repair_stall_open[x]) begin
        repair_stall_open[x]  = 1;
        repair_stall_count[x] = 0;
        repair_stall_beats[x] = 0;
      end
      if (rdi_pl_trdy[x]) repair_stall_count[x]++;
      if (rdi_lp_valid[x] && rdi_pl_trdy[x]) repair_stall_beats[x]++;
      if (repair_stall_count[x] == repair_stall_bound + 1)
        report_error($sformatf(
                     "side %0d: no stall acknowledge within %0d lclk with rdi_pl_trdy high, %0d beats sent since the request, lclk %0d",
                     x,
                     repair_stall_bound,
                     repair_stall_beats[x],
                     cycle
                     ));
    end else if (repair_stall_open[x]) begin
      repair_stall_open[x] = 0;
      if (rdi_lp_stallack[x]) begin
        repair_stalls_seen[x]++;
        if (repair_stall_count[x] > repair_stall_worst[x])
          repair_stall_worst[x] = repair_stall_count[x];
      end
    end
  end
end

task automatic test_repair_stall_trdy();
  int stalls;
  int retrains_before;
  int percent;
  int trdy_low;
  int trdy_high;
  stalls    = 12;
  trdy_low  = 30;
  trdy_high = 60;
  void'($value$plusargs("STALLS=%d", stalls));
  void'($value$plusargs("TRDY_LOW=%d", trdy_low));
  void'($value$plusargs("TRDY_HIGH=%d", trdy_high));
  repair_stall_bound = (RDI_BYTES == 512) ? 9 : flit_cycles(1) + 2 + 2;
  void'($value$plusargs("STALL_BOUND=%d", repair_stall_bound));
  repair_start(1'b1);
  if (parity_n > 0) begin
    if (parity_n < S) finish_test(1'b0, "stall_trdy takes parity with N of at least S only");
    enable_parity(parity_n);
  end
  start_sources(3, 1 << 20, 100);
  wait_until_sent(0, 0, 40, 50000, "traffic");
  repair_stall_watch = 1'b1;

  for (int round = 0; round < stalls; round++) begin
    percent                          = bkd_range(repair_stream, trdy_high, trdy_low);
    g_link[0].u_channel.trdy_percent = percent;
    g_link[1].u_channel.trdy_percent = percent;
    wait_cycles(bkd_range(repair_stream, 160, 60));
    retrains_before = u_phy.retrains;
    u_phy.request_retrain();
    wait_retrain(retrains_before, "stall");
    if (error_count > 0) break;
  end

  for (int x = 0; x < 2; x++) begin
    $display(
        "  side %0d: %0d stalls acknowledged, at most %0d lclk with rdi_pl_trdy high, bound %0d",
        x, repair_stalls_seen[x], repair_stall_worst[x], repair_stall_bound);
    if (error_count == 0 && repair_stalls_seen[x] < stalls)
      report_error($sformatf("side %0d: only %0d stalls measured", x, repair_stalls_seen[x]));
  end
  repair_stall_watch               = 1'b0;
  g_link[0].u_channel.trdy_percent = 100;
  g_link[1].u_channel.trdy_percent = 100;
  repair_stop_sources();
  wait_drain(200000);
endtask

// ============================================================================
// REPLAY_LIMIT lowered during replays
// ============================================================================
// REPLAY_LIMIT 8 on A and every flit from A to B corrupted. After +REPLAYS
// counted replays A's limit is written to +LIMIT, below the count. The next
// step must be a Retrain request, with no further replay before it.
longint repair_retrain_cycle = -1;
bit     repair_retrain_watch = 1'b0;
always @(posedge clk) begin
  if (repair_retrain_watch && repair_retrain_cycle < 0 && adapter_rst_n[0] &&
      rdi_lp_state_req[0] == BKD_REQ_RETRAIN)
    repair_retrain_cycle = cycle;
end

task automatic test_repair_limit_lowered();
  int     replays;
  int     limit;
  int     seen;
  int     waited;
  int     after_write;
  longint written;
  replays = 4;
  limit   = 2;
  void'($value$plusargs("REPLAYS=%d", replays));
  void'($value$plusargs("LIMIT=%d", limit));
  repair_start(1'b1);

  // B gets no Ack either, so its own limit is kept out of the way
  repair_write_replay_limit(0, 8);
  repair_write_replay_limit(1, 15);
  start_sources(3, 1 << 20, 100);
  wait_until_sent(0, 0, 20, 50000, "traffic");

  g_link[0].u_channel.error_every = 1;
  seen                            = monitor[0].replay_tx_cycles.size();
  waited                          = 0;
  while (monitor[0].replay_tx_cycles.size() < seen + replays && waited < flit_cycles(
      400 * (replays + 1)
  )) begin
    @(posedge clk);
    waited++;
  end
  if (retrain_requested[0]) finish_test(1'b0, "Retrain requested before the limit was written");
  if (monitor[0].replay_tx_cycles.size() < seen + replays)
    finish_test(1'b0, $sformatf("only %0d replays", monitor[0].replay_tx_cycles.size() - seen));

  // Write in the middle of a timer period
  wait_cycles(flit_cycles(150));
  written              = cycle;
  repair_retrain_watch = 1'b1;
  repair_write_replay_limit(0, limit);
  after_write = monitor[0].replay_tx_cycles.size();
  $display("[%0d] REPLAY_LIMIT %0d written after %0d replays", written, limit, after_write - seen);

  waited = 0;
  while (repair_retrain_cycle < 0 && waited < flit_cycles(
      2 * 400
  )) begin
    @(posedge clk);
    waited++;
  end
  if (repair_retrain_cycle < 0) finish_test(1'b0, "no Retrain request after the limit was lowered");
  $display("[%0d] Retrain requested", repair_retrain_cycle);
  for (int i = after_write; i < monitor[0].replay_tx_cycles.size(); i++) begin
    if (monitor[0].replay_tx_cycles[i] < repair_retrain_cycle)
      report_error($sformatf(
                   "replay at lclk %0d after the limit was lowered, before the Retrain",
                   monitor[0].replay_tx_cycles[i]
                   ));
  end
  if (repair_retrain_cycle > written + flit_cycles(400))
    report_error("Retrain requested more than a timer period after the write");

  g_link[0].u_channel.error_every = 0;
  repair_retrain_watch            = 1'b0;
  wait_link_up(40000, "retrain exit");
  repair_stop_sources();
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_repair_data(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_retrain_beats": test_repair_retrain_beats();
    "repair_zero_header":   test_repair_zero_header();
    "repair_timer_retrain": test_repair_timer_retrain();
    "repair_stall_trdy":    test_repair_stall_trdy();
    "repair_limit_lowered": test_repair_limit_lowered();
    default:                found = 1'b0;
  endcase
endtask
