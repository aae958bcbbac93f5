// ============================================================================
// bkd_tb_tests_session.svh : stack sessions with retry off
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Stack LinkReset with old flits on the channel
// ============================================================================
// +F2 runs Format 2, else Format 6. +LAT should be long against the sideband
// latency, so that flits sent before the LinkReset arrive after the stack is
// open again. +GAP is the lclk between the LinkReset and the Active request.
task automatic test_session_noretry();
  logic [5:0] formats;
  int         format;
  int         gap;
  int         waited;
  int         pending;
  int         sent_at_restart;

  format  = $test$plusargs("F2") ? FMT_68B : FMT_LAT_FULL;
  formats = 6'(1 << (format - 1));
  gap     = 10;
  void'($value$plusargs("GAP=%d", gap));
  if (STACKS != 2) finish_test(1'b0, "session_noretry runs with two stacks");

  format_configure(formats, 1'b0, 1'b1);
  format_models(format, 1'b0);
  wait_format(format, STACKS, 40000, "bring-up");
  for (int x = 0; x < 2; x++) expect_format_status(x, format, 1'b0, 2'b11);

  session_watch = 1'b1;
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  // Stack 0 down from both sides while its flits are in flight
  set_request(0, 0, BKD_REQ_LINKRESET);
  state_request[1][0] = BKD_REQ_LINKRESET;
  waited              = 0;
  while (session_closures[0] == 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) finish_test(1'b0, "stack 0 LinkReset not reached");
  pending = stale_at_close[0][0] + stale_at_close[1][0];
  if (pending == 0) finish_test(1'b0, "no stack 0 flit was on its way at the LinkReset");

  wait_cycles(gap);
  set_request(0, 0, BKD_REQ_ACTIVE);
  state_request[1][0] = BKD_REQ_ACTIVE;
  wait_link_up(40000, "stack 0 restart");
  sent_at_restart = source[0][0].sent + source[1][0].sent;
  $display("[%0d] stack 0 Active again, %0d old flits were pending", cycle, pending);

  wait_drain(200000);
  if (dut_board[0][0].matched == 0 && dut_board[1][0].matched == 0)
    report_error("stack 0 new session carried no flit");
  if (source[0][0].sent + source[1][0].sent <= sent_at_restart)
    report_error("no stack 0 flit was sent in the new session");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

task automatic run_tests_session(string name, output bit found);
  found = 1'b1;
  case (name)
    "session_noretry": test_session_noretry();
    default:           found = 1'b0;
  endcase
endtask
