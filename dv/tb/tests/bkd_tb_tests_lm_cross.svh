// ============================================================================
// bkd_tb_tests_lm_cross.svh : LinkReset or Disabled Req behind a Req Active
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Bounds and state watch
// ============================================================================
// Rsps go ahead of every other LinkMgmt message, so ahead of A's Rsp of the
// down state lie only the word already on the pins, at most one Rsp Active
// of the same stack and the registers. 64 lclk cover them with margin, as
// for the Rsp Active of repair_req_in_active. The responder enters the state
// once its Rsp has been taken, and CROSS_STATE_BOUND allows for the state
// register and the FDI output.
localparam int CROSS_RSP_BOUND = 64;
localparam int CROSS_STATE_BOUND = 8;

// The PHY model returns from Retrain after its dwell and RETRAIN_DELAY (32
// lclk by default), and each Req Active leaves within a few words of the
// Active entry
localparam int CROSS_ENTRY_BOUND = 2000;

// The return covers an RDI bring-up through Reset, the exchange and one
// LinkMgmt handshake per stack, far below this bound
localparam int CROSS_RETURN_BOUND = 20000;

// B keeps the stack down this long before its protocol layer asks for
// Active again, well inside the 8 ms timer of A's next Req at LCLK_KHZ = 50
localparam int CROSS_DWELL = 32;

int           cross_stack = 0;
logic   [3:0] cross_state = BKD_ST_LINKRESET;
bit           cross_watch = 1'b0;
longint       cross_state_seen               [2] = '{-1, -1};

// First lclk in which each side's LSM of the stack shows the down state
always @(posedge clk) begin
  if (cross_watch) begin
    for (int x = 0; x < 2; x++)
    if (cross_state_seen[x] < 0 && fdi_pl_state_sts[x][cross_stack*4+:4] == cross_state)
      cross_state_seen[x] = cycle;
  end
end

// ============================================================================
// Helpers
// ============================================================================
function automatic logic [7:0] cross_code(bit rsp);
  return (rsp ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_REQ_S0) + 8'(cross_stack);
endfunction

function automatic bit cross_lm_word(logic [31:0] word);
  return word[31:24] == cross_code(1'b0) || word[31:24] == cross_code(1'b1);
endfunction

