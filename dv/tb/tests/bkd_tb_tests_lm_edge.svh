// ============================================================================
// bkd_tb_tests_lm_edge.svh : LinkMgmt handshakes at their timing edges
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Record and bounds
// ============================================================================
// Watchdog share of one round, and the rounds that reached a window
int    edge_round_bound;
int    edge_hits = 0;

// A round whose outcome breaks a rule is listed and the sweep goes on, so
// that one run shows every offset that fails. The test fails at its end.
string edge_faults      [$];

function automatic void edge_use(logic [3:0] state);
  again_state    = state;
  again_req_down = down_word(1'b0, again_stack, 8'(state));
  again_rsp_down = down_word(1'b1, again_stack, 8'(state));
endfunction

// Rounds alternate LinkReset and Disabled, and the lclk offset steps every
// second round
function automatic logic [3:0] edge_round_state(int round);
  return (round % 2 == 0) ? BKD_ST_LINKRESET : BKD_ST_DISABLED;
endfunction

function automatic void edge_sb_ready(int x, int percent);
  if (x == 0) g_link[0].u_sideband.ready_percent = percent;
  else g_link[1].u_sideband.ready_percent = percent;
endfunction

// State of side x's LSM shown at an lclk, from the record of changes
function automatic logic [3:0] edge_state_at(int x, longint at);
  logic [3:0] state;
  state = BKD_ST_RESET;
  for (int i = 0; i < down_change_cycle[x].size(); i++)
  if (down_change_cycle[x][i] <= at) state = down_change_state[x][i];
  return state;
endfunction

// Words of a kind that side x took on its pins in an interval
function automatic int edge_sent(int x, logic [31:0] word, longint after, longint upto);
  return again_sent_count(x, word, after, upto);
endfunction

// A word offered on side x's pins, taken or not
task automatic edge_wait_offered(int x, logic [31:0] word, int limit, string what);
  int waited;
  waited = 0;
  while (!(rdi_lp_sb_valid[x] && rdi_lp_sb_data[x] == word) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!(rdi_lp_sb_valid[x] && rdi_lp_sb_data[x] == word))
    finish_test(
        1'b0, $sformatf(
        "%s: side %0d did not offer %08h within %0d lclk, %s", what, x, word, limit, down_scene()));
endtask

