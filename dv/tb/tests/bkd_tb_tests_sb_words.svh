// ============================================================================
// bkd_tb_tests_sb_words.svh : sideband words sent through a held-back bring-up
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top.

// ============================================================================
// Monitor counts
// ============================================================================
localparam longint SB_STALL_PERIOD = 4 * LCLK_KHZ;

function automatic int sb_taken(int x, bkd_tb_sb_pkg::sb_kind_e kind);
  return (x == 0) ? g_side[0].u_sb_mon.taken[kind] : g_side[1].u_sb_mon.taken[kind];
endfunction

function automatic void sb_show_counts();
  for (int x = 0; x < 2; x++) begin
    string line;
    line = "";
    for (int k = 0; k < int'(bkd_tb_sb_pkg::SB_KINDS); k++) begin
      bkd_tb_sb_pkg::sb_kind_e kind;
      kind = bkd_tb_sb_pkg::sb_kind_e'(k);
      if (sb_taken(x, kind) > 0)
        line = {line, $sformatf(" %s %0d", kind.name(), sb_taken(x, kind))};
    end
    $display("  side %0d sideband words taken:%s", x, line);
  end
endfunction

// ============================================================================
// Held-back exchange, Retrain with parity and traffic
// ============================================================================
// Side A sets CTRL.HOLDBACK while its RDI trains, so its first words are
// AdvCap stalls. The first must be offered within a stall period of A's RDI
// Active entry, and three of them, each read exactly 01010000h, one stall
// period apart by the lclk each was first offered. After the release the
// link comes up, parity is set up in a Retrain, and traffic runs. A must
// have sent exactly those three stalls and a word of every kind that this
// run makes it send, and neither side may log SB_UNEXP.
task automatic test_sb_words();
  localparam logic [31:0] STALL_WORD = {BKD_SB_ADVCAP, BKD_SB_SUB_STALL, 16'h0000};
  logic                    [31:0] value;
  logic                    [31:0] stall_word [$];
  longint                         stall_cycle[$];
  longint                         active_at;
  bit                             held;
  int                             waited;
  int                             stalls_a;
  int                             stalls_b;
  bkd_tb_sb_pkg::sb_kind_e        expected   [$];

  apb_read(0, BKD_REG_CTRL, value);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
  apb_write(0, BKD_REG_CTRL, value);

  // A's RDI Active entry
  waited = 0;
  while (rdi_pl_state_sts[0] != BKD_ST_ACTIVE && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE) finish_test(1'b0, "A's RDI did not reach Active");
  active_at = cycle;

  // Stalls by the lclk in which each is first offered at A's port
  held      = 1'b0;
  while (stall_cycle.size() < 3 && cycle < active_at + 3 * SB_STALL_PERIOD) begin
    @(posedge clk);
    if (rdi_lp_sb_valid[0] && !held &&
        rdi_lp_sb_data[0][31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_STALL}) begin
      stall_cycle.push_back(cycle);
      stall_word.push_back(rdi_lp_sb_data[0]);
    end
    held = rdi_lp_sb_valid[0] && !rdi_pl_sb_ready[0];
  end

  // The monitors count on the edge that ended the loop, so their counts are
  // read half an lclk later
  @(negedge clk);
  if (stall_cycle.size() < 3)
    finish_test(1'b0, $sformatf(
                "A offered %0d AdvCap stalls in %0d lclk of RDI Active",
                stall_cycle.size(),
                3 * SB_STALL_PERIOD
                ));
  if (sb_taken(0, bkd_tb_sb_pkg::SB_ADVCAP) != 0)
    finish_test(1'b0, "A sent AdvCap before its stalls, CTRL.HOLDBACK was set too late");
  $display(
      "  A's RDI Active at lclk %0d, AdvCap stalls offered at lclk %0d, %0d and %0d, the period is %0d lclk",
      active_at, stall_cycle[0], stall_cycle[1], stall_cycle[2], SB_STALL_PERIOD);
  if (stall_cycle[0] - active_at >= SB_STALL_PERIOD)
    report_error($sformatf(
                 "A's first AdvCap stall came %0d lclk after its RDI Active entry",
                 stall_cycle[0] - active_at
                 ));
  foreach (stall_word[i]) begin
    if (stall_word[i] != STALL_WORD)
      report_error($sformatf(
                   "A's AdvCap stall %0d reads %08h, expected %08h", i, stall_word[i], STALL_WORD));
    if (i > 0 && stall_cycle[i] - stall_cycle[i-1] != SB_STALL_PERIOD)
      report_error($sformatf(
                   "A's AdvCap stalls %0d and %0d are %0d lclk apart, expected %0d",
                   i - 1,
                   i,
                   stall_cycle[i] - stall_cycle[i-1],
                   SB_STALL_PERIOD
                   ));
  end
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PEX_DONE_BIT, 0,
                    "STATUS after the third stall");

  // Release, bring-up and parity set-up
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
  apb_write(0, BKD_REG_CTRL, value);
  wait_link_up(20000, "bring-up after the hold-back");
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS after bring-up");
  enable_parity(MODULES);
  start_sources(3, flits, 100);
  wait_drain(100000);
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS at the end");
  end

  // Kinds that A must have sent
  sb_show_counts();
  expected = '{
      bkd_tb_sb_pkg::SB_ADVCAP,
      bkd_tb_sb_pkg::SB_ADVCAP_STALL,
      bkd_tb_sb_pkg::SB_RX_RUN,
      bkd_tb_sb_pkg::SB_PAR_REQ,
      bkd_tb_sb_pkg::SB_PAR_ACK,
      bkd_tb_sb_pkg::SB_REQ_ACTIVE_S0,
      bkd_tb_sb_pkg::SB_RSP_ACTIVE_S0
  };
  if (STACKS == 2) begin
    expected.push_back(bkd_tb_sb_pkg::SB_REQ_ACTIVE_S1);
    expected.push_back(bkd_tb_sb_pkg::SB_RSP_ACTIVE_S1);
  end
  foreach (expected[i])
    if (sb_taken(0, expected[i]) == 0)
      report_error($sformatf("A's monitor counted no %s word taken", expected[i].name()));
  stalls_a = sb_taken(0, bkd_tb_sb_pkg::SB_ADVCAP_STALL);
  stalls_b = sb_taken(1, bkd_tb_sb_pkg::SB_ADVCAP_STALL);
  if (stalls_a != 3 || stalls_b != 0)
    report_error($sformatf(
                 "AdvCap stalls taken: %0d from A, %0d from B, expected 3 and 0", stalls_a, stalls_b
                 ));
endtask
