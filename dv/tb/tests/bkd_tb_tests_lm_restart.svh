// ============================================================================
// bkd_tb_tests_lm_restart.svh : Partner restart after a LinkReset reply
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Record
// ============================================================================
// LinkMgmt words of the stack under test taken on each side's pins and
// arriving at each side. An arrival is marked Active when the RDI pin status
// of its lclk or of the lclk before was Active, so that a word marked out of
// Active is out of Active in the registered status as well.
bit            restart_watch = 1'b0;
longint        restart_out_cycle    [2]                                 [$];
logic   [31:0] restart_out_word     [2]                                 [$];
longint        restart_in_cycle     [2]                                 [$];
logic   [31:0] restart_in_word      [2]                                 [$];
bit            restart_in_active    [2]                                 [$];
logic   [ 3:0] restart_in_lsm       [2]                                 [$];
logic   [ 3:0] restart_rdi_last     [2] = '{BKD_ST_RESET, BKD_ST_RESET};

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (restart_watch) begin
      if (adapter_rst_n[x] && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x] && down_lm_word(
              rdi_lp_sb_data[x], down_stack
          )) begin
        restart_out_cycle[x].push_back(cycle);
        restart_out_word[x].push_back(rdi_lp_sb_data[x]);
      end
      if (rdi_pl_sb_valid[x] && down_lm_word(rdi_pl_sb_data[x], down_stack)) begin
        restart_in_cycle[x].push_back(cycle);
        restart_in_word[x].push_back(rdi_pl_sb_data[x]);
        restart_in_active[x].push_back(
            restart_rdi_last[x] == BKD_ST_ACTIVE || rdi_pl_state_sts[x] == BKD_ST_ACTIVE);
        restart_in_lsm[x].push_back(fdi_pl_state_sts[x][down_stack*4+:4]);
      end
    end
    restart_rdi_last[x] = rdi_pl_state_sts[x];
  end
end

// First word taken on side x's pins after an lclk, as an index
function automatic int restart_out_index(int x, logic [31:0] word, longint after);
  for (int i = 0; i < restart_out_cycle[x].size(); i++)
  if (restart_out_cycle[x][i] > after && restart_out_word[x][i] == word) return i;
  return -1;
endfunction

function automatic longint restart_out_at(int x, logic [31:0] word, longint after);
  int index;
  index = restart_out_index(x, word, after);
  return (index < 0) ? -1 : restart_out_cycle[x][index];
endfunction

// Arrivals of a word at side x after an lclk, as indices
function automatic void restart_arrivals(int x, logic [31:0] word, longint after, ref int found[$]);
  found.delete();
  for (int i = 0; i < restart_in_cycle[x].size(); i++)
  if (restart_in_cycle[x][i] > after && restart_in_word[x][i] == word) found.push_back(i);
endfunction

function automatic string restart_sent(int x, longint after, longint upto);
  string text;
  text = "";
  for (int i = 0; i < restart_out_cycle[x].size(); i++)
  if (restart_out_cycle[x][i] > after && restart_out_cycle[x][i] <= upto)
    text = {text, $sformatf(" %08h@%0d", restart_out_word[x][i], restart_out_cycle[x][i])};
  return (text == "") ? " none" : text;
endfunction

function automatic string restart_received(int x, longint after);
  string text;
  text = "";
  for (int i = 0; i < restart_in_cycle[x].size(); i++)
  if (restart_in_cycle[x][i] > after)
    text = {
      text,
      $sformatf(
          " %08h@%0d(%s,%h)",
          restart_in_word[x][i],
          restart_in_cycle[x][i],
          restart_in_active[x][i] ? "Active" : "out",
          restart_in_lsm[x][i]
      )
    };
  return (text == "") ? " none" : text;
endfunction

// Words taken on side x's pins in an interval, against the list expected
function automatic void restart_expect_sent(int x, longint after, longint upto,
                                            logic [31:0] expected[$], string what);
  logic  [31:0] seen   [$];
  string        listed;
  bit           same;
  for (int i = 0; i < restart_out_cycle[x].size(); i++)
  if (restart_out_cycle[x][i] > after && restart_out_cycle[x][i] <= upto)
    seen.push_back(restart_out_word[x][i]);
  listed = "";
  same   = seen.size() == expected.size();
  for (int i = 0; i < expected.size(); i++) begin
    listed = {listed, $sformatf(" %08h", expected[i])};
    if (same && seen[i] != expected[i]) same = 1'b0;
  end
  if (!same)
    report_error($sformatf(
                 "side %0d %s: words of the stack%s, expected%s",
                 x,
                 what,
                 restart_sent(
                     x, after, upto
                 ),
                 (listed == "") ? " none" : listed
                 ));