task automatic edge_wait_stalled(string what);
  int waited;
  waited = 0;
  while (!(rdi_lp_stallack[0] && rdi_lp_stallack[1]) && waited <= u_phy.stall_limit) begin
    @(posedge clk);
    waited++;
  end
  if (!(rdi_lp_stallack[0] && rdi_lp_stallack[1]))
    finish_test(1'b0, $sformatf("%s: stall not acknowledged by both sides", what));
endtask

// With one stack the down state of the stack under test takes the RDI out
// of Active. The PHY keeps it Active behind an acknowledged stall while a
// round runs, so that the sideband window can be reached, and lets it go
// well inside its stall limit.
function automatic void edge_keep_rdi();
  if (STACKS == 1) u_phy.change_hold = 1'b1;
endfunction

function automatic void edge_free_rdi();
  u_phy.change_hold = 1'b0;
endfunction

// The first fault of a round shows the words and states of the round
int     edge_round_faults = 0;
longint edge_round_start = 0;

function automatic void edge_begin_round();
  edge_round_faults = edge_faults.size();
  edge_round_start  = cycle;
endfunction

function automatic void edge_fault(string text);
  $display("[%0d] FAULT %s", cycle, text);
  if (edge_faults.size() == edge_round_faults) again_show(edge_round_start);
  edge_faults.push_back(text);
endfunction

task automatic edge_verdict();
  if (edge_faults.size() > 0)
    finish_test(1'b0, $sformatf("%0d faults, first: %s", edge_faults.size(), edge_faults[0]));
endtask

// First entry of side x's LSM to a state after an lclk, waited for up to an
// lclk, or -1 and a fault
task automatic edge_expect_entered(int x, logic [3:0] state, longint after, longint limit,
                                   string what, output longint at);
  at = down_entered(x, state, after);
  while (at < 0 && cycle <= limit) begin
    @(posedge clk);
    at = down_entered(x, state, after);
  end
  if (at < 0)
    edge_fault($sformatf(
               "%s: side %0d stack %0d did not enter %h by lclk %0d, states:%s",
               what,
               x,
               again_stack,
               state,
               limit,
               down_states(
                   x, after + 1
               )
               ));
endtask

// No unexpected message and no uncorrectable error on either side. The
// status is cleared after a fault, so that each round is judged alone.
task automatic edge_expect_clean(string what);
  logic [31:0] value;
  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_CE_STATUS, value);
    if (value[BKD_CE_SB_UNEXP]) begin
      edge_fault($sformatf("%s: side %0d CE_STATUS %08h has SB_UNEXP", what, x, value));
      apb_write(x, BKD_REG_CE_STATUS, '1);
    end
    apb_read(x, BKD_REG_UE_STATUS, value);
    if (value != 0) begin
      edge_fault($sformatf("%s: side %0d UE_STATUS %08h", what, x, value));
      apb_write(x, BKD_REG_UE_STATUS, '1);
    end
  end
endtask

// A word of the stack taken on side x's pins after an lclk, waited for,
// or -1 and a fault
task automatic edge_expect_sent(int x, logic [31:0] word, longint after, int limit, string what,
                                output longint at);
  int waited;
  waited = 0;
  at     = restart_out_at(x, word, after);
  while (at < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    at = restart_out_at(x, word, after);
  end
  if (at < 0)
    edge_fault($sformatf(
               "%s: side %0d sent no %08h within %0d lclk, words:%s",
               what,
               x,
               word,
               limit,
               restart_sent(
                   x, after, cycle
               )
               ));
endtask

task automatic edge_window_missed(string what);
  again_show(0);
  finish_test(1'b0, {"window missed: ", what});
endtask

// ============================================================================
// Set-up and return
// ============================================================================
// +F2 runs Format 2, else +FORMAT. The watchdog allows the bring-up and
// drain of again_setup and edge_round_bound for each round: eight phases of
// again_up_bound (an RDI change and three handshake rounds each), a drain,
// a hold and 2000 lclk of register accesses.
task automatic edge_setup(int rounds);
  int     rdi_bound;
  longint watchdog;

  again_stack     = 0;
  down_stack      = again_stack;
  again_rsp_stall = down_word(1'b1, again_stack, BKD_SB_SUB_LM_STALL);
  edge_use(BKD_ST_LINKRESET);

  again_latency_ab = g_link[0].u_sideband.latency;
  again_latency_ba = g_link[1].u_sideband.latency;
  if (g_link[0].u_sideband.latency_max > again_latency_ab)
    again_latency_ab = g_link[0].u_sideband.latency_max;
  if (g_link[1].u_sideband.latency_max > again_latency_ba)
    again_latency_ba = g_link[1].u_sideband.latency_max;

  rdi_bound = u_phy.stall_limit + u_phy.dwell_cycles + u_phy.train_cycles + u_phy.retrain_cycles +
      ((u_phy.skew < 0) ? -u_phy.skew : u_phy.skew) + again_latency_ab + again_latency_ba +
      DOWN_SEND_BOUND;
  again_up_bound = rdi_bound + 3 * (again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);
  again_drain_bound = 2 * STACKS * flits * flit_cycles(1) + again_up_bound;

  // With two stacks a held state lasts three 8 ms timeouts with the RDI
  // Active, so that a Req left without Rsp or Rsp stall would expire
  again_hold = (STACKS == 2) ? 3 * TIMER_EXPIRY_LCLK : 4 * DOWN_SEND_BOUND;
  if (again_hold > 200000)
    finish_test(1'b0, "the hold spans three 8 ms timeouts, build with a short LCLK_KHZ");
  edge_round_bound = 8 * again_up_bound + again_drain_bound + int'(again_hold) + 2000;

  watchdog         = 2 * again_up_bound + again_drain_bound + rounds * edge_round_bound + 1000;
  $display("  watchdog %0d lclk for %0d rounds", watchdog, rounds);
  fork
    begin
      wait_cycles(int'(watchdog));
      finish_test(1'b0, $sformatf("watchdog: no end after %0d lclk", watchdog));
    end
  join_none

  // Bring-up and traffic
  if ($test$plusargs("F2")) begin
    f2_start(1'b1);
  end else begin
    format_configure(6'(1 << (expect_format - 1)), 1'b1, 1'b1);
    format_models(expect_format, 1'b1);
    wait_format(expect_format, STACKS, again_up_bound, "bring-up");
    for (int x = 0; x < 2; x++)
    expect_format_status(x, expect_format, 1'b1, (STACKS == 2) ? 2'b11 : 2'b01);
  end
  session_watch = 1'b1;
  order_watch   = 1'b1;
  repair_watch  = 1'b1;
  start_sources(3, flits, 100);
  wait_drain(again_drain_bound);
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);
  restart_watch = 1'b1;
  down_begin(again_stack);
endtask

// Both protocol layers ask for Active, every stack of both sides returns
// and carries flits, and neither side has an unexpected message, a
// handshake timeout or a wrong Active count
task automatic edge_return(string what);
  int sent_before[2][2];
  @(negedge clk);
  edge_free_rdi();
  u_phy.exit_skew = 0;
  edge_sb_ready(0, 100);
  edge_sb_ready(1, 100);
  lm_hold(0, 1'b0);
  lm_hold(1, 1'b0);
  for (int x = 0; x < 2; x++) state_request[x][again_stack] = BKD_REQ_ACTIVE;
  wait_link_up(again_up_bound, {what, ", return to Active"});
  wait_cycles(1);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      sent_before[x][s]  = source[x][s].sent;
      source[x][s].limit = source[x][s].sent + flits / 4;
    end
  end
  wait_drain(again_drain_bound);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++)
      if (source[x][s].sent <= sent_before[x][s])
        report_error($sformatf("%s: side %0d stack %0d carried no flit after the return", what, x, s
                     ));
  for (int x = 0; x < 2; x++)
    if (lm_count_errors[x] > 0)
      report_error(
          $sformatf(
          "%0d LinkMgmt Active counts wrong, first: %s", lm_count_errors[x], lm_count_first[x]));
  edge_expect_clean(what);
  if (error_count > 0) finish_test(1'b0, first_error);
endtask

// A's protocol layer asks for L1 and B's refuses, so A's LSM enters
// Active.PMNAK and stays there while its protocol layer holds L1
task automatic edge_to_pmnak(string what);
  set_request(0, again_stack, BKD_REQ_L1);
  down_wait_lsm(0, again_stack, BKD_ST_PMNAK, again_up_bound, {what, ": Active.PMNAK"});
endtask

// Stack 0 held in a state on each side for again_hold lclk with the RDI
// Active, or a short wait with one stack. The first rounds of a sweep hold,
// to keep the run short, and a round with a fault does not.
task automatic edge_hold(logic [3:0] state_a, logic [3:0] state_b, bit long,
                         output longint hold_end);
  int sent_before   [2];
  int stalls_before;
  bit left;
  if (!long || edge_faults.size() > edge_round_faults) begin
    hold_end = cycle;
    return;
  end
  if (STACKS == 1) begin
    wait_cycles(int'(again_hold));
    hold_end = cycle;
    return;
  end

  // With two stacks the RDI and stack 1 stay Active and carry flits
  down_wait_lsm(0, 1, BKD_ST_ACTIVE, again_up_bound, "stack 1 before the hold");
  down_wait_lsm(1, 1, BKD_ST_ACTIVE, again_up_bound, "stack 1 before the hold");
  for (int x = 0; x < 2; x++) begin
    sent_before[x]     = source[x][1].sent;
    source[x][1].limit = source[x][1].sent + flits / 2;
  end
  stalls_before = u_phy.stall_count;
  left          = 1'b0;
  for (longint waited = 0; waited < again_hold && !left; waited++) begin
    @(posedge clk);
    if (fdi_pl_state_sts[0][3:0] != state_a || fdi_pl_state_sts[1][3:0] != state_b ||
        rdi_pl_state_sts[0] != BKD_ST_ACTIVE || rdi_pl_state_sts[1] != BKD_ST_ACTIVE ||
        u_phy.stall_count != stalls_before || fdi_pl_state_sts[0][7:4] != BKD_ST_ACTIVE ||
        fdi_pl_state_sts[1][7:4] != BKD_ST_ACTIVE) begin
      edge_fault($sformatf(
                 "hold of stack 0 in %h and %h left after %0d lclk: RDI %h %h, stacks %h %h",
                 state_a,
                 state_b,
                 waited,
                 rdi_pl_state_sts[0],
                 rdi_pl_state_sts[1],
                 fdi_pl_state_sts[0],
                 fdi_pl_state_sts[1]
                 ));
      left = 1'b1;
    end
  end
  hold_end = cycle;
  for (int x = 0; x < 2; x++)
    if (!left && source[x][1].sent == sent_before[x])
      report_error($sformatf("side %0d stack 1 carried no flit during the hold", x));
endtask

// ============================================================================
// Responder entry across an RDI exit
// ============================================================================
// A asks for LinkReset or Disabled and B answers. The first two rounds, one
// per state, measure the lclk from A's Req on its pins to the take of B's
// Rsp. In the eight rounds that follow the PHY holds an acknowledged
// Retrain stall from before A's request and lets it go so that B's
// registered RDI status leaves Active 0 to 3 lclk after the take. A's RDI
// leaves later than B's (exit skew), so B's Rsp reaches A in Active. B must
// enter the state and A must enter it on the Rsp, with no unexpected
// message and no handshake timeout, and after both protocol layers ask for
// Active the stack returns and carries flits. In the last round B's Rsp
// waits 16 lclk on its pins. B must enter the state with the Rsp on its
// pins, as for a Rsp Active, and hold the word there until it is taken.
task automatic test_lm_edge_exit();
  longint requested_at;
  longint req_at;
  longint req_in;
  longint take_at;
  longint left_at;
  longint rsp_in;
  longint entered_at;
  longint hold_end;
  longint offered_at;
  int     take_delay   [2];
  int     offset;
  int     index;
  bit     pilot;
  bit     untaken;

  edge_setup(11);
  for (int round = 0; round < 11; round++) begin
    edge_begin_round();
    pilot   = round < 2;
    untaken = round == 10;
    offset  = pilot ? 0 : (round - 2) / 2;
    edge_use(edge_round_state(round));
    $display("[%0d] round %0d: %h, %s", cycle, round, again_state,
             pilot ? "take measured" : untaken ? "Rsp held on B's pins" : $sformatf
             ("B's RDI out %0d lclk after the take", offset));

    // The Retrain stall is acknowledged and held before the request
    if (!pilot && !untaken) begin
      u_phy.change_hold = 1'b1;
      u_phy.exit_skew   = -(again_latency_ba + AGAIN_STATE_BOUND + 16);
      lm_retrain();
      edge_wait_stalled("Retrain");
    end
    if (pilot || untaken) edge_keep_rdi();
    if (untaken) begin
      @(negedge clk);
      edge_sb_ready(1, 0);
    end
    set_request(0, again_stack, again_state);
    requested_at = cycle;
    restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req", req_at);

    // The PHY changes the pin status at the edge after its release, and the
    // adapter registers it one edge later
    if (!pilot && !untaken) begin
      while (cycle < req_at + take_delay[round%2] + offset - 1) @(negedge clk);
      u_phy.change_hold = 1'b0;
      left_at           = -1;
      while (left_at < 0 && cycle <= req_at + take_delay[round%2] + offset + 2) begin
        @(posedge clk);
        if (rdi_pl_state_sts[1] != BKD_ST_ACTIVE) left_at = cycle;
      end
    end
    restart_wait_arrival(1, again_req_down, req_at, 1, req_at + again_latency_ab + 2, "A's Req",
                         req_in);

    // Held Rsp: B enters the state once its Rsp is on its pins, and the word
    // stays there until the sideband takes it
    if (untaken) begin
      edge_wait_offered(1, again_rsp_down, DOWN_SEND_BOUND, "B's Rsp");
      offered_at = cycle;
      edge_expect_entered(1, again_state, offered_at - 1, offered_at + AGAIN_STATE_BOUND,
                          "B with its Rsp on its pins", entered_at);
      for (int waited = 0; waited < 16; waited++) begin
        @(posedge clk);
        if (!(rdi_lp_sb_valid[1] && rdi_lp_sb_data[1] == again_rsp_down)) begin
          waited = 16;
          edge_fault($sformatf(
                     "B's Rsp %08h left its pins at lclk %0d, offered since lclk %0d and not taken",
                     again_rsp_down,
                     cycle,
                     offered_at
                     ));
        end
      end
      @(negedge clk);
      edge_sb_ready(1, 100);
    end
    restart_wait_sent(1, again_rsp_down, req_in - 1, DOWN_SEND_BOUND, "B's Rsp", take_at);
    if (pilot) take_delay[round%2] = int'(take_at - req_at);
    $display("  A's Req at lclk %0d, at B %0d, B's Rsp taken at %0d%s", req_at, req_in, take_at,
             (pilot || untaken) ? "" : $sformatf(", B's registered RDI out at %0d", left_at));
    if (!pilot && !untaken && (left_at < 0 || left_at - take_at != offset))
      edge_window_missed($sformatf(
                         "B's Rsp taken at lclk %0d and its RDI out at %0d, offset %0d wanted",
                         take_at,
                         left_at,
                         offset
                         ));

    // B enters the state with its Rsp on its pins, A on B's Rsp
    edge_expect_entered(1, again_state, req_in, take_at + AGAIN_STATE_BOUND, "B after its Rsp",
                        entered_at);
    if (down_next_state(1, req_in) != again_state)
      edge_fault($sformatf(
                 "B took the states%s after its Rsp at lclk %0d, %h first expected",
                 down_states(
                     1, req_in + 1
                 ),
                 take_at,
                 again_state
                 ));
    restart_wait_arrival(0, again_rsp_down, take_at, 1, take_at + again_latency_ba + 2, "B's Rsp",
                         rsp_in);
    index = again_arrival_index(0, again_rsp_down, take_at);
    if (!restart_in_active[0][index])
      edge_window_missed($sformatf("B's Rsp reached A at lclk %0d out of Active", rsp_in));
    edge_expect_entered(0, again_state, requested_at, rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                        entered_at);
    if (down_next_state(0, requested_at) != again_state || entered_at < rsp_in)
      edge_fault($sformatf(
                 "A took the states%s from its request, %h on B's Rsp at lclk %0d expected",
                 down_states(
                     0, requested_at + 1
                 ),
                 again_state,
                 rsp_in
                 ));
    if (error_count > 0) finish_test(1'b0, first_error);
    edge_free_rdi();

    // B's protocol layer asks for Active, so B restarts from Reset once the
    // Retrain is over and A keeps B's Req Active while it holds the state
    if (STACKS == 2 && !pilot && !untaken) begin
      restart_wait_rdi_out(0, again_up_bound, "Retrain entry", hold_end);
      lm_wait_rdi(0, 1'b1, "Retrain exit");
      lm_wait_rdi(1, 1'b1, "Retrain exit");
    end
    edge_hold(again_state, BKD_ST_RESET, pilot, hold_end);
    edge_return($sformatf("round %0d", round));
  end
  edge_verdict();
endtask

// ============================================================================
// PM Rsp overtaken and reaching Reset
// ============================================================================
// A asks for L1 and B for LinkReset or Disabled in the same lclk, so the
// Reqs cross. B answers A's L1 Req with PMNAK after its own Req went out,
// and A answers B's Req and enters the state. B's PMNAK is held in the line
// until A's protocol layer has turned to Active, then let go 0 to 3 lclk
// after that request, so it reaches A just after A's move to Reset, which
// at least one round must see. A must drop it without an error, and both
// stacks return.
task automatic test_lm_edge_pmnak();
  logic   [31:0] pm_req;
  logic   [31:0] pmnak;
  longint        requested_at;
  longint        a_req;
  longint        b_req;
  longint        a_req_in;
  longint        b_req_in;
  longint        nak_at;
  longint        a_rsp;
  longint        entered_at;
  longint        turn_at;
  longint        nak_in;
  longint        hold_end;
  logic   [ 3:0] nak_state;
  int            offset;
  int            index;

  edge_setup(8);
  pm_req = down_word(1'b0, again_stack, 8'(BKD_ST_L1));
  pmnak  = down_word(1'b1, again_stack, 8'(BKD_ST_PMNAK));
  for (int round = 0; round < 8; round++) begin
    edge_begin_round();
    offset = round / 2;
    edge_use(edge_round_state(round));
    edge_keep_rdi();

    @(negedge clk);
    requested_at                  = cycle;
    state_request[0][again_stack] = BKD_REQ_L1;
    state_request[1][again_stack] = again_state;
    restart_wait_sent(0, pm_req, requested_at - 1, DOWN_SEND_BOUND, "A's L1 Req", a_req);
    restart_wait_sent(1, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "B's Req", b_req);
    restart_wait_arrival(0, again_req_down, b_req, 1, b_req + again_latency_ba + 2, "B's Req",
                         b_req_in);

    // B's later words wait in the line
    @(negedge clk);
    lm_hold(1, 1'b1);
    restart_wait_arrival(1, pm_req, a_req, 1, a_req + again_latency_ab + 2, "A's L1 Req", a_req_in);
    if (a_req >= b_req_in || b_req >= a_req_in)
      edge_window_missed($sformatf(
                         "the Reqs did not cross: A's at %0d reached B at %0d, B's at %0d reached A at %0d",
                         a_req,
                         a_req_in,
                         b_req,
                         b_req_in
                         ));
    restart_wait_sent(1, pmnak, a_req_in - 1, DOWN_SEND_BOUND, "B's PMNAK", nak_at);
    restart_wait_sent(0, again_rsp_down, b_req_in - 1, DOWN_SEND_BOUND, "A's answer", a_rsp);
    edge_expect_entered(0, again_state, requested_at, a_rsp + AGAIN_STATE_BOUND, "A after its Rsp",
                        entered_at);
    wait_cycles(again_latency_ba);

    // A's protocol layer turns to Active and the PMNAK follows
    @(negedge clk);
    state_request[0][again_stack] = BKD_REQ_ACTIVE;
    turn_at                       = cycle;
    for (int i = 0; i < offset; i++) @(negedge clk);
    lm_hold(1, 1'b0);
    restart_wait_arrival(0, pmnak, nak_at, 1, cycle + 4, "B's PMNAK", nak_in);
    index     = again_arrival_index(0, pmnak, nak_at);
    nak_state = restart_in_lsm[0][index];
    if (nak_state == BKD_ST_RESET) edge_hits++;
    $display(
        "[%0d] round %0d: %h, A's L1 Req at %0d, B's Req at %0d, PMNAK at %0d reaches A at %0d in %h, A turned at %0d",
        requested_at, round, again_state, a_req, b_req, nak_at, nak_in, nak_state, turn_at);

    // A's path is the state and Reset, B enters the state on A's Rsp
    edge_expect_entered(1, again_state, b_req, a_rsp + again_latency_ab + AGAIN_STATE_BOUND,
                        "B on A's Rsp", entered_at);
    down_wait_lsm(0, again_stack, BKD_ST_RESET, again_up_bound, "A back in Reset");
    if (down_path(0, requested_at) != $sformatf("%h 0", again_state))
      edge_fault($sformatf(
                 "A took the states%s from the request, %h and 0 expected",
                 down_states(
                     0, requested_at + 1
                 ),
                 again_state
                 ));
    edge_expect_clean("after the PMNAK");
    if (error_count > 0) finish_test(1'b0, first_error);
    edge_free_rdi();
    edge_hold(BKD_ST_RESET, again_state, round < 2, hold_end);
    edge_return($sformatf("round %0d", round));
  end
  edge_verdict();
  if (edge_hits == 0) edge_window_missed("no PMNAK reached A in Reset");
endtask

// ============================================================================
// LM Req Active just behind the Rsp to the LSM's own LinkReset Req
// ============================================================================
// A, in Active.PMNAK in the first four rounds and in Active in the last
// four, asks for +REQ (9 or 12). B answers, enters the state, and its
// protocol layer asks for Active at once, so B sends LM Req Active from
// Reset. Both words are held in the line and reach A 1 to 4 lclk apart, the
// Req Active in the cycles between B's Rsp and A's entry to the state or
// just after it. A must keep the Req Active, send a Rsp stall for it every
// 4 ms while its protocol layer holds the state, and answer it from Reset
// once its protocol layer asks for Active, with no unexpected message and
// no handshake timeout on either side.
task automatic test_lm_edge_kept();
  logic   [31:0] req_active;
  logic   [31:0] rsp_active;
  logic   [ 3:0] state_req;
  longint        requested_at;
  longint        req_at;
  longint        req_in;
  longint        rsp_at;
  longint        active_at;
  longint        rsp_in;
  longint        active_in;
  longint        entered_at;
  longint        hold_end;
  longint        turn_at;
  longint        answer_at;
  longint        reset_at;
  int            request;
  int            gap;
  int            stalls;

  request = BKD_REQ_LINKRESET;
  void'($value$plusargs("REQ=%d", request));
  if (request != BKD_REQ_LINKRESET && request != BKD_REQ_DISABLED)
    finish_test(1'b0, $sformatf("+REQ=%0d: only 9 and 12 are served", request));
  edge_setup(8);
  for (int round = 0; round < 8; round++) begin
    edge_begin_round();
    gap = round % 4 + 1;
    edge_use(4'(request));
    if (round < 4) edge_to_pmnak($sformatf("round %0d", round));
    state_req = fdi_pl_state_sts[0][again_stack*4+:4];
    edge_keep_rdi();

    // B's Rsp and Req Active wait in the line
    @(negedge clk);
    lm_hold(1, 1'b1);
    set_request(0, again_stack, again_state);
    requested_at = cycle;
    restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req", req_at);
    restart_wait_arrival(1, again_req_down, req_at, 1, req_at + again_latency_ab + 2, "A's Req",
                         req_in);
    restart_wait_sent(1, again_rsp_down, req_in - 1, DOWN_SEND_BOUND, "B's Rsp", rsp_at);
    edge_expect_entered(1, again_state, rsp_at - 1, rsp_at + AGAIN_STATE_BOUND, "B after its Rsp",
                        entered_at);
    @(negedge clk);
    state_request[1][again_stack] = BKD_REQ_ACTIVE;
    req_active                    = again_active_word(1'b0, lm_entries[1]);
    rsp_active                    = again_active_word(1'b1, lm_entries[1]);
    restart_wait_sent(1, req_active, rsp_at, DOWN_SEND_BOUND + AGAIN_STATE_BOUND,
                      "B's Req Active from Reset", active_at);
    wait_cycles(again_latency_ba);

    // Release: the Rsp at the next edge, the Req Active gap lclk later
    @(negedge clk);
    lm_hold(1, 1'b0);
    if (gap > 1) begin
      @(negedge clk);
      lm_hold(1, 1'b1);
      for (int i = 1; i < gap; i++) @(negedge clk);
      lm_hold(1, 1'b0);
    end
    restart_wait_arrival(0, again_rsp_down, rsp_at, 1, cycle + 4, "B's Rsp", rsp_in);
    restart_wait_arrival(0, req_active, active_at, 1, cycle + 4, "B's Req Active", active_in);
    $display(
        "[%0d] round %0d: A in %h asks for %h, B's Rsp reaches A at %0d, its Req Active at %0d in %h",
        requested_at, round, state_req, again_state, rsp_in, active_in,
        restart_in_lsm[0][again_arrival_index(0, req_active, active_at)]);
    if (active_in - rsp_in != gap || !restart_in_active[0][again_arrival_index(
            0, req_active, active_at
        )])
      edge_window_missed($sformatf(
                         "B's Rsp and Req Active reached A at lclk %0d and %0d, %0d apart wanted",
                         rsp_in,
                         active_in,
                         gap
                         ));

    // A enters the state on the Rsp and keeps the Req Active
    edge_expect_entered(0, again_state, requested_at, rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                        entered_at);
    if (down_next_state(0, requested_at) != again_state || entered_at < rsp_in)
      edge_fault($sformatf(
                 "A took the states%s from its request, %h on B's Rsp at lclk %0d expected",
                 down_states(
                     0, requested_at + 1
                 ),
                 again_state,
                 rsp_in
                 ));
    edge_free_rdi();
    if (STACKS == 2) begin
      edge_hold(again_state, BKD_ST_RESET, round % 4 == 0, hold_end);
      stalls = edge_sent(0, again_rsp_stall, active_in, hold_end);
      if (round % 4 == 0 && stalls < int'((hold_end - active_in) / DOWN_STALL_PERIOD) - 1)
        edge_fault($sformatf(
                   "A sent %0d Rsp stalls in the %0d lclk it held B's Req Active",
                   stalls,
                   hold_end - active_in
                   ));
      if (edge_sent(0, rsp_active, active_in, hold_end) != 0)
        edge_fault($sformatf(
                   "A answered B's %08h before its protocol layer asked for Active", req_active));

      // A answers from Reset once its protocol layer asks for Active
      set_request(0, again_stack, BKD_REQ_ACTIVE);
      turn_at = cycle;
      edge_expect_sent(0, rsp_active, turn_at - 1, again_up_bound, "A's answer to the kept Req",
                       answer_at);
      reset_at = down_entered(0, BKD_ST_RESET, turn_at - 1);
      if (reset_at < 0 || reset_at > answer_at || edge_state_at(0, answer_at) != BKD_ST_RESET)
        edge_fault($sformatf(
                   "A answered at lclk %0d, states%s, from Reset expected",
                   answer_at,
                   down_states(
                       0, turn_at
                   )
                   ));
      if (edge_sent(1, req_active, active_at, answer_at) != 0)
        edge_fault("B sent its Req Active again while A kept it");
    end
    edge_return($sformatf("round %0d", round));
  end
  edge_verdict();
endtask

// ============================================================================
// Partner's down Req met at the move to Reset
// ============================================================================
// Both sides take the stack to LinkReset or Disabled with crossing Reqs and
// hold it. B's protocol layer asks for Active, B restarts from Reset and A
// keeps its Req Active, and then B's protocol layer asks for the state
// again, so B sends the Req of the state from Reset. That Req is held in
// the line and reaches A 2 lclk before to 1 lclk after A's protocol layer
// asks for Active, so on either side of A's move to Reset. A must answer it
// once. A Req that A answers from Reset, its Rsp taken two lclk or more
// after A shows Reset, takes A into the state again.
// Across the sweep at least one Req must reach A still in the state and be
// answered from Reset.
task automatic test_lm_edge_again();
  logic   [31:0] req_active;
  longint        requested_at;
  longint        active_at;
  longint        again_at;
  longint        turn_at;
  longint        again_in;
  longint        answer_at;
  longint        entered_at;
  longint        hold_end;
  logic   [ 3:0] arrival_state;
  logic   [ 3:0] answer_state;
  int            offset;
  int            index;

  edge_setup(8);
  for (int round = 0; round < 8; round++) begin
    edge_begin_round();
    offset = round / 2;
    edge_use(edge_round_state(round));
    edge_keep_rdi();

    // Both sides down with crossing Reqs
    @(negedge clk);
    requested_at                  = cycle;
    state_request[0][again_stack] = again_state;
    state_request[1][again_stack] = again_state;
    down_wait_lsm(0, again_stack, again_state, again_up_bound, "both sides down");
    down_wait_lsm(1, again_stack, again_state, again_up_bound, "both sides down");
    wait_cycles(again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);

    // B restarts from Reset, then asks for the state again
    set_request(1, again_stack, BKD_REQ_ACTIVE);
    req_active = again_active_word(1'b0, lm_entries[1]);
    restart_wait_sent(1, req_active, requested_at, DOWN_SEND_BOUND + AGAIN_STATE_BOUND,
                      "B's Req Active from Reset", active_at);
    restart_wait_arrival(0, req_active, active_at, 1, active_at + again_latency_ba + 2,
                         "B's Req Active", again_in);
    @(negedge clk);
    lm_hold(1, 1'b1);
    state_request[1][again_stack] = again_state;
    restart_wait_sent(1, again_req_down, active_at, DOWN_SEND_BOUND, "B's Req from Reset",
                      again_at);
    wait_cycles(again_latency_ba);

    // B's Req reaches A offset - 2 lclk after A's protocol layer turns to
    // Active. A word let go at a falling edge is on A's input one lclk on.
    @(negedge clk);
    turn_at = cycle + 3;
    while (cycle <= turn_at) begin
      if (cycle == turn_at + offset - 3) lm_hold(1, 1'b0);
      if (cycle == turn_at) state_request[0][again_stack] = BKD_REQ_ACTIVE;
      @(negedge clk);
    end
    restart_wait_arrival(0, again_req_down, again_at, 1, cycle + 4, "B's Req", again_in);
    index         = again_arrival_index(0, again_req_down, again_at);
    arrival_state = restart_in_lsm[0][index];
    edge_expect_sent(0, again_rsp_down, again_in - 1, DOWN_SEND_BOUND, "A's answer", answer_at);

    // A Rsp taken at an lclk was on the pins from the lclk before, and the
    // LSM chose it at least one lclk earlier still, so only a Rsp taken two
    // lclk after A shows Reset is known to be chosen in Reset
    answer_state = edge_state_at(0, answer_at - 2);
    $display(
        "[%0d] round %0d: %h, A turned at %0d, B's Req reaches A at %0d in %h, A answers at %0d in %h",
        requested_at, round, again_state, turn_at, again_in, arrival_state, answer_at,
        answer_state);

    // An answer from Reset takes A into the state again
    if (answer_state == BKD_ST_RESET) begin
      edge_expect_entered(0, again_state, answer_at - 1, answer_at + AGAIN_STATE_BOUND,
                          "A after its answer from Reset", entered_at);
      if (arrival_state == again_state) edge_hits++;
    end
    edge_expect_entered(1, again_state, again_at, answer_at + again_latency_ab + AGAIN_STATE_BOUND,
                        "B on A's Rsp", entered_at);
    wait_cycles(again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);
    if (edge_sent(0, again_rsp_down, again_in - 1, cycle) != 1)
      edge_fault($sformatf(
                 "A answered B's Req from Reset %0d times, once expected",
                 edge_sent(
                     0, again_rsp_down, again_in - 1, cycle
                 )
                 ));
    edge_expect_clean("after the answer");
    if (error_count > 0) finish_test(1'b0, first_error);
    edge_free_rdi();
    edge_hold(BKD_ST_RESET, again_state, round < 2, hold_end);
    edge_return($sformatf("round %0d", round));
  end
  edge_verdict();
  if (edge_hits == 0)
    edge_window_missed("no Req reached A in the state and was answered from Reset");
endtask

// ============================================================================
// Active.PMNAK held behind an own down Req
// ============================================================================
// A in Active.PMNAK asks for LinkReset or Disabled and then, 2 to 5 lclk
// later or in the lclk after its Req is taken on the pins, for Active. A must stay in
// Active.PMNAK until B's Rsp and then enter the state, and move on to Reset
// and Active with B.
task automatic test_lm_edge_hold();
  longint requested_at;
  longint turn_at;
  longint req_at;
  longint req_in;
  longint rsp_at;
  longint rsp_in;
  longint entered_at;
  int     delay;

  edge_setup(10);
  for (int round = 0; round < 10; round++) begin
    edge_begin_round();
    delay = round / 2 + 2;
    edge_use(edge_round_state(round));
    edge_to_pmnak($sformatf("round %0d", round));
    edge_keep_rdi();

    // The state, then Active before the Rsp
    set_request(0, again_stack, again_state);
    requested_at = cycle;
    if (delay < 6) begin
      for (int i = 0; i < delay; i++) @(negedge clk);
    end else begin
      restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req", req_at);
      @(negedge clk);
    end
    state_request[0][again_stack] = BKD_REQ_ACTIVE;
    turn_at                       = cycle;
    restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req", req_at);
    restart_wait_arrival(1, again_req_down, req_at, 1, req_at + again_latency_ab + 2, "A's Req",
                         req_in);
    restart_wait_sent(1, again_rsp_down, req_in - 1, DOWN_SEND_BOUND, "B's Rsp", rsp_at);
    restart_wait_arrival(0, again_rsp_down, rsp_at, 1, rsp_at + again_latency_ba + 2, "B's Rsp",
                         rsp_in);
    $display("[%0d] round %0d: %h asked, Active at %0d, A's Req at %0d, B's Rsp reaches A at %0d",
             requested_at, round, again_state, turn_at, req_at, rsp_in);
    if (turn_at >= rsp_in) edge_window_missed("A's Active request came after B's Rsp");

    // Active.PMNAK until the Rsp, then the state
    edge_expect_entered(0, again_state, requested_at, rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                        entered_at);
    if (down_next_state(0, requested_at) != again_state || entered_at < rsp_in)
      edge_fault($sformatf(
                 "A took the states%s from its request, Active.PMNAK until B's Rsp at lclk %0d and %h then expected",
                 down_states(
                     0, requested_at + 1
                 ),
                 rsp_in,
                 again_state
                 ));
    edge_free_rdi();
    wait_link_up(again_up_bound, "return of the stack");
    wait_cycles(1);
    if (!again_path_ends(0, requested_at, "0 1"))
      edge_fault($sformatf(
                 "A took the states%s from its request, 0 and 1 last expected",
                 down_states(
                     0, requested_at + 1
                 )
                 ));
    edge_return($sformatf("round %0d", round));
  end
  edge_verdict();
endtask

// ============================================================================
// Responder's own Req Active abandoned
// ============================================================================
// After a PHY Retrain A's protocol layer asks for NOP, which counts as
// Active in Retrain, so A sends LM Req Active, and B's asks for LinkReset or
// Disabled, so B sends that Req and keeps A's Req Active. A answers B's Req
// and enters the state, where NOP keeps it. An LM Rsp Active of A's count
// is injected at A. The first two rounds, one per state, measure the lclk
// from the arrival of B's Req to the take of A's Rsp and inject 10 lclk
// after the take. The eight rounds that follow inject 0 to 3 lclk after the
// take, between the take and A's entry to the state. A must drop the Rsp
// Active without an error and stay in the state.
task automatic test_lm_edge_abandon();
  logic   [31:0] req_active;
  logic   [31:0] rsp_active;
  longint        active_at;
  longint        req_in;
  longint        take_at;
  longint        inject_at;
  longint        entered_at;
  longint        hold_end;
  int            take_delay [2];
  int            offset;
  int            index;
  bit            pilot;

  edge_setup(10);
  for (int round = 0; round < 10; round++) begin
    edge_begin_round();
    pilot  = round < 2;
    offset = pilot ? 10 : (round - 2) / 2;
    edge_use(edge_round_state(round));

    lm_retrain();
    down_wait_lsm(0, again_stack, BKD_ST_RETRAIN, again_up_bound, "Retrain entry");
    down_wait_lsm(1, again_stack, BKD_ST_RETRAIN, again_up_bound, "Retrain entry");
    @(negedge clk);
    state_request[0][again_stack] = BKD_REQ_NOP;
    state_request[1][again_stack] = again_state;
    down_wait_req_active(again_stack, again_up_bound, "Retrain exit", active_at);
    req_active = rdi_lp_sb_data[0];
    rsp_active = again_active_word(1'b1, lm_entries[0]);
    @(negedge clk);
    edge_keep_rdi();
    restart_wait_arrival(0, again_req_down, active_at - 1, 1, cycle + again_up_bound, "B's Req",
                         req_in);
    if (req_in <= active_at)
      edge_window_missed(
          $sformatf("B's Req reached A at lclk %0d, before A's Req Active at %0d", req_in, active_at
          ));

    // B's later words wait in the line while the word is injected
    @(negedge clk);
    lm_hold(1, 1'b1);
    if (pilot) begin
      restart_wait_sent(0, again_rsp_down, req_in - 1, DOWN_SEND_BOUND, "A's answer", take_at);
      take_delay[round%2] = int'(take_at - req_in);
    end
    inject_at = req_in + take_delay[round%2] + offset;
    while (cycle < inject_at) @(negedge clk);
    sb_inject_valid[0] = 1'b1;
    sb_inject_data[0]  = rsp_active;
    @(negedge clk);
    sb_inject_valid[0] = 1'b0;
    lm_hold(1, 1'b0);
    restart_wait_sent(0, again_rsp_down, req_in - 1, DOWN_SEND_BOUND, "A's answer", take_at);
    index = again_arrival_index(0, rsp_active, req_in);
    $display(
        "[%0d] round %0d: %h, A's %08h at %0d, B's Req at %0d, A's Rsp taken at %0d, %08h injected at %0d in %h",
        active_at, round, again_state, req_active, active_at, req_in, take_at, rsp_active,
        inject_at, (index < 0) ? 4'hf : restart_in_lsm[0][index]);
    if (take_at + offset != inject_at || index < 0 || restart_in_cycle[0][index] != inject_at ||
        !restart_in_active[0][index])
      edge_window_missed($sformatf(
                         "A's Rsp taken at lclk %0d, the Rsp Active on A's input at %0d, %0d wanted",
                         take_at,
                         (index < 0) ? -1 : restart_in_cycle[0][index],
                         take_at + offset
                         ));

    // A enters the state and stays there, B enters it on A's Rsp
    edge_expect_entered(0, again_state, active_at, take_at + AGAIN_STATE_BOUND, "A after its Rsp",
                        entered_at);
    edge_expect_entered(1, again_state, take_at, take_at + again_latency_ab + AGAIN_STATE_BOUND,
                        "B on A's Rsp", entered_at);
    wait_cycles(again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);
    if (down_path(0, active_at) != $sformatf("%h", again_state))
      edge_fault($sformatf(
                 "A took the states%s from its Req Active, %h alone expected",
                 down_states(
                     0, active_at + 1
                 ),
                 again_state
                 ));
    edge_expect_clean("after the Rsp Active");
    if (error_count > 0) finish_test(1'b0, first_error);
    edge_free_rdi();
    set_request(1, again_stack, BKD_REQ_ACTIVE);
    down_wait_lsm(1, again_stack, BKD_ST_RESET, AGAIN_STATE_BOUND, "B back in Reset");
    edge_hold(again_state, BKD_ST_RESET, pilot, hold_end);
    edge_return($sformatf("round %0d", round));
  end
  edge_verdict();
endtask

task automatic run_tests_lm_edge(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_edge_exit":    test_lm_edge_exit();
    "lm_edge_pmnak":   test_lm_edge_pmnak();
    "lm_edge_kept":    test_lm_edge_kept();
    "lm_edge_again":   test_lm_edge_again();
    "lm_edge_hold":    test_lm_edge_hold();
    "lm_edge_abandon": test_lm_edge_abandon();
    default:           found = 1'b0;
  endcase
endtask
