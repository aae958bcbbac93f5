// ============================================================================
// bkd_tb_tests_repair_link.svh : Active handshake, Retrain and throttle tests
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Active handshake watch
// ============================================================================
// The RTL registers rdi_pl_state_sts once and loads its sideband output from
// that copy, so a word it puts on the pins at edge k was chosen with the
// status sampled at edge k-2, and a message it takes at edge k is judged
// with the sample of edge k-1. The partner model decides with the sample of
// the same edge, one lclk earlier in both cases.
bit          repair_watch = 1'b0;
logic [ 3:0] repair_sts_hist     [2]                 [3];
bit          repair_req_out      [2]                 [2];
bit          repair_rsp_out      [2]                 [2];
bit          repair_rsp_in       [2]                 [2];
bit          repair_open_cut     [2] = '{1'b0, 1'b0};
logic [ 3:0] repair_lsm_last     [2]                 [2];
bit          repair_sb_held      [2] = '{1'b0, 1'b0};
logic [31:0] repair_sb_word      [2];

function automatic bit repair_is_model(int x);
  return PARTNER == 2 || (PARTNER == 1 && x == 1);
endfunction

function automatic bit repair_lm_active(logic [31:0] word, bit rsp, output int stack);
  stack = word[24];
  if (word[23:16] != 8'(BKD_ST_ACTIVE)) return 1'b0;
  if (rsp) return word[31:24] == BKD_SB_LM_RSP_S0 || word[31:24] == BKD_SB_LM_RSP_S1;
  return word[31:24] == BKD_SB_LM_REQ_S0 || word[31:24] == BKD_SB_LM_REQ_S1;
endfunction

initial begin
  for (int x = 0; x < 2; x++) begin
    for (int k = 0; k < 3; k++) repair_sts_hist[x][k] = BKD_ST_RESET;
    for (int s = 0; s < 2; s++) begin
      repair_req_out[x][s]  = 1'b0;
      repair_rsp_out[x][s]  = 1'b0;
      repair_rsp_in[x][s]   = 1'b0;
      repair_lsm_last[x][s] = BKD_ST_RESET;
    end
  end
end

always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    logic [3:0] decide_sts;
    logic [3:0] take_sts;
    bit         fresh;
    int         stack;

    // Status samples of this edge and the two before it
    repair_sts_hist[x][2] = repair_sts_hist[x][1];
    repair_sts_hist[x][1] = repair_sts_hist[x][0];
    repair_sts_hist[x][0] = rdi_pl_state_sts[x];
    if (repair_is_model(x)) begin
      decide_sts = repair_sts_hist[x][1];
      take_sts   = repair_sts_hist[x][0];
    end else begin
      decide_sts = repair_sts_hist[x][2];
      take_sts   = repair_sts_hist[x][1];
    end

    // A handshake is open while an LSM has sent its Req and is not Active
    if (take_sts != BKD_ST_ACTIVE) begin
      for (int s = 0; s < STACKS; s++) begin
        if (repair_req_out[x][s] && fdi_pl_state_sts[x][s*4+:4] != BKD_ST_ACTIVE)
          repair_open_cut[x] = 1'b1;
        repair_req_out[x][s] = 1'b0;
        repair_rsp_out[x][s] = 1'b0;
        repair_rsp_in[x][s]  = 1'b0;
      end
    end

    // Messages taken on the pins
    fresh = !(repair_sb_held[x] && repair_sb_word[x] == rdi_lp_sb_data[x]);
    if (adapter_rst_n[x] && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x]) begin
      if (repair_lm_active(rdi_lp_sb_data[x], 1'b0, stack)) repair_req_out[x][stack] = 1'b1;
      if (repair_lm_active(rdi_lp_sb_data[x], 1'b1, stack)) repair_rsp_out[x][stack] = 1'b1;
      if (repair_watch && fresh && decide_sts != BKD_ST_ACTIVE && (repair_lm_active(
              rdi_lp_sb_data[x], 1'b0, stack
          ) || repair_lm_active(
              rdi_lp_sb_data[x], 1'b1, stack
          ))) begin
        report_error($sformatf(
                     "side %0d sends %08h at lclk %0d, chosen with the RDI status %h",
                     x,
                     rdi_lp_sb_data[x],
                     cycle,
                     decide_sts
                     ));
      end
    end
    repair_sb_held[x] = adapter_rst_n[x] && rdi_lp_sb_valid[x] && !rdi_pl_sb_ready[x];
    repair_sb_word[x] = rdi_lp_sb_data[x];

    // Rsps taken while the RDI is Active
    if (rdi_pl_sb_valid[x] && take_sts == BKD_ST_ACTIVE && repair_lm_active(
            rdi_pl_sb_data[x], 1'b1, stack
        ))
      repair_rsp_in[x][stack] = 1'b1;

    // Every entry to Active, but the return from Active.PMNAK, follows a
    // whole exchange since the RDI last became Active
    for (int s = 0; s < STACKS; s++) begin
      logic [3:0] state;
      state = fdi_pl_state_sts[x][s*4+:4];
      if (repair_watch && adapter_rst_n[x] && state == BKD_ST_ACTIVE &&
          repair_lsm_last[x][s] != BKD_ST_ACTIVE && repair_lsm_last[x][s] != BKD_ST_PMNAK &&
          !(repair_req_out[x][s] && repair_rsp_out[x][s] && repair_rsp_in[x][s])) begin
        report_error($sformatf(
                     "side %0d stack %0d enters Active from %h at lclk %0d with Req %0d Rsp %0d sent and Rsp %0d received since the RDI became Active",
                     x,
                     s,
                     repair_lsm_last[x][s],
                     cycle,
                     repair_req_out[x][s],
                     repair_rsp_out[x][s],
                     repair_rsp_in[x][s]
                     ));
      end
      if (state == BKD_ST_ACTIVE && repair_lsm_last[x][s] != BKD_ST_ACTIVE) begin
        repair_req_out[x][s] = 1'b0;
        repair_rsp_out[x][s] = 1'b0;
        repair_rsp_in[x][s]  = 1'b0;
      end
      repair_lsm_last[x][s] = state;
    end
  end
end

// ============================================================================
// Set-up
// ============================================================================
task automatic repair_configure(logic [5:0] formats, bit retry, bit mux, bit parity_a, bit parity_b,
                                int half_b);
  logic [31:0] value[2];
  for (int x = 0; x < 2; x++) begin
    value[x]                                                 = format_ctrl(formats, retry, mux);
    value[x][BKD_CTRL_PAR_EN_BIT]                            = (x == 0) ? parity_a : parity_b;
    value[x][BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W]           = 3'd1;
    value[x][BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W] = (x == 1) ? 2'(half_b) : 2'b00;
  end
  fork
    apb_write(0, BKD_REG_CTRL, value[0]);
    apb_write(1, BKD_REG_CTRL, value[1]);
  join
endtask

function automatic void repair_sideband(int a_to_b_min, int a_to_b_max, int b_to_a_min,
                                        int b_to_a_max);
  g_link[0].u_sideband.latency     = a_to_b_min;
  g_link[0].u_sideband.latency_max = a_to_b_max;
  g_link[1].u_sideband.latency     = b_to_a_min;
  g_link[1].u_sideband.latency_max = b_to_a_max;
endfunction

// The monitors and channels take N while the RDI is out of Active, so it is
// set once the first Retrain has begun
task automatic repair_parity_after_first_retrain();
  fork
    begin
      while (rdi_pl_state_sts[0] != BKD_ST_RETRAIN) @(posedge clk);
      monitor[0].parity_n          = 1;
      monitor[1].parity_n          = 1;
      g_link[0].u_channel.parity_n = 1;
      g_link[1].u_channel.parity_n = 1;
    end
  join_none
endtask

task automatic repair_traffic(string what);
  int sent_before;
  sent_before = source[0][0].sent + source[1][0].sent;
  start_sources(3, flits, 100);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits;
  wait_drain(200000);
  if (source[0][0].sent + source[1][0].sent <= sent_before)
    finish_test(1'b0, {what, ": no flit was carried"});
endtask

// ============================================================================
// Active handshake cut by a Retrain
// ============================================================================
// Format 5 with retry and parity on both sides. The parity Retrain of the
// first bring-up is requested while the Active handshake runs, and with the
// sideband at 4 to 12 lclk toward B and 16 to 24 lclk back, B's Rsps arrive
// while the RDI is still in Retrain.
task automatic test_repair_handshake_cut();
  repair_watch = 1'b1;
  repair_sideband(4, 12, 16, 24);
  repair_configure(6'b010000, 1'b1, 1'b1, 1'b1, 1'b1, 0);
  format_models(FMT_LAT_OPT, 1'b1);
  repair_parity_after_first_retrain();

  for (int waited = 0; u_phy.retrains == 0; waited++) begin
    if (waited > 20000) finish_test(1'b0, "no parity Retrain was taken at bring-up");
    @(posedge clk);
  end
  wait_link_up(20000, "bring-up after the parity Retrain");
  if (!repair_open_cut[0] && !repair_open_cut[1])
    finish_test(1'b0, "the Retrain left no Active handshake open");
  for (int x = 0; x < 2; x++)
    expect_format_status(x, FMT_LAT_OPT, 1'b1, STACKS == 2 ? 2'b11 : 2'b01);
  repair_traffic("after the cut handshake");
  expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  $display("  Active handshakes cut by the RDI: A %0d B %0d", repair_open_cut[0],
           repair_open_cut[1]);
endtask

// ============================================================================
// Active request during the stall toward LinkReset
// ============================================================================
// Both protocol layers take every stack to LinkReset and ask for Active again
// +GAP lclk after the PHY raises the stall toward RDI LinkReset.
task automatic test_repair_linkreset_stall();
  int gap;
  int waited;
  gap = 0;
  void'($value$plusargs("GAP=%d", gap));
  repair_watch = 1'b1;
  wait_link_up(20000, "bring-up");
  repair_traffic("before the LinkReset");

  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_LINKRESET);
  waited = 0;
  while (!rdi_pl_stallreq[0] && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "no stall toward LinkReset");
  wait_cycles(gap);
  @(negedge clk);
  if (!rdi_pl_stallreq[0]) finish_test(1'b0, $sformatf("+GAP=%0d: the stall had ended", gap));
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  $display("[%0d] Active asked for with the stall toward LinkReset raised", cycle);

  waited = 0;
  while (rdi_pl_state_sts[0] != BKD_ST_LINKRESET && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "RDI LinkReset not reached");
  mark_all_lossy();
  wait_link_up(40000, "return from LinkReset");
  repair_traffic("after the LinkReset");
endtask

// ============================================================================
// LM Req Active for an Active LSM
// ============================================================================
// With the link up, the line from B is held and LM Req Active of +STACK,
// carrying A's present Active entry count, is put on A's input. A must
// answer LM Rsp Active with the same count. Every condition of the
// answer holds already, and Rsps go ahead of the other LinkMgmt messages, so
// only a message already on the pins and the registers lie before it. 64
// lclk covers them with margin.
localparam int REPAIR_RSP_BOUND = 64;

task automatic test_repair_req_in_active();
  int            stack;
  logic   [31:0] request;
  logic   [31:0] answer;
  longint        start;
  longint        seen;
  stack = 0;
  void'($value$plusargs("STACK=%d", stack));
  if (stack >= STACKS) finish_test(1'b0, $sformatf("+STACK=%0d on a build of %0d", stack, STACKS));

  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_CE_STATUS, '1);

  // Req and Rsp of A's present Active period
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE || lm_entries[0] == 0)
    finish_test(1'b0, "A's RDI is not Active before the Req");
  request = {
    (stack == 0) ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)
  };
  answer = {
    (stack == 0) ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)
  };

  start = cycle;
  inject_sideband(0, request);
  seen = -1;
  for (int waited = 0; waited < REPAIR_RSP_BOUND + 200 && seen < 0; waited++) begin
    @(posedge clk);
    if (rdi_lp_sb_valid[0] && rdi_pl_sb_ready[0] && rdi_lp_sb_data[0] == answer) seen = cycle;
  end
  if (seen < 0)
    finish_test(1'b0, $sformatf(
                "no %08h from A within %0d lclk of the Req %08h at lclk %0d",
                answer,
                REPAIR_RSP_BOUND + 200,
                request,
                start
                ));
  $display("  Req %08h injected at lclk %0d, %08h sent at lclk %0d", request, start, answer, seen);
  if (seen - start > REPAIR_RSP_BOUND)
    report_error($sformatf(
                 "A answered %0d lclk after the Req, bound %0d", seen - start, REPAIR_RSP_BOUND));

  for (int s = 0; s < STACKS; s++)
    if (fdi_pl_state_sts[0][s*4+:4] != BKD_ST_ACTIVE)
      report_error($sformatf("stack %0d of A left Active", s));
  expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS SB_UNEXP");
  wait_drain(200000);
endtask

// ============================================================================
// Retrain asked for by a protocol layer
// ============================================================================
// The protocol layers of A in +STACK_MASK ask for Retrain with every LSM
// Active. A must ask the RDI for Retrain within 200 lclk, and the protocol
// layers ask for Active again once the PHY has entered it.
task automatic test_repair_fdi_retrain();
  int mask;
  int retrains_before;
  int waited;
  mask = 1;
  void'($value$plusargs("STACK_MASK=%d", mask));
  if (mask >= (1 << STACKS) || mask == 0)
    finish_test(1'b0, $sformatf("+STACK_MASK=%0d on a build of %0d", mask, STACKS));

  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  retrains_before = u_phy.retrains;

  @(negedge clk);
  for (int s = 0; s < STACKS; s++) if (mask[s]) state_request[0][s] = BKD_REQ_RETRAIN;
  waited = 0;
  while (rdi_lp_state_req[0] != BKD_REQ_RETRAIN && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 200)
    finish_test(1'b0, $sformatf(
                "rdi_lp_state_req of A is %h 200 lclk after the Retrain request of stacks %b",
                rdi_lp_state_req[0],
                2'(mask)
                ));
  $display("[%0d] A asks the RDI for Retrain %0d lclk after its protocol layer", cycle, waited);

  waited = 0;
  while (u_phy.retrains == retrains_before && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 20000) finish_test(1'b0, "no Retrain taken");
  @(negedge clk);
  for (int s = 0; s < STACKS; s++) state_request[0][s] = BKD_REQ_ACTIVE;
  wait_link_up(20000, "Retrain exit");
  wait_drain(200000);
  if (u_phy.retrains != retrains_before + 1)
    report_error($sformatf("%0d Retrains taken, one expected", u_phy.retrains - retrains_before));
endtask

// ============================================================================
// Format 1 with a partner that advertises S0_HALF
// ============================================================================
// Format 1 carries no NOP to fill a throttle gap, so A must not throttle
// stack 0 and its beats go back to back.
task automatic test_repair_f1_half();
  logic [31:0] value;
  int          run;
  int          run_max;
  repair_configure(FORMAT1_ONLY, 1'b1, 1'b0, 1'b0, 1'b0, 1);
  format_models(FMT_RAW, 1'b0);
  wait_format(FMT_RAW, 1, 40000, "Format 1 bring-up");
  for (int x = 0; x < 2; x++) expect_format_status(x, FMT_RAW, 1'b0, 2'b01);

  source[0][0].limit         = flits;
  source[0][0].valid_percent = 100;
  source[0][0].enable        = 1'b1;
  run                        = 0;
  run_max                    = 0;
  for (int waited = 0; source[0][0].sent < flits || outstanding_total() != 0; waited++) begin
    if (waited > 100000) finish_test(1'b0, "raw beats not delivered");
    @(posedge clk);
    run = (rdi_lp_valid[0] && rdi_pl_trdy[0]) ? run + 1 : 0;
    if (run > run_max) run_max = run;
  end
  $display("  longest run of beats from A: %0d", run_max);
  if (run_max < 16) report_error($sformatf("A sent at most %0d beats back to back", run_max));
  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_STATUS, value);
    if (value[BKD_STATUS_THROTTLE_LSB+:BKD_STATUS_THROTTLE_W] != 2'b00)
      report_error($sformatf("side %0d STATUS %08h: a stack is throttled in Format 1", x, value));
  end
endtask

// ============================================================================
// AdvCap that arrives in the partner's parity Retrain
// ============================================================================
// B has parity on and resolves first, because A's AdvCap reaches it in one
// lclk. B's Retrain then starts before its own AdvCap reaches A 40 lclk
// later, so A resolves in Retrain. The link must still come up.
task automatic test_repair_advcap_retrain();
  longint resolved;
  repair_sideband(1, 0, 40, 0);
  repair_configure(FORMAT3_ONLY, 1'b1, 1'b1, 1'b0, 1'b1, 0);
  resolved = -1;
  for (int waited = 0; resolved < 0; waited++) begin
    if (waited > 20000) finish_test(1'b0, "A never resolved the exchange");
    @(posedge clk);
    if (fdi_pl_format[0] != 3'd0) resolved = cycle;
  end
  $display("[%0d] A resolved with the RDI %h", resolved, rdi_pl_state_sts[0]);
  if (rdi_pl_state_sts[0] == BKD_ST_ACTIVE)
    finish_test(1'b0, "A resolved with the RDI Active, so the Retrain did not come first");
  wait_link_up(20000, "bring-up after the Retrain");
  for (int x = 0; x < 2; x++)
    expect_format_status(x, FMT_STD_END, 1'b1, STACKS == 2 ? 2'b11 : 2'b01);
  repair_traffic("after the resolution in Retrain");
endtask

task automatic run_tests_repair_link(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_handshake_cut":   test_repair_handshake_cut();
    "repair_linkreset_stall": test_repair_linkreset_stall();
    "repair_req_in_active":   test_repair_req_in_active();
    "repair_fdi_retrain":     test_repair_fdi_retrain();
    "repair_f1_half":         test_repair_f1_half();
    "repair_advcap_retrain":  test_repair_advcap_retrain();
    default:                  found = 1'b0;
  endcase
endtask
