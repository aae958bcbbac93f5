// ============================================================================
// bkd_tb_tests_lm_period.svh : LinkMgmt messages across Active periods
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Sideband record
// ============================================================================
// Each side's Active entry count follows its registered RDI status, the RDI
// state of the previous lclk. Every word on a sideband line carries the
// sender's count along, so that its arrival can be placed in the receiver's
// Active periods.
typedef struct {
  logic [31:0] word;
  int          count;
} lm_word_t;

logic     [3:0] lm_status      [2] = '{BKD_ST_RESET, BKD_ST_RESET};
int             lm_entries     [2] = '{0, 0};
lm_word_t       lm_line        [2]                                 [$];

// Arrivals of an earlier Active period, Reqs that replace a kept Req of
// another period, and Req or Rsp Active counts that differ from the sender's
int             lm_late_reqs   [2] = '{0, 0};
int             lm_late_rsps   [2] = '{0, 0};
int             lm_replaced    [2] = '{0, 0};
int             lm_kept        [2]                                 [2] = '{'{-1, -1}, '{-1, -1}};
int             lm_count_errors[2] = '{0, 0};
string          lm_count_first [2] = '{"", ""};

function automatic bit lm_active_word(logic [31:0] word, output bit request, output int stack);
  request = word[31:24] == BKD_SB_LM_REQ_S0 || word[31:24] == BKD_SB_LM_REQ_S1;
  stack   = (word[31:24] == BKD_SB_LM_REQ_S1 || word[31:24] == BKD_SB_LM_RSP_S1) ? 1 : 0;
  return word[31:24] inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S0,
                             BKD_SB_LM_RSP_S1} && word[23:16] == 8'(BKD_ST_ACTIVE);
