// ============================================================================
// bkd_tb_tests_repair_f2.svh : Format 2 zero headers and stall timing
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// CRC-bad Format 2 flit whose header reads zero
// ============================================================================
// A payload flit from A loses every set bit of its header on the channel,
// +ZERO_SKIP payload flits after a quarter of the traffic. +ZERO_ALIGNED
// takes only a flit whose next beat starts with a later flit, where a
// receiver that reads the header as an all-zero one realigns at once and
// loses the flits up to it with no error. The flit is a CRC-bad flit. With
// retry off B must set UE CRC alone, log it with header 0000h and request
// LinkError. With retry on B must set CE CRC and send a Nak that A answers
// with a replay, and every flit must be delivered.
task automatic test_repair_f2_zero_header();
  bit          retry;
  int          waited;
  int          skip;
  int          naks_before;
  int          replays_before;
  logic [31:0] status;
  logic [31:0] log_value;
  retry = !$test$plusargs("RETRY_OFF");
  skip  = 0;
  void'($value$plusargs("ZERO_SKIP=%d", skip));
  if (!retry) link_errors_allowed = 1;
  f2_start(retry, 0);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 40000, "traffic");

  // Clear one header
  naks_before                      = tx_check[1].nak_headers;
  replays_before                   = tx_check[0].replays;
  g_link[0].u_channel.zero_skip    = skip;
  g_link[0].u_channel.zero_aligned = $test$plusargs("ZERO_ALIGNED");
  g_link[0].u_channel.zero_headers = 1;
  waited                           = 0;
  while (g_link[0].u_channel.headers_zeroed == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) finish_test(1'b0, "A sent no payload flit to clear");
  $display("[%0d] payload header of A cleared on the channel", g_link[0].u_channel.zeroed_cycle);

  if (!retry) begin
    waited = 0;
    while (first_linkerror[1] < 0 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    apb_read(1, BKD_REG_UE_STATUS, status);
    apb_read(1, BKD_REG_UE_LOG, log_value);
    $display("  side 1 UE_STATUS %08h UE_LOG %08h, rdi_lp_linkerror from lclk %0d", status,
             log_value, first_linkerror[1]);
    if (status != (32'd1 << BKD_UE_CRC))
      report_error($sformatf(
                   "side B UE_STATUS %08h after the cleared header, expected UE CRC alone", status
                   ));
    if (!log_value[BKD_LOG_VALID_BIT] || log_value[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] != 3'(BKD_UE_CRC)
        || log_value[BKD_LOG_HDR_LSB+:BKD_LOG_HDR_W] != 16'h0000)
      report_error($sformatf("side B UE_LOG %08h, expected UE CRC with header 0000h", log_value));
    if (first_linkerror[1] < 0)
      finish_test(1'b0, $sformatf(
                  "side B requested no LinkError within 4000 lclk of the cleared header (UE_STATUS %08h), %0d flits of A lost",
                  status,
                  dut_board[0][0].lost + dut_board[0][1].lost
                  ));
    if (first_linkerror[1] < g_link[0].u_channel.zeroed_cycle)
      report_error("side B requested LinkError before the cleared header");
    wait_format(FMT_68B, STACKS, 40000, "restart after LinkError");
    expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end else begin
    waited = 0;
    while ((tx_check[1].nak_headers == naks_before || tx_check[0].replays == replays_before) &&
           waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (tx_check[1].nak_headers == naks_before)
      finish_test(1'b0, "side B sent no Nak after the cleared header");
    if (tx_check[0].replays == replays_before)
      finish_test(1'b0, "side A did not replay after the Nak");
    $display("[%0d] Nak from B and replay from A", cycle);

    // CRC error on side B
    apb_read(1, BKD_REG_CE_STATUS, status);
    apb_read(1, BKD_REG_CE_LOG, log_value);
    $display("  side 1 CE_STATUS %08h CE_LOG %08h", status, log_value);
    if (!status[BKD_CE_CRC])
      report_error($sformatf("side B CE_STATUS %08h after the cleared header, no CE CRC", status));
    if (!log_value[BKD_LOG_VALID_BIT] || log_value[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] != 3'(BKD_CE_CRC)
        || log_value[BKD_LOG_HDR_LSB+:BKD_LOG_HDR_W] != 16'h0000)
      report_error($sformatf("side B CE_LOG %08h, expected CE CRC with header 0000h", log_value));
    read_counter(1, BKD_REG_CNT_CRC, "CRC error", status);
    if (status == 0) report_error("side B counts no CRC error after the cleared header");
  end

  wait_drain(200000);
  if (g_link[0].u_channel.headers_zeroed != 1)
    report_error($sformatf("%0d headers cleared, expected 1", g_link[0].u_channel.headers_zeroed));
  if (retry) for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Stall acknowledge time
// ============================================================================
// From the lclk in which rdi_pl_stallreq is 1 to the lclk in which
// rdi_lp_stallack is 1, in all lclk and in lclk with rdi_pl_trdy high. One
// phase holds rdi_pl_trdy at 1, the other draws its share from +TRDY_LOW to
// +TRDY_HIGH percent per stall. No bound is checked, but a stall left
// unacknowledged for +STALL_LIMIT lclk with rdi_pl_trdy high fails.
int unsigned stall_stream = bkd_seed("repair_stall");

task automatic stall_start(bit format2, bit retry);
  if (format2) begin
    f2_start(retry, 0);
  end else begin
    format_configure(6'(1 << (expect_format - 1)), retry, 1'b1);
    for (int x = 0; x < 2; x++) monitor[x].retry = retry;
    g_link[0].u_channel.header_offset = hdr_offset(expect_format);
    g_link[1].u_channel.header_offset = hdr_offset(expect_format);
    wait_format(expect_format, STACKS, 40000, "bring-up");
    for (int x = 0; x < 2; x++) begin
      expect_format_status(x, expect_format, retry, (STACKS == 2) ? 2'b11 : 2'b01);
    end
  end
endtask

int stall_open         [2] = '{0, 0};
int stall_elapsed      [2] = '{0, 0};
int stall_high         [2] = '{0, 0};
int stall_worst_all    [2] = '{0, 0};
int stall_worst_high   [2] = '{0, 0};
int stall_measured     [2] = '{0, 0};
int stall_limit = 1000;
bit stall_watch = 1'b0;

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (!stall_watch || !adapter_rst_n[x]) begin
      stall_open[x] = 0;
    end else if (rdi_pl_stallreq[x] && !rdi_lp_stallack[x]) begin
      if (!stall_open[x]) begin
        stall_open[x]    = 1;
        stall_elapsed[x] = 0;
        stall_high[x]    = 0;
      end
      stall_elapsed[x]++;
      if (rdi_pl_trdy[x]) stall_high[x]++;
      if (stall_high[x] == stall_limit + 1)
        report_error($sformatf(
                     "side %0d: no stall acknowledge within %0d lclk with rdi_pl_trdy high, lclk %0d",
                     x,
                     stall_limit,
                     cycle
                     ));
    end else if (stall_open[x]) begin
      stall_open[x] = 0;
      if (rdi_lp_stallack[x]) begin
        stall_measured[x]++;
        if (stall_elapsed[x] > stall_worst_all[x]) stall_worst_all[x] = stall_elapsed[x];
        if (stall_high[x] > stall_worst_high[x]) stall_worst_high[x] = stall_high[x];
      end
    end
  end
end

task automatic stall_phase(int stalls, int trdy_low, int trdy_high, string what);
  int percent;
  int retrains_before;
  int worst_all;
  int worst_high;
  for (int x = 0; x < 2; x++) begin
    stall_worst_all[x]  = 0;
    stall_worst_high[x] = 0;
    stall_measured[x]   = 0;
  end
  stall_watch = 1'b1;

  for (int round = 0; round < stalls; round++) begin
    percent                          = bkd_range(stall_stream, trdy_high, trdy_low);
    g_link[0].u_channel.trdy_percent = percent;
    g_link[1].u_channel.trdy_percent = percent;
    wait_cycles(bkd_range(stall_stream, 160, 60));
    retrains_before = u_phy.retrains;
    u_phy.request_retrain();
    wait_retrain(retrains_before, "stall");
    if (error_count > 0) break;
  end
  stall_watch = 1'b0;

  worst_all   = 0;
  worst_high  = 0;
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d, %s: %0d stalls, at most %0d lclk, %0d with rdi_pl_trdy high", x, what,
             stall_measured[x], stall_worst_all[x], stall_worst_high[x]);
    if (error_count == 0 && stall_measured[x] < stalls)
      report_error($sformatf(
                   "side %0d, %s: %0d of %0d stalls measured", x, what, stall_measured[x], stalls));
    if (stall_worst_all[x] > worst_all) worst_all = stall_worst_all[x];
    if (stall_worst_high[x] > worst_high) worst_high = stall_worst_high[x];
  end
  $display("BKD_STALL %0d bytes format %0d %s: worst %0d lclk, %0d with rdi_pl_trdy high",
           RDI_BYTES, g_link[0].u_channel.format == FMT_68B ? 2 : expect_format, what, worst_all,
           worst_high);
endtask

task automatic test_repair_stall_measure();
  int stalls;
  int trdy_low;
  int trdy_high;
  stalls    = 40;
  trdy_low  = 30;
  trdy_high = 60;
  void'($value$plusargs("STALLS=%d", stalls));
  void'($value$plusargs("TRDY_LOW=%d", trdy_low));
  void'($value$plusargs("TRDY_HIGH=%d", trdy_high));
  void'($value$plusargs("STALL_LIMIT=%d", stall_limit));
  stall_start($test$plusargs("F2"), 1'b1);
  start_sources(3, 1 << 20, 100);
  wait_until_sent(0, 0, 40, 50000, "traffic");

  stall_phase(stalls, 100, 100, "rdi_pl_trdy held at 1");
  stall_phase(stalls, trdy_low, trdy_high, $sformatf("rdi_pl_trdy %0d to %0d%%", trdy_low, trdy_high
              ));

  g_link[0].u_channel.trdy_percent = 100;
  g_link[1].u_channel.trdy_percent = 100;
  repair_stop_sources();
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_repair_f2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_f2_zero_header": test_repair_f2_zero_header();
    "repair_stall_measure":  test_repair_stall_measure();
    default:                 found = 1'b0;
  endcase
endtask
