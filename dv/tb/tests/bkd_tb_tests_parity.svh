// ============================================================================
// bkd_tb_tests_parity.svh : Runtime parity tests
// ============================================================================

task automatic test_parity();
  int trdy_percent;
  int flip_byte;
  int flip_skip;
  int module_index;
  int window_beats;
  int waited;
  wait_link_up(20000, "bring-up");
  enable_parity(parity_n);
  window_beats = 1025 * parity_n / S;

  // PHY backpressure once the link is up, so the handshake keeps its NOP spacing
  if ($value$plusargs("TRDY_PCT=%d", trdy_percent)) begin
    g_link[0].u_channel.trdy_percent = trdy_percent;
    g_link[1].u_channel.trdy_percent = trdy_percent;
  end
  start_sources(3, flits, 100);

  waited = 0;
  while (g_link[0].u_channel.active_beats < 2 * window_beats + 4 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 200000) finish_test(1'b0, "two parity windows never completed");
  wait_cycles(20);
  for (int x = 0; x < 2; x++) check_parity_counters(x, 0, 0);
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");

  if ($value$plusargs("FLIP_BYTE=%d", flip_byte)) begin
    flip_skip = 1;
    void'($value$plusargs("FLIP_SKIP=%d", flip_skip));
    g_link[0].u_channel.parity_flip_byte = flip_byte;
    g_link[0].u_channel.parity_flip_skip = flip_skip;
    waited                               = 0;
    while (g_link[0].u_channel.parity_flip_lane < 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) finish_test(1'b0, "no parity slot to flip");
    module_index = (g_link[0].u_channel.parity_flip_lane * 64 + flip_byte) / (RDI_BYTES / MODULES);
    $display("  bit 0 of byte %0d flipped in lane %0d, module %0d", flip_byte,
             g_link[0].u_channel.parity_flip_lane, module_index);
    wait_cycles(50);
    check_parity_counters(1, module_index, 1);
    expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 32'd1 << BKD_CE_PARITY,
                    "CE_STATUS");
  end
  wait_drain(400000);
  check_parity_counters(0, 0, 0);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// After the first parity slot at S = 4, N = 1 every flit straddles two
// beats, so the retrain stall meets a stream that cannot pause at once
task automatic test_parity_retrain();
  int waited;
  wait_link_up(20000, "bring-up");
  enable_parity(1);
  start_sources(3, flits, 100);
  waited = 0;
  while (!(g_link[0].u_channel.active_beats > 1025 / S + 8 &&
           g_link[0].u_channel.block_in_flit != 0) && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 100000) finish_test(1'b0, "stream never reached a flit across beats");
  $display("  retrain at beat %0d since Active entry, block %0d of a flit",
           g_link[0].u_channel.active_beats, g_link[0].u_channel.block_in_flit);
  u_phy.request_retrain();
  wait_retrain(1, "retrain with the flit grid moved");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    check_parity_counters(x, 0, 0);
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// Parity on, then L1 entry and exit in the middle of saturated traffic.
// Parity must be in effect again after the exit, on both sides, with the
// monitors still expecting the slots.
task automatic test_parity_l1();
  logic [31:0] status_mask;
  int          waited;
  int          window_beats;
  wait_link_up(20000, "bring-up");
  enable_parity(parity_n > 0 ? parity_n : 1);
  window_beats = 1025 * monitor[0].parity_n / S;
  status_mask  = (32'd1 << BKD_STATUS_PAR_TX_BIT) | (32'd1 << BKD_STATUS_PAR_RX_BIT);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 100000, "traffic");

  // L1 right behind the traffic
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) && waited < 50000)
  begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 50000)
    finish_test(1'b0, $sformatf(
                "L1 not entered: RDI %h %h, stacks %h %h",
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));
  wait_cycles(100);
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_STATUS, status_mask, status_mask, "STATUS in L1");
  if (error_count > 0) finish_test(1'b0, {"parity not kept across L1: ", first_error});

  // Exit, then two parity windows each way
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  wait_link_up(20000, "L1 exit");
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_STATUS, status_mask, status_mask, "STATUS after L1");
  waited = 0;
  while (!(g_link[0].u_channel.active_beats > 2 * window_beats + 4 &&
           g_link[1].u_channel.active_beats > 2 * window_beats + 4) && waited < 400000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 400000 || rdi_pl_state_sts[0] != BKD_ST_ACTIVE)
    finish_test(1'b0, "two parity windows did not pass after the L1 exit, raise +FLITS");
  wait_drain(400000);
  for (int x = 0; x < 2; x++) begin
    check_parity_counters(x, 0, 0);
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask
