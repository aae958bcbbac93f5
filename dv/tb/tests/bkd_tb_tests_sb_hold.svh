// ============================================================================
// bkd_tb_tests_sb_hold.svh : LinkMgmt words during a held-back exchange
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Bounds
// ============================================================================
localparam longint HOLD_STALL_PERIOD = 4 * LCLK_KHZ;

// A PMNAK goes out at once (interface specification, section 10.3). Ahead of
// it on A's pins lie at most the word already there, one AdvCap stall and
// the PMNAK of the other stack, each taken in 30% of the lclk.
localparam int HOLD_ANSWER_BOUND = 100;

// A's first AdvCap stall comes at once after its RDI Active entry, and each
// later one a stall period after the one before, delayed at most by the
// words ahead of it
localparam int HOLD_STALL_BOUND = HOLD_STALL_PERIOD + HOLD_ANSWER_BOUND;

// The PHY model trains in far less than this
localparam int HOLD_TRAIN_BOUND = 20000;

// At a valid rate of 100% the flits of each source leave in about one flit
// time each, so the bound is wide even with a replay of every flit
localparam int HOLD_DRAIN_BOUND = 100000;

// Rounds of PM Reqs, each one lclk earlier against the coming AdvCap stall
localparam int HOLD_ROUNDS = 12;

// ============================================================================
// Record of A's words
// ============================================================================
// AdvCap stalls by the lclk in which A first offers each, and the LinkMgmt
// words taken on each side's pins
bit     hold_watch = 1'b0;
bit     hold_offered = 1'b0;
longint hold_stalls         [$];
int     hold_lm_taken       [2] [bkd_tb_sb_pkg::SB_KINDS];
int     hold_filtered       [2];
bit     hold_filter = 1'b0;

function automatic bit hold_lm_word(logic [31:0] word);
  return word[31:24] == BKD_SB_LM_REQ_S0 || word[31:24] == BKD_SB_LM_REQ_S1 ||
      word[31:24] == BKD_SB_LM_RSP_S0 || word[31:24] == BKD_SB_LM_RSP_S1;
endfunction

function automatic bit hold_pmnak(logic [31:0] word);
  return (word[31:24] == BKD_SB_LM_RSP_S0 || word[31:24] == BKD_SB_LM_RSP_S1) &&
      word[23:16] == 8'(BKD_ST_PMNAK);
endfunction

// Kind of a LinkMgmt word, in the monitor's terms
function automatic bkd_tb_sb_pkg::sb_kind_e hold_kind(logic [31:0] word);
  int pair;
  int stack;
  stack = int'(word[24]);
  if (hold_pmnak(word))
    return bkd_tb_sb_pkg::sb_kind_e'(int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S0) + stack);
  if (word[25] && word[23:16] == BKD_SB_SUB_LM_STALL)
    return bkd_tb_sb_pkg::sb_kind_e'(int'(bkd_tb_sb_pkg::SB_RSP_STALL_S0) + stack);
  case (word[23:16])
    8'(BKD_ST_ACTIVE):    pair = 0;
    8'(BKD_ST_L1):        pair = 2;
    8'(BKD_ST_L2):        pair = 4;
    8'(BKD_ST_LINKRESET): pair = 6;
    8'(BKD_ST_DISABLED):  pair = 8;
    default:              return bkd_tb_sb_pkg::SB_KINDS;
  endcase
  return bkd_tb_sb_pkg::sb_kind_e'(int'(word[25] ? bkd_tb_sb_pkg::SB_RSP_ACTIVE_S0 :
                                         bkd_tb_sb_pkg::SB_REQ_ACTIVE_S0) + pair + stack);
endfunction

always @(posedge clk) begin
  if (hold_watch) begin
    if (adapter_rst_n[0] && rdi_lp_sb_valid[0] && !hold_offered &&
        rdi_lp_sb_data[0][31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_STALL})
      hold_stalls.push_back(cycle);
    hold_offered = rdi_lp_sb_valid[0] && !rdi_pl_sb_ready[0];
    for (int x = 0; x < 2; x++) begin
      bkd_tb_sb_pkg::sb_kind_e kind;
      bit                      taken;
      kind  = hold_kind(rdi_lp_sb_data[x]);
      taken = adapter_rst_n[x] && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x];
      if (taken && hold_lm_word(rdi_lp_sb_data[x]) && kind != bkd_tb_sb_pkg::SB_KINDS)
        hold_lm_taken[x][kind]++;
    end
  end
end

// The PM Reqs put on A's input stand for a partner other than B, so A's
// PMNAKs are taken off the line to B before they arrive
always @(negedge clk) begin
  if (hold_filter) begin
    for (int i = g_link[0].u_sideband.line.size() - 1; i >= 0; i--) begin
      logic [31:0] word;
      word = g_link[0].u_sideband.line[i].data;
      if (hold_pmnak(word)) begin
        hold_filtered[word[24]]++;
        g_link[0].u_sideband.line.delete(i);
      end
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================
function automatic string hold_counts(int x);
  string line;
  line = "";
  for (int k = 0; k < int'(bkd_tb_sb_pkg::SB_KINDS); k++) begin
    bkd_tb_sb_pkg::sb_kind_e kind;
    kind = bkd_tb_sb_pkg::sb_kind_e'(k);
    if (hold_lm_taken[x][k] > 0)
      line = {line, $sformatf(" %s %0d", kind.name(), hold_lm_taken[x][k])};
  end
  return (line == "") ? " none" : line;
endfunction

function automatic string hold_stall_list();
  string line;
  line = "";
  foreach (hold_stalls[i]) line = {line, $sformatf(" %0d", hold_stalls[i])};
  return line;
endfunction

// One word on A's input in the lclk given, with B's line held around it
task automatic hold_inject_at(longint at, logic [31:0] word);
  while (cycle < at - 1) @(negedge clk);
  g_link[1].u_sideband.hold = 1'b1;
  while (cycle < at) @(negedge clk);
  sb_inject_valid[0] = 1'b1;
  sb_inject_data[0]  = word;
  @(negedge clk);
  sb_inject_valid[0]        = 1'b0;
  g_link[1].u_sideband.hold = 1'b0;
endtask

task automatic hold_wait_stalls(int count, string what);
  int waited;
  waited = 0;
  while (hold_stalls.size() < count && waited < HOLD_STALL_BOUND) begin
    @(negedge clk);
    waited++;
  end
  if (hold_stalls.size() < count)
    finish_test(1'b0, $sformatf("%s: A offered no AdvCap stall within %0d lclk", what, waited));
endtask

task automatic hold_wait_pmnaks(int expected[2], string what);
  int    waited;
  bit    done;
  string taken;
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
    done = 1'b1;
    for (int s = 0; s < STACKS; s++)
    if (hold_lm_taken[0][int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S0)+s] < expected[s]) done = 1'b0;
  end while (!done && waited < HOLD_ANSWER_BOUND);
  taken = hold_counts(0);
  if (!done)
    finish_test(1'b0, $sformatf(
                "%s: A's PMNAKs not taken within %0d lclk, A took%s", what, HOLD_ANSWER_BOUND, taken
                ));
endtask

// ============================================================================
// PM Reqs answered while the exchange is held back
// ============================================================================
// Side A sets CTRL.HOLDBACK while its RDI trains, so it sends AdvCap stalls
// and neither exchange resolves. In each of HOLD_ROUNDS rounds an LM Req L1
// or L2 of every stack is put on A's input, the first one 1 to HOLD_ROUNDS
// lclk before the AdvCap stall that A should offer next, so that PMNAKs and
// stalls contend for A's pins. The sideband takes a word in 30% of the lclk
// (+SB_READY_PCT=30). A must answer every Req with exactly one PMNAK of its
// stack and send no other LinkMgmt word, and neither side may resolve or
// count a message as unexpected. After the release both sides must send
// exactly one LM Req Active and one LM Rsp Active of each stack, every
// stack must come up Active, and traffic must run to the end.
task automatic test_sb_hold();
  logic   [31:0] value;
  logic   [31:0] word;
  logic   [ 7:0] code;
  logic   [ 7:0] state;
  longint        target;
  int            injected[2] = '{0, 0};
  int            waited;

  apb_read(0, BKD_REG_CTRL, value);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
  apb_write(0, BKD_REG_CTRL, value);
  hold_watch  = 1'b1;
  hold_filter = 1'b1;

  waited      = 0;
  while (rdi_pl_state_sts[0] != BKD_ST_ACTIVE && waited < HOLD_TRAIN_BOUND) begin
    @(negedge clk);
    waited++;
  end
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE) finish_test(1'b0, "A's RDI did not reach Active");
  hold_wait_stalls(1, "first stall");

  // PM Reqs against the stall grid
  for (int round = 0; round < HOLD_ROUNDS; round++) begin
    target = hold_stalls[$] + HOLD_STALL_PERIOD - 1 - round;
    state  = (round % 2 == 0) ? 8'(BKD_ST_L1) : 8'(BKD_ST_L2);
    for (int s = 0; s < STACKS; s++) begin
      code = BKD_SB_LM_REQ_S0 + 8'(s);
      word = {code, state, 16'h0000};
      hold_inject_at(target + s, word);
      injected[s]++;
    end
    hold_wait_pmnaks(injected, $sformatf("round %0d", round));
    hold_wait_stalls(round + 2, $sformatf("round %0d", round));
  end

  $display("  A's AdvCap stalls offered at lclk%s", hold_stall_list());
  $display("  LinkMgmt words taken during the hold-back: A%s, B%s", hold_counts(0), hold_counts(1));
  for (int s = 0; s < STACKS; s++) begin
    int pmnaks;
    pmnaks = hold_lm_taken[0][int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S0)+s];
    if (pmnaks != injected[s])
      report_error($sformatf(
                   "A sent %0d PMNAKs of stack %0d for %0d PM Reqs", pmnaks, s, injected[s]));
  end
  for (int k = 0; k < int'(bkd_tb_sb_pkg::SB_KINDS); k++) begin
    bit pmnak;
    pmnak = k == int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S0) || k == int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S1);
    if (!pmnak && hold_lm_taken[0][k] != 0)
      report_error($sformatf(
                   "A sent LinkMgmt words other than PMNAKs while held back:%s", hold_counts(0)));
    if (hold_lm_taken[1][k] != 0)
      report_error($sformatf("B sent LinkMgmt words while A held back:%s", hold_counts(1)));
  end
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PEX_DONE_BIT, 0,
                    "STATUS during the hold-back");
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0,
                    "CE_STATUS during the hold-back");
  end
  for (int s = 0; s < STACKS; s++)
    if (hold_filtered[s] != injected[s])
      report_error($sformatf(
                   "%0d PMNAKs of stack %0d were taken off the line to B, expected %0d",
                   hold_filtered[s],
                   s,
                   injected[s]
                   ));

  // Release and bring-up
  hold_filter                  = 1'b0;
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
  apb_write(0, BKD_REG_CTRL, value);
  wait_link_up(HOLD_TRAIN_BOUND, "bring-up after the hold-back");
  start_sources(3, flits, 100);
  wait_drain(HOLD_DRAIN_BOUND);

  $display("  LinkMgmt words taken in all: A%s, B%s", hold_counts(0), hold_counts(1));
  if (u_phy.retrains != 0 || u_phy.link_errors != 0)
    report_error(
        $sformatf(
        "PHY: %0d Retrains and %0d LinkErrors, expected none", u_phy.retrains, u_phy.link_errors));
  for (int x = 0; x < 2; x++) begin
    int pmnaks;
    for (int s = 0; s < STACKS; s++) begin
      int requests;
      int responses;
      requests  = hold_lm_taken[x][int'(bkd_tb_sb_pkg::SB_REQ_ACTIVE_S0)+s];
      responses = hold_lm_taken[x][int'(bkd_tb_sb_pkg::SB_RSP_ACTIVE_S0)+s];
      if (requests != 1 || responses != 1)
        report_error($sformatf(
                     "side %0d stack %0d sent %0d LM Req Active and %0d LM Rsp Active, expected 1 and 1",
                     x,
                     s,
                     requests,
                     responses
                     ));
    end
    pmnaks = hold_lm_taken[x][int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S0)] +
        hold_lm_taken[x][int'(bkd_tb_sb_pkg::SB_RSP_PMNAK_S1)];
    if (pmnaks != ((x == 0) ? injected[0] + injected[1] : 0))
      report_error($sformatf("side %0d sent %0d PMNAKs in all", x, pmnaks));
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS at the end");
  end
endtask

task automatic run_tests_sb_hold(input string name, output bit found);
  found = 1'b1;
  case (name)
    "sb_hold": test_sb_hold();
    default:   found = 1'b0;
  endcase
endtask
