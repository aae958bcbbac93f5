// ============================================================================
// bkd_tb_tests_lm_down.svh : LinkReset and Disabled requests outside Active
// ============================================================================
// verilog_syntax: parse-as-module-body

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Bounds
// ============================================================================
// The LSMs send one LinkMgmt message at a time, Rsps first and Reqs last, so
// a message waits behind at most the word on the pins, the RxRun and one
// Req and one Rsp of the other stack. 64 lclk covers them with the sideband
// ready in every lclk.
localparam int DOWN_SEND_BOUND = 64;

// Leaving L1 waits for no parity answer here, only for the registers
localparam int DOWN_WAKE_BOUND = 200;

localparam longint DOWN_STALL_PERIOD = 4 * LCLK_KHZ;

// ============================================================================
// Record of the stack under test
// ============================================================================
// LinkMgmt words of the stack that A takes on its pins and that reach A, and
// the state changes of the stack's LSM on both sides
bit            down_watch = 1'b0;
int            down_stack = 0;
longint        down_out_cycle    [$];
logic   [31:0] down_out_word     [$];
longint        down_in_cycle     [$];
logic   [31:0] down_in_word      [$];
bit            down_in_active    [$];
longint        down_change_cycle [2] [$];
logic   [ 3:0] down_change_state [2] [$];
logic   [ 3:0] down_state_last   [2];

function automatic bit down_lm_word(logic [31:0] word, int s);
  return word[31:24] inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S0,
                             BKD_SB_LM_RSP_S1} && word[24] == s[0];
endfunction