endfunction

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    lm_word_t arrival;
    bit       request;
    int       stack;

    // Arrival at side x
    if (sb_line_valid[x] && lm_line[1-x].size() > 0) begin
      arrival = lm_line[1-x].pop_front();
      if (lm_active_word(arrival.word, request, stack)) begin
        if (lm_status[x] == BKD_ST_ACTIVE && arrival.count != lm_entries[x]) begin
          if (request) lm_late_reqs[x]++;
          else lm_late_rsps[x]++;
          $display("[%0d] side %0d takes %08h of Active period %0d in period %0d", cycle, x,
                   arrival.word, arrival.count, lm_entries[x]);
        end
        if (request && lm_status[x] != BKD_ST_ACTIVE) begin
          if (lm_kept[x][stack] >= 0 && lm_kept[x][stack] != arrival.count) begin
            lm_replaced[x]++;
            $display(
                "[%0d] side %0d out of Active takes %08h of period %0d after one of period %0d",
                cycle, x, arrival.word, arrival.count, lm_kept[x][stack]);
          end
          lm_kept[x][stack] = arrival.count;
        end
      end
    end

    // Sent by side x
    if (adapter_rst_n[x] && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x]) begin
      lm_line[x].push_back('{rdi_lp_sb_data[x], lm_entries[x]});
      if (lm_active_word(
              rdi_lp_sb_data[x], request, stack
          ) && rdi_lp_sb_data[x][15:0] != 16'(lm_entries[x] % 256)) begin
        lm_count_errors[x]++;
        if (lm_count_first[x] == "")
          lm_count_first[x] = $sformatf(
              "side %0d sent %08h in Active period %0d, lclk %0d",
              x,
              rdi_lp_sb_data[x],
              lm_entries[x],
              cycle
          );
      end
    end

    // Registered RDI status and Active entries
    if (rdi_pl_state_sts[x] == BKD_ST_RESET || !adapter_rst_n[x]) lm_entries[x] = 0;
    else if (rdi_pl_state_sts[x] == BKD_ST_ACTIVE && lm_status[x] != BKD_ST_ACTIVE) lm_entries[x]++;
    if (rdi_pl_state_sts[x] == BKD_ST_ACTIVE) lm_kept[x] = '{-1, -1};
    lm_status[x] = rdi_pl_state_sts[x];
  end
end

// ============================================================================
// LSM return bound
// ============================================================================
// Once both RDIs are Active, every LSM of both sides must be Active within
// lm_return_bound lclk. The longest wait and the number of returns are kept.
bit lm_return_watch = 1'b0;
int lm_return_bound = 0;
int lm_return_wait = 0;
int lm_return_wait_max = 0;
int lm_return_count = 0;

always @(posedge clk) begin
  if (lm_return_watch) begin
    if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE || rdi_pl_state_sts[1] != BKD_ST_ACTIVE) begin
      lm_return_wait = 0;
    end else if (!stacks_active(0) || !stacks_active(1)) begin
      lm_return_wait++;
      if (lm_return_wait > lm_return_wait_max) lm_return_wait_max = lm_return_wait;
    end else if (lm_return_wait > 0) begin
      lm_return_count++;
      lm_return_wait = 0;
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================
// Sideband line from side x
function automatic void lm_hold(int x, bit hold);
  if (x == 0) g_link[0].u_sideband.hold = hold;
  else g_link[1].u_sideband.hold = hold;
endfunction

// Formats, retry and parity written while the PHY trains; the LSM bound
// covers a Req and a Rsp on both lines and the entry skew
task automatic lm_setup(logic [5:0] formats, bit retry);
  int latency_ab;
  int latency_ba;
  format_configure(formats, retry, 1'b1);
  for (int x = 0; x < 2; x++) monitor[x].retry = retry;
  latency_ab = g_link[0].u_sideband.latency;
  latency_ba = g_link[1].u_sideband.latency;
  lm_return_bound   = 2 * (latency_ab + latency_ba) + ((u_phy.skew < 0) ? -u_phy.skew : u_phy.skew) + 64;
  wait_link_up(40000, "bring-up");
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);
  lm_return_watch = 1'b1;
endtask

// Side x's RDI pin status reaches or leaves Active
task automatic lm_wait_rdi(int x, bit active, string what);
  int waited;
  waited = 0;
  while ((rdi_pl_state_sts[x] == BKD_ST_ACTIVE) != active && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) finish_test(1'b0, {what, ": RDI state not reached"});
endtask

// LM Req or Rsp Active of every stack taken on side x's sideband pins
task automatic lm_wait_sent(int x, bit request, string what);
  bit [1:0] seen;
  int       waited;
  seen   = '0;
  waited = 0;
  while (seen != ((STACKS == 2) ? 2'b11 : 2'b01) && waited < 20000) begin
    bit is_request;
    int stack;
    @(posedge clk);
    waited++;
    if (rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x] && lm_active_word(
            rdi_lp_sb_data[x], is_request, stack
        ) && is_request == request)
      seen[stack] = 1'b1;
  end
  if (waited >= 20000) finish_test(1'b0, {what, ": LinkMgmt messages not sent"});
endtask

// Retrain taken by the PHY at its next Active lclk
task automatic lm_retrain();
  @(negedge clk);
  u_phy.request_retrain();
endtask

// Final checks, the stimulus count last so that a design fault shows first
task automatic lm_finish(int returns, int late_reqs, int late_rsps, int replaced);
  wait_link_up(40000, "final return to Active");
  wait_drain(400000);
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS SB_UNEXP");
    expect_register(x, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_LSM_TIMEOUT, 0, "UE_STATUS LSM_TIMEOUT");
  end
  $display("  LSM returns %0d, longest wait %0d lclk, bound %0d", lm_return_count,
           lm_return_wait_max, lm_return_bound);
  if (lm_return_count < returns)
    report_error($sformatf(
                 "LSMs returned to Active %0d times, expected %0d", lm_return_count, returns));
  if (lm_return_wait_max > lm_return_bound)
    report_error(
        $sformatf(
        "LSMs Active %0d lclk after both RDIs, bound %0d", lm_return_wait_max, lm_return_bound));
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d took %0d Reqs and %0d Rsps of an earlier period, %0d Reqs replaced", x,
             lm_late_reqs[x], lm_late_rsps[x], lm_replaced[x]);
    if (lm_count_errors[x] > 0)
      report_error(
          $sformatf(
          "%0d LinkMgmt Active counts wrong, first: %s", lm_count_errors[x], lm_count_first[x]));
  end
  if (lm_late_reqs[0] < late_reqs || lm_late_rsps[0] < late_rsps || lm_replaced[0] < replaced)
    report_error($sformatf(
                 "stimulus missed: A took %0d Reqs and %0d Rsps late and replaced %0d, expected %0d, %0d and %0d",
                 lm_late_reqs[0],
                 lm_late_rsps[0],
                 lm_replaced[0],
                 late_reqs,
                 late_rsps,
                 replaced
                 ));
endtask

// ============================================================================
// Req and Rsp of an earlier period taken in a shorter one
// ============================================================================
// Retry off, A's protocol layer offers flits in every lclk and B sends none.
// After a Retrain the line from B is held from B's entry to Active. Once B
// has sent LM Rsp Active the PHY retrains again, and the line is released
// when A is back in Active with its new Reqs on the pins. B's Req and Rsp
// then arrive in A's next Active period, which A enters first. They must
// not start A's transmitter, or its beats reach B's RDI in Retrain.
task automatic test_lm_stale_rsp();
  int rounds;
  rounds = 2;
  void'($value$plusargs("ROUNDS=%d", rounds));
  lm_setup(6'(1 << (expect_format - 1)), 1'b0);
  start_sources(1, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  repeat (rounds) begin
    lm_retrain();
    lm_wait_rdi(0, 1'b0, "first Retrain");
    lm_wait_rdi(1, 1'b1, "B back in Active");
    lm_hold(1, 1'b1);
    lm_wait_sent(1, 1'b0, "B's Rsp Active");
    lm_retrain();
    lm_wait_rdi(0, 1'b0, "second Retrain");
    lm_wait_rdi(0, 1'b1, "A back in Active");
    lm_wait_sent(0, 1'b1, "A's new Req Active");
    lm_hold(1, 1'b0);
    wait_link_up(20000, "return after the held messages");
    wait_until_sent(0, 0, source[0][0].sent + 20, 50000, "traffic after the return");
  end
  lm_finish(rounds, 0, rounds, 0);
endtask

// ============================================================================
// Rsps of an earlier period close the new handshakes
// ============================================================================
// Retry on, both sides send. B's Rsps Active of one period are held on the
// line through a Retrain and released once A's new Reqs are on the pins.
// They must neither close A's new handshakes nor make B's Rsps of the new
// period unexpected.
task automatic test_lm_stale_close();
  int rounds;
  rounds = 2;
  void'($value$plusargs("ROUNDS=%d", rounds));
  lm_setup(6'b111100, 1'b1);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  repeat (rounds) begin
    lm_retrain();
    lm_wait_rdi(0, 1'b0, "first Retrain");
    lm_wait_rdi(1, 1'b1, "B back in Active");
    lm_hold(1, 1'b1);
    lm_wait_sent(1, 1'b0, "B's Rsps Active");
    lm_retrain();
    lm_wait_rdi(1, 1'b0, "second Retrain");
    lm_wait_rdi(0, 1'b1, "A back in Active");
    lm_wait_sent(0, 1'b1, "A's new Reqs Active");
    lm_hold(1, 1'b0);
    wait_link_up(20000, "return after the held messages");
    wait_until_sent(0, 0, source[0][0].sent + 20, 50000, "traffic after the return");
  end
  lm_finish(rounds, 0, rounds * STACKS, 0);
endtask

// ============================================================================
// A kept Req replaced by the partner's new one
// ============================================================================
// Parity on, retry on. The PHY moves A out of Active first and B into Active
// first. B's Req Active of one period is held until A's RDI has left Active,
// and B's Req of the next period arrives while A's RDI is still in Retrain.
// The second Req replaces the kept one and is not unexpected.
task automatic test_lm_kept_req();
  int rounds;
  rounds = 2;
  void'($value$plusargs("ROUNDS=%d", rounds));
  lm_setup(6'(1 << (expect_format - 1)), 1'b1);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  enable_parity((parity_n > 0) ? parity_n : 1);

  repeat (rounds) begin
    lm_retrain();
    lm_wait_rdi(1, 1'b0, "first Retrain");
    lm_wait_rdi(1, 1'b1, "B back in Active");
    lm_hold(1, 1'b1);
    lm_wait_sent(1, 1'b1, "B's Req Active");
    lm_wait_rdi(0, 1'b1, "A back in Active");
    lm_retrain();
    lm_wait_rdi(0, 1'b0, "second Retrain");
    @(negedge clk);
    lm_hold(1, 1'b0);
    wait_link_up(20000, "return after the held Req");
    wait_until_sent(0, 0, source[0][0].sent + 20, 50000, "traffic after the return");
  end
  lm_finish(rounds, 0, 0, rounds);
endtask

task automatic run_tests_lm_period(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_stale_rsp":   test_lm_stale_rsp();
    "lm_stale_close": test_lm_stale_close();
    "lm_kept_req":    test_lm_kept_req();
    default:          found = 1'b0;
  endcase
endtask
