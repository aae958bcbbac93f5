// ============================================================================
// bkd_tb_tests_partner.svh : Partner model parity, PM, Disabled and hold-back
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// State request order
// ============================================================================
// A side asks the RDI for L1, L2, LinkReset or Disabled only while every
// enabled LSM of its own is already in that state (Disabled: all held, one
// of them in Disabled)
int partner_order_breaks = 0;

// The FDI status and the RDI request may change one lclk apart, so only a
// mismatch in two lclk running counts
task automatic partner_order_watch();
  logic [3:0] request;
  bit         held;
  bit         disabled;
  bit         same;
  bit         wrong_before[2];
  wrong_before = '{1'b0, 1'b0};
  forever begin
    @(posedge clk);
    for (int x = 0; x < 2; x++) begin
      bit wrong;
      if (!adapter_rst_n[x]) continue;
      request  = rdi_lp_state_req[x];
      held     = 1'b1;
      disabled = 1'b0;
      same     = 1'b1;
      for (int s = 0; s < STACKS; s++) begin
        logic [3:0] state;
        state = fdi_pl_state_sts[x][s*4+:4];
        if (state != BKD_ST_LINKRESET && state != BKD_ST_DISABLED) held = 1'b0;
        if (state == BKD_ST_DISABLED) disabled = 1'b1;
        if (state != request) same = 1'b0;
      end
      wrong = ((request == BKD_REQ_L1 || request == BKD_REQ_L2) && !same) ||
          (request == BKD_REQ_DISABLED && !(held && disabled)) ||
          (request == BKD_REQ_LINKRESET && !held);
      if (wrong && wrong_before[x]) begin
        partner_order_breaks++;
        report_error($sformatf(
                     "side %0d requests RDI state %h with its stacks in %h, lclk %0d",
                     x,
                     request,
                     fdi_pl_state_sts[x],
                     cycle
                     ));
      end
      wrong_before[x] = wrong;
    end
  end
endtask

task automatic partner_wait_rdi(logic [3:0] state, int limit, string what);
  int waited;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == state && rdi_pl_state_sts[1] == state) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    finish_test(1'b0, $sformatf(
                "%s: RDI %h %h, stacks %h %h, wanted RDI %h",
                what,
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1],
                state
                ));
endtask

task automatic partner_expect_state(logic [3:0] state, string what);
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_state_sts[x] != state || !link_all_stacks(x, state))
      report_error($sformatf(
                   "%s: side %0d RDI %h stacks %h, %h expected",
                   what,
                   x,
                   rdi_pl_state_sts[x],
                   fdi_pl_state_sts[x],
                   state
                   ));
    expect_register(x, BKD_REG_STATUS, 32'h0000_00FF, {24'd0, state, state}, what);
  end
endtask

task automatic partner_more_traffic(int count);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + count;
endtask

// ============================================================================
// Parity in Formats 3 to 6
// ============================================================================
// Each side checks the other's parity: with a clean channel both counters
// stay at 0, a flipped bit 0 of one parity byte is counted once against its
// module, and with +ERR_N both sides count.
// Channels are reached by a constant index only
function automatic void partner_flip_arm(int x, int flip_byte);
  if (x == 0) begin
    g_link[0].u_channel.parity_flip_byte = flip_byte;
    g_link[0].u_channel.parity_flip_skip = 1;
  end else begin
    g_link[1].u_channel.parity_flip_byte = flip_byte;
    g_link[1].u_channel.parity_flip_skip = 1;
  end
endfunction

function automatic int partner_flip_lane(int x);
  return (x == 0) ? g_link[0].u_channel.parity_flip_lane : g_link[1].u_channel.parity_flip_lane;
endfunction

task automatic partner_flip(int x, int flip_byte);
  int          module_index;
  int          waited;
  logic [31:0] start_count  [4];
  logic [31:0] value;
  for (int m = 0; m < 4; m++) apb_read(1 - x, BKD_REG_CNT_MOD_BASE + 12'(4 * m), start_count[m]);
  partner_flip_arm(x, flip_byte);
  waited = 0;
  while (partner_flip_lane(
      x
  ) < 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 200000) finish_test(1'b0, $sformatf("no parity slot from side %0d to flip", x));
  module_index = (partner_flip_lane(x) * 64 + flip_byte) / (RDI_BYTES / MODULES);
  $display("  side %0d parity byte %0d flipped in lane %0d, module %0d", x, flip_byte,
           partner_flip_lane(x), module_index);
  wait_cycles(50);
  for (int m = 0; m < 4; m++) begin
    apb_read(1 - x, BKD_REG_CNT_MOD_BASE + 12'(4 * m), value);
    if (value - start_count[m] != ((m == module_index) ? 1 : 0))
      report_error($sformatf(
                   "side %0d module %0d parity counter went from %0d to %0d, one flip on module %0d",
                   1 - x,
                   m,
                   start_count[m],
                   value,
                   module_index
                   ));
  end
endtask

task automatic test_partner_parity();
  int n;
  int flip_byte;
  int window_beats;
  int waited;
  n = (parity_n > 0) ? parity_n : 1;
  wait_link_up(20000, "bring-up");
  fork
    f2modes_slot_count(0);
    f2modes_slot_count(1);
  join_none
  enable_parity(n);
  window_beats = 1025 * n / S;
  start_sources(3, flits, 100);

  if (error_every == 0) begin
    waited = 0;
    while (!(g_link[0].u_channel.active_beats > 2 * window_beats + 4 &&
             g_link[1].u_channel.active_beats > 2 * window_beats + 4) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) finish_test(1'b0, "two parity windows each way never completed");
    wait_cycles(20);
    for (int x = 0; x < 2; x++) check_parity_counters(x, 0, 0);
    if ($value$plusargs("FLIP_BYTE=%d", flip_byte)) begin
      fork
        partner_flip(1, flip_byte);
        partner_flip(0, 63 - flip_byte);
      join
      for (int x = 0; x < 2; x++) begin
        apb_write(x, BKD_REG_CNT_PARITY, 32'd0);
        for (int m = 0; m < 4; m++) apb_write(x, BKD_REG_CNT_MOD_BASE + 12'(4 * m), 32'd0);
      end
      apb_write(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY);
    end
  end else begin
    g_link[0].u_channel.error_every = error_every;
    g_link[1].u_channel.error_every = error_every;
  end

  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  $display("  parity slots sent: %0d from A, %0d from B", f2modes_parity_slots[0],
           f2modes_parity_slots[1]);
  if (f2modes_parity_slots[0] == 0 || f2modes_parity_slots[1] == 0)
    report_error("a side sent no parity slot");
  for (int x = 0; x < 2; x++) begin
    logic [31:0] status;
    apb_read(x, BKD_REG_STATUS, status);
    if (!status[BKD_STATUS_PAR_TX_BIT] || !status[BKD_STATUS_PAR_RX_BIT])
      report_error($sformatf("side %0d STATUS %08h: parity not in effect at the end", x, status));
    if (error_every == 0) check_parity_counters(x, 0, 0);
    else expect_counter_range(x, BKD_REG_CNT_PARITY, "parity", 1, 'hFFFF);
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  if (error_every == 0)
    expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");
endtask

// ============================================================================
// L2
// ============================================================================
// L2 entry right behind traffic, an exit that +WAKE side asks for first,
// through RDI Reset and a new exchange, then an L2 Req from each side that
// the other side's protocol layer refuses. The session watch stays off,
// because both sides still deliver their receive FIFOs in L2 and only the
// RDI Reset on the way out drops what is left.
task automatic partner_l2_refused(int x);
  int waited;
  @(negedge clk);
  state_request[x][0] = BKD_REQ_L2;
  waited              = 0;
  while (fdi_pl_state_sts[x][3:0] != BKD_ST_PMNAK && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(1'b0, $sformatf(
                "side %0d stack 0 in state %h, Active.PMNAK expected", x, fdi_pl_state_sts[x][3:0]
                ));
  wait_cycles(20);
  @(negedge clk);
  state_request[x][0] = BKD_REQ_ACTIVE;
  waited              = 0;
  while (fdi_pl_state_sts[x][3:0] != BKD_ST_ACTIVE && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 2000) finish_test(1'b0, $sformatf("side %0d stack 0 stayed in Active.PMNAK", x));
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE) report_error("the RDI left Active after a PMNAK");
endtask

task automatic test_partner_l2();
  int first;
  int entries_before;
  int sent_in_l2     [2][2];
  first = 0;
  void'($value$plusargs("WAKE=%d", first));
  wait_link_up(20000, "bring-up");
  order_watch = 1'b1;
  fork
    partner_order_watch();
  join_none
  set_sinks(70);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  // Entry with both directions busy
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_L2);
  partner_wait_rdi(BKD_ST_L2, 50000, "L2 entry");
  for (int x = 0; x < 2; x++) begin
    if (tx_check[x].unacked != 0)
      report_error($sformatf(
                   "side %0d entered L2 with %0d flits unacknowledged", x, tx_check[x].unacked));
    for (int s = 0; s < STACKS; s++) sent_in_l2[x][s] = source[x][s].sent;
  end
  wait_cycles(50);
  partner_expect_state(BKD_ST_L2, "STATUS in L2");

  // One protocol layer wakes; the RDI stays in L2 until the other one does
  entries_before = u_phy.active_entries;
  @(negedge clk);
  link_set_requests(first, BKD_REQ_ACTIVE);
  wait_cycles(300);
  if (rdi_pl_state_sts[0] != BKD_ST_L2 || rdi_pl_state_sts[1] != BKD_ST_L2)
    report_error($sformatf(
                 "RDI left L2 with one protocol layer asleep: %h %h",
                 rdi_pl_state_sts[0],
                 rdi_pl_state_sts[1]
                 ));
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++)
      if (source[x][s].sent != sent_in_l2[x][s])
        report_error($sformatf("side %0d stack %0d took a flit in L2", x, s));
  @(negedge clk);
  link_set_requests(1 - first, BKD_REQ_ACTIVE);
  partner_wait_rdi(BKD_ST_RESET, 20000, "L2 exit through Reset");
  wait_link_up(40000, "L2 exit");
  if (u_phy.active_entries <= entries_before) report_error("L2 exit did not enter Active again");
  for (int x = 0; x < 2; x++) check_status(x, expect_format);
  set_sinks(100);
  partner_more_traffic(flits / 4);
  wait_drain(200000);

  // Refused by the other side's protocol layer, from each side
  partner_l2_refused(0);
  partner_l2_refused(1);
  partner_more_traffic(flits / 4);
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
  $display("  state request order breaks: %0d", partner_order_breaks);
endtask

// ============================================================================
// Disabled
// ============================================================================
// +FROM side's protocol layers ask for Disabled, the other side's +DELAY lclk
// later. With +MIXED the second stack asks for LinkReset, and Disabled must
// win on every LSM. The +FROM side then asks for Active alone, and the RDI
// must stay in Disabled until the other side asks too.
task automatic test_partner_disabled();
  int         from;
  int         delay;
  bit         mixed;
  logic [3:0] other;
  from  = 0;
  delay = 0;
  void'($value$plusargs("FROM=%d", from));
  void'($value$plusargs("DELAY=%d", delay));
  mixed = $test$plusargs("MIXED");
  if (mixed && STACKS != 2) finish_test(1'b0, "+MIXED needs two stacks");
  other = mixed ? BKD_REQ_LINKRESET : BKD_REQ_DISABLED;
  wait_link_up(20000, "bring-up");
  order_watch   = 1'b1;
  session_watch = 1'b1;
  fork
    partner_order_watch();
  join_none
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  @(negedge clk);
  state_request[from][0] = BKD_REQ_DISABLED;
  if (STACKS == 2) state_request[from][1] = other;
  if (delay > 0) wait_cycles(delay);
  @(negedge clk);
  state_request[1-from][0] = BKD_REQ_DISABLED;
  if (STACKS == 2) state_request[1-from][1] = other;
  partner_wait_rdi(BKD_ST_DISABLED, 20000, "Disabled entry");
  wait_cycles(200);
  partner_expect_state(BKD_ST_DISABLED, "STATUS in Disabled");
  if (u_phy.link_errors != 0) report_error("LinkError on the way to Disabled");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");

  // Leave in two steps
  @(negedge clk);
  link_set_requests(from, BKD_REQ_ACTIVE);
  wait_cycles(300);
  if (rdi_pl_state_sts[0] != BKD_ST_DISABLED || rdi_pl_state_sts[1] != BKD_ST_DISABLED)
    report_error($sformatf(
                 "RDI left Disabled with one protocol layer still in it: %h %h",
                 rdi_pl_state_sts[0],
                 rdi_pl_state_sts[1]
                 ));
  @(negedge clk);
  link_set_requests(1 - from, BKD_REQ_ACTIVE);
  wait_link_up(40000, "restart after Disabled");
  for (int x = 0; x < 2; x++) check_status(x, expect_format);
  set_sinks(100);
  partner_more_traffic(flits / 4);
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  $display("  state request order breaks: %0d", partner_order_breaks);
endtask

// ============================================================================
// Advertisement hold-back
// ============================================================================
// +HOLD side holds its AdvCap back for +HOLD_MS ms. The other side must see
// an AdvCap stall soon after the RDI enters Active and then one every 4 ms,
// and neither side times out. With +EXPIRE the line from the holding side
// is held after the first stall, so the other side's exchange timer runs
// out between 8 and 12 ms after it (the partner model counts 10 ms).
task automatic test_partner_holdback();
  logic   [31:0] value;
  int            hold;
  int            other;
  int            hold_ms;
  bit            expire;
  longint        period;
  longint        active_at;
  longint        last;
  longint        lapse;
  int            waited;
  hold    = 0;
  hold_ms = 30;
  void'($value$plusargs("HOLD=%d", hold));
  void'($value$plusargs("HOLD_MS=%d", hold_ms));
  expire = $test$plusargs("EXPIRE");
  other  = 1 - hold;
  period = 4 * longint'(LCLK_KHZ);
  apb_read(hold, BKD_REG_CTRL, value);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
  apb_write(hold, BKD_REG_CTRL, value);
  if (rdi_pl_state_sts[hold] == BKD_ST_ACTIVE)
    finish_test(1'b0, "the RDI was Active before the hold-back was written");

  waited = 0;
  while (rdi_pl_state_sts[hold] != BKD_ST_ACTIVE && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  active_at = cycle;
  while (stall_arrivals[other].size() == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) finish_test(1'b0, "no AdvCap stall reached the other side");
  $display("  first stall reached side %0d %0d lclk after side %0d entered Active", other,
           stall_arrivals[other][0] - active_at, hold);
  if (stall_arrivals[other][0] - active_at > 100)
    report_error("the first AdvCap stall was not sent at once");

  if (!expire) begin
    link_errors_allowed = 0;
    wait_cycles(hold_ms * LCLK_KHZ);
    for (int i = 1; i < stall_arrivals[other].size(); i++)
    if (stall_arrivals[other][i] - stall_arrivals[other][i-1] != period)
      report_error($sformatf(
                   "stalls %0d and %0d reached side %0d %0d lclk apart, 4 ms is %0d",
                   i - 1,
                   i,
                   other,
                   stall_arrivals[other][i] - stall_arrivals[other][i-1],
                   period
                   ));
    $display("  %0d stalls in %0d ms", stall_arrivals[other].size(), hold_ms);
    if (stall_arrivals[other].size() < hold_ms / 4)
      report_error($sformatf("only %0d stalls in %0d ms", stall_arrivals[other].size(), hold_ms));
    if (link_received(other, {BKD_SB_ADVCAP, BKD_SB_SUB_CAP}, 0))
      report_error("AdvCap sent while it was held back");
    if (first_linkerror[0] >= 0 || first_linkerror[1] >= 0)
      report_error("LinkError requested during the hold-back");
    for (int x = 0; x < 2; x++) begin
      expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
      expect_register(x, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PEX_DONE_BIT, 0, "STATUS");
    end
    value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
    apb_write(hold, BKD_REG_CTRL, value);
    wait_link_up(20000, "bring-up after the hold-back");
  end else begin
    link_errors_allowed = 1;
    link_hold_line_to(other, 1'b1);
    last   = stall_arrivals[other][0];
    waited = 0;
    while (first_linkerror[other] < 0 && waited < 4 * period) begin
      @(posedge clk);
      waited++;
    end
    if (first_linkerror[other] < 0) finish_test(1'b0, "no LinkError after the exchange timeout");
    lapse = first_linkerror[other] - last;
    $display("  side %0d requested LinkError %0d lclk after the last stall (8 ms is %0d lclk)",
             other, lapse, 2 * period);
    if (lapse < 2 * period || lapse > 3 * period + 4)
      report_error($sformatf("exchange timeout after %0d lclk, outside 8 to 12 ms", lapse));
    if (PARTNER == 1 && other == 1 && (lapse < 5 * period / 2 || lapse > 5 * period / 2 + 4))
      report_error($sformatf("partner model timed out after %0d lclk, not 10 ms", lapse));

    // Restart without the hold-back, released before the RDI is Active again
    value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
    apb_write(hold, BKD_REG_CTRL, value);
    link_hold_line_to(other, 1'b0);
    expect_register(other, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT,
                    32'd1 << BKD_UE_PEX_TIMEOUT, "UE_STATUS");
    expect_register(hold, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT, 0, "UE_STATUS");
    apb_write(other, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT);
    wait_link_up(40000, "restart after the exchange timeout");
  end
  for (int x = 0; x < 2; x++) check_status(x, expect_format);
  start_sources(3, flits, 100);
  wait_drain(100000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_partner(input string name, output bit found);
  found = 1'b1;
  case (name)
    "partner_parity":   test_partner_parity();
    "partner_l2":       test_partner_l2();
    "partner_disabled": test_partner_disabled();
    "partner_holdback": test_partner_holdback();
    default:            found = 1'b0;
  endcase
endtask