function automatic logic [31:0] down_word(bit response, int s, logic [7:0] sub,
                                          logic [15:0] data = 16'h0000);
  logic [7:0] code;
  code    = response ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_REQ_S0;
  code[0] = s[0];
  return {code, sub, data};
endfunction

always @(posedge clk) begin
  if (down_watch) begin
    if (adapter_rst_n[0] && rdi_lp_sb_valid[0] && rdi_pl_sb_ready[0] && down_lm_word(
            rdi_lp_sb_data[0], down_stack
        )) begin
      down_out_cycle.push_back(cycle);
      down_out_word.push_back(rdi_lp_sb_data[0]);
    end
    if (rdi_pl_sb_valid[0] && down_lm_word(rdi_pl_sb_data[0], down_stack)) begin
      down_in_cycle.push_back(cycle);
      down_in_word.push_back(rdi_pl_sb_data[0]);
      down_in_active.push_back(rdi_pl_state_sts[0] == BKD_ST_ACTIVE);
    end
    for (int x = 0; x < 2; x++) begin
      logic [3:0] state;
      state = fdi_pl_state_sts[x][down_stack*4+:4];
      if (state != down_state_last[x]) begin
        down_change_cycle[x].push_back(cycle);
        down_change_state[x].push_back(state);
        down_state_last[x] = state;
      end
    end
  end
end

function automatic void down_begin(int s);
  down_stack = s;
  for (int x = 0; x < 2; x++) begin
    down_state_last[x] = fdi_pl_state_sts[x][s*4+:4];
    down_change_cycle[x].push_back(cycle);
    down_change_state[x].push_back(down_state_last[x]);
  end
  down_watch = 1'b1;
endfunction

// First word of A on its pins, or first arrival at A, after an lclk
function automatic longint down_sent(logic [31:0] word, longint after);
  foreach (down_out_cycle[i])
  if (down_out_cycle[i] > after && down_out_word[i] == word) return down_out_cycle[i];
  return -1;
endfunction

function automatic logic [15:0] down_head(bit response, int s, logic [7:0] sub);
  logic [31:0] word;
  word = down_word(response, s, sub);
  return word[31:16];
endfunction

function automatic longint down_arrived(logic [15:0] code_sub, longint after, bit active_only);
  foreach (down_in_cycle[i])
  if (down_in_cycle[i] > after && down_in_word[i][31:16] == code_sub &&
      (down_in_active[i] || !active_only))
    return down_in_cycle[i];
  return -1;
endfunction

function automatic longint down_last_arrival(logic [15:0] code_sub, longint after, longint latest);
  longint found;
  found = -1;
  foreach (down_in_cycle[i])
  if (down_in_cycle[i] > after && down_in_cycle[i] <= latest && down_in_word[i][31:16] == code_sub)
    found = down_in_cycle[i];
  return found;
endfunction

function automatic longint down_entered(int x, logic [3:0] state, longint after);
  for (int i = 0; i < down_change_cycle[x].size(); i++)
  if (down_change_cycle[x][i] > after && down_change_state[x][i] == state)
    return down_change_cycle[x][i];
  return -1;
endfunction

function automatic string down_words(longint after);
  string text;
  text = "";
  foreach (down_out_cycle[i])
  if (down_out_cycle[i] > after)
    text = {text, $sformatf(" %08h@%0d", down_out_word[i], down_out_cycle[i])};
  return (text == "") ? " none" : text;
endfunction

function automatic string down_states(int x, longint after);
  string text;
  text = "";
  for (int i = 0; i < down_change_cycle[x].size(); i++)
  if (down_change_cycle[x][i] >= after)
    text = {text, $sformatf(" %h@%0d", down_change_state[x][i], down_change_cycle[x][i])};
  return text;
endfunction

function automatic logic [3:0] down_next_state(int x, longint after);
  for (int i = 0; i < down_change_cycle[x].size(); i++)
  if (down_change_cycle[x][i] > after) return down_change_state[x][i];
  return fdi_pl_state_sts[x][down_stack*4+:4];
endfunction

// States of side x's LSM entered after an lclk, such as "9 0 1"
function automatic string down_path(int x, longint after);
  string text;
  text = "";
  for (int i = 0; i < down_change_cycle[x].size(); i++)
  if (down_change_cycle[x][i] > after)
    text = {text, (text == "") ? "" : " ", $sformatf("%h", down_change_state[x][i])};
  return text;
endfunction

function automatic string down_scene();
  return $sformatf(
      "RDI %h %h, stack %0d of A %h of B %h, A's words of the stack:%s",
      rdi_pl_state_sts[0],
      rdi_pl_state_sts[1],
      down_stack,
      fdi_pl_state_sts[0][down_stack*4+:4],
      fdi_pl_state_sts[1][down_stack*4+:4],
      down_words(
          0
      )
  );
endfunction

// ============================================================================
// Helpers
// ============================================================================
function automatic bit down_is_model(int x);
  return PARTNER == 2 || (PARTNER == 1 && x == 1);
endfunction

function automatic bit down_all_lsms(int x, logic [3:0] state);
  for (int s = 0; s < STACKS; s++) if (fdi_pl_state_sts[x][s*4+:4] != state) return 1'b0;
  return 1'b1;
endfunction

task automatic down_wait_lsm(int x, int s, logic [3:0] state, longint limit, string what);
  longint waited;
  waited = 0;
  while (fdi_pl_state_sts[x][s*4+:4] != state && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (fdi_pl_state_sts[x][s*4+:4] != state)
    finish_test(1'b0, $sformatf(
                "%s: side %0d stack %0d not in %h after %0d lclk, %s",
                what,
                x,
                s,
                state,
                limit,
                down_scene()
                ));
endtask

// A's LM Req Active of the stack taken on its pins while its RDI is Active
task automatic down_wait_req_active(int s, int limit, string what, output longint at);
  int waited;
  at     = -1;
  waited = 0;
  while (at < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    if (adapter_rst_n[0] && rdi_lp_sb_valid[0] && rdi_pl_sb_ready[0] &&
        rdi_pl_state_sts[0] == BKD_ST_ACTIVE &&
        rdi_lp_sb_data[0][31:16] == down_head(
            1'b0, s, 8'(BKD_ST_ACTIVE)
        ))
      at = cycle;
  end
  if (at < 0) finish_test(1'b0, {what, ": A sent no LM Req Active of the stack, ", down_scene()});
endtask

task automatic down_expect_clean(string what);
  for (int x = 0; x < 2; x++) begin
    if (down_is_model(x)) continue;
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, {"CE_STATUS SB_UNEXP ", what
                    });
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, {"UE_STATUS ", what});
  end
endtask

// ============================================================================
// LinkReset or Disabled asked for outside Active
// ============================================================================
// A's protocol layer of +STACK asks for +REQ (9 or 12) and holds it. +WHEN
// places the request:
//   retrain_early  in Retrain, before the RDI returns to Active
//   retrain_late   after A's LM Req Active of the Retrain exit is on its pins
//   l1             with every stack of both sides in L1, the other protocol
//                  layers asking for Active once A has asked the RDI for it,
//                  because the PHY leaves L1 only when both sides ask
//   reset          with the stack back from LinkReset in Reset and its LM Req
//                  Active kept by B, whose protocol layer holds LinkReset
// The link is idle at the request, so that a Retrain with retry off loses
// no flit.
task automatic test_lm_down();
  string         when;
  int            request;
  int            stack;
  int            other;
  bit            retry;
  logic   [ 3:0] state;
  logic   [ 3:0] state_before;
  logic   [ 3:0] state_b;
  logic   [ 3:0] first_b;
  logic   [31:0] down_req;
  longint        requested_at;
  longint        active_at;
  longint        sent_at;
  longint        entered_at;
  longint        answered_at;
  longint        hold;
  longint        hold_end;
  longint        released_at;
  longint        req_active_at;
  longint        enter_bound;
  longint        kept_at;
  int            stalls_before;
  int            sent_before   [2];
  int            latency_ab;
  int            latency_ba;
  int            req_words;
  int            stall_words;
  int            waited;
  int            wake_wait;

  request = BKD_REQ_LINKRESET;
  stack   = 0;
  when    = "";
  void'($value$plusargs("REQ=%d", request));
  void'($value$plusargs("STACK=%d", stack));
  void'($value$plusargs("WHEN=%s", when));
  retry = !$test$plusargs("RETRY_OFF");
  if (request != BKD_REQ_LINKRESET && request != BKD_REQ_DISABLED)
    finish_test(1'b0, $sformatf("+REQ=%0d: only 9 and 12 are served", request));
  if (stack >= STACKS) finish_test(1'b0, $sformatf("+STACK=%0d on a build of %0d", stack, STACKS));
  if (!(when inside {"retrain_early", "retrain_late", "l1", "reset"}))
    finish_test(1'b0, {"+WHEN=", when, " is not set up"});
  if (when == "reset" && STACKS != 2)
    finish_test(1'b0, "+WHEN=reset needs a second stack to keep the RDI Active");
  state    = 4'(request);
  other    = 1 - stack;
  down_req = down_word(1'b0, stack, 8'(state));

  // Three handshake timeouts with the RDI Active, so that a kept Req left
  // without Rsp stalls would expire. With the RDI out of Active no timer runs.
  hold     = (STACKS == 2) ? 3 * TIMER_EXPIRY_LCLK : 1000;
  if (hold > 200000)
    finish_test(1'b0, "the hold spans three 8 ms timeouts, build with a short LCLK_KHZ");

  // Bring-up and traffic
  if ($test$plusargs("F2")) begin
    f2_start(retry);
  end else begin
    format_configure(6'(1 << (expect_format - 1)), retry, 1'b1);
    format_models(expect_format, retry);
    wait_format(expect_format, STACKS, 40000, "bring-up");
    for (int x = 0; x < 2; x++)
    expect_format_status(x, expect_format, retry, (STACKS == 2) ? 2'b11 : 2'b01);
  end
  session_watch = 1'b1;
  order_watch   = 1'b1;
  repair_watch  = 1'b1;
  start_sources(3, flits, 100);
  wait_drain(200000);
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);
  latency_ab = g_link[0].u_sideband.latency;
  latency_ba = g_link[1].u_sideband.latency;
  if (g_link[0].u_sideband.latency_max > latency_ab) latency_ab = g_link[0].u_sideband.latency_max;
  if (g_link[1].u_sideband.latency_max > latency_ba) latency_ba = g_link[1].u_sideband.latency_max;

  // B's answer leaves within DOWN_SEND_BOUND of the Req's arrival, and the
  // requester enters the state on the Rsp, within a few lclk
  enter_bound = latency_ab + latency_ba + 2 * DOWN_SEND_BOUND;

  // ==========================================================================
  // Request
  // ==========================================================================
  case (when)
    "retrain_early": begin
      u_phy.retrain_cycles = 200;
      lm_retrain();
      waited = 0;
      while (!down_all_lsms(
          0, BKD_ST_RETRAIN
      ) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      if (!down_all_lsms(0, BKD_ST_RETRAIN))
        finish_test(1'b0, $sformatf("A's LSMs %h not in Retrain", fdi_pl_state_sts[0]));
      down_begin(stack);
      set_request(0, stack, 4'(request));
      requested_at = cycle;
      if (rdi_pl_state_sts[0] != BKD_ST_RETRAIN)
        finish_test(1'b0, $sformatf(
                    "window missed: A's RDI in %h at the request", rdi_pl_state_sts[0]));
    end

    "retrain_late": begin
      lm_retrain();
      lm_wait_rdi(0, 1'b0, "Retrain entry");
      down_begin(stack);
      down_wait_req_active(stack, 20000, "Retrain exit", req_active_at);
      set_request(0, stack, 4'(request));
      requested_at = cycle;
      if (fdi_pl_state_sts[0][stack*4+:4] != BKD_ST_RETRAIN)
        finish_test(1'b0, {
                    "window missed: A's stack left Retrain before the request, ", down_scene()});
    end

    "l1": begin
      @(negedge clk);
      for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_L1);
      waited = 0;
      while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1 &&
               down_all_lsms(
          0, BKD_ST_L1
      ) && down_all_lsms(
          1, BKD_ST_L1
      )) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000)
        finish_test(1'b0, $sformatf(
                    "L1 not entered: RDI %h %h, stacks %h %h",
                    rdi_pl_state_sts[0],
                    rdi_pl_state_sts[1],
                    fdi_pl_state_sts[0],
                    fdi_pl_state_sts[1]
                    ));
      wait_cycles(50);
      if (rdi_lp_state_req[0] != BKD_REQ_L1)
        finish_test(1'b0, $sformatf("A asks the RDI for %h in L1", rdi_lp_state_req[0]));
      down_begin(stack);
      set_request(0, stack, 4'(request));
      requested_at = cycle;
      waited       = 0;
      while (rdi_lp_state_req[0] != BKD_REQ_ACTIVE && waited < DOWN_WAKE_BOUND) begin
        @(posedge clk);
        waited++;
      end
      wake_wait = waited;
      if (rdi_lp_state_req[0] != BKD_REQ_ACTIVE)
        finish_test(1'b0, $sformatf(
                    "A still asks the RDI for %h %0d lclk after the %0h request in L1, %s",
                    rdi_lp_state_req[0],
                    DOWN_WAKE_BOUND,
                    request,
                    down_scene()
                    ));

      // The PHY leaves L1 only when both sides ask for Active
      @(negedge clk);
      for (int x = 0; x < 2; x++)
      for (int s = 0; s < STACKS; s++)
      if (!(x == 0 && s == stack)) state_request[x][s] = BKD_REQ_ACTIVE;
    end

    "reset": begin
      @(negedge clk);
      state_request[0][stack] = BKD_REQ_LINKRESET;
      state_request[1][stack] = BKD_REQ_LINKRESET;
      down_wait_lsm(0, stack, BKD_ST_LINKRESET, 5000, "LinkReset of both sides");
      down_wait_lsm(1, stack, BKD_ST_LINKRESET, 5000, "LinkReset of both sides");
      wait_cycles(100);
      down_begin(stack);
      set_request(0, stack, BKD_REQ_ACTIVE);
      down_wait_req_active(stack, DOWN_SEND_BOUND + 8, "Reset", req_active_at);
      if (fdi_pl_state_sts[0][stack*4+:4] != BKD_ST_RESET)
        finish_test(1'b0, {"A's stack sends LM Req Active out of Reset, ", down_scene()});

      // B keeps the Req and answers it with a Rsp stall after 4 ms
      wait_cycles((DOWN_STALL_PERIOD < 1000) ? int'(DOWN_STALL_PERIOD) + latency_ba + 50 : 100);
      if (fdi_pl_state_sts[0][stack*4+:4] != BKD_ST_RESET ||
          fdi_pl_state_sts[1][stack*4+:4] != BKD_ST_LINKRESET)
        finish_test(1'b0, {"window missed: the stack left Reset and LinkReset, ", down_scene()});
      if (DOWN_STALL_PERIOD < 1000 && !down_is_model(
              1
          ) && down_arrived(
              down_head(1'b1, stack, BKD_SB_SUB_LM_STALL), req_active_at, 1'b1
          ) < 0)
        report_error($sformatf(
                     "B sent no Rsp stall for A's Req Active kept %0d lclk", cycle - req_active_at
                     ));
      set_request(0, stack, 4'(request));
      requested_at = cycle;
    end

    default: ;
  endcase
  state_before = down_change_state[0][down_change_state[0].size()-1];
  $display(
      "[%0d] A's protocol layer of stack %0d asks for %0h with the LSM in %h and the RDI in %h",
      requested_at, stack, request, state_before, rdi_pl_state_sts[0]);
  if (when == "l1") $display("  A asks the RDI for Active %0d lclk after the request", wake_wait);

  // ==========================================================================
  // Service once the RDI is Active
  // ==========================================================================
  link_wait_state(0, BKD_ST_ACTIVE, 20000, "return of A's RDI to Active");
  active_at = cycle;
  sent_at   = down_sent(down_req, requested_at);
  while (sent_at < 0 && cycle <= active_at + DOWN_SEND_BOUND + 1) begin
    @(posedge clk);
    sent_at = down_sent(down_req, requested_at);
  end
  if (sent_at < 0)
    finish_test(1'b0, $sformatf(
                "A sent no %08h within %0d lclk of its RDI Active at lclk %0d, %s",
                down_req,
                DOWN_SEND_BOUND,
                active_at,
                down_scene()
                ));
  if (sent_at <= active_at)
    report_error($sformatf(
                 "A sent %08h at lclk %0d, before its RDI was Active at lclk %0d",
                 down_req,
                 sent_at,
                 active_at
                 ));
  while (fdi_pl_state_sts[0][stack*4+:4] != state && cycle <= sent_at + enter_bound) @(posedge clk);
  if (fdi_pl_state_sts[0][stack*4+:4] != state)
    finish_test(1'b0, $sformatf(
                "A's stack not in %h %0d lclk after its Req at lclk %0d, %s",
                state,
                enter_bound,
                sent_at,
                down_scene()
                ));
  wait_cycles(1);
  entered_at = down_entered(0, state, requested_at);
  $display("  RDI Active at lclk %0d, %08h sent at lclk %0d, A in %h at lclk %0d", active_at,
           down_req, sent_at, state, entered_at);

  // B may leave the state for Reset in the lclk it enters it, when its
  // protocol layer asks for Active, so its LSM shows one or the other first
  state_b = (state_request[1][stack] == BKD_REQ_ACTIVE) ? BKD_ST_RESET : state;
  first_b = down_next_state(1, sent_at);
  if (first_b != state && first_b != state_b)
    report_error(
        $sformatf(
        "B's stack did not enter %h after A's Req, states:%s", state, down_states(1, requested_at)
        ));
  if (down_path(0, requested_at) != $sformatf("%h", state))
    report_error($sformatf(
                 "A's stack went from %h to %h by way of other states:%s",
                 state_before,
                 state,
                 down_states(
                     0, requested_at
                 )
                 ));

  // The other stack comes back or stays Active
  if (STACKS == 2) begin
    waited = 0;
    while (!(fdi_pl_state_sts[0][other*4+:4] == BKD_ST_ACTIVE &&
             fdi_pl_state_sts[1][other*4+:4] == BKD_ST_ACTIVE) && waited < enter_bound) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= enter_bound)
      finish_test(1'b0, $sformatf(
                  "stack %0d not Active on both sides (A %h B %h)",
                  other,
                  fdi_pl_state_sts[0],
                  fdi_pl_state_sts[1]
                  ));
  end

  // ==========================================================================
  // Hold
  // ==========================================================================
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
  if (STACKS == 2)
    for (int x = 0; x < 2; x++)
      if (source[x][other].sent == sent_before[x])
        report_error($sformatf("side %0d stack %0d carried no flit during the hold", x, other));

  // B's answer. With one stack B may take the RDI to the state first, and
  // then its Rsp reaches A in that state.
  answered_at = down_arrived(down_head(1'b1, stack, 8'(state)), sent_at, 1'b0);
  $display("  B's Rsp reached A at lclk %0d", answered_at);
  if (answered_at < 0) report_error($sformatf("no LM Rsp %h of stack %0d reached A", state, stack));
  else if (STACKS == 2 && answered_at > entered_at)
    report_error(
        $sformatf(
        "A entered %h at lclk %0d, before B's Rsp at lclk %0d", state, entered_at, answered_at));

  // Final states of the hold
  if (fdi_pl_state_sts[1][stack*4+:4] != state_b)
    report_error($sformatf(
                 "B's stack in %h at the end of the hold, expected %h, states:%s",
                 fdi_pl_state_sts[1][stack*4+:4],
                 state_b,
                 down_states(
                     1, requested_at
                 )
                 ));
  if (STACKS == 1)
    for (int x = 0; x < 2; x++)
      if (rdi_pl_state_sts[x] != state)
        report_error($sformatf(
                     "side %0d RDI in %h with every LSM in %h", x, rdi_pl_state_sts[x], state));

  // A's words of the stack from the request on: the one Req and Rsp stalls
  req_words   = 0;
  stall_words = 0;
  foreach (down_out_cycle[i]) begin
    if (down_out_cycle[i] <= requested_at || down_out_cycle[i] > hold_end) continue;
    if (down_out_word[i] == down_req) req_words++;
    else if (down_out_word[i] == down_word(1'b1, stack, BKD_SB_SUB_LM_STALL)) stall_words++;
    else
      report_error($sformatf(
                   "A sent %08h at lclk %0d with its request for %0h held",
                   down_out_word[i],
                   down_out_cycle[i],
                   request
                   ));
  end
  if (req_words != 1)
    report_error(
        $sformatf(
        "A sent %08h %0d times, once expected:%s", down_req, req_words, down_words(requested_at)));

  // B's Req Active out of Reset is kept by A and draws a Rsp stall every
  // 4 ms of RDI Active time. The partner model sends no Rsp stall.
  if (STACKS == 2 && !down_is_model(0)) begin
    kept_at = down_last_arrival(down_head(1'b0, stack, 8'(BKD_ST_ACTIVE)), requested_at, hold_end);
    if (state_b == BKD_ST_RESET) begin
      longint expected;
      int     counted;
      if (kept_at < 0)
        report_error($sformatf("no LM Req Active of stack %0d reached A from B's Reset", stack));
      expected = (kept_at < 0) ? 0 : (hold_end - kept_at) / DOWN_STALL_PERIOD;
      counted  = 0;
      foreach (down_out_cycle[i])
      if (down_out_cycle[i] > kept_at && down_out_cycle[i] <= hold_end &&
          down_out_word[i] == down_word(
              1'b1, stack, BKD_SB_SUB_LM_STALL
          ))
        counted++;
      $display("  B's Req Active kept from lclk %0d, %0d Rsp stalls sent, %0d periods passed",
               kept_at, counted, expected);
      if (counted < expected - 1 || counted > expected)
        report_error($sformatf(
                     "A sent %0d Rsp stalls for a Req kept %0d lclk, %0d expected",
                     counted,
                     hold_end - kept_at,
                     expected
                     ));
    end else if (stall_words != 0) begin
      report_error($sformatf("A sent %0d Rsp stalls with no Req of B kept", stall_words));
    end
  end

  // Stimulus of the late request: B's Req Active and its Rsp Active to A's
  // abandoned Req both reach A with its RDI Active
  if (when == "retrain_late") begin
    longint req_in;
    longint rsp_in;
    req_in = down_arrived(down_head(1'b0, stack, 8'(BKD_ST_ACTIVE)), requested_at, 1'b1);
    rsp_in = down_arrived(down_head(1'b1, stack, 8'(BKD_ST_ACTIVE)), requested_at, 1'b1);
    $display("  A's Req Active at lclk %0d, B's Req Active in at lclk %0d, its Rsp Active at %0d",
             req_active_at, req_in, rsp_in);
    if (req_in < 0 || rsp_in < 0)
      finish_test(1'b0,
                  "window missed: B's Req and Rsp Active did not both reach A after the request");
  end
  down_expect_clean("with the request held");
  if (error_count > 0) finish_test(1'b0, first_error);

  // ==========================================================================
  // Return to Active
  // ==========================================================================
  @(negedge clk);
  released_at             = cycle;
  state_request[0][stack] = BKD_REQ_ACTIVE;
  state_request[1][stack] = BKD_REQ_ACTIVE;
  wait_link_up(40000, "return to Active");
  wait_cycles(1);
  if (down_path(0, requested_at) != $sformatf("%h 0 1", state))
    report_error($sformatf(
                 "A's stack took the states%s from the request on, expected %h, 0 and 1",
                 down_states(
                     0, requested_at
                 ),
                 state
                 ));
  if (down_change_state[1].size() < 2 ||
      down_change_state[1][down_change_state[1].size()-2] != BKD_ST_RESET)
    report_error($sformatf("B's stack entered Active not from Reset:%s", down_states(1, released_at)
                 ));
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_drain(200000);
  down_watch = 1'b0;
  down_expect_clean("after the return");
  $display("  A's stack %0d states:%s", stack, down_states(0, requested_at));
  $display("  B's stack %0d states:%s", stack, down_states(1, requested_at));
endtask

task automatic run_tests_lm_down(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_down": test_lm_down();
    default:   found = 1'b0;
  endcase
endtask
