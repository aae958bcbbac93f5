// ============================================================================
// bkd_tb_tests_repair_f2.svh : Format 2 flits whose header reads zero
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// CRC-bad Format 2 flit whose header reads zero
// ============================================================================
// A payload flit from A loses every set bit of its header on the channel,
// +ZERO_SKIP payload flits after a quarter of the traffic. +ZERO_ALIGNED
// takes only a flit whose next beat starts with a later flit, where a
// receiver that reads the header as an all-zero one realigns at once and
// loses the flits up to it with no error. With retry off B must report UE CRC
// or UE REALIGN and request LinkError, and with retry on it must send a Nak
// that A answers with a replay, and every flit must be delivered.
task automatic test_repair_f2_zero_header();
  bit          retry;
  int          waited;
  int          skip;
  int          naks_before;
  int          replays_before;
  logic [31:0] status;
  logic [31:0] log_value;
  logic [31:0] allowed;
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
    // The reference receiver also reads the cleared header as an all-zero one
    // and can realign past flits with no error. The LinkError may take every
    // flit still pending, so they are marked here and the loss is judged by
    // the error status and the LinkError request.
    for (int s = 0; s < 2; s++) begin
      dut_board[0][s].mark_lossy();
      model_board[0][s].mark_lossy();
    end

    waited = 0;
    while (first_linkerror[1] < 0 && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    apb_read(1, BKD_REG_UE_STATUS, status);
    apb_read(1, BKD_REG_UE_LOG, log_value);
    $display("  side 1 UE_STATUS %08h UE_LOG %08h, rdi_lp_linkerror from lclk %0d", status,
             log_value, first_linkerror[1]);
    allowed = (32'd1 << BKD_UE_CRC) | (32'd1 << BKD_UE_REALIGN);
    if ((status & allowed) == 0 || (status & ~allowed) != 0)
      report_error($sformatf(
                   "side B UE_STATUS %08h after the cleared header, expected UE CRC or UE REALIGN alone",
                   status
                   ));
    if (!log_value[BKD_LOG_VALID_BIT] || !allowed[log_value[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W]])
      report_error($sformatf("side B UE_LOG %08h holds neither UE CRC nor UE REALIGN", log_value));
    else if (log_value[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] == 3'(BKD_UE_CRC) && log_value[15:0] != 0)
      report_error($sformatf("side B logs UE CRC with header %04h, received 0000h", log_value[15:0]
                   ));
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

    // A realignment after the cleared header sets no CE CRC, so CE_STATUS and
    // CNT_CRC are printed only
    apb_read(1, BKD_REG_CE_STATUS, status);
    $display("  side 1 CE_STATUS %08h", status);
    read_counter(1, BKD_REG_CNT_CRC, "CRC error", status);
  end

  wait_drain(200000);
  if (g_link[0].u_channel.headers_zeroed != 1)
    report_error($sformatf("%0d headers cleared, expected 1", g_link[0].u_channel.headers_zeroed));
  if (retry) for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_repair_f2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_f2_zero_header": test_repair_f2_zero_header();
    default:                 found = 1'b0;
  endcase
endtask
