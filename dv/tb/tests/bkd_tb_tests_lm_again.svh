// ============================================================================
// bkd_tb_tests_lm_again.svh : LinkReset and Disabled Reqs met twice or by PM
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Bounds
// ============================================================================
// The requester shows the state on the partner's Rsp and the responder once
// its own Rsp is taken, within a few lclk as for Active, which shows 3 lclk
// after the Rsp. 8 lclk allow for the state register and the FDI output.
localparam int AGAIN_STATE_BOUND = 8;

int            again_stack = 0;
logic   [ 3:0] again_state = BKD_ST_LINKRESET;
int            again_latency_ab;
int            again_latency_ba;
int            again_up_bound;
int            again_drain_bound;
longint        again_hold;
logic   [31:0] again_req_down;
logic   [31:0] again_rsp_down;
logic   [31:0] again_rsp_stall;

// ============================================================================
// Helpers
// ============================================================================
function automatic logic [31:0] again_active_word(bit response, int count);
  return down_word(response, again_stack, 8'(BKD_ST_ACTIVE), 16'(count % 256));
endfunction

// Index of the first arrival of a word at side x after an lclk, or -1
function automatic int again_arrival_index(int x, logic [31:0] word, longint after);
  int found[$];
  restart_arrivals(x, word, after, found);
  return (found.size() == 0) ? -1 : found[0];
endfunction

function automatic int again_sent_count(int x, logic [31:0] word, longint after, longint upto);
  int count;
  count = 0;
  for (int i = 0; i < restart_out_cycle[x].size(); i++)
  if (restart_out_cycle[x][i] > after && restart_out_cycle[x][i] <= upto &&
      restart_out_word[x][i] == word)
    count++;
  return count;
endfunction

// Words of the stack that side x took on its pins in an interval, other
// than those listed
function automatic void again_expect_only(int x, longint after, longint upto,
                                          logic [31:0] allowed[$], string what);
  for (int i = 0; i < restart_out_cycle[x].size(); i++) begin
    bit known;
    if (restart_out_cycle[x][i] <= after || restart_out_cycle[x][i] > upto) continue;
    known = 1'b0;
    foreach (allowed[k]) if (restart_out_word[x][i] == allowed[k]) known = 1'b1;
    if (!known)
      report_error($sformatf(
                   "side %0d sent %08h at lclk %0d %s",
                   x,
                   restart_out_word[x][i],
                   restart_out_cycle[x][i],
                   what
                   ));
  end
endfunction

// States of side x's LSM from an lclk on, checked against a path
function automatic void again_expect_path(int x, longint after, string expected, string what);
  if (down_path(x, after) != expected)
    report_error($sformatf(
                 "side %0d stack %0d took the states%s %s, expected %s",
                 x,
                 again_stack,
                 down_states(
                     x, after + 1
                 ),
                 what,
                 expected
                 ));
endfunction

function automatic bit again_path_ends(int x, longint after, string tail);
  string path;
  path = down_path(x, after);
  return path.len() >= tail.len() && path.substr(path.len() - tail.len(), path.len() - 1) == tail;
endfunction