endfunction

// ============================================================================
// Helpers
// ============================================================================
// Side x's pin status out of Active, waited for
task automatic restart_wait_rdi_out(int x, int limit, string what, output longint left_at);
  int waited;
  waited = 0;
  while (rdi_pl_state_sts[x] == BKD_ST_ACTIVE && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (rdi_pl_state_sts[x] == BKD_ST_ACTIVE)
    finish_test(1'b0, $sformatf("%s: side %0d RDI still Active after %0d lclk", what, x, limit));
  left_at = cycle;
endtask

// A word of the stack taken on side x's pins after an lclk, waited for
task automatic restart_wait_sent(int x, logic [31:0] word, longint after, int limit, string what,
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
    finish_test(1'b0, $sformatf(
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

// The given number of arrivals of a word at side x after an lclk, waited
// for up to an lclk. Returns the last of them.
task automatic restart_wait_arrival(int x, logic [31:0] word, longint after, int copies,
                                    longint limit, string what, output longint at);
  int found[$];
  restart_arrivals(x, word, after, found);
  while (found.size() < copies && cycle <= limit) begin
    @(posedge clk);
    restart_arrivals(x, word, after, found);
  end
  if (found.size() < copies)
    finish_test(1'b0, $sformatf(
                "%s: %0d of %0d copies of %08h reached side %0d by lclk %0d",
                what,
                found.size(),
                copies,
                word,
                x,
                limit
                ));
  at = restart_in_cycle[x][found[copies-1]];
endtask

// PHY Retrain with B's protocol layer of the stack asking for another state
// than Active once its LSM is in Retrain, so that B keeps A's LM Req Active
// of the Retrain exit. Returns that Req and the lclk it is taken on A's pins.
task automatic restart_retrain(int stack, logic [3:0] hold_request, int limit, string what,
                               output logic [31:0] request, output longint sent_at);
  lm_retrain();
  down_wait_lsm(1, stack, BKD_ST_RETRAIN, limit, {what, ": Retrain entry"});
  set_request(1, stack, hold_request);
  $display("[%0d] %s: B's protocol layer of stack %0d asks for %h, RDI %h %h", cycle, what, stack,
           hold_request, rdi_pl_state_sts[0], rdi_pl_state_sts[1]);
  down_wait_req_active(stack, limit, what, sent_at);
  request = rdi_lp_sb_data[0];
  if (request[15:0] != 16'(lm_entries[0] % 256))
    report_error($sformatf("%s: A's Req %08h in Active period %0d", what, request, lm_entries[0]));
endtask

// ============================================================================
// Same-count LM Req Active after a LinkReset reply in Retrain
// ============================================================================
// After a PHY Retrain A sends LM Req Active of stack 0 (count n), which B
// keeps because its protocol layer asks for +B_HOLD (Retrain by default)
// and not for Active. A's protocol layer then asks for +REQ (9 or 12), so A
// sends LM Req LinkReset or Disabled. B's protocol layer asks for Active
// just before that Req reaches B, so B sends LM Rsp Active and LM Req Active
// (n), then the Rsp of the state, enters it and moves to Reset at once, from
// where it sends LM Req Active (n) again.
//
// With one stack B's short stay in the state takes both RDIs there. The
// lines give the PHY an exit skew (+EXIT_SKEW) so that A's RDI leaves Active
// before B's words reach A, and B's only after B's second Req is out. Both
// copies then reach A out of Active, and A keeps the later one in place of
// the earlier one without SB_UNEXP. With two stacks stack 1 keeps the RDI
// Active. The first copy then reaches A in Retrain and is dropped when A
// enters the state on B's Rsp, and A keeps the second copy, sends LM Rsp
// stall every 4 ms while its protocol layer holds the request, and answers
// it from Reset once its protocol layer asks for Active.
//
// The timing is measured in a first Retrain, in which B's protocol layer
// turns to Active with A's Req kept: the lclk from A's pins to B's input,
// and from B's request to its Rsp and Req on the pins. In the second Retrain
// B's request is placed so that its Req Active is taken +LEAD lclk (1 by
// default) before A's Req of the state arrives.
task automatic test_lm_restart();
  int            request;
  int            stack;
  int            other;
  int            lead;
  int            hold_request;
  logic   [ 3:0] state;
  logic   [31:0] req_active;
  logic   [31:0] rsp_active;
  logic   [31:0] req_down;
  logic   [31:0] rsp_down;
  logic   [31:0] rsp_stall;
  logic   [31:0] expected        [$];
  int            found           [$];
  int            latency_ab;
  int            latency_ba;
  int            rdi_bound;
  int            up_bound;
  int            drain_bound;
  longint        watchdog;
  longint        hold;
  int            line_delay;
  int            rsp_delay;
  int            req_delay;
  longint        sent_at;
  longint        kept_at;
  longint        turn_at;
  longint        rsp_at;
  longint        req_at;
  longint        requested_at;
  longint        down_at;
  longint        due_at;
  longint        down_in;
  longint        answer_at;
  longint        again_at;
  longint        entered_at;
  longint        reset_at;
  longint        left_at;
  longint        last_in;
  longint        second_in;
  longint        hold_end;
  int            sent_before     [2];
  int            stalls_before;
  int            retrains_before;
  int            stall_words;
  longint        first_stall;
  longint        periods;

  request      = BKD_REQ_LINKRESET;
  lead         = 1;
  hold_request = BKD_REQ_RETRAIN;
  void'($value$plusargs("REQ=%d", request));
  void'($value$plusargs("B_HOLD=%d", hold_request));
  void'($value$plusargs("LEAD=%d", lead));
  if (request != BKD_REQ_LINKRESET && request != BKD_REQ_DISABLED)
    finish_test(1'b0, $sformatf("+REQ=%0d: only 9 and 12 are served", request));
  if (lead < 0) finish_test(1'b0, "+LEAD must not be negative");
  stack      = 0;
  other      = 1;
  state      = 4'(request);

  // ==========================================================================
  // Bounds and watchdog
  // ==========================================================================
  latency_ab = g_link[0].u_sideband.latency;
  latency_ba = g_link[1].u_sideband.latency;
  if (g_link[0].u_sideband.latency_max > latency_ab) latency_ab = g_link[0].u_sideband.latency_max;
  if (g_link[1].u_sideband.latency_max > latency_ba) latency_ba = g_link[1].u_sideband.latency_max;

  // An RDI change or return takes at most the stall handshake, which the PHY
  // gives up after stall_limit, its dwell, its training delay and the entry
  // skew. An LSM handshake then needs a Req and a Rsp each way, each word
  // leaving within DOWN_SEND_BOUND, and the exchange after Reset one more
  // crossing.
  rdi_bound = u_phy.stall_limit + u_phy.dwell_cycles + u_phy.train_cycles + u_phy.retrain_cycles +
      ((u_phy.skew < 0) ? -u_phy.skew : u_phy.skew) +
      ((u_phy.exit_skew < 0) ? -u_phy.exit_skew : u_phy.exit_skew) + DOWN_SEND_BOUND;
  up_bound = rdi_bound + 3 * (latency_ab + latency_ba + 2 * DOWN_SEND_BOUND);

  // Traffic of every stack at one flit per flit time, four times over for
  // NOPs, Acks and replays
  drain_bound = 4 * STACKS * flits * flit_cycles(1) + up_bound;

  // With two stacks A holds the request for three 8 ms timeouts with the RDI
  // Active, so that B's Req would expire without A's Rsp stalls
  hold = (STACKS == 2) ? 3 * TIMER_EXPIRY_LCLK : 4 * DOWN_SEND_BOUND;
  if (hold > 200000)
    finish_test(1'b0, "the hold spans three 8 ms timeouts, build with a short LCLK_KHZ");

  // Bring-up, two Retrains and the return, three drains and the hold, with
  // 1000 lclk for the register accesses
  watchdog = 4 * up_bound + 3 * drain_bound + hold + 1000;
  fork
    begin
      wait_cycles(int'(watchdog));
      finish_test(1'b0, $sformatf("watchdog: no end after %0d lclk", watchdog));
    end
  join_none

  // ==========================================================================
  // Bring-up and traffic
  // ==========================================================================
  format_configure(6'(1 << (expect_format - 1)), 1'b1, 1'b1);
  format_models(expect_format, 1'b1);
  wait_format(expect_format, STACKS, up_bound, "bring-up");
  for (int x = 0; x < 2; x++)
    expect_format_status(x, expect_format, 1'b1, (STACKS == 2) ? 2'b11 : 2'b01);
  session_watch = 1'b1;
  order_watch   = 1'b1;
  repair_watch  = 1'b1;
  start_sources(3, flits, 100);
  wait_drain(drain_bound);
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);
  down_stack      = stack;
  restart_watch   = 1'b1;
  retrains_before = u_phy.retrains;

  // ==========================================================================
  // Measuring Retrain
  // ==========================================================================
  restart_retrain(stack, 4'(hold_request), up_bound, "measuring Retrain", req_active, sent_at);
  restart_wait_arrival(1, req_active, sent_at, 1, sent_at + up_bound, "measuring Retrain", kept_at);
  line_delay = int'(kept_at - sent_at);
  rsp_active = down_word(1'b1, stack, 8'(BKD_ST_ACTIVE), req_active[15:0]);

  // B keeps the Req while its protocol layer does not ask for Active
  wait_cycles(2 * DOWN_SEND_BOUND);
  expected.delete();
  restart_expect_sent(1, kept_at, cycle, expected, $sformatf(
                      "with its protocol layer asking for %0h", hold_request));
  link_to_edge(cycle + 2, "B's Active request");
  turn_at                 = cycle;
  state_request[1][stack] = BKD_REQ_ACTIVE;
  restart_wait_sent(1, rsp_active, turn_at - 1, DOWN_SEND_BOUND, "measuring Retrain", rsp_at);
  restart_wait_sent(1, req_active, turn_at - 1, DOWN_SEND_BOUND, "measuring Retrain", req_at);
  rsp_delay = int'(rsp_at - turn_at);
  req_delay = int'(req_at - turn_at);
  $display(
      "  A's Req %08h reaches B in %0d lclk, B's Rsp and Req follow its request by %0d and %0d",
      req_active, line_delay, rsp_delay, req_delay);
  if (rsp_at > req_at)
    report_error(
        $sformatf(
        "B sent its Req Active at lclk %0d ahead of its Rsp Active at lclk %0d", req_at, rsp_at));
  wait_link_up(up_bound, "return from the measuring Retrain");
  if (line_delay <= lead + req_delay + 2)
    finish_test(1'b0, $sformatf(
                "the sideband from A to B takes %0d lclk, too short to place B's request %0d lclk ahead",
                line_delay,
                req_delay
                ));
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_drain(drain_bound);

  // ==========================================================================
  // Retrain with the request
  // ==========================================================================
  down_begin(stack);
  restart_retrain(stack, 4'(hold_request), up_bound, "second Retrain", req_active, sent_at);
  rsp_active = down_word(1'b1, stack, 8'(BKD_ST_ACTIVE), req_active[15:0]);
  req_down   = down_word(1'b0, stack, 8'(state));
  rsp_down   = down_word(1'b1, stack, 8'(state));
  rsp_stall  = down_word(1'b1, stack, BKD_SB_SUB_LM_STALL);

  // A's request follows its Req Active far enough that B keeps that Req
  // when its own protocol layer turns to Active. With two stacks it waits
  // for stack 1 to be Active, so that no word of stack 1 falls between B's.
  if (STACKS == 2) begin
    down_wait_lsm(0, other, BKD_ST_ACTIVE, up_bound, "stack 1 after the Retrain");
    down_wait_lsm(1, other, BKD_ST_ACTIVE, up_bound, "stack 1 after the Retrain");
  end
  link_to_edge(
      (cycle + 2 > sent_at + lead + req_delay + 2) ? cycle + 2 : sent_at + lead + req_delay + 2,
      "A's request");
  requested_at            = cycle;
  state_request[0][stack] = 4'(request);
  restart_wait_sent(0, req_down, requested_at - 1, DOWN_SEND_BOUND, "A's request", down_at);
  due_at = down_at + line_delay;
  link_to_edge(due_at - lead - req_delay, "B's Active request");
  turn_at                 = cycle;
  state_request[1][stack] = BKD_REQ_ACTIVE;
  $display("[%0d] A asks for %0h, its %08h leaves at lclk %0d and is due at B at lclk %0d",
           requested_at, request, req_down, down_at, due_at);
  $display("[%0d] B's protocol layer asks for Active, its Req Active planned for lclk %0d",
           turn_at, due_at - lead);

  // B's four words
  restart_wait_sent(1, rsp_active, turn_at - 1, DOWN_SEND_BOUND, "B's answer", rsp_at);
  restart_wait_sent(1, req_active, turn_at - 1, DOWN_SEND_BOUND, "B's Req", req_at);
  restart_wait_arrival(1, req_down, down_at, 1, due_at + 2, "A's request", down_in);
  restart_wait_sent(1, rsp_down, down_in - 1, DOWN_SEND_BOUND, "B's answer to A's request",
                    answer_at);
  restart_wait_sent(1, req_active, answer_at, DOWN_SEND_BOUND, "B's Req from Reset", again_at);
  $display("  B: Rsp Active at %0d, Req Active at %0d and %0d, Rsp %h at %0d, A's Req in at %0d",
           rsp_at, req_at, again_at, state, answer_at, down_in);
  if (req_at != due_at - lead || down_in != due_at)
    finish_test(1'b0, $sformatf(
                "window missed: B's Req Active at lclk %0d and A's Req in at lclk %0d, planned %0d and %0d",
                req_at,
                down_in,
                due_at - lead,
                due_at
                ));
  entered_at = down_entered(1, state, turn_at);
  reset_at   = down_entered(1, BKD_ST_RESET, turn_at);
  if (entered_at < 0 || reset_at < entered_at || reset_at > again_at)
    report_error($sformatf(
                 "B's stack did not pass %h and Reset before its second Req, states:%s",
                 state,
                 down_states(
                     1, turn_at
                 )
                 ));

  // ==========================================================================
  // Arrival at A
  // ==========================================================================
  if (STACKS == 1) begin
    restart_wait_rdi_out(0, rdi_bound, "B's stay in the state", left_at);
    $display("  A's RDI leaves Active at lclk %0d", left_at);
  end
  restart_wait_arrival(0, rsp_down, answer_at, 1, answer_at + latency_ba + 2, "B's Rsp", last_in);
  restart_wait_arrival(0, req_active, turn_at, 2, again_at + latency_ba + 2, "B's second Req",
                       last_in);
  restart_arrivals(0, req_active, turn_at, found);
  $display("  arrivals at A:%s", restart_received(0, turn_at));
  if (found.size() != 2)
    finish_test(1'b0, $sformatf(
                "%0d copies of %08h reached A, 2 expected:%s",
                found.size(),
                req_active,
                restart_received(
                    0, turn_at
                )
                ));
  second_in = restart_in_cycle[0][found[1]];
  if (STACKS == 1) begin
    if (restart_in_active[0][found[0]] || restart_in_active[0][found[1]])
      finish_test(1'b0, $sformatf(
                  "window missed: A's RDI was Active at a copy of B's Req, arrivals:%s",
                  restart_received(
                      0, turn_at
                  )
                  ));
  end else begin
    if (!restart_in_active[0][found[0]] || !restart_in_active[0][found[1]] ||
        restart_in_lsm[0][found[0]] != BKD_ST_RETRAIN || restart_in_lsm[0][found[1]] != state)
      finish_test(1'b0, $sformatf(
                  "window missed: the copies of B's Req did not reach A in Retrain and in %h with the RDI Active, arrivals:%s",
                  state,
                  restart_received(
                      0, turn_at
                  )
                  ));
  end

  // ==========================================================================
  // Request held
  // ==========================================================================
  // One stack: A's LSM follows its RDI into the state. Two stacks: A's LSM
  // enters it on B's Rsp, and stack 1 keeps running through the hold.
  down_wait_lsm(0, stack, state, latency_ba + DOWN_SEND_BOUND, "A's request");
  stalls_before = u_phy.stall_count;
  if (STACKS == 2) begin
    for (int x = 0; x < 2; x++) begin
      sent_before[x]         = source[x][other].sent;
      source[x][other].limit = source[x][other].sent + flits / 2;
    end
  end
  repeat (hold) begin
    @(posedge clk);
    if (fdi_pl_state_sts[0][stack*4+:4] != state)
      finish_test(1'b0, {"A's stack left the state during the hold, ", down_scene()});
    if (fdi_pl_state_sts[1][stack*4+:4] == BKD_ST_ACTIVE)
      finish_test(1'b0, {"B's stack is Active with A's request held, ", down_scene()});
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
  if (u_phy.retrains != retrains_before + 2)
    report_error(
        $sformatf(
        "%0d Retrains taken in the two rounds, two expected", u_phy.retrains - retrains_before));
  if (STACKS == 1)
    for (int x = 0; x < 2; x++)
      if (rdi_pl_state_sts[x] != state)
        report_error($sformatf(
                     "side %0d RDI in %h with A's stack held in %h", x, rdi_pl_state_sts[x], state
                     ));
  if (STACKS == 2)
    for (int x = 0; x < 2; x++)
      if (source[x][other].sent == sent_before[x])
        report_error($sformatf("side %0d stack %0d carried no flit during the hold", x, other));

  // B's words from the arrival of A's Req Active to the end of the hold, and
  // A's from its request. With two stacks A answers the kept copy with a Rsp
  // stall every 4 ms of RDI Active time, counted from the second copy
  // because the first was dropped on A's entry to the state.
  expected.delete();
  expected.push_back(rsp_active);
  expected.push_back(req_active);
  expected.push_back(rsp_down);
  expected.push_back(req_active);
  restart_expect_sent(1, sent_at, hold_end, expected, "from A's Req Active on");
  stall_words = 0;
  first_stall = -1;
  for (int i = 0; i < restart_out_cycle[0].size(); i++) begin
    if (restart_out_cycle[0][i] <= requested_at || restart_out_cycle[0][i] > hold_end) continue;
    if (restart_out_word[0][i] == rsp_stall) begin
      stall_words++;
      if (first_stall < 0) first_stall = restart_out_cycle[0][i];
    end
  end
  expected.delete();
  expected.push_back(req_down);
  for (int i = 0; i < stall_words; i++) expected.push_back(rsp_stall);
  restart_expect_sent(0, requested_at - 1, hold_end, expected, "from its request");
  if (STACKS == 2) begin
    periods = (hold_end - second_in) / DOWN_STALL_PERIOD;
    $display("  second copy kept from lclk %0d, %0d Rsp stalls, the first at lclk %0d", second_in,
             stall_words, first_stall);
    if (stall_words < periods - 1 || stall_words > periods)
      report_error($sformatf(
                   "A sent %0d Rsp stalls for a Req kept %0d lclk, %0d expected",
                   stall_words,
                   hold_end - second_in,
                   periods
                   ));
    if (first_stall >= 0 && (first_stall < second_in + DOWN_STALL_PERIOD - 1 ||
                             first_stall > second_in + DOWN_STALL_PERIOD + DOWN_SEND_BOUND))
      report_error($sformatf(
                   "A's first Rsp stall at lclk %0d, %0d lclk after the second copy, expected 4 ms (%0d)",
                   first_stall,
                   first_stall - second_in,
                   DOWN_STALL_PERIOD
                   ));
  end else if (stall_words != 0) begin
    report_error($sformatf("A sent %0d Rsp stalls with its RDI out of Active", stall_words));
  end
  down_expect_clean("with the request held");
  if (error_count > 0) finish_test(1'b0, first_error);

  // ==========================================================================
  // Return to Active
  // ==========================================================================
  // With two stacks A answers the kept copy from Reset and sends its own Req,
  // both of count n, and B answers that Req. With one stack the RDI passes
  // through Reset, which drops the kept copy.
  @(negedge clk);
  state_request[0][stack] = BKD_REQ_ACTIVE;
  wait_link_up(up_bound, "return to Active");
  wait_cycles(1);
  if (down_path(0, requested_at) != $sformatf("%h 0 1", state))
    report_error($sformatf(
                 "A's stack took the states%s from the request on, expected %h, 0 and 1",
                 down_states(
                     0, requested_at
                 ),
                 state
                 ));
  if (STACKS == 2) begin
    expected.delete();
    expected.push_back(rsp_active);
    expected.push_back(req_active);
    restart_expect_sent(0, hold_end, cycle, expected, "on its return");
    expected.delete();
    expected.push_back(rsp_active);
    restart_expect_sent(1, hold_end, cycle, expected, "on A's return");
  end
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_drain(drain_bound);
  restart_watch = 1'b0;
  down_watch    = 1'b0;
  for (int x = 0; x < 2; x++)
    if (lm_count_errors[x] > 0)
      report_error(
          $sformatf(
          "%0d LinkMgmt Active counts wrong, first: %s", lm_count_errors[x], lm_count_first[x]));
  down_expect_clean("after the return");
  $display("  A's stack %0d states:%s", stack, down_states(0, requested_at));
  $display("  B's stack %0d states:%s", stack, down_states(1, requested_at));
endtask

task automatic run_tests_lm_restart(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_restart": test_lm_restart();
    default:      found = 1'b0;
  endcase
endtask