function automatic logic [31:0] cross_word(bit rsp, logic [3:0] state, logic [7:0] count);
  return {cross_code(rsp), 8'(state), 8'h00, (state == BKD_ST_ACTIVE) ? count : 8'h00};
endfunction

// Index of the first word of side x's input with this code and sub-code at
// or after an edge, or -1
function automatic int cross_received_at(int x, logic [15:0] code_sub, longint after);
  for (int i = 0; i < link_in_cycle[x].size(); i++)
  if (link_in_cycle[x][i] >= after && link_in_word[x][i][31:16] == code_sub) return i;
  return -1;
endfunction

// Edge of a word taken on side x's pins, polled at the falling edges
task automatic cross_wait_sent(int x, logic [15:0] code_sub, longint after, int limit, string what,
                               output longint edge_cycle);
  edge_cycle = -1;
  for (int waited = 0; edge_cycle < 0; waited++) begin
    if (waited > limit) finish_test(1'b0, $sformatf("%s: not sent within %0d lclk", what, limit));
    @(negedge clk);
    edge_cycle = link_sent_at(x, code_sub, after);
  end
endtask

task automatic cross_wait_received(int x, logic [15:0] code_sub, longint after, int limit,
                                   string what, output int index);
  index = -1;
  for (int waited = 0; index < 0; waited++) begin
    if (waited > limit)
      finish_test(1'b0, $sformatf("%s: not received within %0d lclk", what, limit));
    @(negedge clk);
    index = cross_received_at(x, code_sub, after);
  end
endtask

// The state seen by side x's LSM by a given edge
task automatic cross_wait_state(int x, longint by_edge, string what);
  while (cycle <= by_edge && cross_state_seen[x] < 0) @(negedge clk);
  if (cross_state_seen[x] < 0)
    finish_test(1'b0, $sformatf(
                "%s: side %0d stack %0d not in state %h by lclk %0d (state %h, RDI %h)",
                what,
                x,
                cross_stack,
                cross_state,
                by_edge,
                fdi_pl_state_sts[x][cross_stack*4+:4],
                rdi_pl_state_sts[x]
                ));
endtask

task automatic cross_setup();
  cross_stack = 0;
  void'($value$plusargs("STACK=%d", cross_stack));
  cross_state = $test$plusargs("DISABLED") ? BKD_ST_DISABLED : BKD_ST_LINKRESET;
  if (cross_stack >= STACKS)
    finish_test(1'b0, $sformatf("+STACK=%0d on a build of %0d", cross_stack, STACKS));
  if ($test$plusargs("F2")) f2_start(1'b1);
  else wait_link_up(40000, "bring-up");
  session_watch = 1'b1;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, cross_stack, flits / 4, 50000, "traffic");
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);
endtask

// A's words of the stack from the Req Active on: at most one Rsp Active of
// its count, then the Rsp of the down state within CROSS_RSP_BOUND of the
// down Req, and A's LSM in that state CROSS_STATE_BOUND after the Rsp
task automatic cross_check_answer(longint request_edge, longint down_edge, logic [7:0] count,
                                  output longint answered);
  logic   [15:0] rsp_down;
  longint        rsp_active_at;
  int            rsp_actives;
  rsp_down = {cross_code(1'b1), 8'(cross_state)};
  answered = -1;
  for (int waited = 0; answered < 0 && waited <= CROSS_RSP_BOUND; waited++) begin
    @(negedge clk);
    answered = link_sent_at(0, rsp_down, down_edge);
  end
  for (int i = 0; i < link_out_cycle[0].size(); i++)
    if (link_out_cycle[0][i] >= request_edge && cross_lm_word(link_out_word[0][i]))
      $display("  A sent %08h at lclk %0d", link_out_word[0][i], link_out_cycle[0][i]);
  if (answered < 0)
    finish_test(1'b0, $sformatf(
                "A sent no %04hxxxx within %0d lclk of the down Req at lclk %0d (stack %0d in %h, RDI %h)",
                rsp_down,
                CROSS_RSP_BOUND,
                down_edge,
                cross_stack,
                fdi_pl_state_sts[0][cross_stack*4+:4],
                rdi_pl_state_sts[0]
                ));

  rsp_actives   = 0;
  rsp_active_at = -1;
  for (int i = 0; i < link_out_cycle[0].size(); i++) begin
    logic [31:0] word;
    word = link_out_word[0][i];
    if (link_out_cycle[0][i] < request_edge || link_out_cycle[0][i] >= answered) continue;
    if (!cross_lm_word(word)) continue;
    if (word == cross_word(1'b1, BKD_ST_ACTIVE, count)) begin
      rsp_actives++;
      if (rsp_active_at < 0) rsp_active_at = link_out_cycle[0][i];
    end else begin
      report_error($sformatf(
                   "A sent %08h at lclk %0d between the Req Active and its Rsp %04hxxxx",
                   word,
                   link_out_cycle[0][i],
                   rsp_down
                   ));
    end
  end
  if (rsp_actives > 1) report_error($sformatf("A sent %0d Rsps Active, one at most", rsp_actives));

  cross_wait_state(0, answered + CROSS_STATE_BOUND, "A after its Rsp");
  $display(
      "  Req Active at A lclk %0d, Rsp Active taken at %0d, down Req at %0d, Rsp taken at %0d, LSM in %h at %0d",
      request_edge, rsp_active_at, down_edge, answered, cross_state, cross_state_seen[0]);
  if (cross_state_seen[0] < request_edge)
    report_error($sformatf("A's LSM was in %h before the Reqs arrived", cross_state));
endtask

// No Rsp Active of the stack from A once the down Rsp is out, while B's
// protocol layer still keeps the stack down
task automatic cross_no_late_rsp(longint answered);
  logic [15:0] rsp_active;
  rsp_active = {cross_code(1'b1), 8'(BKD_ST_ACTIVE)};
  for (int i = 0; i < link_out_cycle[0].size(); i++)
    if (link_out_cycle[0][i] > answered && link_out_word[0][i][31:16] == rsp_active)
      report_error($sformatf(
                   "A sent %08h at lclk %0d, after its Rsp of the down state at %0d",
                   link_out_word[0][i],
                   link_out_cycle[0][i],
                   answered
                   ));
endtask

// Traffic on every stack after the return, and no unexpected message,
// handshake timeout or LinkError on either side
task automatic cross_finish();
  int sent_before[2][2];
  wait_link_up(CROSS_RETURN_BOUND, "return to Active");
  set_sinks(100);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      sent_before[x][s]   = source[x][s].sent;
      source[x][s].limit  = source[x][s].sent + flits / 2;
      source[x][s].enable = 1'b1;
    end
  end
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++)
    if (source[x][s].sent <= sent_before[x][s])
      report_error($sformatf("side %0d stack %0d carried no flit after the return", x, s));
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS SB_UNEXP");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    if (lm_count_errors[x] > 0)
      report_error(
          $sformatf(
          "%0d LinkMgmt Active counts wrong, first: %s", lm_count_errors[x], lm_count_first[x]));
  end
endtask

// The stack that stays up returns to Active on both sides and carries flits
// while the other one is down
task automatic cross_other_stack();
  int other;
  int sent_before;
  if (STACKS != 2) return;
  other = 1 - cross_stack;
  for (
      int waited = 0;
      fdi_pl_state_sts[0][other*4+:4] != BKD_ST_ACTIVE ||
       fdi_pl_state_sts[1][other*4+:4] != BKD_ST_ACTIVE;
      waited++
  ) begin
    if (waited > CROSS_RETURN_BOUND)
      finish_test(1'b0, $sformatf("stack %0d did not return to Active", other));
    @(posedge clk);
  end
  sent_before            = source[0][other].sent;
  source[0][other].limit = source[0][other].sent + 16;
  wait_until_sent(0, other, sent_before + 16, CROSS_RETURN_BOUND, "traffic of the other stack");
endtask

// ============================================================================
// Partner model turns a stack down behind its Req Active
// ============================================================================
// After a PHY Retrain, B's protocol layer asks for +DISABLED or LinkReset on
// +STACK +GAP lclk after B's LM Req Active shows on its pins, so the model
// sends the down Req behind it. A, whose protocol layer asks for Active,
// answers the Req Active and must then answer the down Req and enter the
// state.
task automatic test_lm_cross_partner();
  int            gap;
  int            request_index;
  int            down_index;
  longint        entry;
  longint        answered;
  logic   [31:0] request_word;
  gap = 0;
  void'($value$plusargs("GAP=%d", gap));
  if (PARTNER == 0) finish_test(1'b0, "lm_cross_partner needs the partner model as side B");
  cross_setup();

  lm_retrain();
  lm_wait_rdi(0, 1'b0, "Retrain");
  entry = cycle;
  for (
      int waited = 0;
      !(rdi_lp_sb_valid[1] && rdi_lp_sb_data[1][31:16] == {cross_code(1'b0), 8'(BKD_ST_ACTIVE)});
      waited++
  ) begin
    if (waited > CROSS_ENTRY_BOUND) finish_test(1'b0, "B sent no LM Req Active after the Retrain");
    @(negedge clk);
  end
  repeat (gap) @(negedge clk);
  cross_watch                   = 1'b1;
  state_request[1][cross_stack] = cross_state;
  $display("[%0d] B's protocol layer asks for %h on stack %0d", cycle, cross_state, cross_stack);

  cross_wait_received(0, {cross_code(1'b0), 8'(BKD_ST_ACTIVE)}, entry, CROSS_ENTRY_BOUND,
                      "B's Req Active at A", request_index);
  cross_wait_received(0, {cross_code(1'b0), 8'(cross_state)}, entry, CROSS_ENTRY_BOUND,
                      "B's down Req at A", down_index);
  request_word = link_in_word[0][request_index];
  $display("  B's Req Active at A lclk %0d, its down Req at %0d", link_in_cycle[0][request_index],
           link_in_cycle[0][down_index]);
  cross_check_answer(link_in_cycle[0][request_index], link_in_cycle[0][down_index],
                     request_word[7:0], answered);

  cross_wait_state(1, cycle + g_link[0].u_sideband.latency + CROSS_RSP_BOUND, "B after A's Rsp");
  cross_other_stack();
  wait_cycles(CROSS_DWELL);
  cross_no_late_rsp(answered);
  set_request(1, cross_stack, BKD_REQ_ACTIVE);
  cross_finish();
endtask

// ============================================================================
// Req Active and down Req put on A's input
// ============================================================================
// The line from B is held from a PHY Retrain on. Once both sides' Reqs
// Active of the new period are out, B's protocol layer asks for +DISABLED or
// LinkReset on +STACK, and an LM Req Active of A's Active entry count and
// then the down Req are put on A's input, +GAP lclk apart or, with
// +AFTER_RSP, +GAP lclk after A's Rsp Active has been taken. B's own Req
// Active and down Req, which the injected pair stands for, are taken off the
// held line before it is released, so both sides see a legal sequence.
task automatic test_lm_cross_inject();
  int           gap;
  bit           after_rsp;
  longint       entry;
  longint       sent_b;
  longint       sent_a;
  longint       rsp_edge;
  longint       request_edge;
  longint       down_edge;
  longint       answered;
  longint       down_b;
  int           answer_b;
  logic   [7:0] count;
  gap = 0;
  void'($value$plusargs("GAP=%d", gap));
  after_rsp = $test$plusargs("AFTER_RSP");
  cross_setup();

  lm_retrain();
  lm_wait_rdi(0, 1'b0, "Retrain");
  lm_hold(1, 1'b1);
  entry = cycle;

  // B's Req Active is out, then its protocol layer turns the stack down
  cross_wait_sent(1, {cross_code(1'b0), 8'(BKD_ST_ACTIVE)}, entry, CROSS_ENTRY_BOUND,
                  "B's Req Active", sent_b);
  state_request[1][cross_stack] = cross_state;
  cross_wait_sent(0, {cross_code(1'b0), 8'(BKD_ST_ACTIVE)}, entry, CROSS_ENTRY_BOUND,
                  "A's Req Active", sent_a);
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE || lm_entries[0] == 0)
    finish_test(1'b0, "A's RDI is not Active before the injection");
  count       = 8'(lm_entries[0] % 256);

  cross_watch = 1'b1;
  @(negedge clk);
  request_edge       = cycle;
  sb_inject_valid[0] = 1'b1;
  sb_inject_data[0]  = cross_word(1'b0, BKD_ST_ACTIVE, count);
  @(negedge clk);
  sb_inject_valid[0] = 1'b0;
  if (after_rsp)
    cross_wait_sent(0, {cross_code(1'b1), 8'(BKD_ST_ACTIVE)}, request_edge, CROSS_RSP_BOUND,
                    "A's Rsp Active", rsp_edge);
  repeat (gap) @(negedge clk);
  down_edge          = cycle;
  sb_inject_valid[0] = 1'b1;
  sb_inject_data[0]  = cross_word(1'b0, cross_state, 8'h00);
  @(negedge clk);
  sb_inject_valid[0] = 1'b0;
  cross_check_answer(request_edge, down_edge, count, answered);

  // Release the line without B's words of the stack
  for (int i = g_link[1].u_sideband.line.size() - 1; i >= 0; i--) begin
    logic [31:0] word;
    word = g_link[1].u_sideband.line[i].data;
    if (cross_lm_word(word)) begin
      $display("  %08h of B taken off the held line", word);
      g_link[1].u_sideband.line.delete(i);
    end
  end
  lm_hold(1, 1'b0);

  // B sent its down Req before A's first answer reached it, and enters the
  // state on A's Rsp or, in a one-stack build, on RDI entry to the state
  cross_wait_received(1, {cross_code(1'b1), 8'(cross_state)}, down_edge,
                      g_link[0].u_sideband.latency + CROSS_RSP_BOUND, "A's Rsp at B", answer_b);
  answer_b = cross_received_at(1, {cross_code(1'b1), 8'(BKD_ST_ACTIVE)}, request_edge);
  if (answer_b < 0) answer_b = cross_received_at(1, {cross_code(1'b1), 8'(cross_state)}, down_edge);
  down_b = link_sent_at(1, {cross_code(1'b0), 8'(cross_state)}, entry);
  $display("  B's Req Active at lclk %0d, its down Req at %0d, A's first answer at B at %0d",
           sent_b, down_b, link_in_cycle[1][answer_b]);
  if (down_b < 0 || down_b >= link_in_cycle[1][answer_b])
    report_error("B's down Req was not out before A's answer reached B");
  cross_wait_state(1, cycle + CROSS_STATE_BOUND, "B after A's Rsp");

  cross_other_stack();
  wait_cycles(CROSS_DWELL);
  cross_no_late_rsp(answered);
  set_request(1, cross_stack, BKD_REQ_ACTIVE);
  cross_finish();
endtask

task automatic run_tests_lm_cross(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_cross_partner": test_lm_cross_partner();
    "lm_cross_inject":  test_lm_cross_inject();
    default:            found = 1'b0;
  endcase
endtask