// First entry of side x's LSM to a state after an lclk, waited for up to an
// lclk, from the record of state changes so that a state shown for a single
// lclk is seen as well
task automatic again_wait_entered(int x, logic [3:0] state, longint after, longint limit,
                                  string what, output longint at);
  at = down_entered(x, state, after);
  while (at < 0 && cycle <= limit) begin
    @(posedge clk);
    at = down_entered(x, state, after);
  end
  if (at < 0)
    finish_test(1'b0, $sformatf(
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

task automatic again_window_missed(string what);
  finish_test(1'b0, {"window missed: ", what});
endtask

// ============================================================================
// Set-up and return
// ============================================================================
// +REQ (9 or 12) names the state. The watchdog allows again_up_bound for
// each phase of a test, again_drain_bound for each drain and again_hold for
// each hold, and 1000 lclk for the register accesses. A phase is an RDI
// change and three handshake rounds after it. The change takes at most the
// stall handshake, which the PHY gives up after stall_limit, its dwell, its
// training or Retrain delay and both skews. A round is a Req and a Rsp each
// way, each word leaving within DOWN_SEND_BOUND. A drain moves every flit of
// every stack at one flit per flit time, twice over for NOPs, Acks and
// replays, after a phase.
task automatic again_setup(int phases, int drains, int holds);
  int     request;
  int     rdi_bound;
  longint watchdog;

  request = BKD_REQ_LINKRESET;
  void'($value$plusargs("REQ=%d", request));
  if (request != BKD_REQ_LINKRESET && request != BKD_REQ_DISABLED)
    finish_test(1'b0, $sformatf("+REQ=%0d: only 9 and 12 are served", request));
  again_state      = 4'(request);
  again_stack      = 0;
  down_stack       = again_stack;
  again_req_down   = down_word(1'b0, again_stack, 8'(again_state));
  again_rsp_down   = down_word(1'b1, again_stack, 8'(again_state));
  again_rsp_stall  = down_word(1'b1, again_stack, BKD_SB_SUB_LM_STALL);

  again_latency_ab = g_link[0].u_sideband.latency;
  again_latency_ba = g_link[1].u_sideband.latency;
  if (g_link[0].u_sideband.latency_max > again_latency_ab)
    again_latency_ab = g_link[0].u_sideband.latency_max;
  if (g_link[1].u_sideband.latency_max > again_latency_ba)
    again_latency_ba = g_link[1].u_sideband.latency_max;

  rdi_bound = u_phy.stall_limit + u_phy.dwell_cycles + u_phy.train_cycles + u_phy.retrain_cycles +
      ((u_phy.skew < 0) ? -u_phy.skew : u_phy.skew) +
      ((u_phy.exit_skew < 0) ? -u_phy.exit_skew : u_phy.exit_skew) + DOWN_SEND_BOUND;
  again_up_bound = rdi_bound + 3 * (again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);
  again_drain_bound = 2 * STACKS * flits * flit_cycles(1) + again_up_bound;

  // With two stacks a held state lasts three 8 ms timeouts with the RDI
  // Active, so that a Req left without Rsp or Rsp stall would expire
  again_hold = (STACKS == 2) ? 3 * TIMER_EXPIRY_LCLK : 4 * DOWN_SEND_BOUND;
  if (again_hold > 200000)
    finish_test(1'b0, "the hold spans three 8 ms timeouts, build with a short LCLK_KHZ");

  watchdog = phases * again_up_bound + drains * again_drain_bound + holds * again_hold + 1000;
  fork
    begin
      wait_cycles(int'(watchdog));
      finish_test(1'b0, $sformatf("watchdog: no end after %0d lclk", watchdog));
    end
  join_none

  // Bring-up and traffic
  format_configure(6'(1 << (expect_format - 1)), 1'b1, 1'b1);
  format_models(expect_format, 1'b1);
  wait_format(expect_format, STACKS, again_up_bound, "bring-up");
  for (int x = 0; x < 2; x++)
    expect_format_status(x, expect_format, 1'b1, (STACKS == 2) ? 2'b11 : 2'b01);
  session_watch = 1'b1;
  order_watch   = 1'b1;
  repair_watch  = 1'b1;
  start_sources(3, flits, 100);
  wait_drain(again_drain_bound);
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);
  restart_watch = 1'b1;
  down_begin(again_stack);
endtask

// The stack under test held in its states for again_hold lclk. With two
// stacks the RDI and the other stack stay Active and carry flits.
task automatic again_hold_states(logic [3:0] state_a, logic [3:0] state_b, output longint hold_end);
  int other;
  int sent_before   [2];
  int stalls_before;
  other = 1 - again_stack;
  if (STACKS == 2) begin
    down_wait_lsm(0, other, BKD_ST_ACTIVE, again_up_bound, "other stack before the hold");
    down_wait_lsm(1, other, BKD_ST_ACTIVE, again_up_bound, "other stack before the hold");
    for (int x = 0; x < 2; x++) begin
      sent_before[x]         = source[x][other].sent;
      source[x][other].limit = source[x][other].sent + flits / 2;
    end
  end
  stalls_before = u_phy.stall_count;
  repeat (again_hold) begin
    @(posedge clk);
    if (fdi_pl_state_sts[0][again_stack*4+:4] != state_a ||
        fdi_pl_state_sts[1][again_stack*4+:4] != state_b)
      finish_test(1'b0, $sformatf(
                  "stack %0d left %h and %h during the hold, %s",
                  again_stack,
                  state_a,
                  state_b,
                  down_scene()
                  ));
    if (STACKS == 2 && (rdi_pl_state_sts[0] != BKD_ST_ACTIVE ||
                        rdi_pl_state_sts[1] != BKD_ST_ACTIVE || u_phy.stall_count != stalls_before ||
                        fdi_pl_state_sts[0][other*4+:4] != BKD_ST_ACTIVE ||
                        fdi_pl_state_sts[1][other*4+:4] != BKD_ST_ACTIVE))
      finish_test(1'b0, $sformatf(
                  "the RDI or stack %0d left Active during the hold: RDI %h %h, stacks %h %h",
                  other,
                  rdi_pl_state_sts[0],
                  rdi_pl_state_sts[1],
                  fdi_pl_state_sts[0],
                  fdi_pl_state_sts[1]
                  ));
  end
  hold_end = cycle;
  if (STACKS == 2)
    for (int x = 0; x < 2; x++)
      if (source[x][other].sent == sent_before[x])
        report_error($sformatf("side %0d stack %0d carried no flit during the hold", x, other));
endtask

// Both protocol layers ask for Active, every stack of both sides returns
// and carries flits, and neither side has an unexpected message, a handshake
// timeout or a wrong Active count
task automatic again_return(output longint up_at);
  int sent_before[2][2];
  @(negedge clk);
  for (int x = 0; x < 2; x++) state_request[x][again_stack] = BKD_REQ_ACTIVE;
  wait_link_up(again_up_bound, "return to Active");
  up_at = cycle;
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
        report_error($sformatf("side %0d stack %0d carried no flit after the return", x, s));
  restart_watch = 1'b0;
  down_watch    = 1'b0;
  for (int x = 0; x < 2; x++)
    if (lm_count_errors[x] > 0)
      report_error(
          $sformatf(
          "%0d LinkMgmt Active counts wrong, first: %s", lm_count_errors[x], lm_count_first[x]));
  down_expect_clean("after the return");
endtask

// First word of side x with the given code and sub-code taken on its pins
// after an lclk, waited for
task automatic again_wait_head(int x, logic [15:0] head, longint after, longint limit, string what,
                               output longint at, output logic [31:0] word);
  at = -1;
  while (at < 0) begin
    for (int i = 0; i < restart_out_cycle[x].size() && at < 0; i++)
    if (restart_out_cycle[x][i] > after && restart_out_word[x][i][31:16] == head) begin
      at   = restart_out_cycle[x][i];
      word = restart_out_word[x][i];
    end
    if (at < 0) begin
      if (cycle > limit)
        finish_test(1'b0, $sformatf(
                    "%s: side %0d sent no %04h word by lclk %0d, words:%s",
                    what,
                    x,
                    head,
                    limit,
                    restart_sent(
                        x, after, cycle
                    )
                    ));
      @(posedge clk);
    end
  end
endtask

// LM Rsp Actives that reach A after an lclk while no Req Active of A with
// their count waits. A Req waits from its take on A's pins until a Rsp
// arrives or A sends a Req or Rsp of LinkReset or Disabled, which abandons
// it. At most one such Rsp per count is legal, the answer to an abandoned
// Req, and the count of the worst one is returned.
function automatic int again_orphans(longint after, output int count);
  int          orphans   [256];
  bit          waiting   [256];
  int          out_index;
  int          in_index;
  int          worst;
  logic [31:0] word;
  foreach (orphans[c]) begin
    orphans[c] = 0;
    waiting[c] = 1'b0;
  end
  out_index = 0;
  in_index  = 0;
  while (out_index < restart_out_cycle[0].size() || in_index < restart_in_cycle[0].size()) begin
    bit arrival;
    arrival = out_index >= restart_out_cycle[0].size() ||
        (in_index < restart_in_cycle[0].size() &&
         restart_in_cycle[0][in_index] <= restart_out_cycle[0][out_index]);
    if (arrival) begin
      word = restart_in_word[0][in_index];
      if (restart_in_cycle[0][in_index] > after && word[31:16] == down_head(
              1'b1, again_stack, 8'(BKD_ST_ACTIVE)
          )) begin
        if (waiting[word[7:0]]) waiting[word[7:0]] = 1'b0;
        else orphans[word[7:0]]++;
      end
      in_index++;
    end else begin
      word = restart_out_word[0][out_index];
      if (restart_out_cycle[0][out_index] > after) begin
        if (word[31:16] == down_head(1'b0, again_stack, 8'(BKD_ST_ACTIVE)))
          waiting[word[7:0]] = 1'b1;
        if (word[23:16] == 8'(BKD_ST_LINKRESET) || word[23:16] == 8'(BKD_ST_DISABLED))
          foreach (waiting[c]) waiting[c] = 1'b0;
      end
      out_index++;
    end
  end
  worst = 0;
  count = 0;
  foreach (orphans[c])
  if (orphans[c] > worst) begin
    worst = orphans[c];
    count = c;
  end
  return worst;
endfunction

function automatic void again_show(longint from);
  $display("  A's words:%s", restart_sent(0, from, cycle));
  $display("  B's words:%s", restart_sent(1, from, cycle));
  $display("  arrivals at A:%s", restart_received(0, from));
  $display("  arrivals at B:%s", restart_received(1, from));
  $display("  A's stack %0d states:%s", again_stack, down_states(0, from));
  $display("  B's stack %0d states:%s", again_stack, down_states(1, from));
endfunction

// ============================================================================
// Req of the state sent from Reset to a partner already in it
// ============================================================================
// Both sides take the stack to +REQ (9 or 12) with stack 1 Active. A's
// protocol layer asks for Active, so A sends LM Req Active from Reset, which
// B keeps and answers with a Rsp stall after 4 ms because its own protocol
// layer still holds the state. A's protocol layer then asks for the state
// again, and A sends the Req of the state from Reset. B must answer it and
// stay in the state, A must enter it on that Rsp, and B's kept Req Active
// is replaced, so B sends no further Rsp stall.
task automatic test_lm_again_reset();
  logic   [31:0] req_active;
  logic   [31:0] expected     [$];
  longint        down_at;
  longint        active_at;
  longint        kept_at;
  longint        stall_in;
  longint        requested_at;
  longint        req_at;
  longint        req_in;
  longint        rsp_at;
  longint        rsp_in;
  longint        entered_at;
  longint        hold_end;
  longint        up_at;
  int            stalls;

  if (STACKS != 2) finish_test(1'b0, "lm_again_reset needs a second stack to keep the RDI Active");

  // Bring-up, the crossing handshake down, the restart from Reset, the
  // request again and the return, one round each, a 4 ms stall period and
  // the hold
  again_setup(6, 3, 2);

  // Both sides take the stack down, and their crossing Rsps arrive
  @(negedge clk);
  down_at                       = cycle;
  state_request[0][again_stack] = again_state;
  state_request[1][again_stack] = again_state;
  down_wait_lsm(0, again_stack, again_state, again_up_bound, "both sides down");
  down_wait_lsm(1, again_stack, again_state, again_up_bound, "both sides down");
  wait_cycles(again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);

  // A restarts from Reset and B keeps its Req Active
  set_request(0, again_stack, BKD_REQ_ACTIVE);
  active_at = cycle;
  down_wait_req_active(again_stack, DOWN_SEND_BOUND + AGAIN_STATE_BOUND, "restart from Reset",
                       req_at);
  req_active = again_active_word(1'b0, lm_entries[0]);
  if (fdi_pl_state_sts[0][again_stack*4+:4] != BKD_ST_RESET)
    report_error({"A's stack sends LM Req Active out of Reset, ", down_scene()});
  restart_wait_arrival(1, req_active, req_at, 1, req_at + again_latency_ab + 2, "A's Req Active",
                       kept_at);
  restart_wait_arrival(0, again_rsp_stall, kept_at, 1,
                       kept_at + DOWN_STALL_PERIOD + DOWN_SEND_BOUND + again_latency_ba,
                       "B's Rsp stall for the kept Req Active", stall_in);
  if (fdi_pl_state_sts[0][again_stack*4+:4] != BKD_ST_RESET ||
      fdi_pl_state_sts[1][again_stack*4+:4] != again_state)
    again_window_missed({"the stack left Reset and the state before the request, ", down_scene()});
  expected.delete();
  expected.push_back(again_rsp_stall);
  restart_expect_sent(1, kept_at, stall_in, expected, "with A's Req Active kept");

  // A asks for the state again from Reset
  set_request(0, again_stack, again_state);
  requested_at = cycle;
  $display("[%0d] A asks for %h from Reset, B keeps A's %08h since lclk %0d", requested_at,
           again_state, req_active, kept_at);
  restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req from Reset",
                    req_at);
  if (down_path(0, active_at) != "0")
    report_error($sformatf(
                 "A's stack did not send %08h from Reset, states:%s",
                 again_req_down,
                 down_states(
                     0, active_at
                 )
                 ));
  restart_wait_arrival(1, again_req_down, req_at, 1, req_at + again_latency_ab + 2, "A's Req",
                       req_in);
  restart_wait_sent(1, again_rsp_down, req_in - 1, DOWN_SEND_BOUND,
                    "B's answer to A's Req with B in the state", rsp_at);
  restart_wait_arrival(0, again_rsp_down, rsp_at, 1, rsp_at + again_latency_ba + 2, "B's Rsp",
                       rsp_in);
  again_wait_entered(0, again_state, requested_at, rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                     entered_at);
  $display("  A's Req at lclk %0d, at B %0d, B's Rsp at %0d, at A %0d, A in %h at %0d", req_at,
           req_in, rsp_at, rsp_in, again_state, entered_at);
  if (entered_at < rsp_in)
    report_error(
        $sformatf(
        "A entered %h at lclk %0d, before B's Rsp at lclk %0d", again_state, entered_at, rsp_in));
  if (down_path(1, down_at) != $sformatf("%h", again_state))
    report_error($sformatf("B's stack left %h, states:%s", again_state, down_states(1, down_at)));

  // Held state, then the words of both sides
  again_hold_states(again_state, again_state, hold_end);
  expected.delete();
  expected.push_back(again_req_down);
  restart_expect_sent(0, requested_at - 1, hold_end, expected, "from its request again");
  stalls = again_sent_count(1, again_rsp_stall, kept_at, req_in);
  expected.delete();
  for (int i = 0; i < stalls; i++) expected.push_back(again_rsp_stall);
  expected.push_back(again_rsp_down);
  restart_expect_sent(1, kept_at, hold_end, expected, "from A's Req Active on");
  down_expect_clean("with the state held");
  if (error_count > 0) finish_test(1'b0, first_error);

  // Return
  again_return(up_at);
  again_expect_path(0, requested_at, $sformatf("%h 0 1", again_state), "from the request again");
  again_expect_path(1, down_at, $sformatf("%h 0 1", again_state), "from the first request");
  again_show(down_at);
endtask

// ============================================================================
// Req of the state sent again after a Retrain, to a partner already in it
// ============================================================================
// In a PHY Retrain, B's protocol layer asks for NOP, which counts as Active
// in Retrain, and A's asks for +REQ. A sends the Req of the state once the
// RDI is Active, B answers and enters the state, and a second PHY Retrain
// starts as soon as B's Rsp is on its pins. The sideband toward A is slower
// than the Retrain stall, so B's Rsp reaches A out of Active and A sends its
// Req again after the second Retrain. B, in the state, must answer that
// copy too and stay, and A must enter the state on that Rsp.
task automatic test_lm_again_retrain();
  logic   [31:0] req_active;
  logic   [31:0] allowed      [$];
  int            index;
  longint        requested_at;
  longint        first_at;
  longint        first_in;
  longint        answer_at;
  longint        answer_in;
  longint        cut_at;
  longint        active_at;
  longint        again_at;
  longint        again_in;
  longint        answer2_at;
  longint        answer2_in;
  longint        entered_at;
  longint        hold_end;
  longint        up_at;

  if (STACKS != 2)
    finish_test(1'b0, "lm_again_retrain needs a second stack to keep the RDI out of the state");

  // Bring-up, two Retrains, the rounds after them and the return, and two
  // drains and the hold
  again_setup(6, 2, 1);

  // First Retrain with A's request
  lm_retrain();
  down_wait_lsm(0, again_stack, BKD_ST_RETRAIN, again_up_bound, "first Retrain");
  down_wait_lsm(1, again_stack, BKD_ST_RETRAIN, again_up_bound, "first Retrain");
  set_request(1, again_stack, BKD_REQ_NOP);
  set_request(0, again_stack, again_state);
  requested_at = cycle;
  if (rdi_pl_state_sts[0] == BKD_ST_ACTIVE)
    again_window_missed("A's RDI was Active again at the request");
  restart_wait_sent(0, again_req_down, requested_at - 1, again_up_bound, "A's first Req", first_at);
  restart_wait_arrival(1, again_req_down, first_at, 1, first_at + again_latency_ab + 2,
                       "A's first Req", first_in);
  restart_wait_sent(1, again_rsp_down, first_in - 1, DOWN_SEND_BOUND, "B's first answer",
                    answer_at);

  // Second Retrain while B's Rsp is on its way
  lm_retrain();
  cut_at = cycle;
  again_wait_entered(1, again_state, first_in, answer_at + AGAIN_STATE_BOUND, "B on its Rsp",
                     entered_at);
  restart_wait_arrival(0, again_rsp_down, answer_at, 1, answer_at + again_latency_ba + 2,
                       "B's first Rsp", answer_in);
  index = again_arrival_index(0, again_rsp_down, answer_at);
  $display("[%0d] A's Req at lclk %0d, at B %0d, B's Rsp at %0d, Retrain at %0d, Rsp at A %0d",
           requested_at, first_at, first_in, answer_at, cut_at, answer_in);
  if (restart_in_active[0][index])
    again_window_missed($sformatf("B's Rsp reached A at lclk %0d with A's RDI Active", answer_in));

  // A's Req again after the second Retrain, answered by B in the state
  link_wait_state(0, BKD_ST_ACTIVE, again_up_bound, "return from the second Retrain");
  active_at = cycle;
  restart_wait_sent(0, again_req_down, answer_in, DOWN_SEND_BOUND, "A's Req after the Retrain",
                    again_at);
  if (again_at < active_at)
    report_error($sformatf(
                 "A sent %08h at lclk %0d, before its RDI was Active at lclk %0d",
                 again_req_down,
                 again_at,
                 active_at
                 ));
  restart_wait_arrival(1, again_req_down, again_at, 1, again_at + again_latency_ab + 2,
                       "A's second Req", again_in);
  index = again_arrival_index(1, again_req_down, again_at);
  if (restart_in_lsm[1][index] != again_state)
    again_window_missed($sformatf("A's second Req reached B in %h", restart_in_lsm[1][index]));
  restart_wait_sent(1, again_rsp_down, again_in - 1, DOWN_SEND_BOUND,
                    "B's answer to the second Req with B in the state", answer2_at);
  restart_wait_arrival(0, again_rsp_down, answer2_at, 1, answer2_at + again_latency_ba + 2,
                       "B's second Rsp", answer2_in);
  again_wait_entered(0, again_state, requested_at, answer2_in + AGAIN_STATE_BOUND,
                     "A on B's second Rsp", entered_at);
  $display("  A's second Req at lclk %0d, at B %0d, B's Rsp at %0d, at A %0d, A in %h at %0d",
           again_at, again_in, answer2_at, answer2_in, again_state, entered_at);
  if (entered_at < answer2_in)
    report_error($sformatf(
                 "A entered %h at lclk %0d, before B's Rsp to its second Req at lclk %0d",
                 again_state,
                 entered_at,
                 answer2_in
                 ));
  again_expect_path(0, requested_at, $sformatf("%h", again_state), "from its request");
  again_expect_path(1, first_in, $sformatf("%h", again_state), "from A's first Req");

  // Held state. A sends its Req twice and nothing else, B its two Rsps and
  // at most the Req Active of the first Retrain exit ahead of them.
  again_hold_states(again_state, again_state, hold_end);
  if (again_sent_count(0, again_req_down, requested_at, hold_end) != 2)
    report_error($sformatf(
                 "A sent %08h %0d times, twice expected",
                 again_req_down,
                 again_sent_count(
                     0, again_req_down, requested_at, hold_end
                 )
                 ));
  allowed.delete();
  allowed.push_back(again_req_down);
  again_expect_only(0, requested_at, hold_end, allowed, "with its request held");
  if (again_sent_count(1, again_rsp_down, requested_at, hold_end) != 2)
    report_error($sformatf(
                 "B sent %08h %0d times, twice expected",
                 again_rsp_down,
                 again_sent_count(
                     1, again_rsp_down, requested_at, hold_end
                 )
                 ));
  allowed.delete();
  allowed.push_back(again_rsp_down);
  again_expect_only(1, answer_at, hold_end, allowed, "in the state");
  req_active = again_active_word(1'b0, 1);
  for (int i = 0; i < restart_out_cycle[1].size(); i++)
    if (restart_out_cycle[1][i] > requested_at && restart_out_cycle[1][i] < answer_at &&
        restart_out_word[1][i][31:16] != req_active[31:16])
      report_error($sformatf(
                   "B sent %08h at lclk %0d ahead of its Rsp",
                   restart_out_word[1][i],
                   restart_out_cycle[1][i]
                   ));
  down_expect_clean("with the state held");
  if (error_count > 0) finish_test(1'b0, first_error);

  again_return(up_at);
  again_expect_path(0, requested_at, $sformatf("%h 0 1", again_state), "from its request");
  again_expect_path(1, first_in, $sformatf("%h 0 1", again_state), "from A's first Req");
  again_show(requested_at);
endtask

// ============================================================================
// Protocol layer back to Active with its own Req of the state out
// ============================================================================
// In a PHY Retrain A's protocol layer asks for +REQ, so A sends the Req of
// the state once the RDI is Active, and B sends LM Req Active, which A
// keeps. A's protocol layer asks for Active +GAP lclk after A's Req is on
// its pins, before B's Rsp can arrive. A must not answer B's Req Active
// while its own Req is out, must enter the state on B's Rsp and then return
// to Active through Reset.
task automatic test_lm_again_turn();
  logic   [31:0] req_active;
  logic   [ 3:0] first_b;
  logic   [31:0] rsp_active;
  int            gap;
  int            index;
  longint        requested_at;
  longint        req_at;
  longint        req_in;
  longint        turn_at;
  longint        rsp_at;
  longint        rsp_in;
  longint        kept_in;
  longint        left_at;
  longint        entered_at;
  longint        up_at;

  gap = 2;
  void'($value$plusargs("GAP=%d", gap));
  if (gap < 2) finish_test(1'b0, "+GAP must be at least 2");

  // Bring-up, the Retrain, the round down, the round back and the return,
  // and two drains
  again_setup(5, 2, 0);

  lm_retrain();
  down_wait_lsm(0, again_stack, BKD_ST_RETRAIN, again_up_bound, "Retrain");
  set_request(0, again_stack, again_state);
  requested_at = cycle;
  if (rdi_pl_state_sts[0] == BKD_ST_ACTIVE)
    again_window_missed("A's RDI was Active again at the request");
  restart_wait_sent(0, again_req_down, requested_at - 1, again_up_bound, "A's Req", req_at);
  req_active = again_active_word(1'b0, lm_entries[0]);
  rsp_active = again_active_word(1'b1, lm_entries[0]);
  link_to_edge(req_at + gap, "A's Active request");
  state_request[0][again_stack] = BKD_REQ_ACTIVE;
  turn_at                       = cycle;

  // B's answer and its arrival
  restart_wait_arrival(1, again_req_down, req_at, 1, req_at + again_latency_ab + 2, "A's Req",
                       req_in);
  restart_wait_sent(1, again_rsp_down, req_in - 1, DOWN_SEND_BOUND, "B's answer", rsp_at);
  restart_wait_arrival(0, again_rsp_down, rsp_at, 1, rsp_at + again_latency_ba + 2, "B's Rsp",
                       rsp_in);
  index   = again_arrival_index(0, req_active, requested_at);
  kept_in = (index < 0) ? -1 : restart_in_cycle[0][index];
  $display("[%0d] A asks for %h in Retrain, its Req at lclk %0d, Active asked at %0d",
           requested_at, again_state, req_at, turn_at);
  $display("  B's %08h at A %0d, A's Req at B %0d, B's Rsp at %0d, at A %0d", req_active, kept_in,
           req_in, rsp_at, rsp_in);

  // No Rsp Active from A while its own Req is out, that is until its LSM
  // leaves Retrain
  left_at = down_entered(0, down_next_state(0, requested_at), requested_at);
  for (int i = 0; i < restart_out_cycle[0].size(); i++)
    if (restart_out_cycle[0][i] > req_at && (left_at < 0 || restart_out_cycle[0][i] <= left_at) &&
        restart_out_word[0][i][31:16] == rsp_active[31:16])
      report_error($sformatf(
                   "A sent %08h at lclk %0d, with its %08h of lclk %0d out",
                   restart_out_word[0][i],
                   restart_out_cycle[0][i],
                   again_req_down,
                   req_at
                   ));
  if (turn_at >= rsp_in || index < 0 || kept_in >= rsp_in || !restart_in_active[0][index])
    again_window_missed(
        "A's Active request and B's Req Active did not both reach A ahead of B's Rsp");

  // A enters the state on B's Rsp. With one stack B's stay in the state
  // can take the RDI there first, and A's LSM with it.
  again_wait_entered(0, again_state, requested_at, rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                     entered_at);
  $display("  A in %h at lclk %0d", again_state, entered_at);
  if (down_next_state(0, requested_at) != again_state)
    report_error($sformatf(
                 "A's stack left Retrain for another state than %h, states:%s",
                 again_state,
                 down_states(
                     0, requested_at + 1
                 )
                 ));
  if (STACKS == 2 && entered_at < rsp_in)
    report_error(
        $sformatf(
        "A entered %h at lclk %0d, before B's Rsp at lclk %0d", again_state, entered_at, rsp_in));

  // Return through Reset on both sides
  // The record of state changes takes the Active entry at the next edge,
  // and with the partner model on both sides no register read waits for it
  wait_link_up(again_up_bound, "return of the stack");
  wait_cycles(1);
  down_expect_clean("after the stack returned");
  if (error_count > 0) finish_test(1'b0, first_error);
  if (STACKS == 2) begin
    again_expect_path(0, requested_at, $sformatf("%h 0 1", again_state), "from its request");
  end else begin
    if (down_next_state(0, requested_at) != again_state || !again_path_ends(0, requested_at, "0 1"))
      report_error($sformatf(
                   "A's stack took the states%s from its request, expected %h first and 0 and 1 last",
                   down_states(
                       0, requested_at + 1
                   ),
                   again_state
                   ));
  end
  first_b = down_next_state(1, req_in);
  if ((first_b != again_state && first_b != BKD_ST_RESET) || !again_path_ends(1, req_in, "0 1"))
    report_error($sformatf(
                 "B's stack took the states%s from A's Req, expected %h or 0 first and 0 and 1 last",
                 down_states(
                     1, req_in + 1
                 ),
                 again_state
                 ));
  again_return(up_at);
  again_show(requested_at);
endtask

// ============================================================================
// Req of the state cut by a Retrain and sent again
// ============================================================================
// A's protocol layer asks for +REQ in Active, and a PHY Retrain follows as
// soon as A's Req is on its pins. The sideband from A to B is slower than
// the Retrain stall, so the Req reaches B out of Active and B keeps it. B
// answers it once the RDI is Active and enters the state, and its protocol
// layer, which asks for Active, takes it to Reset at once. A sends its Req
// again after the Retrain, enters the state on B's first Rsp and its
// protocol layer then asks for Active. B answers the second copy and may
// enter the state a second time, and its second Rsp reaches A in Reset.
// Neither side may count a message as unexpected, and every stack must
// return to Active.
task automatic test_lm_again_cut();
  int     index;
  longint requested_at;
  longint first_at;
  longint first_in;
  longint answer_at;
  longint answer_in;
  longint again_at;
  longint again_in;
  longint answer2_at;
  longint answer2_in;
  longint turn_at;
  longint entered_at;
  longint up_at;

  // With one stack B's stay in the state can take the RDI there and
  // through Reset, which drops the second copy
  if (STACKS != 2) finish_test(1'b0, "lm_again_cut needs a second stack to keep the RDI Active");

  // Bring-up, the Retrain, the rounds of both copies, the stack's return
  // and the final return, and two drains
  again_setup(7, 2, 0);

  set_request(0, again_stack, again_state);
  requested_at = cycle;
  restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req", first_at);
  lm_retrain();
  restart_wait_arrival(1, again_req_down, first_at, 1, first_at + again_latency_ab + 2,
                       "A's first Req", first_in);
  index = again_arrival_index(1, again_req_down, first_at);
  $display("[%0d] A asks for %h, its Req at lclk %0d reaches B at %0d", requested_at, again_state,
           first_at, first_in);
  if (restart_in_active[1][index])
    again_window_missed($sformatf(
                        "A's first Req reached B at lclk %0d with B's RDI Active", first_in));

  // B answers the kept copy once its RDI is Active, and A enters the state
  // on that Rsp, by which time its second copy is out
  restart_wait_sent(1, again_rsp_down, first_in, again_up_bound, "B's answer to the kept Req",
                    answer_at);
  restart_wait_arrival(0, again_rsp_down, answer_at, 1, answer_at + again_latency_ba + 2,
                       "B's first Rsp", answer_in);
  again_wait_entered(0, again_state, requested_at, answer_in + AGAIN_STATE_BOUND,
                     "A on B's first Rsp", entered_at);
  again_at = restart_out_at(0, again_req_down, first_at);
  if (again_at < 0 || again_at > entered_at)
    again_window_missed(
        $sformatf("A entered %h at lclk %0d before it sent its Req again", again_state, entered_at
        ));
  set_request(0, again_stack, BKD_REQ_ACTIVE);
  turn_at = cycle;

  // B's answer to the second copy reaches A in Reset
  restart_wait_arrival(1, again_req_down, again_at, 1, again_at + again_latency_ab + 2,
                       "A's second Req", again_in);
  index = again_arrival_index(1, again_req_down, again_at);
  $display("  B's Rsp at lclk %0d, at A %0d, A's second Req at %0d, at B %0d", answer_at,
           answer_in, again_at, again_in);
  if (!restart_in_active[1][index])
    again_window_missed($sformatf("A's second Req reached B at lclk %0d out of Active", again_in));
  restart_wait_sent(1, again_rsp_down, again_in - 1, DOWN_SEND_BOUND,
                    "B's answer to the second copy", answer2_at);
  restart_wait_arrival(0, again_rsp_down, answer2_at, 1, answer2_at + again_latency_ba + 2,
                       "B's second Rsp", answer2_in);
  index = again_arrival_index(0, again_rsp_down, answer2_at);
  $display("  A asks for Active at lclk %0d, B's second Rsp at %0d, at A %0d in %h", turn_at,
           answer2_at, answer2_in, restart_in_lsm[0][index]);
  if (restart_in_lsm[0][index] != BKD_ST_RESET)
    again_window_missed($sformatf(
                        "B's second Rsp reached A in %h, not in Reset", restart_in_lsm[0][index]));

  // The record of state changes takes the Active entry at the next edge,
  // and with the partner model on both sides no register read waits for it
  wait_link_up(again_up_bound, "return of the stack");
  wait_cycles(1);
  down_expect_clean("after the stack returned");
  if (error_count > 0) finish_test(1'b0, first_error);
  if (again_sent_count(0, again_req_down, requested_at, cycle) != 2)
    report_error($sformatf(
                 "A sent %08h %0d times, twice expected",
                 again_req_down,
                 again_sent_count(
                     0, again_req_down, requested_at, cycle
                 )
                 ));
  if (again_sent_count(1, again_rsp_down, requested_at, cycle) != 2)
    report_error($sformatf(
                 "B sent %08h %0d times, twice expected",
                 again_rsp_down,
                 again_sent_count(
                     1, again_rsp_down, requested_at, cycle
                 )
                 ));
  again_expect_path(0, requested_at, $sformatf("b %h 0 1", again_state), "from its request");
  again_return(up_at);
  again_show(requested_at);
endtask

// ============================================================================
// Crossing Reqs of the state, the partner back in Reset
// ============================================================================
// Both protocol layers ask for +REQ in the same lclk, so the Reqs cross and
// each side answers the other's. B's protocol layer asks for Active as soon
// as B shows the state, so B is in Reset, with its LM Req Active loaded,
// when A's crossing Rsp arrives, which B must drop without an error. A's
// protocol layer holds the state, and A keeps B's Req Active until both
// ask for Active.
task automatic test_lm_again_cross();
  logic   [31:0] req_active;
  logic   [31:0] allowed      [$];
  int            index;
  longint        requested_at;
  longint        a_req;
  longint        b_req;
  longint        a_req_in;
  longint        b_req_in;
  longint        turn_at;
  longint        a_rsp;
  longint        a_rsp_in;
  longint        hold_end;
  longint        up_at;

  // Bring-up, the crossing round, B's restart, the return, two drains and
  // the hold
  again_setup(5, 2, 1);

  @(negedge clk);
  requested_at                  = cycle;
  state_request[0][again_stack] = again_state;
  state_request[1][again_stack] = again_state;
  restart_wait_sent(0, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "A's Req", a_req);
  restart_wait_sent(1, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "B's Req", b_req);
  restart_wait_arrival(1, again_req_down, a_req, 1, a_req + again_latency_ab + 2, "A's Req",
                       a_req_in);
  restart_wait_arrival(0, again_req_down, b_req, 1, b_req + again_latency_ba + 2, "B's Req",
                       b_req_in);
  if (b_req >= a_req_in || a_req >= b_req_in)
    again_window_missed($sformatf(
                        "the Reqs did not cross: A's at %0d reached B at %0d, B's at %0d reached A at %0d",
                        a_req,
                        a_req_in,
                        b_req,
                        b_req_in
                        ));

  // B's protocol layer turns to Active as soon as B shows the state
  while (fdi_pl_state_sts[1][again_stack*4+:4] != again_state &&
         cycle <= a_req_in + DOWN_SEND_BOUND + AGAIN_STATE_BOUND)
    @(posedge clk);
  if (fdi_pl_state_sts[1][again_stack*4+:4] != again_state)
    report_error({"B did not enter the state after answering A's Req, ", down_scene()});
  @(negedge clk);
  state_request[1][again_stack] = BKD_REQ_ACTIVE;
  turn_at                       = cycle;

  // A's crossing Rsp reaches B in Reset
  restart_wait_sent(0, again_rsp_down, b_req_in - 1, DOWN_SEND_BOUND, "A's answer", a_rsp);
  restart_wait_arrival(1, again_rsp_down, a_rsp, 1, a_rsp + again_latency_ab + 2,
                       "A's crossing Rsp", a_rsp_in);
  index = again_arrival_index(1, again_rsp_down, a_rsp);
  $display("[%0d] both ask for %h, Reqs at lclk %0d and %0d, at %0d and %0d", requested_at,
           again_state, a_req, b_req, a_req_in, b_req_in);
  $display("  B asks for Active at lclk %0d, A's Rsp at %0d reaches B at %0d in %h", turn_at,
           a_rsp, a_rsp_in, restart_in_lsm[1][index]);
  if (restart_in_lsm[1][index] != BKD_ST_RESET)
    again_window_missed(
        $sformatf("A's crossing Rsp reached B in %h, not in Reset", restart_in_lsm[1][index]));
  down_wait_lsm(0, again_stack, again_state, DOWN_SEND_BOUND, "A after the crossing");
  wait_cycles(again_latency_ab + again_latency_ba + DOWN_SEND_BOUND);

  // Held state. With two stacks B stays in Reset with its Req Active kept
  // by A, which answers it with a Rsp stall every 4 ms.
  if (STACKS == 2) begin
    again_hold_states(again_state, BKD_ST_RESET, hold_end);
    req_active = again_active_word(1'b0, lm_entries[1]);
    allowed.delete();
    allowed.push_back(again_req_down);
    allowed.push_back(again_rsp_down);
    allowed.push_back(req_active);
    again_expect_only(1, requested_at, hold_end, allowed, "with A's request held");
    if (again_sent_count(1, req_active, requested_at, hold_end) != 1)
      report_error($sformatf(
                   "B sent %08h %0d times from Reset, once expected",
                   req_active,
                   again_sent_count(
                       1, req_active, requested_at, hold_end
                   )
                   ));
  end else begin
    wait_cycles(int'(again_hold));
    hold_end = cycle;
  end
  allowed.delete();
  allowed.push_back(again_req_down);
  allowed.push_back(again_rsp_down);
  if (STACKS == 2) allowed.push_back(again_rsp_stall);
  again_expect_only(0, requested_at, hold_end, allowed, "with its request held");
  for (int x = 0; x < 2; x++) begin
    if (again_sent_count(
            x, again_req_down, requested_at, hold_end
        ) != 1 || again_sent_count(
            x, again_rsp_down, requested_at, hold_end
        ) != 1)
      report_error($sformatf(
                   "side %0d sent %08h and %08h %0d and %0d times, once each expected",
                   x,
                   again_req_down,
                   again_rsp_down,
                   again_sent_count(
                       x, again_req_down, requested_at, hold_end
                   ),
                   again_sent_count(
                       x, again_rsp_down, requested_at, hold_end
                   )
                   ));
  end
  down_expect_clean("with the state held");
  if (error_count > 0) finish_test(1'b0, first_error);

  again_return(up_at);
  if (STACKS == 2) begin
    again_expect_path(0, requested_at, $sformatf("%h 0 1", again_state), "from the request");
    again_expect_path(1, requested_at, $sformatf("%h 0 1", again_state), "from the request");
  end else begin
    for (int x = 0; x < 2; x++)
    if (down_next_state(x, requested_at) != again_state || !again_path_ends(x, requested_at, "0 1"))
      report_error(
          $sformatf(
          "side %0d stack took the states%s from the request", x, down_states(x, requested_at + 1)
          ));
  end
  again_show(requested_at);
endtask

// ============================================================================
// Req of the state met by a PM handshake
// ============================================================================
// +CASE places a PM Req of stack 0 against the Req of +REQ:
//   held   A's protocol layer asks for L1, and for the state +GAP lclk after
//          A's L1 Req is on its pins. A's Req of the state must wait for
//          B's PMNAK and follow it from Active.PMNAK, and A's protocol layer
//          asks for Active once that Req is on A's pins. A must stay in
//          Active.PMNAK until B's Rsp of the state, enter the state on it
//          and return through Reset.
//   pmnak  as held, but A's protocol layer asks for the state only once A
//          shows Active.PMNAK, and for Active +GAP lclk after A's Req of the
//          state is on its pins
//   cross  A's protocol layer asks for L1 and B's for the state in the same
//          lclk. B answers PMNAK behind its own Req, A answers B's Req and
//          enters the state, and A's protocol layer asks for Active as soon
//          as A shows it, so the PMNAK reaches A in Reset, where A must drop
//          it without an error. With two stacks B then holds the state.
task automatic test_lm_again_pm();
  string         pm_case;
  logic   [31:0] req_l1;
  logic   [31:0] rsp_pmnak;
  logic   [31:0] req_active;
  logic   [31:0] allowed      [$];
  int            gap;
  int            index;
  longint        requested_at;
  longint        l1_at;
  longint        pmnak_at;
  longint        pmnak_in;
  longint        down_at;
  longint        rsp_at;
  longint        rsp_in;
  longint        shown_at;
  longint        turn_at;
  longint        entered_at;
  longint        hold_end;
  longint        up_at;

  pm_case = "held";
  gap     = 20;
  void'($value$plusargs("CASE=%s", pm_case));
  void'($value$plusargs("GAP=%d", gap));
  if (pm_case != "held" && pm_case != "pmnak" && pm_case != "cross")
    finish_test(1'b0, {"+CASE=", pm_case, ": only held, pmnak and cross are known"});
  if (STACKS != 2 && pm_case != "cross")
    finish_test(1'b0, {"lm_again_pm ", pm_case, " needs a second stack to keep the RDI Active"});

  // Bring-up, the PM round, the round of the state, the stack's return and
  // the final return, two drains and the hold of the cross case
  again_setup(5, 2, (pm_case == "cross") ? 1 : 0);
  req_l1    = down_word(1'b0, again_stack, 8'(BKD_ST_L1));
  rsp_pmnak = down_word(1'b1, again_stack, 8'(BKD_ST_PMNAK));

  if (pm_case != "cross") begin
    set_request(0, again_stack, BKD_REQ_L1);
    requested_at = cycle;
    restart_wait_sent(0, req_l1, requested_at - 1, DOWN_SEND_BOUND, "A's L1 Req", l1_at);
    if (pm_case == "held") begin
      link_to_edge(l1_at + gap, "A's request of the state");
      state_request[0][again_stack] = again_state;
    end

    // B's PMNAK reaches A, and then B's Rsp of the state
    restart_wait_sent(1, rsp_pmnak, requested_at, again_up_bound, "B's PMNAK", pmnak_at);
    restart_wait_arrival(0, rsp_pmnak, pmnak_at, 1, pmnak_at + again_latency_ba + 2, "B's PMNAK",
                         pmnak_in);
    again_wait_entered(0, BKD_ST_PMNAK, requested_at, pmnak_in + AGAIN_STATE_BOUND,
                       "A on B's PMNAK", shown_at);
    if (pm_case == "held") begin
      if (again_sent_count(0, again_req_down, l1_at, pmnak_in) != 0)
        report_error($sformatf(
                     "A sent %08h before B's PMNAK reached it at lclk %0d, with its L1 Req out",
                     again_req_down,
                     pmnak_in
                     ));
      restart_wait_sent(0, again_req_down, pmnak_in, DOWN_SEND_BOUND + AGAIN_STATE_BOUND,
                        "A's Req after B's PMNAK", down_at);
    end
    if (pm_case == "pmnak") begin
      @(negedge clk);
      state_request[0][again_stack] = again_state;
      restart_wait_sent(0, again_req_down, shown_at, DOWN_SEND_BOUND, "A's Req in Active.PMNAK",
                        down_at);
      link_to_edge(down_at + gap, "A's Active request");
    end else begin
      @(negedge clk);
    end
    state_request[0][again_stack] = BKD_REQ_ACTIVE;
    turn_at                       = cycle;
    restart_wait_sent(1, again_rsp_down, down_at, again_up_bound, "B's answer", rsp_at);
    restart_wait_arrival(0, again_rsp_down, rsp_at, 1, rsp_at + again_latency_ba + 2, "B's Rsp",
                         rsp_in);
    $display("[%0d] A asks for L1, its Req at lclk %0d, its Req of %h at %0d", requested_at, l1_at,
             again_state, down_at);
    $display("  B's PMNAK at A %0d, A in 3 at %0d and asked for Active at %0d, B's Rsp at A %0d",
             pmnak_in, shown_at, turn_at, rsp_in);
    if (turn_at >= rsp_in) again_window_missed("A's Active request did not precede B's Rsp");

    // Active.PMNAK held behind the own Req, then the state on B's Rsp
    again_wait_entered(0, again_state, requested_at, rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                       entered_at);
    if (entered_at < rsp_in)
      report_error(
          $sformatf(
          "A entered %h at lclk %0d, before B's Rsp at lclk %0d", again_state, entered_at, rsp_in));
    wait_link_up(again_up_bound, "return of the stack");
    wait_cycles(1);
    down_expect_clean("after the stack returned");
    if (error_count > 0) finish_test(1'b0, first_error);
    again_expect_path(0, requested_at, $sformatf("3 %h 0 1", again_state), "from the L1 request");
    if (again_sent_count(
            0, again_req_down, requested_at, cycle
        ) != 1 || again_sent_count(
            0, req_l1, requested_at, cycle
        ) != 1)
      report_error($sformatf(
                   "A sent %08h and %08h %0d and %0d times, once each expected",
                   req_l1,
                   again_req_down,
                   again_sent_count(
                       0, req_l1, requested_at, cycle
                   ),
                   again_sent_count(
                       0, again_req_down, requested_at, cycle
                   )
                   ));
    if (down_next_state(1, requested_at) != again_state || !again_path_ends(1, requested_at, "0 1"))
      report_error($sformatf(
                   "B's stack took the states%s, expected %h first and 0 and 1 last",
                   down_states(
                       1, requested_at + 1
                   ),
                   again_state
                   ));
  end else begin
    @(negedge clk);
    requested_at                  = cycle;
    state_request[0][again_stack] = BKD_REQ_L1;
    state_request[1][again_stack] = again_state;
    restart_wait_sent(0, req_l1, requested_at - 1, DOWN_SEND_BOUND, "A's L1 Req", l1_at);
    restart_wait_sent(1, again_req_down, requested_at - 1, DOWN_SEND_BOUND, "B's Req", down_at);

    // A answers B's Req and its protocol layer turns to Active once A shows
    // the state
    again_wait_entered(0, again_state, requested_at,
                       down_at + again_latency_ba + DOWN_SEND_BOUND + AGAIN_STATE_BOUND,
                       "A on B's Req", shown_at);
    @(negedge clk);
    state_request[0][again_stack] = BKD_REQ_ACTIVE;
    turn_at                       = cycle;

    // B's PMNAK reaches A in Reset
    restart_wait_sent(1, rsp_pmnak, requested_at, again_up_bound, "B's PMNAK", pmnak_at);
    restart_wait_arrival(0, rsp_pmnak, pmnak_at, 1, pmnak_at + again_latency_ba + 2, "B's PMNAK",
                         pmnak_in);
    index = again_arrival_index(0, rsp_pmnak, pmnak_at);
    $display("[%0d] A asks for L1 and B for %h, A's L1 Req at lclk %0d, B's Req at %0d",
             requested_at, again_state, l1_at, down_at);
    $display("  A in %h at %0d, asks for Active at %0d, B's PMNAK at %0d, at A %0d in %h",
             again_state, shown_at, turn_at, pmnak_at, pmnak_in, restart_in_lsm[0][index]);
    if (restart_in_lsm[0][index] != BKD_ST_RESET)
      again_window_missed($sformatf(
                          "B's PMNAK reached A in %h, not in Reset", restart_in_lsm[0][index]));
    wait_cycles(AGAIN_STATE_BOUND);
    down_expect_clean("after B's PMNAK in Reset");
    down_wait_lsm(1, again_stack, again_state,
                  again_latency_ab + DOWN_SEND_BOUND + AGAIN_STATE_BOUND, "B on A's Rsp");
    wait_cycles(again_latency_ab + again_latency_ba + DOWN_SEND_BOUND);

    // Held state. With two stacks A is in Reset with its Req Active kept by
    // B, which answers it with a Rsp stall every 4 ms.
    if (STACKS == 2) begin
      again_hold_states(BKD_ST_RESET, again_state, hold_end);
      req_active = again_active_word(1'b0, lm_entries[0]);
      allowed.delete();
      allowed.push_back(req_l1);
      allowed.push_back(again_rsp_down);
      allowed.push_back(req_active);
      again_expect_only(0, requested_at, hold_end, allowed, "with B's request held");
      if (again_sent_count(0, req_active, requested_at, hold_end) != 1)
        report_error($sformatf(
                     "A sent %08h %0d times from Reset, once expected",
                     req_active,
                     again_sent_count(
                         0, req_active, requested_at, hold_end
                     )
                     ));
    end else begin
      wait_cycles(int'(again_hold));
      hold_end = cycle;
    end
    allowed.delete();
    allowed.push_back(again_req_down);
    allowed.push_back(rsp_pmnak);
    if (STACKS == 2) allowed.push_back(again_rsp_stall);
    again_expect_only(1, requested_at, hold_end, allowed, "with its request held");
    if (again_sent_count(
            0, again_rsp_down, requested_at, hold_end
        ) != 1 || again_sent_count(
            1, again_req_down, requested_at, hold_end
        ) != 1)
      report_error($sformatf(
                   "A sent %08h %0d times and B %08h %0d times, once each expected",
                   again_rsp_down,
                   again_sent_count(
                       0, again_rsp_down, requested_at, hold_end
                   ),
                   again_req_down,
                   again_sent_count(
                       1, again_req_down, requested_at, hold_end
                   )
                   ));
    down_expect_clean("with the state held");
    if (error_count > 0) finish_test(1'b0, first_error);
  end

  again_return(up_at);
  if (pm_case == "cross") begin
    if (STACKS == 2) begin
      again_expect_path(0, requested_at, $sformatf("%h 0 1", again_state), "from the request");
      again_expect_path(1, requested_at, $sformatf("%h 0 1", again_state), "from the request");
    end else begin
      for (int x = 0; x < 2; x++)
      if (down_next_state(
              x, requested_at
          ) != again_state || !again_path_ends(
              x, requested_at, "0 1"
          ))
        report_error(
            $sformatf(
            "side %0d stack took the states%s from the request", x, down_states(x, requested_at + 1)
            ));
    end
  end
  again_show(requested_at);
endtask

// ============================================================================
// Req Active kept behind the own Req of the state, dropped on the Rsp
// ============================================================================
// In a PHY Retrain B's protocol layer asks for +REQ, so at the Retrain exit
// A sends LM Req Active (count n) and B the Req of the state. A answers B's
// Req and enters the state, abandoning its Req Active, which B keeps behind
// its own Req and must drop when A's Rsp arrives. B's protocol layer then
// asks for Active, so B sends its Req Active from Reset, which A keeps in
// the state. A's protocol layer asks for Active next, A answers B's Req and
// sends a new Req Active, and +GAP lclk after that Req is on its pins A asks
// for the state again. No LM Rsp Active may answer the dropped Req, so at
// most one Rsp Active of a count reaches A with no Req Active of A waiting,
// and every stack returns.
//
// With one stack the RDI follows the LSMs into the state and through
// Reset, which drops the kept Req as well, and only the general checks
// apply.
task automatic test_lm_again_drop();
  logic   [31:0] req_active;
  logic   [31:0] rsp_active;
  logic   [31:0] b_active;
  logic   [31:0] a_active;
  logic   [31:0] allowed      [$];
  int            gap;
  int            index;
  int            orphans;
  int            orphan_count;
  longint        start_at;
  longint        req_at;
  longint        req_in;
  longint        b_down_at;
  longint        b_down_in;
  longint        a_rsp_at;
  longint        a_rsp_in;
  longint        a_in_at;
  longint        b_in_at;
  longint        b_turn;
  longint        b_req_at;
  longint        b_req_in;
  longint        a_turn;
  longint        a_req_at;
  longint        a_req_in;
  longint        again_at;
  longint        a_down_at;
  longint        b_rsp_at;
  longint        b_rsp_in;
  longint        entered_at;
  longint        hold_end;
  longint        up_at;

  gap = 2;
  void'($value$plusargs("GAP=%d", gap));
  if (gap < 1) finish_test(1'b0, "+GAP must be at least 1");

  // Bring-up, the Retrain, the crossing round, the restarts of B and of A
  // (with one stack each through RDI Reset and a bring-up), the round of
  // the state again and the return, and two drains
  again_setup(10, 2, 0);
  start_at = cycle;

  // Retrain exit: A's Req Active meets B's Req of the state
  restart_retrain(again_stack, again_state, again_up_bound, "Retrain", req_active, req_at);
  rsp_active = down_word(1'b1, again_stack, 8'(BKD_ST_ACTIVE), req_active[15:0]);

  // NOP counts as Active in Retrain only, so A stays in the state that it
  // enters as the responder
  set_request(0, again_stack, BKD_REQ_NOP);
  restart_wait_sent(1, again_req_down, start_at, again_up_bound, "B's Req of the state", b_down_at);
  restart_wait_arrival(1, req_active, req_at, 1, req_at + again_latency_ab + 2, "A's Req Active",
                       req_in);
  index = again_arrival_index(1, req_active, req_at);
  if (!restart_in_active[1][index] || restart_in_lsm[1][index] == again_state)
    again_window_missed($sformatf(
                        "A's Req Active reached B at lclk %0d in %h, RDI Active %0d",
                        req_in,
                        restart_in_lsm[1][index],
                        restart_in_active[1][index]
                        ));
  restart_wait_arrival(0, again_req_down, b_down_at, 1, b_down_at + again_latency_ba + 2, "B's Req",
                       b_down_in);
  if (b_down_in <= req_at + 1)
    again_window_missed($sformatf("B's Req reached A at lclk %0d, before A asked for NOP", b_down_in
                        ));
  restart_wait_sent(0, again_rsp_down, b_down_in - 1, DOWN_SEND_BOUND, "A's answer", a_rsp_at);
  restart_wait_arrival(1, again_rsp_down, a_rsp_at, 1, a_rsp_at + again_latency_ab + 2, "A's Rsp",
                       a_rsp_in);
  again_wait_entered(0, again_state, start_at, a_rsp_at + AGAIN_STATE_BOUND, "A on its Rsp",
                     a_in_at);
  again_wait_entered(1, again_state, start_at, a_rsp_in + AGAIN_STATE_BOUND, "B on A's Rsp",
                     b_in_at);
  $display("[%0d] A's %08h at lclk %0d, at B %0d, B's Req at %0d, at A %0d", start_at, req_active,
           req_at, req_in, b_down_at, b_down_in);
  $display("  A's Rsp at %0d, at B %0d, A in %h at %0d, B at %0d", a_rsp_at, a_rsp_in, again_state,
           a_in_at, b_in_at);
  if (STACKS == 2 && b_in_at < a_rsp_in)
    report_error(
        $sformatf(
        "B entered %h at lclk %0d, before A's Rsp at lclk %0d", again_state, b_in_at, a_rsp_in));

  // B turns to Active first and sends its Req Active from Reset, which A
  // keeps in the state. B has no Req of A left to answer.
  @(negedge clk);
  state_request[1][again_stack] = BKD_REQ_ACTIVE;
  b_turn                        = cycle;
  if (STACKS == 2) begin
    b_active = again_active_word(1'b0, lm_entries[1]);
    restart_wait_sent(1, b_active, b_turn - 1, again_up_bound, "B's Req Active from Reset",
                      b_req_at);
    restart_wait_arrival(0, b_active, b_req_at, 1, b_req_at + again_latency_ba + 2,
                         "B's Req Active", b_req_in);
    wait_cycles(again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);
    $display("  B asks for Active at %0d, its %08h at %0d, at A %0d", b_turn, b_active, b_req_at,
             b_req_in);
    allowed.delete();
    allowed.push_back(again_req_down);
    allowed.push_back(b_active);
    restart_expect_sent(1, start_at, cycle, allowed,
                        "from the Retrain with A's Req Active dropped");
  end

  // A turns to Active, answers and sends a new Req Active, and asks for
  // the state again behind it
  @(negedge clk);
  state_request[0][again_stack] = BKD_REQ_ACTIVE;
  a_turn                        = cycle;
  again_wait_head(0, down_head(1'b0, again_stack, 8'(BKD_ST_ACTIVE)), a_turn - 1,
                  a_turn + 2 * again_up_bound, "A's Req Active from Reset", a_req_at, a_active);
  link_to_edge(a_req_at + gap, "A's request of the state again");
  state_request[0][again_stack] = again_state;
  again_at                      = cycle;
  if (down_path(0, a_turn) != "0")
    again_window_missed(
        $sformatf(
        "A's stack was not in Reset at its request again, states:%s", down_states(0, a_turn)));
  restart_wait_sent(0, again_req_down, a_req_at, DOWN_SEND_BOUND, "A's Req of the state again",
                    a_down_at);
  restart_wait_arrival(1, a_active, a_req_at, 1, a_req_at + again_latency_ab + 2,
                       "A's new Req Active", a_req_in);
  restart_wait_sent(1, again_rsp_down, a_down_at, again_up_bound, "B's answer", b_rsp_at);
  restart_wait_arrival(0, again_rsp_down, b_rsp_at, 1, b_rsp_at + again_latency_ba + 2, "B's Rsp",
                       b_rsp_in);
  again_wait_entered(0, again_state, again_at, b_rsp_in + AGAIN_STATE_BOUND, "A on B's Rsp",
                     entered_at);
  wait_cycles(again_latency_ab + again_latency_ba + 2 * DOWN_SEND_BOUND);
  hold_end = cycle;
  $display("  A asks for Active at %0d, its %08h at %0d, at B %0d, asks for %h at %0d", a_turn,
           a_active, a_req_at, a_req_in, again_state, again_at);
  $display("  A's Req at %0d, B's Rsp at %0d, at A %0d, A in %h at %0d", a_down_at, b_rsp_at,
           b_rsp_in, again_state, entered_at);

  // Rsps Active: none from B before A's new Req reached it, and at most one
  // of a count at A without a Req waiting
  if (STACKS == 2) begin
    for (int i = 0; i < restart_out_cycle[1].size(); i++)
    if (restart_out_cycle[1][i] > start_at && restart_out_cycle[1][i] < a_req_in &&
          restart_out_word[1][i][31:16] == rsp_active[31:16])
      report_error($sformatf(
                   "B sent %08h at lclk %0d, before A's new Req Active reached it at lclk %0d",
                   restart_out_word[1][i],
                   restart_out_cycle[1][i],
                   a_req_in
                   ));
    allowed.delete();
    allowed.push_back(req_active);
    allowed.push_back(again_rsp_down);
    allowed.push_back(again_rsp_stall);
    allowed.push_back(down_word(1'b1, again_stack, 8'(BKD_ST_ACTIVE), b_active[15:0]));
    allowed.push_back(a_active);
    allowed.push_back(again_req_down);
    again_expect_only(0, start_at, hold_end, allowed, "from the Retrain");
    again_expect_path(0, start_at, $sformatf("b %h 0 %h", again_state, again_state),
                      "from the Retrain");
  end
  orphans = again_orphans(start_at, orphan_count);
  if (orphans > 1)
    report_error($sformatf(
                 "%0d LM Rsp Active of count %0d reached A with no Req Active of A waiting",
                 orphans,
                 orphan_count
                 ));
  down_expect_clean("with the state held again");
  if (error_count > 0) begin
    again_show(start_at);
    finish_test(1'b0, first_error);
  end

  // Return
  again_return(up_at);
  orphans = again_orphans(start_at, orphan_count);
  if (orphans > 1)
    report_error($sformatf(
                 "%0d LM Rsp Active of count %0d reached A with no Req Active of A waiting",
                 orphans,
                 orphan_count
                 ));
  if (STACKS == 2)
    again_expect_path(0, start_at, $sformatf("b %h 0 %h 0 1", again_state, again_state),
                      "from the Retrain");
  if (down_next_state(1, start_at) != BKD_ST_RETRAIN || !again_path_ends(1, start_at, "0 1"))
    report_error($sformatf(
                 "B's stack took the states%s from the Retrain, expected b first and 0 and 1 last",
                 down_states(
                     1, start_at + 1
                 )
                 ));
  again_show(start_at);
endtask

task automatic run_tests_lm_again(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_again_reset":   test_lm_again_reset();
    "lm_again_retrain": test_lm_again_retrain();
    "lm_again_turn":    test_lm_again_turn();
    "lm_again_cut":     test_lm_again_cut();
    "lm_again_cross":   test_lm_again_cross();
    "lm_again_pm":      test_lm_again_pm();
    "lm_again_drop":    test_lm_again_drop();
    default:            found = 1'b0;
  endcase
endtask
