// ============================================================================
// bkd_tb_tests_link.svh : Parity, link state, register and reset tests
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Sideband record and timed injection
// ============================================================================
// Every message sent and received by each side, with the edge it took
longint        link_out_cycle[2][$];
logic   [31:0] link_out_word [2][$];
longint        link_in_cycle [2][$];
logic   [31:0] link_in_word  [2][$];
always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (adapter_rst_n[x] && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x]) begin
      link_out_cycle[x].push_back(cycle);
      link_out_word[x].push_back(rdi_lp_sb_data[x]);
    end
    if (rdi_pl_sb_valid[x]) begin
      link_in_cycle[x].push_back(cycle);
      link_in_word[x].push_back(rdi_pl_sb_data[x]);
    end
  end
end

// First message of side x with this code and sub-code at or after an edge
function automatic longint link_sent_at(int x, logic [15:0] code_sub, longint after);
  for (int i = 0; i < link_out_cycle[x].size(); i++)
  if (link_out_cycle[x][i] >= after && link_out_word[x][i][31:16] == code_sub)
    return link_out_cycle[x][i];
  return -1;
endfunction

function automatic bit link_received(int x, logic [15:0] code_sub, longint after);
  for (int i = 0; i < link_in_cycle[x].size(); i++)
  if (link_in_cycle[x][i] >= after && link_in_word[x][i][31:16] == code_sub) return 1'b1;
  return 1'b0;
endfunction

function automatic int link_sent_count(int x, logic [7:0] code, longint after);
  int count;
  count = 0;
  for (int i = 0; i < link_out_cycle[x].size(); i++)
  if (link_out_cycle[x][i] >= after && link_out_word[x][i][31:24] == code) count++;
  return count;
endfunction

// At a falling edge, cycle already holds the number of the next rising edge
task automatic link_to_edge(longint edge_cycle, string what);
  if (clk !== 1'b0) @(negedge clk);
  while (cycle < edge_cycle) @(negedge clk);
  if (cycle != edge_cycle)
    finish_test(1'b0, $sformatf("%s: edge %0d already passed at %0d", what, edge_cycle, cycle));
endtask

// One message on side x's sideband input, sampled on the given edge. The
// caller holds the partner's line so that no message of its own is lost.
task automatic link_inject_at(int x, longint edge_cycle, logic [31:0] word, string what);
  link_to_edge(edge_cycle, what);
  sb_inject_valid[x] = 1'b1;
  sb_inject_data[x]  = word;
  @(negedge clk);
  sb_inject_valid[x] = 1'b0;
endtask

task automatic link_hold_line_to(int x, bit hold);
  if (x == 0) g_link[1].u_sideband.hold = hold;
  else g_link[0].u_sideband.hold = hold;
endtask

// ============================================================================
// APB access with chosen strobes and protection
// ============================================================================
// Strobes forced onto the master, from a static variable because a force
// cannot follow an automatic one
logic [3:0] link_strobe = 4'hF;

task automatic link_apb(int x, bit write, logic [11:0] address, logic [31:0] value,
                        logic [3:0] strobe, output logic [31:0] result, output bit error);
  link_strobe = strobe;
  if (x == 0) begin
    force g_side[0].u_apb.pstrb = link_strobe;
    g_side[0].u_apb.access(write, address, value, result, error);
    release g_side[0].u_apb.pstrb;
  end else begin
    force g_side[1].u_apb.pstrb = link_strobe;
    g_side[1].u_apb.access(write, address, value, result, error);
    release g_side[1].u_apb.pstrb;
  end
endtask

// Write access whose access phase ends on the given edge
task automatic link_write_at(int x, longint edge_cycle, logic [11:0] address, logic [31:0] value,
                             string what);
  logic [31:0] unused;
  bit          error;
  link_to_edge(edge_cycle - 1, what);
  link_apb(x, 1'b1, address, value, 4'hF, unused, error);
  if (error) report_error($sformatf("%s: write of %03h answered with PSLVERR", what, address));
endtask

task automatic link_read_at(int x, longint edge_cycle, logic [11:0] address,
                            output logic [31:0] value, input string what);
  bit error;
  link_to_edge(edge_cycle - 1, what);
  link_apb(x, 1'b0, address, 32'd0, 4'h0, value, error);
  if (error) report_error($sformatf("%s: read of %03h answered with PSLVERR", what, address));
endtask

// ============================================================================
// Common checks
// ============================================================================
function automatic logic [31:0] link_log(int bit_index, logic [15:0] header);
  logic [31:0] value;
  value                                 = '0;
  value[BKD_LOG_VALID_BIT]              = 1'b1;
  value[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] = BKD_LOG_ERR_W'(bit_index);
  value[BKD_LOG_HDR_LSB+:BKD_LOG_HDR_W] = header;
  return value;
endfunction

task automatic link_expect_irq(int x, bit level, string what);
  if (irq[x] !== level) report_error($sformatf("side %0d irq %b %s", x, irq[x], what));
endtask

task automatic link_wait_state(int x, logic [3:0] state, int limit, string what);
  int waited;
  waited = 0;
  while (rdi_pl_state_sts[x] != state && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    finish_test(1'b0, $sformatf(
                "%s: side %0d RDI in state %h, not %h after %0d lclk",
                what,
                x,
                rdi_pl_state_sts[x],
                state,
                limit
                ));
endtask

function automatic bit link_all_stacks(int x, logic [3:0] state);
  for (int s = 0; s < STACKS; s++) if (fdi_pl_state_sts[x][s*4+:4] != state) return 1'b0;
  return 1'b1;
endfunction

task automatic link_set_requests(int x, logic [3:0] request);
  for (int s = 0; s < STACKS; s++) state_request[x][s] = request;
endtask

// ============================================================================
// Error status, log, mask and interrupt
// ============================================================================
// Rising edges of irq, per side
int   link_irq_rises[2] = '{0, 0};
logic link_irq_last [2] = '{1'b0, 1'b0};
always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    if (irq[x] === 1'b1 && link_irq_last[x] !== 1'b1) link_irq_rises[x]++;
    link_irq_last[x] = irq[x];
  end
end

// Every access phase from the third edge after lrst_n rises must complete
// at once, because the registers add no wait states
bit link_apb_watch = 1'b0;
int link_out_of_reset     [2] = '{0, 0};
always @(posedge clk) begin
  for (int x = 0; x < 2; x++) begin
    link_out_of_reset[x] = adapter_rst_n[x] ? link_out_of_reset[x] + 1 : 0;
    if (link_apb_watch && link_out_of_reset[x] >= 3 && apb_psel[x] && apb_penable[x] &&
        !apb_pready[x])
      report_error($sformatf("side %0d APB wait state at lclk %0d", x, cycle));
  end
end

// +MASKED sets the UE mask bit of the event under test before it happens,
// and +UNMASKED clears the CE mask bit, which resets to 1
function automatic bit link_event_masked(bit ue);
  return ue ? $test$plusargs("MASKED") : !$test$plusargs("UNMASKED");
endfunction

int link_rises_at_arm[2] = '{0, 0};

task automatic link_arm_mask(int x, bit ue, int bit_index);
  logic [31:0] mask;
  apb_read(x, ue ? BKD_REG_UE_MASK : BKD_REG_CE_MASK, mask);
  mask[bit_index] = link_event_masked(ue);
  apb_write(x, ue ? BKD_REG_UE_MASK : BKD_REG_CE_MASK, mask);
  link_rises_at_arm[x] = link_irq_rises[x];
endtask

// IRQ_STATUS and irq as the status and mask registers imply
task automatic link_expect_sources(int x, string what);
  logic [31:0] ue_status;
  logic [31:0] ue_mask;
  logic [31:0] ce_status;
  logic [31:0] ce_mask;
  logic [31:0] sources;
  apb_read(x, BKD_REG_UE_STATUS, ue_status);
  apb_read(x, BKD_REG_UE_MASK, ue_mask);
  apb_read(x, BKD_REG_CE_STATUS, ce_status);
  apb_read(x, BKD_REG_CE_MASK, ce_mask);
  sources                        = '0;
  sources[BKD_IRQ_STATUS_UE_BIT] = (ue_status & ~ue_mask) != 0;
  sources[BKD_IRQ_STATUS_CE_BIT] = (ce_status & ~ce_mask) != 0;
  expect_register(x, BKD_REG_IRQ_STATUS, '1, sources, {"IRQ_STATUS ", what});
  link_expect_irq(x, sources != 0, what);
endtask

// After an event of one class: the status bit (and no other bit under
// others) and the interrupt with the mask as armed. A masked event must not
// have raised irq at all. The mask bit is then flipped, irq must follow in
// the next cycle, and the mask goes back. The log is checked last, with its
// header when header_known.
task automatic link_check_error(int x, bit ue, int bit_index, logic [31:0] others, bit header_known,
                                logic [15:0] header, string what);
  logic [11:0] status_reg;
  logic [11:0] mask_reg;
  logic [11:0] log_reg;
  logic [31:0] mask;
  logic [31:0] bit_value;
  status_reg = ue ? BKD_REG_UE_STATUS : BKD_REG_CE_STATUS;
  mask_reg   = ue ? BKD_REG_UE_MASK : BKD_REG_CE_MASK;
  log_reg    = ue ? BKD_REG_UE_LOG : BKD_REG_CE_LOG;
  bit_value  = 32'd1 << bit_index;
  expect_register(x, status_reg, others | bit_value, bit_value, {what, " status"});
  apb_read(x, mask_reg, mask);
  if (mask[bit_index] != link_event_masked(ue))
    report_error($sformatf("side %0d %s: mask %08h not as armed", x, what, mask));
  if (mask[bit_index] && link_irq_rises[x] != link_rises_at_arm[x])
    report_error($sformatf("side %0d irq rose with %s masked", x, what));
  link_expect_sources(x, {what, mask[bit_index] ? ", masked" : ", unmasked"});
  apb_write(x, mask_reg, mask ^ bit_value);
  wait_cycles(1);
  if (mask[bit_index]) link_expect_irq(x, 1'b1, {what, " unmasked after the event"});
  link_expect_sources(x, {what, " with its mask bit flipped"});
  apb_write(x, mask_reg, mask);
  wait_cycles(1);
  if (header_known) expect_register(x, log_reg, '1, link_log(bit_index, header), {what, " log"});
  else expect_register(x, log_reg, 32'hFFFF_0000, link_log(bit_index, 16'h0000), {what, " log"});
endtask

// ============================================================================
// Parity slot positions
// ============================================================================
// Beat and lane of parity block p of group g, counted from the start of the
// datapath, at N = n
function automatic longint link_parity_beat(int n, int group, int p);
  return (longint'(group) * 1025 * n + 1024 * n + p) / S;
endfunction

function automatic int link_parity_lane(int n, int group, int p);
  return int'((longint'(group) * 1025 * n + 1024 * n + p) % S);
endfunction

function automatic int link_module(int lane, int byte_index);
  return (64 * lane + byte_index) / (RDI_BYTES / MODULES);
endfunction

// Transmitted beats of channel x before the current Active period
function automatic longint link_beat_base(int x);
  if (x == 0) return g_link[0].u_channel.beats_sent - g_link[0].u_channel.active_beats;
  return g_link[1].u_channel.beats_sent - g_link[1].u_channel.active_beats;
endfunction

function automatic longint link_active_beats(int x);
  if (x == 0) return g_link[0].u_channel.active_beats;
  return g_link[1].u_channel.active_beats;
endfunction

task automatic link_flip(int x, longint beat, int bit_index);
  if (x == 0) g_link[0].u_channel.corrupt_beat(beat, bit_index);
  else g_link[1].u_channel.corrupt_beat(beat, bit_index);
endtask

task automatic link_wait_beats(int x, longint count, int limit, string what);
  int waited;
  waited = 0;
  while (link_active_beats(
      x
  ) < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    finish_test(1'b0, $sformatf(
                "%s: channel %0d sent %0d beats in this Active period, %0d wanted",
                what,
                x,
                link_active_beats(
                    x
                ),
                count
                ));
endtask

// Beats of channel 0 taken by B with a flipped parity slot, by edge
longint link_parity_hits[$];
always @(posedge clk) begin
  if (rdi_pl_valid[1] && (rx_parity[1] & rx_bad[1]) != '0) link_parity_hits.push_back(cycle);
end

// ============================================================================
// Parity: errors on chosen modules
// ============================================================================
// Each flip is {group, parity block, byte, bit}. Bit 0 is checked, bits 7:1
// are not. The expected counts follow from the module map of the build.
task automatic test_lk_parity_modules();
  int            flips        [$];
  int            expect_module[4];
  int            expect_total;
  bit            seen         [string];
  longint        base;
  longint        last_beat;
  int            n;
  logic   [31:0] value;
  n = parity_n > 0 ? parity_n : 1;
  if (MODULES == 4 && S == 4)
    flips = '{0, 1, 3, 0, 0, 3, 60, 0, 0, 3, 61, 0, 0, 0, 7, 5, 1, 2, 0, 0};
  else if (MODULES == 4 && S == 1) flips = '{0, 1, 20, 0, 0, 1, 21, 0, 0, 3, 50, 0, 0, 2, 9, 6};
  else flips = '{0, 0, 0, 0, 0, 0, 40, 0, 1, 0, 5, 3, 2, 0, 63, 0};

  wait_link_up(20000, "bring-up");
  enable_parity(n);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
  start_sources(3, flits, 100);
  link_wait_beats(0, 4, 20000, "traffic");

  // Flips placed on the parity slots of channel A to B
  base         = link_beat_base(0);
  last_beat    = 0;
  expect_total = 0;
  for (int m = 0; m < 4; m++) expect_module[m] = 0;
  for (int i = 0; i < flips.size(); i += 4) begin
    longint beat;
    int     lane;
    int     module_index;
    string  key;
    beat = link_parity_beat(n, flips[i], flips[i+1]);
    lane = link_parity_lane(n, flips[i], flips[i+1]);
    if (beat > last_beat) last_beat = beat;
    link_flip(0, base + beat, lane * 512 + flips[i+2] * 8 + flips[i+3]);
    module_index = link_module(lane, flips[i+2]);
    key          = $sformatf("%0d.%0d", beat, module_index);
    $display("  beat %0d lane %0d byte %0d bit %0d, module %0d", beat, lane, flips[i+2],
             flips[i+3], module_index);
    if (flips[i+3] == 0 && !seen.exists(key)) begin
      seen[key] = 1'b1;
      expect_module[module_index]++;
      expect_total++;
    end
  end
  link_wait_beats(0, last_beat + 4, 200000, "flipped parity slots");
  wait_cycles(40);
  if (link_parity_hits.size() == 0) finish_test(1'b0, "no flipped parity slot reached B");

  // Receiver B: per-module and total counts, status, log
  for (int m = 0; m < 4; m++) begin
    apb_read(1, BKD_REG_CNT_MOD_BASE + 12'(4 * m), value);
    $display("  side 1 module %0d parity counter %0d, expected %0d", m, value, expect_module[m]);
    if (value != expect_module[m])
      report_error($sformatf(
                   "side 1 module %0d parity counter %0d, expected %0d", m, value, expect_module[m]
                   ));
  end
  expect_register(1, BKD_REG_CNT_PARITY, '1, expect_total, "CNT_PARITY");
  expect_register(1, BKD_REG_CE_STATUS, '1, 32'd1 << BKD_CE_PARITY, "CE_STATUS");
  expect_register(1, BKD_REG_CE_LOG, '1, link_log(BKD_CE_PARITY, 16'h0000), "CE_LOG");
  link_expect_irq(1, 1'b0, "with CE PARITY masked");
  apb_write(1, BKD_REG_CE_MASK, BKD_CE_MASK_RESET & ~(32'd1 << BKD_CE_PARITY));
  wait_cycles(1);
  link_expect_irq(1, 1'b1, "with CE PARITY set and unmasked");
  check_parity_counters(0, 0, 0);

  // Clearing the status, log and counters
  apb_write(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY);
  apb_write(1, BKD_REG_CNT_PARITY, 32'd0);
  for (int m = 0; m < 4; m++) apb_write(1, BKD_REG_CNT_MOD_BASE + 12'(4 * m), 32'hFFFF_FFFF);
  wait_cycles(1);
  link_expect_irq(1, 1'b0, "after CE PARITY was cleared");
  expect_register(1, BKD_REG_CE_LOG, '1, 0, "CE_LOG");
  check_parity_counters(1, 0, 0);
  apb_write(1, BKD_REG_CE_MASK, BKD_CE_MASK_RESET);

  wait_drain(400000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  check_parity_counters(1, 0, 0);
endtask

// ============================================================================
// Parity: window cut by a PHY retrain
// ============================================================================
// The retrain is requested +CUT_LEAD beats before parity group +CUT_GROUP,
// so the stall request meets the last flit of that window
task automatic test_lk_parity_cut();
  int            n;
  int            group;
  int            lead;
  longint        target;
  longint        beats_at_exit[2];
  logic   [31:0] status_mask;
  n     = parity_n > 0 ? parity_n : 1;
  group = 0;
  lead  = 1;
  void'($value$plusargs("CUT_GROUP=%d", group));
  void'($value$plusargs("CUT_LEAD=%d", lead));
  wait_link_up(20000, "bring-up");
  enable_parity(n);
  start_sources(3, flits, 100);
  target = link_parity_beat(n, group, 0) - lead;
  link_wait_beats(0, target, 200000, "window end");
  u_phy.request_retrain();
  $display("  retrain requested at beat %0d of A, %0d of B, group %0d starts at beat %0d",
           link_active_beats(0), link_active_beats(1), group, link_parity_beat(n, group, 0));

  // Beats sent in the cut Active period, taken as the RDI leaves Active
  while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE) begin
    beats_at_exit[0] = link_active_beats(0);
    beats_at_exit[1] = link_active_beats(1);
    @(posedge clk);
  end
  $display("  A sent %0d beats and B %0d before the RDI left Active", beats_at_exit[0],
           beats_at_exit[1]);
  wait_retrain(0, "retrain at the window end");
  status_mask = (32'd1 << BKD_STATUS_PAR_TX_BIT) | (32'd1 << BKD_STATUS_PAR_RX_BIT);
  for (int x = 0; x < 2; x++)
    expect_register(x, BKD_REG_STATUS, status_mask, status_mask, "STATUS after the retrain");
  wait_drain(400000);
  for (int x = 0; x < 2; x++) begin
    check_parity_counters(x, 0, 0);
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// ============================================================================
// Parity: refused by the partner
// ============================================================================
// A asks for N = PARITY_N. B asks for +PAR_N_B, or has parity off when it
// is 0. A Req is answered with Ack only when its N equals the answerer's.
task automatic test_lk_parity_nak();
  logic   [31:0] value;
  int            n_side          [2];
  bit            acked           [2];
  int            retrains_before;
  longint        retrain_at;
  n_side[0] = parity_n > 0 ? parity_n : 1;
  n_side[1] = n_side[0];
  void'($value$plusargs("PAR_N_B=%d", n_side[1]));
  if (n_side[1] == n_side[0]) finish_test(1'b0, "lk_parity_nak needs +PAR_N_B unlike +PARITY_N");
  wait_link_up(20000, "bring-up");
  wait_cycles(200);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET & ~(32'd1 << BKD_CE_PARITY_NAK));

  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_CTRL, value);
    value[BKD_CTRL_PAR_EN_BIT] = (n_side[x] != 0);
    if (n_side[x] != 0) value[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = 3'(n_side[x]);
    apb_write(x, BKD_REG_CTRL, value);
  end

  // A side's Req is acked when the partner has parity on with the same N
  acked[0]        = (n_side[1] == n_side[0]);
  acked[1]        = (n_side[1] != 0) && (n_side[1] == n_side[0]);
  retrains_before = u_phy.retrains;
  retrain_at      = cycle;
  software_retrain(0);
  wait_retrain(retrains_before, "parity set-up retrain");
  wait_cycles(20);

  for (int x = 0; x < 2; x++) begin
    bit          asked;
    logic [31:0] expect_ce;
    asked     = (n_side[x] != 0);
    expect_ce = (asked && !acked[x]) ? 32'd1 << BKD_CE_PARITY_NAK : 0;
    $display("  side %0d asked for N = %0d, Ack expected %0d", x, n_side[x], acked[x]);
    if (asked && link_sent_at(x, {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ}, retrain_at) < 0)
      report_error($sformatf("side %0d sent no ParityFeature Req", x));
    expect_register(x, BKD_REG_CE_STATUS, '1, expect_ce, "CE_STATUS");
    expect_register(x, BKD_REG_CE_LOG, '1, expect_ce != 0 ? link_log(BKD_CE_PARITY_NAK, 0) : 0,
                    "CE_LOG");
    expect_register(x, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PAR_TX_BIT,
                    acked[x] ? 32'd1 << BKD_STATUS_PAR_TX_BIT : 0, "STATUS PAR_TX");
    expect_register(x, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PAR_RX_BIT,
                    acked[1-x] ? 32'd1 << BKD_STATUS_PAR_RX_BIT : 0, "STATUS PAR_RX");
  end
  link_expect_irq(0, (n_side[0] != 0) && !acked[0], "with PARITY_NAK unmasked");
  link_expect_irq(1, 1'b0, "with every CE bit masked");

  // The stream carries no parity slots, which the monitors would reject
  start_sources(3, flits, 100);
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    check_parity_counters(x, 0, 0);
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  apb_write(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY_NAK);
  wait_cycles(1);
  link_expect_irq(0, 1'b0, "after PARITY_NAK was cleared");
endtask

// ============================================================================
// Exchange timer at its edge
// ============================================================================
// B holds its advertisement back and its sideband line to A is held, so A
// hears only the AdvCap stalls put on its input. The second stall lands
// +OFFSET lclk from the expiry of the timer that the first one restarted.
task automatic test_lk_pex_edge();
  logic   [31:0] value;
  longint        expiry;
  longint        first_stall;
  longint        second_stall;
  int            offset;
  int            waited;
  offset = 0;
  void'($value$plusargs("OFFSET=%d", offset));
  expiry                       = TIMER_EXPIRY_LCLK;
  value                        = ctrl_value(FORMAT3_ONLY);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
  link_hold_line_to(0, 1'b1);
  apb_write(1, BKD_REG_CTRL, value);
  link_arm_mask(0, 1'b1, BKD_UE_PEX_TIMEOUT);
  link_wait_state(0, BKD_ST_ACTIVE, 20000, "bring-up");

  first_stall  = cycle + 20;
  second_stall = first_stall + expiry + offset;
  link_inject_at(0, first_stall, {BKD_SB_ADVCAP, BKD_SB_SUB_STALL, 16'h0000}, "first stall");
  link_inject_at(0, second_stall, {BKD_SB_ADVCAP, BKD_SB_SUB_STALL, 16'h0000}, "second stall");
  $display("  stalls on A's input at lclk %0d and %0d, %0d lclk apart (the timer counts %0d lclk)",
           first_stall, second_stall, second_stall - first_stall, expiry);
  if (stall_arrivals[0].size() != 2 || stall_arrivals[0][0] != first_stall ||
      stall_arrivals[0][1] != second_stall)
    finish_test(1'b0, "the stalls did not reach A on the planned edges");

  if (offset <= 0) begin
    // The second stall restarted the timer, so nothing expires before it
    wait_cycles(int'(expiry) - 60);
    if (first_linkerror[0] >= 0)
      report_error($sformatf("A requested LinkError at lclk %0d", first_linkerror[0]));
    expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    expect_register(0, BKD_REG_UE_LOG, '1, 0, "UE_LOG");
    expect_register(0, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PEX_DONE_BIT, 0, "STATUS");
    link_expect_irq(0, 1'b0, "with no error");
    value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
    apb_write(1, BKD_REG_CTRL, value);
    link_hold_line_to(0, 1'b0);
    wait_link_up(20000, "bring-up after the hold-back");
    start_sources(3, flits, 100);
    wait_drain(50000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end else begin
    link_errors_allowed = 4;
    waited              = 0;
    while (first_linkerror[0] < 0 && waited < 2 * expiry) begin
      @(posedge clk);
      waited++;
    end
    if (first_linkerror[0] < 0) finish_test(1'b0, "no LinkError after the exchange timeout");
    $display("  A requested LinkError %0d lclk after the first stall",
             first_linkerror[0] - first_stall);
    check_timer_expiry("the exchange timer", first_linkerror[0] - first_stall);
    wait_cycles(4);
    link_check_error(0, 1'b1, BKD_UE_PEX_TIMEOUT, '1, 1'b1, 16'h0000, "UE PEX_TIMEOUT");
    expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");

    // Restart without the hold-back
    value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
    apb_write(1, BKD_REG_CTRL, value);
    link_hold_line_to(0, 1'b0);
    wait_link_up(40000, "restart after the exchange timeout");
    start_sources(3, flits, 100);
    wait_drain(50000);
  end
endtask

// ============================================================================
// LinkMgmt handshake timer at its edge
// ============================================================================
// Stack 1 rests in LinkReset on both sides, and B's protocol layer keeps it
// there. A asks for Active, B keeps the Req, and the line from B is held,
// so A hears only the LM Rsp stall put on its input +OFFSET lclk from the
// expiry of the timer that A's Req started.
task automatic test_lk_lsm_edge();
  longint expiry;
  longint req_at;
  longint stall_at;
  longint hold_from;
  int     offset;
  int     waited;
  offset = 0;
  void'($value$plusargs("OFFSET=%d", offset));
  expiry = TIMER_EXPIRY_LCLK;
  if (STACKS != 2) finish_test(1'b0, "lk_lsm_edge needs two stacks");
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 1, flits / 8, 50000, "traffic");
  session_watch = 1'b1;

  @(negedge clk);
  state_request[0][1] = BKD_REQ_LINKRESET;
  state_request[1][1] = BKD_REQ_LINKRESET;
  waited              = 0;
  while (!(fdi_pl_state_sts[0][4+:4] == BKD_ST_LINKRESET &&
           fdi_pl_state_sts[1][4+:4] == BKD_ST_LINKRESET) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "stack 1 not in LinkReset on both sides");
  wait_cycles(100);

  // A alone asks for Active, with the line from B held
  link_arm_mask(0, 1'b1, BKD_UE_LSM_TIMEOUT);
  link_hold_line_to(0, 1'b1);
  hold_from = cycle;
  @(negedge clk);
  state_request[0][1] = BKD_REQ_ACTIVE;
  waited              = 0;
  req_at              = -1;
  while (req_at < 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
    req_at = link_sent_at(0, {BKD_SB_LM_REQ_S1, 8'(BKD_ST_ACTIVE)}, hold_from);
  end
  if (req_at < 0) finish_test(1'b0, "A sent no LM Req Active for stack 1");
  stall_at = req_at + expiry + offset;
  link_inject_at(0, stall_at, {BKD_SB_LM_RSP_S1, BKD_SB_SUB_LM_STALL, 16'h0000}, "Rsp stall");
  for (int i = 0; i < link_in_cycle[0].size(); i++)
    if (link_in_cycle[0][i] > hold_from && link_in_cycle[0][i] != stall_at)
      finish_test(
          1'b0, $sformatf(
          "A received %08h at lclk %0d with the line held", link_in_word[0][i], link_in_cycle[0][i]
          ));
  $display(
      "  Req sent by A at lclk %0d, Rsp stall on its input at %0d, %0d lclk later (the timer counts %0d)",
      req_at, stall_at, stall_at - req_at, expiry);

  if (offset <= 0) begin
    wait_cycles(int'(expiry) - 60);
    if (first_linkerror[0] >= 0)
      report_error($sformatf("A requested LinkError at lclk %0d", first_linkerror[0]));
    expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    link_hold_line_to(0, 1'b0);
    @(negedge clk);
    state_request[1][1] = BKD_REQ_ACTIVE;
    wait_link_up(40000, "stack 1 restart");
    wait_drain(200000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end else begin
    link_errors_allowed = 2;
    waited              = 0;
    while (first_linkerror[0] < 0 && waited < 2 * expiry) begin
      @(posedge clk);
      waited++;
    end
    if (first_linkerror[0] < 0) finish_test(1'b0, "no LinkError after the handshake timeout");
    $display("  A requested LinkError %0d lclk after its Req", first_linkerror[0] - req_at);
    check_timer_expiry("the LinkMgmt Req timer", first_linkerror[0] - req_at);
    wait_cycles(4);
    link_check_error(0, 1'b1, BKD_UE_LSM_TIMEOUT, '1, 1'b1, 16'h0000, "UE LSM_TIMEOUT");
    expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    link_hold_line_to(0, 1'b0);
    @(negedge clk);
    state_request[1][1] = BKD_REQ_ACTIVE;
    wait_link_up(40000, "restart after the handshake timeout");
    wait_drain(200000);
  end
endtask

// ============================================================================
// L1 with traffic in flight, L2, and a refused PM request
// ============================================================================
task automatic test_lk_pm();
  int     waited;
  int     sent_in_l1     [2][2];
  int     entries_before;
  longint active_at;
  wait_link_up(20000, "bring-up");
  order_watch = 1'b1;

  // L1 asked for while both directions are busy and the sinks are slow
  set_sinks(50);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_L1);
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 || rdi_pl_state_sts[1] == BKD_ST_L1) && waited < 50000)
  begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 50000)
    finish_test(1'b0, $sformatf(
                "L1 not entered: RDI %h %h, stacks %h %h",
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));

  // The retry buffers were empty, so the reference saw every flit acknowledged
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d enters L1 with %0d flits unacknowledged on the wire", x,
             tx_check[x].unacked);
    if (tx_check[x].unacked != 0)
      report_error($sformatf(
                   "side %0d entered L1 with %0d flits unacknowledged", x, tx_check[x].unacked));
    if (!link_all_stacks(x, BKD_ST_L1))
      report_error($sformatf("side %0d stacks %h in RDI L1", x, fdi_pl_state_sts[x]));
    for (int s = 0; s < STACKS; s++) sent_in_l1[x][s] = source[x][s].sent;
  end
  set_sinks(100);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 2;
  wait_cycles(300);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++)
      if (source[x][s].sent != sent_in_l1[x][s])
        report_error($sformatf("side %0d stack %0d took a flit in L1", x, s));

  // Exit with traffic waiting
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  wait_link_up(20000, "L1 exit");
  wait_drain(200000);

  // L2 on an idle link, left through Reset
  entries_before = u_phy.active_entries;
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_L2);
  link_wait_state(0, BKD_ST_L2, 20000, "L2 entry");
  wait_cycles(50);
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_state_sts[x] != BKD_ST_L2 || !link_all_stacks(x, BKD_ST_L2))
      report_error(
          $sformatf(
          "side %0d RDI %h stacks %h, L2 expected", x, rdi_pl_state_sts[x], fdi_pl_state_sts[x]));
    expect_register(x, BKD_REG_STATUS, 32'h0000_00FF,
                    (BKD_ST_L2 << BKD_STATUS_LSM0_LSB) | BKD_ST_L2, "STATUS in L2");
  end
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  link_wait_state(0, BKD_ST_RESET, 20000, "L2 exit through Reset");
  wait_link_up(40000, "L2 exit");
  if (u_phy.active_entries <= entries_before) report_error("L2 exit did not enter Active again");
  for (int x = 0; x < 2; x++) check_status(x, FMT_STD_END);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_drain(200000);

  // L2 refused by B: A's stack 0 gets PMNAK, then asks for Active again
  @(negedge clk);
  state_request[0][0] = BKD_REQ_L2;
  waited              = 0;
  while (fdi_pl_state_sts[0][3:0] != BKD_ST_PMNAK && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(1'b0, $sformatf(
                "side A stack 0 in state %h, Active.PMNAK expected", fdi_pl_state_sts[0][3:0]));
  wait_cycles(20);
  active_at = cycle;
  @(negedge clk);
  state_request[0][0] = BKD_REQ_ACTIVE;
  waited              = 0;
  while (fdi_pl_state_sts[0][3:0] != BKD_ST_ACTIVE && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 2000) finish_test(1'b0, "side A stack 0 did not return from Active.PMNAK");
  wait_cycles(100);
  if (link_sent_count(
          0, BKD_SB_LM_REQ_S0, active_at
      ) + link_sent_count(
          0, BKD_SB_LM_RSP_S0, active_at
      ) != 0)
    report_error("side A sent a LinkMgmt message to leave Active.PMNAK");
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE) report_error("the RDI left Active after a PMNAK");
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_drain(200000);
endtask

// ============================================================================
// LinkError, Disabled and LinkReset in one cycle
// ============================================================================
// Both protocol layers take stack 0 to Disabled and stack 1 to LinkReset in
// the same cycle, first with B's protocol layer raising LinkError in that
// cycle too, then without it.
task automatic test_lk_state_priority();
  int waited;
  link_errors_allowed = 1;
  if (STACKS != 2) finish_test(1'b0, "lk_state_priority needs two stacks");
  wait_link_up(20000, "bring-up");
  order_watch = 1'b1;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  @(negedge clk);
  for (int x = 0; x < 2; x++) begin
    state_request[x][0] = BKD_REQ_DISABLED;
    state_request[x][1] = BKD_REQ_LINKRESET;
  end
  linkerror_request[1][0] = 1'b1;
  wait_cycles(300);
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_state_sts[x] != BKD_ST_LINKERROR)
      report_error($sformatf("side %0d RDI in state %h, LinkError expected", x, rdi_pl_state_sts[x]
                   ));
    if (!link_all_stacks(x, BKD_ST_LINKERROR))
      report_error($sformatf("side %0d stacks %h, LinkError expected", x, fdi_pl_state_sts[x]));
  end
  if (error_count > 0) finish_test(1'b0, first_error);

  // LinkError released, every protocol layer asks for Active
  @(negedge clk);
  linkerror_request[1][0] = 1'b0;
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  wait_link_up(40000, "restart after LinkError");
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_until_sent(0, 0, source[0][0].sent + flits / 8, 50000, "traffic after LinkError");

  // A Req that meets an LSM in LinkError is unexpected, so SB_UNEXP may be
  // set by the first part and is cleared here
  for (int x = 0; x < 2; x++) begin
    logic [31:0] value;
    apb_read(x, BKD_REG_CE_STATUS, value);
    $display("  side %0d CE_STATUS %08h after the LinkError race", x, value);
    apb_write(x, BKD_REG_CE_STATUS, value);
  end

  // Disabled and LinkReset alone: Disabled wins on every LSM and the RDI
  @(negedge clk);
  for (int x = 0; x < 2; x++) begin
    state_request[x][0] = BKD_REQ_DISABLED;
    state_request[x][1] = BKD_REQ_LINKRESET;
  end
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_DISABLED && link_all_stacks(
      0, BKD_ST_DISABLED
  ) && link_all_stacks(
      1, BKD_ST_DISABLED
  )) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(1'b0, $sformatf(
                "Disabled not reached: RDI %h %h, stacks %h %h",
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));
  wait_cycles(200);
  for (int x = 0; x < 2; x++) begin
    if (rdi_pl_state_sts[x] != BKD_ST_DISABLED || !link_all_stacks(x, BKD_ST_DISABLED))
      report_error($sformatf(
                   "side %0d RDI %h stacks %h, Disabled expected",
                   x,
                   rdi_pl_state_sts[x],
                   fdi_pl_state_sts[x]
                   ));
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
  end
  if (u_phy.link_errors != 1)
    report_error($sformatf("%0d LinkError entries, expected 1", u_phy.link_errors));

  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  wait_link_up(40000, "restart after Disabled");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Escalation with limits of 0 and 1
// ============================================================================
// +RETRAIN_LIMIT=0: REPLAY_LIMIT 0 turns the first replay into a Retrain
// request and RETRAIN_LIMIT 0 turns that into LinkError, so one lost flit
// ends in UE RETRAIN_LIM with no replay and no Retrain.
// Otherwise REPLAY_LIMIT 1 with two losses far apart: each replay purges
// and clears the count, so two counted replays and no Retrain.
task automatic test_lk_escalation();
  logic [31:0] value;
  int          retrain_limit;
  int          waited;
  retrain_limit = -1;
  void'($value$plusargs("RETRAIN_LIMIT=%d", retrain_limit));
  wait_link_up(20000, "bring-up");
  set_sinks(100);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  if (retrain_limit == 0) begin
    link_errors_allowed = 1;
    link_arm_mask(0, 1'b1, BKD_UE_RETRAIN_LIM);
    value = BKD_RETRY_CTRL_RESET_BASE | (32'(flit_half()) << BKD_RETRY_CTRL_FLIT_TIME_LSB);
    value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] = 4'd0;
    value[BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB+:BKD_RETRY_CTRL_RETRAIN_LIMIT_W] = 4'd0;
    apb_write(0, BKD_REG_RETRY_CTRL, value);
    g_link[0].u_channel.force_flits = 1;
    waited                          = 0;
    while (first_linkerror[0] < 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (first_linkerror[0] < 0) finish_test(1'b0, "no LinkError with both limits at 0");
    wait_cycles(4);
    $display("  A requested LinkError at lclk %0d, %0d retrains, %0d replays on the wire",
             first_linkerror[0], u_phy.retrains, tx_check[0].replays);
    if (u_phy.retrains != 0 || retrain_requested[0])
      report_error("a Retrain was requested with RETRAIN_LIMIT 0");
    link_check_error(0, 1'b1, BKD_UE_RETRAIN_LIM, '1, 1'b1, 16'h0000, "UE RETRAIN_LIM");
    expect_register(0, BKD_REG_CNT_REPLAY, '1, 0, "CNT_REPLAY");
    expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_REPLAY, 0, "CE_STATUS");
    wait_link_up(40000, "restart after LinkError");
    wait_drain(200000);
  end else begin
    value = BKD_RETRY_CTRL_RESET_BASE | (32'(flit_half()) << BKD_RETRY_CTRL_FLIT_TIME_LSB);
    value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] = 4'd1;
    for (int x = 0; x < 2; x++) apb_write(x, BKD_REG_RETRY_CTRL, value);
    apb_write(0, BKD_REG_CNT_REPLAY, 32'd0);
    for (int loss = 0; loss < 2; loss++) begin
      g_link[0].u_channel.force_flits = 1;
      wait_until_sent(0, 0, source[0][0].sent + flits / 8, 50000, "traffic after a loss");
    end
    wait_drain(200000);
    $display("  %0d flits corrupted, %0d replays on the wire, %0d retrains",
             g_link[0].u_channel.flits_corrupted, tx_check[0].replays, u_phy.retrains);
    if (g_link[0].u_channel.flits_corrupted != 2) finish_test(1'b0, "two flits were not lost");
    if (u_phy.retrains != 0 || retrain_requested[0])
      report_error("a Retrain was requested although each replay made progress");
    expect_register(0, BKD_REG_CNT_REPLAY, '1, 2, "CNT_REPLAY");
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// ============================================================================
// Error status, logs and interrupts
// ============================================================================
// Header {B1, B0} of a 256-byte flit as A sent it, captured at the beat
// that the channel corrupts
longint        link_capture_target = -1;
longint        link_capture_count = 0;
logic   [15:0] link_capture_header = '0;
bit            link_captured = 1'b0;
longint        link_capture_edge = -1;
always @(posedge clk) begin
  if (rdi_lp_valid[0] && rdi_pl_trdy[0]) begin
    if (link_capture_count == link_capture_target && !link_captured) begin
      link_capture_header = flit_hdr(int'(fdi_pl_format[0]), flit_t'(rdi_lp_data[0]));
      link_capture_edge   = cycle;
      link_captured       = 1'b1;
    end
    link_capture_count++;
  end
end

// Corrupt payload byte 100 of a beat of A a little ahead, and capture the
// header of its flit. One beat is one flit at 256 bytes without parity.
task automatic link_corrupt_ahead(int ahead, output logic [15:0] header);
  int waited;
  @(negedge clk);
  link_captured       = 1'b0;
  link_capture_count  = g_link[0].u_channel.beats_sent;
  link_capture_target = link_capture_count + ahead;
  g_link[0].u_channel.corrupt_beat(link_capture_target, 100 * 8 + 3);
  waited = 0;
  while (!link_captured && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (!link_captured) finish_test(1'b0, "the corrupted beat was never sent");
  header = link_capture_header;
  $display("  beat %0d corrupted, flit header %04h", link_capture_target, header);
endtask

// +RETRY_OFF: UE CRC and LinkError, else CE CRC, Nak and replay
task automatic test_lk_err_crc();
  logic [15:0] header;
  bit          retry;
  retry = !$test$plusargs("RETRY_OFF");
  if (RDI_BYTES != 256) finish_test(1'b0, "lk_err_crc runs at 256 bytes");
  if (!retry) begin
    link_errors_allowed = 1;
    format_configure(FORMAT3_ONLY, 1'b0, 1'b1);
    for (int x = 0; x < 2; x++) monitor[x].retry = 1'b0;
  end
  wait_link_up(20000, "bring-up");
  for (int x = 0; x < 2; x++)
    expect_format_status(x, FMT_STD_END, retry, (STACKS == 2) ? 2'b11 : 2'b01);
  if (retry) begin
    link_arm_mask(1, 1'b0, BKD_CE_CRC);
    link_arm_mask(0, 1'b0, BKD_CE_REPLAY);
  end else begin
    link_arm_mask(1, 1'b1, BKD_UE_CRC);
  end
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  link_corrupt_ahead(20, header);
  wait_cycles(60);

  if (retry) begin
    expect_register(1, BKD_REG_CNT_CRC, '1, 1, "CNT_CRC");
    link_check_error(1, 1'b0, BKD_CE_CRC, '1, 1'b1, header, "CE CRC");
    link_check_error(0, 1'b0, BKD_CE_REPLAY, '1, 1'b1, 16'h0000, "CE REPLAY");
    apb_write(1, BKD_REG_CE_STATUS, BKD_CE_MASK_RESET);
    wait_cycles(1);
    link_expect_irq(1, 1'b0, "after CE_STATUS was cleared");
    expect_register(1, BKD_REG_CE_LOG, '1, 0, "CE_LOG after the clear");
    apb_write(1, BKD_REG_CE_MASK, BKD_CE_MASK_RESET);
    wait_drain(200000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end else begin
    if (header[15:8] != 8'h10 || header[4:0] != 5'd0)
      report_error($sformatf("header %04h sent with retry off", header));
    wait_first_linkerror(4000, "CRC error with retry off");
    link_check_error(1, 1'b1, BKD_UE_CRC, '1, 1'b1, header, "UE CRC");
    expect_register(1, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
    expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    wait_link_up(40000, "restart after LinkError");
    wait_drain(200000);
  end
endtask

// B's stack 0 sink stops and its FIFO fills. With retry off that is UE
// OVERFLOW and LinkError, with +RETRY_ON CE OVERFLOW, a Nak and a replay.
// The log holds a stack 0 payload header in both cases.
task automatic test_lk_err_overflow();
  logic [31:0] value;
  int          waited;
  bit          retry;
  retry = $test$plusargs("RETRY_ON");
  if (!retry) begin
    link_errors_allowed = 1;
    format_configure(FORMAT3_ONLY, 1'b0, 1'b1);
    for (int x = 0; x < 2; x++) monitor[x].retry = 1'b0;
  end
  wait_link_up(20000, "bring-up");
  link_arm_mask(1, !retry, retry ? BKD_CE_OVERFLOW : BKD_UE_OVERFLOW);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
  @(negedge clk);
  sink[1][0].hold = 1'b1;
  waited          = 0;
  if (!retry) begin
    while (first_linkerror[1] < 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (first_linkerror[1] < 0) finish_test(1'b0, "no LinkError from B with its FIFO full");
    wait_cycles(4);
    link_check_error(1, 1'b1, BKD_UE_OVERFLOW, '1, 1'b0, 16'h0000, "UE OVERFLOW");
    apb_read(1, BKD_REG_UE_LOG, value);
  end else begin
    wait_cycles(200);
    link_check_error(1, 1'b0, BKD_CE_OVERFLOW, 32'd1 << BKD_CE_OVERFLOW, 1'b0, 16'h0000,
                     "CE OVERFLOW");
    expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    apb_read(1, BKD_REG_CE_LOG, value);
  end
  $display("  side 1 log %08h", value);

  // Stack 0 payload header: B0[5:4] = 00b, B1[7:6] = 00b, retry off command 01b and no number
  if (value[31:16] != link_log(
          retry ? BKD_CE_OVERFLOW : BKD_UE_OVERFLOW, 0
      ) >> 16 || value[7:6] == 2'b00 || value[5:4] != 2'b00 || value[15:14] != 2'b00 ||
          (!retry && (value[15:8] != 8'h10 || value[3:0] != 4'h0)) ||
          (retry && value[13:12] == 2'b00))
    report_error($sformatf("side 1 log %08h, a stack 0 payload flit expected", value));
  @(negedge clk);
  sink[1][0].hold = 1'b0;
  if (!retry) wait_link_up(40000, "restart after LinkError");
  wait_drain(200000);
  if (retry && u_phy.link_errors != 0) report_error("CE OVERFLOW took the link to LinkError");
endtask

// A advertises Format 3 only and B Format 4 only
task automatic test_lk_err_no_format();
  logic [31:0] value;
  link_errors_allowed = 8;
  fork
    apb_write(0, BKD_REG_CTRL, ctrl_value(6'b000100));
    apb_write(1, BKD_REG_CTRL, ctrl_value(6'b001000));
  join
  for (int x = 0; x < 2; x++) link_arm_mask(x, 1'b1, BKD_UE_NO_FORMAT);
  if (rdi_pl_state_sts[0] != BKD_ST_RESET)
    finish_test(1'b0, "the RDI left Reset before the masks were set, raise +TRAIN");
  wait_first_linkerror(40000, "no common format");
  wait_cycles(4);
  for (int x = 0; x < 2; x++) begin
    link_check_error(x, 1'b1, BKD_UE_NO_FORMAT, 32'd1 << BKD_UE_NO_FORMAT, 1'b1, 16'h0000,
                     "UE NO_FORMAT");
    expect_register(x, BKD_REG_STATUS, 32'h0007_0000, 0, "STATUS");
  end
  apb_write(1, BKD_REG_CTRL, ctrl_value(FORMAT3_ONLY));
  wait_link_up(40000, "bring-up with a common format");
  for (int x = 0; x < 2; x++) check_status(x, FMT_STD_END);
  start_sources(3, flits, 100);
  wait_drain(200000);
  apb_read(0, BKD_REG_UE_STATUS, value);
  apb_write(0, BKD_REG_UE_STATUS, value);
  wait_cycles(1);
  link_expect_irq(0, 1'b0, "after UE_STATUS was cleared");
endtask

// Header byte 0 bits [7:6] of one transfer of A's stack 0 forced to 00b. The
// other header bits carry a pattern, which the log must hold as it was sent.
// The force goes on the port-side copy, which its driver restores on release
logic [STACKS*S*512-1:0] link_force_data;
int                      link_error_pulses = 0;
int                      link_error_long = 0;
logic                    link_error_last = 1'b0;
always @(posedge clk) begin
  if (fdi_pl_error[0][0]) link_error_pulses++;
  if (fdi_pl_error[0][0] && link_error_last) link_error_long++;
  link_error_last <= fdi_pl_error[0][0];
end

task automatic test_lk_err_tx_hdr();
  int          offset;
  int          sent_before;
  logic [15:0] header;
  wait_link_up(20000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  link_arm_mask(0, 1'b1, BKD_UE_TX_HDR);

  // The next transfer of stack 0 that carries the header
  offset = hdr_offset(FMT_STD_END);
  header = 16'h2A15;
  @(negedge clk);
  while (!(fdi_lp_valid[0][0] && fdi_pl_ready[0][0] &&
           g_side[0].g_stack[0].u_src.transfer == offset / RDI_BYTES))
    @(negedge clk);
  link_force_data                           = fdi_lp_data[0];
  link_force_data[(offset%RDI_BYTES)*8+:16] = header;
  sent_before                               = source[0][0].sent;
  force fdi_lp_data[0] = link_force_data;
  @(negedge clk);
  release fdi_lp_data[0];
  if (source[0][0].sent != sent_before + 1)
    finish_test(1'b0, "the forced transfer was not the last of a flit, or was not taken");
  dut_board[0][0].mark_lossy();
  model_board[0][0].mark_lossy();
  wait_cycles(20);

  $display("  fdi_pl_error pulses %0d, longer than one lclk %0d", link_error_pulses,
           link_error_long);
  if (link_error_pulses != 1 || link_error_long != 0)
    report_error($sformatf(
                 "fdi_pl_error high in %0d lclk, one pulse of one lclk expected", link_error_pulses
                 ));
  link_check_error(0, 1'b1, BKD_UE_TX_HDR, '1, 1'b1, header, "UE TX_HDR");
  wait_drain(200000);
  if (u_phy.link_errors != 0 || first_linkerror[0] >= 0)
    report_error("TX_HDR took the link to LinkError");
  if (!stacks_active(0)) report_error("a stack left Active after TX_HDR");
  expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_CRC, 0, "CE_STATUS");
endtask

// ============================================================================
// PM requests overtaken by LinkReset, Disabled and Retrain
// ============================================================================
// Stack 1: A asks for a PM state while B asks for LinkReset or Disabled in
// the same cycle. B answers A's PM Req with PMNAK, and that Rsp reaches A
// after its LSM has entered the state, so it is dropped without SB_UNEXP.
task automatic link_pm_crossing(logic [3:0] pm_request, logic [3:0] request_b,
                                logic [3:0] final_state);
  longint start;
  longint sent_a;
  longint seen_a;
  int     waited;
  start = cycle;
  @(negedge clk);
  state_request[0][1] = pm_request;
  state_request[1][1] = request_b;
  waited              = 0;
  while (!(fdi_pl_state_sts[0][4+:4] == final_state && fdi_pl_state_sts[1][4+:4] == final_state) &&
         waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000)
    finish_test(1'b0, $sformatf(
                "stack 1 not in state %h on both sides (A %h B %h)",
                final_state,
                fdi_pl_state_sts[0][4+:4],
                fdi_pl_state_sts[1][4+:4]
                ));
  wait_cycles(300);

  // A's PM Req left before B's Req reached A
  sent_a = link_sent_at(0, {BKD_SB_LM_REQ_S1, 4'h0, pm_request}, start);
  seen_a = -1;
  for (int i = 0; i < link_in_cycle[0].size(); i++)
    if (seen_a < 0 && link_in_cycle[0][i] >= start &&
        link_in_word[0][i][31:16] == {BKD_SB_LM_REQ_S1, 4'h0, request_b})
      seen_a = link_in_cycle[0][i];
  $display("  A sent its PM Req at %0d and saw B's Req at %0d", sent_a, seen_a);
  if (sent_a < 0 || seen_a < 0 || seen_a <= sent_a)
    finish_test(1'b0, "window missed: the two Reqs did not cross");
  for (int x = 0; x < 2; x++) begin
    if (fdi_pl_state_sts[x][4+:4] != final_state)
      report_error($sformatf("side %0d stack 1 left state %h", x, final_state));
    if (fdi_pl_state_sts[x][0+:4] != BKD_ST_ACTIVE)
      report_error($sformatf("side %0d stack 0 left Active", x));
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
  end
  if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE) report_error("the RDI left Active");

  @(negedge clk);
  state_request[0][1] = BKD_REQ_ACTIVE;
  state_request[1][1] = BKD_REQ_ACTIVE;
  wait_link_up(20000, "stack 1 restart");
endtask

task automatic test_lk_pm_crossing();
  int     waited;
  int     retrains_before;
  longint start;
  if (STACKS != 2) finish_test(1'b0, "lk_pm_crossing needs two stacks");
  wait_link_up(20000, "bring-up");
  session_watch = 1'b1;
  order_watch   = 1'b1;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 1, flits / 8, 50000, "traffic");

  link_pm_crossing(BKD_REQ_L1, BKD_REQ_LINKRESET, BKD_ST_LINKRESET);
  wait_until_sent(0, 1, source[0][1].sent + 20, 50000, "traffic after LinkReset");
  link_pm_crossing(BKD_REQ_L2, BKD_REQ_DISABLED, BKD_ST_DISABLED);
  wait_until_sent(0, 1, source[0][1].sent + 20, 50000, "traffic after Disabled");
  wait_drain(200000);

  // L1 on every stack, with a PHY retrain as soon as A has sent a PM Req.
  // The protocol layers see Retrain and ask for Active, as the FDI requires.
  start           = cycle;
  retrains_before = u_phy.retrains;
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_L1);
  waited = 0;
  while (link_sent_at(
      0, {BKD_SB_LM_REQ_S0, 8'(BKD_ST_L1)}, start
  ) < 0 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 5000) finish_test(1'b0, "A sent no LM Req L1");
  u_phy.request_retrain();
  link_wait_state(0, BKD_ST_RETRAIN, 2000, "retrain during the PM handshake");
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  wait_link_up(40000, "Active after the overtaken PM handshake");
  wait_cycles(100);
  if (u_phy.retrains != retrains_before + 1)
    report_error($sformatf("%0d retrains, one expected", u_phy.retrains - retrains_before));

  // Every PM Req received got an answer, PMNAK or the state
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      longint req_seen;
      longint answered;
      req_seen = -1;
      for (int i = 0; i < link_in_cycle[x].size(); i++)
      if (req_seen < 0 && link_in_cycle[x][i] >= start &&
            link_in_word[x][i][31:16] == {BKD_SB_LM_REQ_S0 + 8'(s), 8'(BKD_ST_L1)})
        req_seen = link_in_cycle[x][i];
      answered = -1;
      if (req_seen >= 0) begin
        answered = link_sent_at(x, {BKD_SB_LM_RSP_S0 + 8'(s), 8'(BKD_ST_PMNAK)}, req_seen);
        if (answered < 0)
          answered = link_sent_at(x, {BKD_SB_LM_RSP_S0 + 8'(s), 8'(BKD_ST_L1)}, req_seen);
      end
      $display("  side %0d stack %0d: PM Req received at %0d, answered at %0d", x, s, req_seen,
               answered);
      if (req_seen >= 0 && answered < 0)
        report_error($sformatf("side %0d never answered the LM Req L1 of stack %0d", x, s));
    end
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
  end

  // L1 again, then out of it with traffic
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_L1);
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) && waited < 40000)
  begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 40000)
    finish_test(1'b0, $sformatf(
                "L1 not reached: RDI %h %h, stacks %h %h",
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));
  @(negedge clk);
  for (int x = 0; x < 2; x++) link_set_requests(x, BKD_REQ_ACTIVE);
  for (int x = 0; x < 2; x++)
    for (int s = 0; s < STACKS; s++) source[x][s].limit = source[x][s].sent + flits / 4;
  wait_link_up(20000, "L1 exit");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// ============================================================================
// Registers: reset values
// ============================================================================
typedef struct {
  logic [11:0]        offset;
  string              name;
  logic [2:0] access;
  logic [31:0]        reset;
  logic [31:0]        writable;
} link_reg_t;

// The map of the specification, section 16.2, with the field widths of its
// register tables as the writable bits
function automatic void link_reg_map(output link_reg_t map[$]);
  logic [31:0] cap0;
  logic [31:0] cap1;
  cap0 = 32'(RDI_BYTES) | (32'(MODULES) << 16) | (32'(STACKS) << 24);
  cap1 = 32'(RETRY_DEPTH) | (32'h3F << 16) | ((STACKS == 2) ? 32'h0100_0000 : 32'h0);
  map.delete();
  map.push_back('{12'h000, "CAP0", BKD_ACC_RO, cap0, 32'h0});
  map.push_back('{12'h004, "CAP1", BKD_ACC_RO, cap1, 32'h0});
  map.push_back('{12'h010, "CTRL", BKD_ACC_RW, 32'h0100_033F, 32'h0711_333F});
  map.push_back('{12'h014, "RETRY_CTRL", BKD_ACC_RW, 32'h0000_0204 | (32'(512 / RDI_BYTES) << 16),
                32'h001F_0F0F});
  map.push_back('{12'h020, "STATUS", BKD_ACC_RO, 32'h0, 32'h0});
  map.push_back('{12'h030, "UE_STATUS", BKD_ACC_W1C, 32'h0, 32'h0000_00FF});
  map.push_back('{12'h034, "UE_MASK", BKD_ACC_RW, 32'h0, 32'h0000_00FF});
  map.push_back('{12'h038, "UE_LOG", BKD_ACC_RO, 32'h0, 32'h0});
  map.push_back('{12'h040, "CE_STATUS", BKD_ACC_W1C, 32'h0, 32'h0000_003F});
  map.push_back('{12'h044, "CE_MASK", BKD_ACC_RW, 32'h0000_003F, 32'h0000_003F});
  map.push_back('{12'h048, "CE_LOG", BKD_ACC_RO, 32'h0, 32'h0});
  map.push_back('{12'h050, "IRQ_STATUS", BKD_ACC_RO, 32'h0, 32'h0});
  map.push_back('{12'h060, "CNT_REPLAY", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h064, "CNT_NAK_TX", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h068, "CNT_NAK_RX", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h06C, "CNT_CRC", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h070, "CNT_PARITY", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h080, "CNT_PAR_MOD0", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h084, "CNT_PAR_MOD1", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h088, "CNT_PAR_MOD2", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
  map.push_back('{12'h08C, "CNT_PAR_MOD3", BKD_ACC_WC, 32'h0, 32'hFFFF_FFFF});
endfunction

// Offsets and reset values of bkd_regs.vh, in the order of the map
function automatic void link_header_map(output logic [11:0] offset[$],
                                        output logic [31:0] reset[$]);
  offset = '{
      BKD_REG_CAP0,
      BKD_REG_CAP1,
      BKD_REG_CTRL,
      BKD_REG_RETRY_CTRL,
      BKD_REG_STATUS,
      BKD_REG_UE_STATUS,
      BKD_REG_UE_MASK,
      BKD_REG_UE_LOG,
      BKD_REG_CE_STATUS,
      BKD_REG_CE_MASK,
      BKD_REG_CE_LOG,
      BKD_REG_IRQ_STATUS,
      BKD_REG_CNT_REPLAY,
      BKD_REG_CNT_NAK_TX,
      BKD_REG_CNT_NAK_RX,
      BKD_REG_CNT_CRC,
      BKD_REG_CNT_PARITY,
      BKD_REG_CNT_PAR_MOD0,
      BKD_REG_CNT_PAR_MOD1,
      BKD_REG_CNT_PAR_MOD2,
      BKD_REG_CNT_PAR_MOD3
  };
  reset = '{
      32'h0,
      32'h0,
      BKD_CTRL_RESET,
      BKD_RETRY_CTRL_RESET_BASE | (32'(BKD_RETRY_CTRL_FLIT_TIME_BYTES / RDI_BYTES) << 16),
      32'h0,
      BKD_UE_STATUS_RESET,
      BKD_UE_MASK_RESET,
      BKD_UE_LOG_RESET,
      BKD_CE_STATUS_RESET,
      BKD_CE_MASK_RESET,
      BKD_CE_LOG_RESET,
      32'h0,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET,
      BKD_CNT_RESET
  };
endfunction

// Run with a long +TRAIN, so that the RDI is still in Reset while both
// adapters are reset again and every register is read
task automatic test_lk_reg_reset();
  link_reg_t        map          [$];
  logic      [11:0] header_offset[$];
  logic      [31:0] header_reset [$];
  logic      [31:0] value;
  bit               error;
  link_reg_map(map);
  link_header_map(header_offset, header_reset);

  // The header against the specification
  foreach (map[i]) begin
    if (header_offset[i] != map[i].offset)
      report_error($sformatf(
                   "bkd_regs.vh places %s at %03h, the specification at %03h",
                   map[i].name,
                   header_offset[i],
                   map[i].offset
                   ));
    if (map[i].offset != BKD_REG_CAP0 && map[i].offset != BKD_REG_CAP1 &&
        header_reset[i] != map[i].reset)
      report_error($sformatf(
                   "bkd_regs.vh resets %s to %08h, the specification to %08h",
                   map[i].name,
                   header_reset[i],
                   map[i].reset
                   ));
  end
  if (BKD_CTRL_RW_MASK != map[2].writable || BKD_RETRY_CTRL_RW_MASK != map[3].writable)
    report_error("bkd_regs.vh writable masks differ from the specification");

  @(negedge clk);
  adapter_rst_n = 2'b00;
  repeat (8) @(negedge clk);
  adapter_rst_n = 2'b11;
  repeat (3) @(negedge clk);
  if (rdi_pl_state_sts[0] != BKD_ST_RESET)
    finish_test(1'b0, "the RDI left Reset before the registers were read, raise +TRAIN");
  for (int x = 0; x < 2; x++) begin
    foreach (map[i]) begin
      link_apb(x, 1'b0, map[i].offset, 32'd0, 4'h0, value, error);
      if (error || value != map[i].reset)
        report_error($sformatf(
                     "side %0d %s reads %08h%s after reset, expected %08h",
                     x,
                     map[i].name,
                     value,
                     error ? " with PSLVERR" : "",
                     map[i].reset
                     ));
    end
    link_expect_irq(x, 1'b0, "after reset");
  end
  if (rdi_pl_state_sts[0] != BKD_ST_RESET)
    report_error("the RDI left Reset while the registers were read, raise +TRAIN");

  // Bring-up from the reset values
  configure(FORMAT3_ONLY);
  wait_link_up(40000, "bring-up");
  start_sources(3, flits, 100);
  wait_drain(100000);
endtask

// ============================================================================
// Registers: access rules
// ============================================================================
task automatic link_expect_access(int x, bit write, logic [11:0] address, logic [31:0] value,
                                  logic [3:0] strobe, bit slverr, logic [31:0] expect_data,
                                  string what);
  logic [31:0] result;
  bit          error;
  link_apb(x, write, address, value, strobe, result, error);
  if (error != slverr)
    report_error($sformatf("%s: PSLVERR %0d, expected %0d", what, error, slverr));
  if (!write && result != expect_data)
    report_error($sformatf("%s: reads %08h, expected %08h", what, result, expect_data));
endtask

function automatic logic [31:0] link_strobe_mask(logic [3:0] strobe);
  logic [31:0] mask;
  for (int b = 0; b < 4; b++) mask[b*8+:8] = strobe[b] ? 8'hFF : 8'h00;
  return mask;
endfunction

function automatic bit link_par_n_legal(logic [2:0] n);
  return (n == 1 || n == 2 || n == 4) && n <= MODULES;
endfunction

// Run with a long +TRAIN: the first part runs while the RDI is in Reset
int unsigned lk_reg_access_stream = bkd_seed("test_lk_reg_access");

task automatic test_lk_reg_access();
  link_reg_t        map             [$];
  logic      [11:0] unmapped        [$];
  logic      [31:0] ctrl;
  logic      [31:0] retry_ctrl;
  logic      [31:0] value;
  logic      [31:0] expect_ctrl;
  logic      [31:0] written;
  logic      [31:0] mask;
  int               retrains_before;
  link_reg_map(map);
  unmapped = '{
      12'h008,
      12'h00C,
      12'h018,
      12'h01C,
      12'h024,
      12'h03C,
      12'h04C,
      12'h054,
      12'h05C,
      12'h074,
      12'h078,
      12'h07C,
      12'h090,
      12'h094,
      12'h100,
      12'h400,
      12'h7FC,
      12'hFFC
  };
  apb_read(0, BKD_REG_CTRL, ctrl);
  apb_read(0, BKD_REG_RETRY_CTRL, retry_ctrl);

  // Unmapped offsets: PSLVERR, read 0, no write lands anywhere
  foreach (unmapped[i]) begin
    link_expect_access(0, 1'b0, unmapped[i], 0, 4'h0, 1'b1, 32'h0, $sformatf(
                       "read of unmapped %03h", unmapped[i]));
    link_expect_access(0, 1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1, 32'h0, $sformatf(
                       "write of unmapped %03h", unmapped[i]));
  end
  expect_register(0, BKD_REG_CTRL, '1, ctrl, "CTRL after unmapped writes");
  expect_register(0, BKD_REG_UE_MASK, '1, 0, "UE_MASK after unmapped writes");
  expect_register(0, BKD_REG_CE_MASK, '1, BKD_CE_MASK_RESET, "CE_MASK after unmapped writes");

  // Read-only registers refuse writes
  foreach (map[i]) begin
    if (map[i].access == BKD_ACC_RO) begin
      apb_read(0, map[i].offset, value);
      link_expect_access(0, 1'b1, map[i].offset, 32'hFFFF_FFFF, 4'hF, 1'b1, 0, $sformatf(
                         "write of %s", map[i].name));
      expect_register(0, map[i].offset, '1, value, map[i].name);
    end
  end

  // PADDR[1:0] and PPROT are ignored
  for (int low = 1; low < 4; low++)
    link_expect_access(0, 1'b0, BKD_REG_CTRL + 12'(low), 0, 4'h0, 1'b0, ctrl, $sformatf(
                       "read of CTRL at %03h", BKD_REG_CTRL + 12'(low)));
  force g_side[0].u_apb.pprot = 3'b111;
  link_expect_access(0, 1'b1, BKD_REG_CE_MASK + 12'd3, 32'h0000_0015, 4'hF, 1'b0, 0,
                     "write of CE_MASK at 047h");
  release g_side[0].u_apb.pprot;
  expect_register(0, BKD_REG_CE_MASK, '1, 32'h0000_0015, "CE_MASK");

  // Byte strobes on RW registers
  for (int strobe = 0; strobe < 16; strobe++) begin
    written = bkd_next(lk_reg_access_stream) & BKD_CTRL_RW_MASK;
    written[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
    written[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = 3'd1;
    mask = link_strobe_mask(4'(strobe));
    apb_read(0, BKD_REG_CTRL, value);
    expect_ctrl = ((value & ~mask) | (written & mask)) & BKD_CTRL_RW_MASK;
    link_expect_access(0, 1'b1, BKD_REG_CTRL, written, 4'(strobe), 1'b0, 0, $sformatf(
                       "CTRL write with PSTRB %h", strobe));
    expect_register(0, BKD_REG_CTRL, '1, expect_ctrl, $sformatf("CTRL after PSTRB %h", strobe));
    apb_read(0, BKD_REG_CE_MASK, value);
    written = bkd_next(lk_reg_access_stream);
    link_expect_access(0, 1'b1, BKD_REG_CE_MASK, written, 4'(strobe), 1'b0, 0, $sformatf(
                       "CE_MASK write with PSTRB %h", strobe));
    expect_register(0, BKD_REG_CE_MASK, '1, ((value & ~mask) | (written & mask)) & 32'h3F,
                    $sformatf("CE_MASK after PSTRB %h", strobe));
  end

  // PAR_N keeps its value on an illegal write, the other fields take theirs
  for (int n = 0; n < 8; n++) begin
    apb_read(0, BKD_REG_CTRL, value);
    written                                         = ctrl;
    written[BKD_CTRL_FMT_EN_LSB+:BKD_CTRL_FMT_EN_W] = 6'(8 + n);
    written[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W]   = 3'(n);
    expect_ctrl                                     = written & BKD_CTRL_RW_MASK;
    if (!link_par_n_legal(3'(n)))
      expect_ctrl[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = value[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W];
    link_expect_access(0, 1'b1, BKD_REG_CTRL, written, 4'hF, 1'b0, 0, $sformatf(
                       "CTRL write with PAR_N %0d", n));
    expect_register(0, BKD_REG_CTRL, '1, expect_ctrl, $sformatf("CTRL after PAR_N %0d", n));
  end

  // FLIT_TIME keeps its value on a write of 0
  written = 32'h0000_0103;
  link_expect_access(0, 1'b1, BKD_REG_RETRY_CTRL, written, 4'hF, 1'b0, 0, "RETRY_CTRL write");
  expect_register(0, BKD_REG_RETRY_CTRL, '1, 32'h0000_0103 | (retry_ctrl & 32'h001F_0000),
                  "RETRY_CTRL after FLIT_TIME 0");
  link_expect_access(0, 1'b1, BKD_REG_RETRY_CTRL, 32'hFFFF_FFFF, 4'h2, 1'b0, 0,
                     "RETRY_CTRL write of byte 1");
  expect_register(0, BKD_REG_RETRY_CTRL, '1, 32'h0000_0F03 | (retry_ctrl & 32'h001F_0000),
                  "RETRY_CTRL after PSTRB 2");
  apb_write(0, BKD_REG_RETRY_CTRL, retry_ctrl);
  apb_write(0, BKD_REG_CTRL, ctrl);
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET);
  if (rdi_pl_state_sts[0] != BKD_ST_RESET)
    report_error("the RDI left Reset during the register writes, raise +TRAIN");

  // With the link up: W1C and WC under strobes
  wait_link_up(40000, "bring-up");
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  link_hold_line_to(0, 1'b1);
  link_inject_at(0, cycle + 4, {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)},
                 "unexpected Rsp");
  link_hold_line_to(0, 1'b0);
  wait_cycles(4);
  expect_register(0, BKD_REG_CE_STATUS, '1, 32'd1 << BKD_CE_SB_UNEXP, "CE_STATUS");
  link_expect_access(0, 1'b1, BKD_REG_CE_STATUS, 32'hFFFF_FFFF, 4'h0, 1'b0, 0, "W1C, PSTRB 0");
  link_expect_access(0, 1'b1, BKD_REG_CE_STATUS, 32'hFFFF_FFFF, 4'hE, 1'b0, 0, "W1C, PSTRB E");
  link_expect_access(0, 1'b1, BKD_REG_CE_STATUS, 32'hFFFF_FFDF, 4'h1, 1'b0, 0, "W1C of 0s");
  expect_register(0, BKD_REG_CE_STATUS, '1, 32'd1 << BKD_CE_SB_UNEXP,
                  "CE_STATUS after writes that clear nothing");
  link_expect_access(0, 1'b1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 4'h1, 1'b0, 0,
                     "W1C, PSTRB 1");
  expect_register(0, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS after W1C");
  expect_register(0, BKD_REG_CE_LOG, '1, 0, "CE_LOG after W1C");

  g_link[0].u_channel.force_flits = 1;
  wait_cycles(100);
  apb_read(1, BKD_REG_CNT_CRC, value);
  if (value == 0) report_error("CNT_CRC of B did not count the corrupted flit");
  link_expect_access(1, 1'b1, BKD_REG_CNT_CRC, 32'h1234_5678, 4'h0, 1'b0, 0, "WC, PSTRB 0");
  expect_register(1, BKD_REG_CNT_CRC, '1, 0, "CNT_CRC after a write");

  // SW_RETRAIN only with PSTRB[3], and it always reads 0
  retrains_before = u_phy.retrains;
  apb_read(0, BKD_REG_CTRL, value);
  value[BKD_CTRL_SW_RETRAIN_BIT] = 1'b1;
  link_expect_access(0, 1'b1, BKD_REG_CTRL, value, 4'h7, 1'b0, 0, "SW_RETRAIN, PSTRB 7");
  wait_cycles(200);
  if (u_phy.retrains != retrains_before || retrain_requested[0])
    report_error("SW_RETRAIN acted without PSTRB[3]");
  expect_register(0, BKD_REG_CTRL, 32'd1 << BKD_CTRL_SW_RETRAIN_BIT, 0, "CTRL SW_RETRAIN");
  link_expect_access(0, 1'b1, BKD_REG_CTRL, value, 4'h8, 1'b0, 0, "SW_RETRAIN, PSTRB 8");
  wait_retrain(retrains_before, "software retrain");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Registers: concurrent requests
// ============================================================================
// Edge on which irq is first seen high (or low), from the falling edges
task automatic link_irq_edge(int x, bit level, int limit, output longint edge_cycle);
  int waited;
  waited     = 0;
  edge_cycle = -1;
  @(negedge clk);
  while (irq[x] !== level && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (irq[x] === level) edge_cycle = cycle - 1;
endtask

task automatic link_expect_ce(int x, bit set, string what);
  expect_register(x, BKD_REG_CE_STATUS, '1, set ? 32'd1 << BKD_CE_SB_UNEXP : 0, {"CE_STATUS ", what
                  });
  expect_register(x, BKD_REG_CE_LOG, '1, set ? link_log(BKD_CE_SB_UNEXP, 0) : 0, {"CE_LOG ", what});
endtask

// W1C of SB_UNEXP with a new SB_UNEXP event whose status edge is +shift from
// the write's edge
task automatic link_w1c_race(int shift, int latency, output bit set_after);
  longint        write_edge;
  logic   [31:0] value;
  write_edge = cycle + 40;
  fork
    link_inject_at(0, write_edge + shift - latency, {
                   BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)},
                   "racing message");
    link_write_at(0, write_edge, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, "racing W1C");
  join
  wait_cycles(4);
  apb_read(0, BKD_REG_CE_STATUS, value);
  set_after = value[BKD_CE_SB_UNEXP];
endtask

task automatic test_lk_reg_races();
  longint        message_edge;
  longint        set_edge;
  longint        clear_edge;
  longint        write_edge;
  longint        beat_edge;
  int            latency;
  int            count_latency;
  int            hits;
  int            n;
  longint        base;
  bit            set_after;
  logic   [31:0] value;
  logic   [31:0] earlier;
  wait_link_up(20000, "bring-up");
  n = 1;
  enable_parity(n);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET & ~(32'd1 << BKD_CE_SB_UNEXP));
  link_hold_line_to(0, 1'b1);

  // Status edge of an unexpected message and of a W1C, from irq
  message_edge = cycle + 10;
  link_inject_at(0, message_edge, {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)},
                 "message");
  link_irq_edge(0, 1'b1, 20, set_edge);
  if (set_edge < 0) finish_test(1'b0, "irq did not rise after an unexpected message");
  latency = int'(set_edge - message_edge);
  $display("  message on edge %0d, status set on edge %0d", message_edge, set_edge);
  write_edge = cycle + 10;
  link_write_at(0, write_edge, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, "W1C");
  link_irq_edge(0, 1'b0, 20, clear_edge);
  $display("  W1C access phase ends on edge %0d, irq low from edge %0d", write_edge, clear_edge);
  if (clear_edge != write_edge)
    report_error($sformatf("W1C ending on edge %0d cleared on edge %0d", write_edge, clear_edge));
  link_expect_ce(0, 1'b0, "after the W1C");

  // Event one edge before, on, and after the clearing edge
  for (int shift = -1; shift <= 1; shift++) begin
    link_inject_at(0, cycle + 4, {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)},
                   "set-up");
    wait_cycles(4);
    link_expect_ce(0, 1'b1, "before the race");
    link_w1c_race(shift, latency, set_after);
    $display("  event %0d lclk from the W1C: SB_UNEXP %0d afterwards", shift, set_after);
    link_expect_ce(0, shift >= 0, $sformatf("after an event %0d lclk from the W1C", shift));
    apb_write(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP);
  end
  link_hold_line_to(0, 1'b0);
  apb_write(1, BKD_REG_CE_MASK, BKD_CE_MASK_RESET & ~(32'd1 << BKD_CE_PARITY));

  // Parity counter of B: increment edge from irq, then a read and clears
  // on the edges around it. Each race uses the next parity group.
  base          = link_beat_base(0);
  hits          = link_parity_hits.size();
  count_latency = -1;
  for (int group = 1; group <= 5; group++) begin
    longint beat;
    beat = link_parity_beat(n, group, 0);
    if (link_active_beats(0) + 8 > beat)
      finish_test(1'b0, $sformatf("group %0d passed before it could be flipped", group));
    link_flip(0, base + beat, link_parity_lane(n, group, 0) * 512);
    while (link_parity_hits.size() == hits) @(negedge clk);
    hits++;
    beat_edge = link_parity_hits[hits-1];
    if (group == 1) begin
      link_irq_edge(1, 1'b1, 20, set_edge);
      if (set_edge < 0) finish_test(1'b0, "irq did not rise after a parity error");
      count_latency = int'(set_edge - beat_edge);
      $display("  flipped beat taken on edge %0d, counted on edge %0d", beat_edge, set_edge);
      if (count_latency < 2)
        finish_test(1'b0, $sformatf("parity counted %0d lclk after the beat", count_latency));
      wait_cycles(4);
      expect_register(1, BKD_REG_CNT_PARITY, '1, 1, "CNT_PARITY");
    end else if (group == 2) begin
      // Read in the cycle of the increment returns the value before it
      link_read_at(1, beat_edge + count_latency, BKD_REG_CNT_PARITY, earlier, "racing read");
      apb_read(1, BKD_REG_CNT_PARITY, value);
      $display("  CNT_PARITY read %0d on the increment edge, %0d after", earlier, value);
      if (earlier != 1 || value != 2)
        report_error($sformatf(
                     "CNT_PARITY read %0d on the increment edge and %0d after, expected 1 and 2",
                     earlier,
                     value
                     ));
    end else begin
      // Clear one edge after, on, and one edge before the increment
      int shift;
      shift = 4 - group;
      if (count_latency + shift < 2) begin
        $display("  clear %0d lclk from the increment cannot be placed", shift);
        continue;
      end
      link_write_at(1, beat_edge + count_latency + shift, BKD_REG_CNT_PARITY, 32'd0,
                    "racing clear");
      wait_cycles(4);
      apb_read(1, BKD_REG_CNT_PARITY, value);
      $display("  clear %0d lclk from the increment: CNT_PARITY %0d", shift, value);
      if (value != ((shift > 0) ? 0 : 1))
        report_error($sformatf(
                     "clear %0d lclk from the increment leaves CNT_PARITY %0d, expected %0d",
                     shift,
                     value,
                     (shift > 0) ? 0 : 1
                     ));
    end
    apb_write(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY);
  end
  wait_drain(400000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// Two CE events on one edge: a flipped parity slot and an unexpected
// message timed to set their bits together. PARITY has the lower bit number
// and must be logged. Then a W1C of the logged SB_UNEXP on the edge where a
// parity event sets its bit: the log is released and takes PARITY.
task automatic link_parity_ahead(int group, output longint arrive_edge);
  longint beat;
  int     waited;
  beat = link_parity_beat(1, group, 0);
  if (link_active_beats(0) + 8 > beat)
    finish_test(1'b0, $sformatf("group %0d passed before it could be flipped", group));
  @(negedge clk);
  link_captured       = 1'b0;
  link_capture_count  = g_link[0].u_channel.beats_sent;
  link_capture_target = link_beat_base(0) + beat;
  g_link[0].u_channel.corrupt_beat(link_capture_target, link_parity_lane(1, group, 0) * 512);
  waited = 0;
  while (!link_captured && waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  if (!link_captured) finish_test(1'b0, "the flipped parity beat was never sent");
  arrive_edge = link_capture_edge + g_link[0].u_channel.latency;
endtask

task automatic test_lk_reg_race_events();
  longint        arrive;
  longint        set_edge;
  longint        message_edge;
  int            parity_latency;
  int            message_latency;
  int            hits;
  logic   [31:0] value;
  wait_link_up(20000, "bring-up");
  enable_parity(1);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  apb_write(1, BKD_REG_CE_MASK, 32'd0);
  link_hold_line_to(1, 1'b1);

  // Latencies from irq: parity slot on B's input to status, message to status
  hits = link_parity_hits.size();
  link_parity_ahead(1, arrive);
  link_irq_edge(1, 1'b1, 40, set_edge);
  if (link_parity_hits.size() != hits + 1 || link_parity_hits[hits] != arrive)
    finish_test(1'b0, $sformatf("flipped slot expected on B's input at %0d", arrive));
  parity_latency = int'(set_edge - arrive);
  apb_write(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY);
  message_edge = cycle + 10;
  link_inject_at(1, message_edge, {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[1] % 256)},
                 "message");
  link_irq_edge(1, 1'b1, 20, set_edge);
  message_latency = int'(set_edge - message_edge);
  $display("  CE PARITY set %0d lclk after the beat, SB_UNEXP %0d lclk after the message",
           parity_latency, message_latency);
  apb_write(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP);
  wait_cycles(2);
  expect_register(1, BKD_REG_CE_LOG, '1, 0, "CE_LOG");

  // Both events on one edge, then the message one edge earlier
  for (int shift = 0; shift <= 1; shift++) begin
    link_parity_ahead(2 + shift, arrive);
    link_inject_at(1, arrive + parity_latency - message_latency - shift, {
                   BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[1] % 256)}, "message");
    wait_cycles(8);
    expect_register(1, BKD_REG_CE_STATUS, '1, (32'd1 << BKD_CE_PARITY) | (32'd1 << BKD_CE_SB_UNEXP),
                    "CE_STATUS");
    expect_register(1, BKD_REG_CE_LOG, '1, link_log(shift == 0 ? BKD_CE_PARITY : BKD_CE_SB_UNEXP, 0
                    ), $sformatf("CE_LOG, message %0d lclk ahead", shift));
    apb_write(1, BKD_REG_CE_STATUS, (32'd1 << BKD_CE_PARITY) | (32'd1 << BKD_CE_SB_UNEXP));
    wait_cycles(2);
  end

  // W1C of the logged bit on the edge where another bit is set
  link_inject_at(1, cycle + 4, {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[1] % 256)},
                 "message");
  wait_cycles(6);
  expect_register(1, BKD_REG_CE_LOG, '1, link_log(BKD_CE_SB_UNEXP, 0), "CE_LOG before the race");
  link_parity_ahead(4, arrive);
  link_write_at(1, arrive + parity_latency, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP,
                "W1C racing a parity event");
  wait_cycles(4);
  expect_register(1, BKD_REG_CE_STATUS, '1, 32'd1 << BKD_CE_PARITY, "CE_STATUS after the race");
  expect_register(1, BKD_REG_CE_LOG, '1, link_log(BKD_CE_PARITY, 0), "CE_LOG after the race");
  link_hold_line_to(1, 1'b0);
  apb_write(1, BKD_REG_CE_MASK, BKD_CE_MASK_RESET);
  wait_drain(400000);
  apb_read(1, BKD_REG_CNT_PARITY, value);
  if (value != 4) report_error($sformatf("CNT_PARITY %0d after four flipped slots", value));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ParityFeature Req timer at its edge. The line from B is held once B's own
// Req has reached A, and an Ack is put on A's input +OFFSET lclk from the
// expiry of the timer that A's Req started. B's answer, released later,
// then finds no Req outstanding and is unexpected.
task automatic test_lk_parity_timer();
  logic   [31:0] value;
  longint        expiry;
  longint        start;
  longint        req_at;
  longint        answer_at;
  int            offset;
  int            waited;
  offset = 0;
  void'($value$plusargs("OFFSET=%d", offset));
  expiry = TIMER_EXPIRY_LCLK;
  wait_link_up(20000, "bring-up");
  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_CTRL, value);
    value[BKD_CTRL_PAR_EN_BIT]                  = 1'b1;
    value[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = 3'd1;
    apb_write(x, BKD_REG_CTRL, value);
    monitor[x].parity_n = 1;
  end
  g_link[0].u_channel.parity_n = 1;
  g_link[1].u_channel.parity_n = 1;
  start                        = cycle;
  software_retrain(0);
  waited = 0;
  while (!link_received(
      0, {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ}, start
  ) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  link_hold_line_to(0, 1'b1);
  req_at = link_sent_at(0, {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ}, start);
  if (req_at < 0) finish_test(1'b0, "A sent no ParityFeature Req");
  if (link_received(
          0, {BKD_SB_PARITY, BKD_SB_SUB_PAR_ACK}, start
      ) || link_received(
          0, {BKD_SB_PARITY, BKD_SB_SUB_PAR_NAK}, start
      ))
    finish_test(1'b0, "window missed: B's answer reached A before the line was held");
  answer_at = req_at + expiry + offset;
  link_inject_at(0, answer_at, {BKD_SB_PARITY, BKD_SB_SUB_PAR_ACK, 16'h0001}, "ParityFeature Ack");
  $display(
      "  Req sent by A at lclk %0d, Ack on its input at %0d, %0d lclk later (the timer counts %0d)",
      req_at, answer_at, answer_at - req_at, expiry);
  wait_cycles(20);

  if (offset <= 0) begin
    if (first_linkerror[0] >= 0)
      report_error($sformatf("A requested LinkError at lclk %0d", first_linkerror[0]));
    expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    link_hold_line_to(0, 1'b0);
    wait_link_up(40000, "Active after the parity handshake");
    expect_register(0, BKD_REG_STATUS, 32'h0300_0000, 32'h0300_0000, "STATUS");
    expect_register(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 32'd1 << BKD_CE_SB_UNEXP,
                    "CE_STATUS with B's answer unexpected");
    start_sources(3, flits, 100);
    wait_drain(200000);
    for (int x = 0; x < 2; x++) begin
      check_parity_counters(x, 0, 0);
      expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    end
  end else begin
    link_errors_allowed = 1;
    if (first_linkerror[0] < 0) finish_test(1'b0, "no LinkError after the parity Req timeout");

    // Parity off again before the bring-up that follows samples CTRL
    fork
      apb_write(0, BKD_REG_CTRL, ctrl_value(FORMAT3_ONLY));
      apb_write(1, BKD_REG_CTRL, ctrl_value(FORMAT3_ONLY));
    join
    $display("  A requested LinkError %0d lclk after its Req", first_linkerror[0] - req_at);
    check_timer_expiry("the ParityFeature Req timer", first_linkerror[0] - req_at);
    expect_register(0, BKD_REG_UE_STATUS, '1, 32'd1 << BKD_UE_LSM_TIMEOUT, "UE_STATUS");
    expect_register(0, BKD_REG_UE_LOG, '1, link_log(BKD_UE_LSM_TIMEOUT, 0), "UE_LOG");
    link_expect_irq(0, 1'b1, "with LSM_TIMEOUT unmasked");
    link_hold_line_to(0, 1'b0);
    for (int x = 0; x < 2; x++) monitor[x].parity_n = 0;
    g_link[0].u_channel.parity_n = 0;
    g_link[1].u_channel.parity_n = 0;
    wait_link_up(40000, "restart after the parity Req timeout");
    start_sources(3, flits, 100);
    wait_drain(200000);
  end
endtask

// ============================================================================
// Adapter reset in mid-traffic
// ============================================================================
// Edges that end an APB access phase of side A, and A's FDI while the
// reset is followed through LinkError to RDI Reset
longint link_apb_done           [$];
bit     link_reset_watch = 1'b0;
int     link_fdi_taken = 0;
int     link_fdi_offered = 0;
always @(posedge clk) begin
  if (apb_psel[0] && apb_penable[0] && apb_pready[0]) link_apb_done.push_back(cycle);
  if (link_reset_watch && fdi_pl_ready[0] != '0) link_fdi_taken++;
  if (link_reset_watch && fdi_pl_valid[0] != '0) link_fdi_offered++;
end

// A is reset while both directions run. In the first cycle after the reset
// ends, an APB read started in reset has its access phase, stack 0 of A
// offers a transfer, B's beats keep arriving and a ParityFeature Req is put
// on A's sideband input.
task automatic test_lk_reset_first();
  logic   [31:0] value;
  longint        release_edge;
  longint        first_edge;
  longint        done_edge;
  longint        nak_at;
  bit            beat_in_first;
  bit            offer_in_first;
  bit            ready_in_first;
  int            sent_before;
  int            waited;
  link_errors_allowed = 1;
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");

  @(negedge clk);
  adapter_rst_n[0]   = 1'b0;
  source[0][0].offer = 1'b1;
  link_reset_watch   = 1'b1;
  mark_all_lossy();
  sent_before = source[0][0].sent;
  link_hold_line_to(0, 1'b1);
  repeat (12) @(negedge clk);

  // lrst_n rises here, so the logic leaves reset on the second rising edge
  // after it and the first cycle out of reset ends on the third
  adapter_rst_n[0] = 1'b1;
  release_edge     = cycle;
  first_edge       = release_edge + 2;
  fork
    begin
      bit error;
      link_apb(0, 1'b0, BKD_REG_CE_MASK, 32'd0, 4'h0, value, error);
      if (error) report_error("APB read at reset release answered with PSLVERR");
    end
    link_inject_at(0, first_edge, {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ, 16'h0001},
                   "ParityFeature Req");
    begin
      link_to_edge(first_edge, "first cycle");
      @(posedge clk);
      beat_in_first  = rdi_pl_valid[0];
      offer_in_first = fdi_lp_valid[0][0];
      ready_in_first = fdi_pl_ready[0][0];
    end
  join
  link_hold_line_to(0, 1'b0);
  done_edge = -1;
  foreach (link_apb_done[i])
    if (done_edge < 0 && link_apb_done[i] >= release_edge) done_edge = link_apb_done[i];
  $display("  reset released before edge %0d, APB read done on edge %0d, beat from B %0d",
           release_edge, done_edge, beat_in_first);
  if (done_edge != first_edge)
    report_error($sformatf(
                 "the APB read ended on edge %0d, the first access phase out of reset ends on %0d",
                 done_edge,
                 first_edge
                 ));
  if (value != BKD_CE_MASK_RESET)
    report_error($sformatf("CE_MASK reads %08h at reset release", value));
  if (!beat_in_first) finish_test(1'b0, "window missed: no beat from B in the first cycle");
  if (!offer_in_first)
    finish_test(1'b0, "window missed: no FDI transfer offered in the first cycle");
  if (ready_in_first) report_error("side A FDI ready in the first cycle out of reset");

  // Nothing taken or delivered on A's FDI until the RDI has been through Reset
  link_wait_state(0, BKD_ST_LINKERROR, 2000, "LinkError after the reset");
  link_wait_state(0, BKD_ST_RESET, 2000, "RDI Reset after LinkError");
  link_reset_watch = 1'b0;
  if (link_fdi_taken != 0 || link_fdi_offered != 0)
    report_error($sformatf(
                 "side A FDI ready in %0d and valid in %0d lclk before the RDI reset",
                 link_fdi_taken,
                 link_fdi_offered
                 ));
  waited = 0;
  while (fdi_pl_state_sts[0][3:0] != BKD_ST_ACTIVE && waited < 40000) begin
    if (fdi_pl_ready[0][0])
      report_error("side A stack 0 takes an FDI transfer before it is Active");
    @(posedge clk);
    waited++;
  end
  source[0][0].offer = 1'b0;
  if (source[0][0].sent != sent_before)
    report_error("side A FDI accepted a flit before the link came back");

  // The Req found parity off, so A answered Nak with the Req's N
  nak_at = link_sent_at(0, {BKD_SB_PARITY, BKD_SB_SUB_PAR_NAK}, first_edge);
  $display("  A sent ParityFeature Nak at lclk %0d, requested LinkError at %0d", nak_at,
           first_linkerror[0]);
  if (nak_at < 0) report_error("A did not answer the ParityFeature Req of the first cycle");
  else begin
    for (int i = 0; i < link_out_cycle[0].size(); i++)
    if (link_out_cycle[0][i] == nak_at && link_out_word[0][i][2:0] != 3'd1)
      report_error($sformatf("A answered with %08h, N = 1 expected", link_out_word[0][i]));
  end
  if (first_linkerror[0] < release_edge)
    report_error("A did not raise LinkError after the reset with the RDI Active");

  wait_link_up(40000, "restart after reset");
  for (int x = 0; x < 2; x++) check_status(x, FMT_STD_END);
  if (u_phy.link_errors != 1)
    report_error($sformatf("%0d LinkError entries, expected 1", u_phy.link_errors));
  wait_drain(400000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Counters against the reference
// ============================================================================
// Random corruption in both directions with the counters cleared before the
// traffic. Once the link is quiet each counter must equal its count on the
// wire: CNT_CRC the CRC-bad flits from the partner, CNT_NAK_TX the Nak
// headers sent, CNT_NAK_RX the CRC-good Nak headers received, CNT_REPLAY the
// replays sent. No parity is in effect, so the parity counters stay at 0.
task automatic link_reference_counts(int x, output longint counts[5]);
  counts[0] = tx_check[x].replays;
  counts[1] = tx_check[x].nak_headers;
  counts[2] = monitor[x].nak_rx_cycles.size();
  counts[3] = monitor[1-x].rx_crc_bad;
  counts[4] = 0;
endtask

// A lost NOP leaves a Nak scheduled until a flit is accepted, and an idle
// link then carries Nak NOPs, so a few clean flits end the run
task automatic link_clean_tail();
  int naks[2];
  resume_sources(source[0][0].limit + 8);
  wait_drain(100000);
  wait_cycles(400);
  for (int x = 0; x < 2; x++) naks[x] = tx_check[x].nak_headers;
  wait_cycles(200);
  for (int x = 0; x < 2; x++)
    if (tx_check[x].nak_headers != naks[x])
      finish_test(1'b0, $sformatf("side %0d still sends Naks on a quiet link", x));
endtask

task automatic test_lk_counters();
  logic   [11:0] address     [5];
  string         names       [5];
  longint        count_before[2] [5];
  longint        count_after [2] [5];
  logic   [31:0] value;
  int            corrupt;
  address = '{
      BKD_REG_CNT_REPLAY,
      BKD_REG_CNT_NAK_TX,
      BKD_REG_CNT_NAK_RX,
      BKD_REG_CNT_CRC,
      BKD_REG_CNT_PARITY
  };
  names = '{"CNT_REPLAY", "CNT_NAK_TX", "CNT_NAK_RX", "CNT_CRC", "CNT_PARITY"};
  corrupt = (error_every > 0) ? error_every : 20;
  wait_link_up(20000, "bring-up");
  wait_cycles(400);

  // Clear with the link idle, then count
  for (int x = 0; x < 2; x++) begin
    for (int c = 0; c < 5; c++) apb_write(x, address[c], 32'hFFFF_FFFF);
    for (int m = 0; m < 4; m++) apb_write(x, BKD_REG_CNT_MOD_BASE + 12'(4 * m), 32'd0);
  end
  wait_cycles(2);
  for (int x = 0; x < 2; x++) begin
    link_reference_counts(x, count_before[x]);
    for (int c = 0; c < 5; c++) expect_register(x, address[c], '1, 0, {names[c], " cleared"});
  end
  g_link[0].u_channel.error_every = corrupt;
  g_link[1].u_channel.error_every = corrupt;
  set_sinks(90);
  start_sources(3, flits, 95);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  link_clean_tail();

  for (int x = 0; x < 2; x++) begin
    link_reference_counts(x, count_after[x]);
    for (int c = 0; c < 5; c++) begin
      apb_read(x, address[c], value);
      $display("  side %0d %s %0d, reference %0d", x, names[c], value,
               count_after[x][c] - count_before[x][c]);
      if (longint'(value) != count_after[x][c] - count_before[x][c])
        report_error($sformatf(
                     "side %0d %s reads %0d, the reference counts %0d",
                     x,
                     names[c],
                     value,
                     count_after[x][c] - count_before[x][c]
                     ));
    end
    check_parity_counters(x, 0, 0);
    if (count_after[x][0] == count_before[x][0] || count_after[x][3] == count_before[x][3])
      finish_test(1'b0, $sformatf("side %0d: no replay or no CRC error in the run", x));
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// ============================================================================
// Concurrent requests: a UE and a CE event on one edge
// ============================================================================
// A's stack 0 hands over a header with bits [7:6] = 00b (UE TX_HDR) on the
// edge that makes an unexpected LM Rsp on A's sideband input (CE SB_UNEXP)
// set its status bit together with TX_HDR. The latencies from the FDI
// transfer and from the message to the status are measured first from irq.
logic [STACKS*S*512-1:0] link_hdr_data;

task automatic link_try_tx_hdr(logic [15:0] header, output bit hit);
  int offset;
  int sent_before;
  offset = hdr_offset(int'(fdi_pl_format[0]));
  hit    = fdi_lp_valid[0][0] && fdi_pl_ready[0][0] &&
      g_side[0].g_stack[0].u_src.transfer == offset / RDI_BYTES;
  if (!hit) return;
  link_hdr_data                           = fdi_lp_data[0];
  link_hdr_data[(offset%RDI_BYTES)*8+:16] = header;
  sent_before                             = source[0][0].sent;
  force fdi_lp_data[0] = link_hdr_data;
  @(negedge clk);
  release fdi_lp_data[0];
  if (source[0][0].sent != sent_before + 1)
    finish_test(1'b0, "the forced transfer was not the last of a flit, or was not taken");
  dut_board[0][0].mark_lossy();
  model_board[0][0].mark_lossy();
endtask

// Forces the next header transfer of A's stack 0 and returns its edge
task automatic link_force_tx_hdr(logic [15:0] header, output longint edge_cycle);
  bit hit;
  int waited;
  @(negedge clk);
  waited = 0;
  do begin
    edge_cycle = cycle;
    link_try_tx_hdr(header, hit);
    if (!hit) @(negedge clk);
    waited++;
  end while (!hit && waited < 20000);
  if (!hit) finish_test(1'b0, "no header transfer of A's stack 0");
endtask

task automatic test_lk_race_ue_ce();
  logic   [15:0] header;
  longint        transfer_edge;
  longint        message_edge;
  longint        set_edge;
  longint        target;
  int            hdr_latency;
  int            message_latency;
  int            shift;
  bit            hit;
  logic   [31:0] rsp_word;
  if (RDI_BYTES != 256) finish_test(1'b0, "lk_race_ue_ce runs at 256 bytes");
  wait_link_up(20000, "bring-up");
  rsp_word = {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)};
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");
  link_hold_line_to(0, 1'b1);

  // TX_HDR latency, from irq with UE unmasked
  header = 16'h1A2B & 16'hFF3F;
  link_force_tx_hdr(header, transfer_edge);
  link_irq_edge(0, 1'b1, 20, set_edge);
  if (set_edge < 0) finish_test(1'b0, "irq did not rise after a header error");
  hdr_latency = int'(set_edge - transfer_edge);
  apb_write(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_TX_HDR);

  // SB_UNEXP latency, from irq with SB_UNEXP unmasked
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET & ~(32'd1 << BKD_CE_SB_UNEXP));
  wait_cycles(2);
  message_edge = cycle + 6;
  link_inject_at(0, message_edge, rsp_word, "message");
  link_irq_edge(0, 1'b1, 20, set_edge);
  if (set_edge < 0) finish_test(1'b0, "irq did not rise after an unexpected message");
  message_latency = int'(set_edge - message_edge);
  apb_write(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP);
  apb_write(0, BKD_REG_CE_MASK, BKD_CE_MASK_RESET);
  wait_cycles(2);
  expect_register(0, BKD_REG_UE_LOG, '1, 0, "UE_LOG before the race");
  expect_register(0, BKD_REG_CE_LOG, '1, 0, "CE_LOG before the race");
  $display("  status set %0d lclk after the FDI transfer, %0d after the message", hdr_latency,
           message_latency);

  // Both on one edge. Only UE is unmasked, so irq times the TX_HDR bit.
  shift = hdr_latency - message_latency;
  hit   = 1'b0;
  for (int attempt = 0; attempt < 40 && !hit; attempt++) begin
    @(negedge clk);
    target = cycle + 4 + ((shift < 0) ? -shift : 0);
    fork
      link_inject_at(0, target + shift, rsp_word, "racing message");
      begin
        link_to_edge(target, "racing header");
        link_try_tx_hdr(header ^ 16'h0101, hit);
      end
    join
    if (!hit) begin
      wait_cycles(8);
      apb_write(0, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP);
      wait_cycles(2);
    end
  end
  if (!hit) finish_test(1'b0, "window missed: no header transfer on a planned edge");
  link_irq_edge(0, 1'b1, 20, set_edge);
  $display("  header transfer on edge %0d, message on edge %0d, UE status from edge %0d", target,
           target + shift, set_edge);
  if (set_edge != target + hdr_latency)
    finish_test(1'b0, $sformatf(
                "window missed: TX_HDR set on edge %0d, planned %0d", set_edge, target + hdr_latency
                ));
  wait_cycles(4);
  expect_register(0, BKD_REG_UE_STATUS, '1, 32'd1 << BKD_UE_TX_HDR, "UE_STATUS after the race");
  expect_register(0, BKD_REG_UE_LOG, '1, link_log(BKD_UE_TX_HDR, header ^ 16'h0101),
                  "UE_LOG after the race");
  expect_register(0, BKD_REG_CE_STATUS, '1, 32'd1 << BKD_CE_SB_UNEXP, "CE_STATUS after the race");
  expect_register(0, BKD_REG_CE_LOG, '1, link_log(BKD_CE_SB_UNEXP, 16'h0000),
                  "CE_LOG after the race");
  link_expect_sources(0, "after the race");
  link_hold_line_to(0, 1'b0);
  wait_drain(200000);
  if (u_phy.link_errors != 0) report_error("TX_HDR took the link to LinkError");
endtask

// ============================================================================
// Concurrent requests: CTRL written as the exchange samples it
// ============================================================================
// The exchange samples CTRL on the edge that loads A's AdvCap onto the
// sideband output. Both sides advertise Formats 3 and 4. A is reset twice
// with the RDI Active. The second bring-up gives the lclk from RDI Reset to
// Active and from Active to the AdvCap load, and in the third A's CTRL is
// written with Format 3 alone on the edge +OFFSET from the load. A write on
// the load edge or later must leave the old value in the advertisement and
// in the decision (Format 4), one edge earlier must be used (Format 3).
longint link_advcap_load = -1;
always @(posedge clk) begin
  if (adapter_rst_n[0] && rdi_lp_sb_valid[0] && link_advcap_load < 0 &&
      rdi_lp_sb_data[0][31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_CAP})
    link_advcap_load = cycle - 1;
end

// First edge that samples the RDI in a state, seen from the falling edge
// before it
task automatic link_wait_state_edge(int x, logic [3:0] state, int limit, output longint edge_cycle);
  int waited;
  waited = 0;
  @(negedge clk);
  while (rdi_pl_state_sts[x] != state && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= limit) finish_test(1'b0, $sformatf("side %0d RDI not in state %h", x, state));
  edge_cycle = cycle;
endtask

// A reset with the RDI Active, so the link goes through LinkError to Reset.
// What A sends before the RDI reports Reset is taken off the line to B,
// because lk_reset_exchange covers it and B must not keep it.
task automatic link_reset_a(logic [31:0] ctrl, output longint reset_edge);
  @(negedge clk);
  g_link[0].u_sideband.hold = 1'b1;
  adapter_rst_n[0]          = 1'b0;
  repeat (8) @(negedge clk);
  adapter_rst_n[0] = 1'b1;
  apb_write(0, BKD_REG_CTRL, ctrl);
  link_wait_state_edge(0, BKD_ST_RESET, 4000, reset_edge);
  g_link[0].u_sideband.line.delete();
  g_link[0].u_sideband.hold = 1'b0;
  link_advcap_load          = -1;
endtask

task automatic test_lk_race_ctrl();
  logic   [31:0] both;
  logic   [31:0] narrow;
  logic   [31:0] word;
  longint        reset_edge;
  longint        active_edge;
  longint        write_edge;
  int            train_delay;
  int            load_delay;
  int            offset;
  int            expected;
  offset = 0;
  void'($value$plusargs("OFFSET=%d", offset));
  link_errors_allowed = 2;
  both                = ctrl_value(6'b001100);
  narrow              = ctrl_value(6'b000100);
  fork
    apb_write(0, BKD_REG_CTRL, both);
    apb_write(1, BKD_REG_CTRL, both);
  join
  if (rdi_pl_state_sts[0] != BKD_ST_RESET) finish_test(1'b0, "RDI Active before CTRL was set");
  wait_link_up(40000, "first bring-up");
  for (int x = 0; x < 2; x++) check_status(x, FMT_STD_START);

  // Second bring-up: the delays
  link_reset_a(both, reset_edge);
  link_wait_state_edge(0, BKD_ST_ACTIVE, 40000, active_edge);
  wait_link_up(40000, "second bring-up");
  if (link_advcap_load < 0) finish_test(1'b0, "A sent no AdvCap");
  train_delay = int'(active_edge - reset_edge);
  load_delay  = int'(link_advcap_load - active_edge);
  $display("  RDI Reset on edge %0d, Active on %0d, AdvCap loaded on %0d", reset_edge, active_edge,
           link_advcap_load);
  for (int x = 0; x < 2; x++) check_status(x, FMT_STD_START);

  // Third bring-up: the write on the planned edge
  link_reset_a(both, reset_edge);
  write_edge = reset_edge + train_delay + load_delay + offset;
  link_write_at(0, write_edge, BKD_REG_CTRL, narrow, "racing CTRL write");
  wait_link_up(40000, "third bring-up");
  $display("  RDI Reset on edge %0d, CTRL written on edge %0d, AdvCap loaded on %0d", reset_edge,
           write_edge, link_advcap_load);
  if (link_advcap_load != reset_edge + train_delay + load_delay)
    finish_test(1'b0, $sformatf(
                "window missed: AdvCap loaded on edge %0d, planned %0d",
                link_advcap_load,
                reset_edge + train_delay + load_delay
                ));
  word = 0;
  for (int i = 0; i < link_out_cycle[0].size(); i++)
    if (link_out_cycle[0][i] > link_advcap_load &&
        link_out_word[0][i][31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_CAP})
      word = link_out_word[0][i];
  expected = (offset < 0) ? FMT_STD_END : FMT_STD_START;
  if (word[5:0] != ((offset < 0) ? 6'b000100 : 6'b001100))
    report_error($sformatf(
                 "AdvCap %08h sent with the CTRL write %0d lclk from its load", word, offset));
  for (int x = 0; x < 2; x++) check_status(x, expected);
  expect_register(0, BKD_REG_CTRL, '1, narrow, "CTRL after the write");
  start_sources(3, flits, 100);
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// SW_RETRAIN outside Active
// ============================================================================
// Written while the RDI trains after reset and while it is in a PHY retrain,
// SW_RETRAIN must be dropped. A write in Active then gives one Retrain.
task automatic test_lk_sw_retrain_idle();
  logic [31:0] value;
  int          retrains_before;
  int          waited;
  if (rdi_pl_state_sts[0] != BKD_ST_RESET) finish_test(1'b0, "RDI Active before the write");
  software_retrain(0);
  software_retrain(1);
  if (rdi_pl_state_sts[0] != BKD_ST_RESET)
    finish_test(1'b0, "the RDI left Reset during the writes, raise +TRAIN");
  wait_link_up(40000, "bring-up");
  start_sources(3, flits, 100);
  hold_quiet(2000, "after SW_RETRAIN in Reset");

  // In a PHY retrain
  retrains_before = u_phy.retrains;
  u_phy.request_retrain();
  waited = 0;
  while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  if (rdi_pl_state_sts[0] != BKD_ST_RETRAIN) finish_test(1'b0, "the PHY retrain was not seen");
  software_retrain(0);
  if (rdi_pl_state_sts[0] != BKD_ST_RETRAIN)
    finish_test(1'b0, "window missed: the RDI left Retrain during the write");
  wait_link_up(20000, "Active after the PHY retrain");
  retrain_requested[0] = 1'b0;
  retrain_requested[1] = 1'b0;
  hold_quiet(2000, "after SW_RETRAIN in Retrain");
  if (u_phy.retrains != retrains_before + 1)
    report_error($sformatf("%0d retrains, one expected", u_phy.retrains - retrains_before));

  // In Active it acts
  retrains_before = u_phy.retrains;
  software_retrain(0);
  wait_retrain(retrains_before, "software retrain in Active");
  if (u_phy.retrains != retrains_before + 1)
    report_error($sformatf("%0d retrains for one SW_RETRAIN", u_phy.retrains - retrains_before));
  apb_read(0, BKD_REG_CTRL, value);
  if (value[BKD_CTRL_SW_RETRAIN_BIT]) report_error("SW_RETRAIN reads 1");
  wait_drain(200000);
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Concurrent requests: SW_RETRAIN with a retry Retrain request
// ============================================================================
// REPLAY_LIMIT 0 on A turns the Nak of one lost flit into a Retrain request.
// The lclk from a write of SW_RETRAIN to A's request, and from B's first Nak
// header on the wire to A's request, are measured first. The race then
// places the write so that both requests fall on one edge. The merged
// Retrain must count once toward RETRAIN_LIMIT 2: with every flit to B lost
// from then on, one more escalation asks for Retrain and the next for
// LinkError with UE RETRAIN_LIM.
longint link_nak_edge = -1;
int     link_nak_seen = 0;
int     link_retrain_rises = 0;
logic   link_retrain_last = 1'b0;
always @(posedge clk) begin
  if (tx_check[1] != null && tx_check[1].nak_headers != link_nak_seen) begin
    if (link_nak_edge < 0) link_nak_edge = cycle;
    link_nak_seen = tx_check[1].nak_headers;
  end
  if (adapter_rst_n[0] && rdi_lp_state_req[0] == BKD_REQ_RETRAIN && !link_retrain_last)
    link_retrain_rises++;
  link_retrain_last = adapter_rst_n[0] && rdi_lp_state_req[0] == BKD_REQ_RETRAIN;
end

task automatic link_arm_nak();
  @(negedge clk);
  link_nak_edge            = -1;
  first_retrain_request[0] = -1;
  retrain_requested[0]     = 1'b0;
endtask

task automatic test_lk_sw_retrain_race();
  logic   [31:0] value;
  logic   [15:0] header;
  longint        write_edge;
  int            sw_latency;
  int            nak_latency;
  int            retrains_before;
  int            rises_before;
  int            waited;
  wait_link_up(20000, "bring-up");
  value = BKD_RETRY_CTRL_RESET_BASE | (32'(flit_half()) << BKD_RETRY_CTRL_FLIT_TIME_LSB);
  value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] = 4'd0;
  value[BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB+:BKD_RETRY_CTRL_RETRAIN_LIMIT_W] = 4'd2;
  apb_write(0, BKD_REG_RETRY_CTRL, value);
  value[BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB+:BKD_RETRY_CTRL_RETRAIN_LIMIT_W] = 4'd15;
  value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W]   = 4'd15;
  apb_write(1, BKD_REG_RETRY_CTRL, value);
  set_sinks(100);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  // Software request alone
  apb_read(0, BKD_REG_CTRL, value);
  value[BKD_CTRL_SW_RETRAIN_BIT] = 1'b1;
  link_arm_nak();
  retrains_before = u_phy.retrains;
  write_edge      = cycle + 4;
  link_write_at(0, write_edge, BKD_REG_CTRL, value, "SW_RETRAIN");
  wait_retrain(retrains_before, "software retrain");
  sw_latency = int'(first_retrain_request[0] - write_edge);

  // Retry request alone
  link_arm_nak();
  retrains_before = u_phy.retrains;
  link_corrupt_ahead(20, header);
  wait_retrain(retrains_before, "retry Retrain");
  if (link_nak_edge < 0) finish_test(1'b0, "B sent no Nak");
  nak_latency = int'(first_retrain_request[0] - link_nak_edge);
  $display("  A asks for Retrain %0d lclk after SW_RETRAIN and %0d after B's Nak", sw_latency,
           nak_latency);
  if (nak_latency - sw_latency < 2) finish_test(1'b0, "the Nak leaves no room to place the write");
  wait_until_sent(0, 0, source[0][0].sent + flits / 8, 50000, "traffic after the retrain");

  // Both on one edge
  link_arm_nak();
  retrains_before = u_phy.retrains;
  g_link[0].u_channel.corrupt_beat(g_link[0].u_channel.beats_sent + 20, 100 * 8 + 3);
  waited = 0;
  while (link_nak_edge < 0 && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (link_nak_edge < 0) finish_test(1'b0, "B sent no Nak in the race");
  write_edge   = link_nak_edge + nak_latency - sw_latency;
  rises_before = link_retrain_rises;
  link_write_at(0, write_edge, BKD_REG_CTRL, value, "racing SW_RETRAIN");
  g_link[0].u_channel.error_every = 1;
  waited                          = 0;
  while (u_phy.retrains == retrains_before && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  $display("  Nak on edge %0d, SW_RETRAIN written on edge %0d, Retrain asked on edge %0d",
           link_nak_edge, write_edge, first_retrain_request[0]);
  if (first_retrain_request[0] != write_edge + sw_latency)
    finish_test(1'b0, $sformatf(
                "window missed: Retrain asked on edge %0d, planned %0d",
                first_retrain_request[0],
                write_edge + sw_latency
                ));

  // No progress from here: one more Retrain, then LinkError
  link_errors_allowed = 1;
  waited              = 0;
  while (u_phy.link_errors == 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  g_link[0].u_channel.error_every = 0;
  if (u_phy.link_errors == 0) finish_test(1'b0, "no LinkError with every flit to B lost");
  $display("  %0d Retrain requests by A and %0d PHY retrains from the race to LinkError",
           link_retrain_rises - rises_before, u_phy.retrains - retrains_before);
  if (link_retrain_rises - rises_before != 2 || u_phy.retrains - retrains_before != 2)
    report_error($sformatf(
                 "%0d Retrain requests and %0d retrains from the race on, 2 expected",
                 link_retrain_rises - rises_before,
                 u_phy.retrains - retrains_before
                 ));
  expect_register(0, BKD_REG_UE_STATUS, '1, 32'd1 << BKD_UE_RETRAIN_LIM, "UE_STATUS");
  wait_link_up(40000, "restart after LinkError");
  wait_drain(400000);
endtask

// ============================================================================
// Registers after an adapter reset in mid-traffic
// ============================================================================
// Every register of A is given a value other than its reset value, by
// writes and by events, and checked for it. A is then reset in traffic and
// every register is read from the first access phase after the reset, with
// the sideband line to A held. STATUS may show the RDI state only. B keeps
// its counts. Read-only writes, reserved bits and strobes on UE_STATUS and
// UE_MASK are checked with the logs holding events.
task automatic test_lk_reg_reset_mid();
  link_reg_t        map        [$];
  logic      [31:0] value;
  logic      [31:0] previous;
  logic      [31:0] b_crc;
  logic      [15:0] header;
  longint           edge_cycle;
  bit               error;
  link_reg_map(map);
  link_errors_allowed = 1;
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 8, 50000, "traffic");

  // Events and counts on A
  g_link[0].u_channel.error_every = 10;
  g_link[1].u_channel.error_every = 10;
  wait_until_sent(1, 0, source[1][0].sent + 60, 50000, "traffic with errors");
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  link_hold_line_to(0, 1'b1);
  link_inject_at(0, cycle + 4, {BKD_SB_LM_RSP_S0, 8'(BKD_ST_ACTIVE), 16'(lm_entries[0] % 256)},
                 "message");
  link_force_tx_hdr(16'h0713, edge_cycle);
  wait_cycles(20);
  apb_write(0, BKD_REG_UE_MASK, 32'h0000_005A);
  apb_write(0, BKD_REG_CE_MASK, 32'h0000_0012);
  apb_write(0, BKD_REG_RETRY_CTRL, 32'h0003_0906);
  apb_write(0, BKD_REG_CTRL, ctrl_value(6'b000100, 3) | (32'd1 << BKD_CTRL_PAR_EN_BIT));
  foreach (map[i]) begin
    if (map[i].offset == BKD_REG_CNT_PAR_MOD0 || map[i].offset == BKD_REG_CNT_PAR_MOD1 ||
        map[i].offset == BKD_REG_CNT_PAR_MOD2 || map[i].offset == BKD_REG_CNT_PAR_MOD3 ||
        map[i].offset == BKD_REG_CNT_PARITY || map[i].offset == BKD_REG_STATUS)
      continue;
    apb_read(0, map[i].offset, value);
    $display("  side 0 %s %08h before the reset", map[i].name, value);
    if (map[i].offset != BKD_REG_CAP0 && map[i].offset != BKD_REG_CAP1 && value == map[i].reset)
      report_error($sformatf("side 0 %s still at its reset value %08h", map[i].name, value));
  end

  // Read-only writes with the logs holding events
  foreach (map[i]) begin
    if (map[i].access != BKD_ACC_RO) continue;
    apb_read(0, map[i].offset, previous);
    link_expect_access(0, 1'b1, map[i].offset, ~previous, 4'hF, 1'b1, 0, {"write of ", map[i].name
                       });
    if (map[i].offset != BKD_REG_STATUS)
      expect_register(0, map[i].offset, '1, previous, {map[i].name, " after a refused write"});
  end

  // W1C and mask strobes and reserved bits on the UE registers
  link_expect_access(0, 1'b1, BKD_REG_UE_STATUS, 32'hFFFF_FFFF, 4'hE, 1'b0, 0, "W1C, PSTRB E");
  link_expect_access(0, 1'b1, BKD_REG_UE_STATUS, 32'hFFFF_FF00, 4'hF, 1'b0, 0, "W1C of 0s");
  expect_register(0, BKD_REG_UE_STATUS, '1, 32'd1 << BKD_UE_TX_HDR, "UE_STATUS after no clear");
  link_expect_access(0, 1'b1, BKD_REG_UE_MASK, 32'hFFFF_FFFF, 4'hE, 1'b0, 0, "UE_MASK, PSTRB E");
  expect_register(0, BKD_REG_UE_MASK, '1, 32'h0000_005A, "UE_MASK after PSTRB E");
  link_expect_access(0, 1'b1, BKD_REG_UE_MASK, 32'hFFFF_FF81, 4'hF, 1'b0, 0, "UE_MASK write");
  expect_register(0, BKD_REG_UE_MASK, '1, 32'h0000_0081, "UE_MASK reserved bits");
  link_expect_access(0, 1'b1, BKD_REG_CE_MASK, 32'hFFFF_FFC0, 4'hF, 1'b0, 0, "CE_MASK write");
  expect_register(0, BKD_REG_CE_MASK, '1, 32'h0000_0000, "CE_MASK reserved bits");
  link_expect_sources(0, "before the reset");
  apb_read(1, BKD_REG_CNT_CRC, b_crc);

  // Reset of A, and every register from the first access phase after it
  @(negedge clk);
  adapter_rst_n[0] = 1'b0;
  mark_all_lossy();
  repeat (8) @(negedge clk);
  adapter_rst_n[0] = 1'b1;
  link_apb(0, 1'b0, BKD_REG_STATUS, 32'd0, 4'h0, value, error);
  if (error || value[31:4] != 0)
    report_error($sformatf(
                 "side 0 STATUS reads %08h%s after reset", value, error ? " with PSLVERR" : ""));
  foreach (map[i]) begin
    if (map[i].offset == BKD_REG_STATUS) continue;
    link_apb(0, 1'b0, map[i].offset, 32'd0, 4'h0, value, error);
    if (error || value != map[i].reset)
      report_error($sformatf(
                   "side 0 %s reads %08h%s after reset in traffic, expected %08h",
                   map[i].name,
                   value,
                   error ? " with PSLVERR" : "",
                   map[i].reset
                   ));
  end
  link_expect_irq(0, 1'b0, "after reset");
  apb_read(1, BKD_REG_CNT_CRC, value);
  if (value < b_crc) report_error($sformatf("B's CNT_CRC fell from %0d to %0d", b_crc, value));
  link_hold_line_to(0, 1'b0);
  configure(FORMAT3_ONLY);
  wait_link_up(40000, "restart after the reset");
  wait_drain(400000);
endtask

// ============================================================================
// Adapter reset in traffic: no exchange before the RDI Reset
// ============================================================================
// After a reset of A with the RDI Active, bring-up starts again from RDI
// Reset, so A must not send AdvCap before its RDI has reported Reset, and B,
// whose exchange is done, must see no unexpected message.
task automatic test_lk_reset_exchange();
  logic   [31:0] value;
  longint        release_edge;
  longint        reset_edge;
  longint        early;
  link_errors_allowed = 1;
  wait_link_up(20000, "bring-up");
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_until_sent(0, 0, flits / 4, 50000, "traffic");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
  @(negedge clk);
  adapter_rst_n[0] = 1'b0;
  mark_all_lossy();
  repeat (8) @(negedge clk);
  adapter_rst_n[0] = 1'b1;
  release_edge     = cycle;
  link_wait_state_edge(0, BKD_ST_RESET, 4000, reset_edge);
  early = link_sent_at(0, {BKD_SB_ADVCAP, BKD_SB_SUB_CAP}, release_edge);
  $display("  reset released before edge %0d, RDI Reset from edge %0d, first AdvCap on edge %0d",
           release_edge, reset_edge, early);
  wait_link_up(40000, "restart after the reset");
  wait_drain(400000);
  apb_read(1, BKD_REG_CE_STATUS, value);
  $display("  side 1 CE_STATUS %08h", value);
  if ((early >= 0 && early < reset_edge) || value[BKD_CE_SB_UNEXP])
    report_error($sformatf(
                 "A sent AdvCap on edge %0d, its RDI in Reset from %0d, B's SB_UNEXP %0d",
                 early,
                 reset_edge,
                 value[BKD_CE_SB_UNEXP]
                 ));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// UE REALIGN: Format 2 with retry off
// ============================================================================
// A's stream pauses after a burst, so it ends in a PDS. The first flit of the
// next burst is then corrupted by one bit, or with +FILL one byte of the PDS
// fill is made non-zero. B must set UE REALIGN, log the flit header as B took
// it (the PDS header for a bad fill) and go to LinkError.
logic [15:0] link_rx_header = '0;
bit          link_rx_armed = 1'b0;
always @(posedge clk) begin
  if (link_rx_armed && rdi_pl_valid[1] && rx_bad[1] != '0) begin
    link_rx_header = rdi_pl_data[1][15:0];
    link_rx_armed  = 1'b0;
  end
end

task automatic test_lk_err_realign();
  logic [15:0] header;
  bit          fill;
  fill = $test$plusargs("FILL");
  if (RDI_BYTES != 256 || MODULES != 1) finish_test(1'b0, "lk_err_realign runs at 256 bytes");
  link_errors_allowed = 1;
  f2_start(1'b0);
  link_arm_mask(1, 1'b1, BKD_UE_REALIGN);
  burst_a(16, 16'h0000, 20000, "first burst");
  wait_cycles(200);
  if (fill) begin
    g_link[0].u_channel.fill_flips = 1;
    header                         = pds_make(8'd0);
  end else begin
    g_link[0].u_channel.force_bits  = 1;
    g_link[0].u_channel.force_flits = 1;
    link_rx_armed                   = 1'b1;
  end
  source[0][0].limit = source[0][0].sent + 8;
  wait_first_linkerror(20000, "realignment error with retry off");
  if (fill) begin
    if (g_link[0].u_channel.fills_corrupted != 1) finish_test(1'b0, "no PDS fill was corrupted");
    if (monitor[0].rx_fill_errors != 1)
      finish_test(1'b0, "the reference receiver found no bad fill");
  end else begin
    if (g_link[0].u_channel.flits_corrupted != 1) finish_test(1'b0, "no flit was corrupted");
    if (link_rx_armed) finish_test(1'b0, "B took no corrupted beat");
    header = link_rx_header;
  end
  $display("  header expected in the log %04h", header);
  wait_cycles(4);
  link_check_error(1, 1'b1, BKD_UE_REALIGN, '1, 1'b1, header, "UE REALIGN");
  expect_register(1, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
  expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  wait_format(FMT_68B, STACKS, 40000, "restart after LinkError");
  wait_drain(100000);
endtask

// ============================================================================
// Concurrent requests: FIFO write and FDI read of one stack
// ============================================================================
// Retry off, so a lost flit ends in UE OVERFLOW. A sends stack 0 alone at
// the full rate. B's sink holds ready low for the 5 flit times that the
// stall bound allows and then reads on; the arrivals keep pace, so the FIFO
// stays at its fullest with a write and a read on the same edges. Nothing
// may be lost and no overflow may be reported.
int link_fifo_reads = 0;
int link_fifo_beats = 0;
bit link_fifo_watch = 1'b0;
always @(posedge clk) begin
  if (link_fifo_watch && fdi_pl_valid[1][0] && fdi_lp_ready[1][0]) link_fifo_reads++;
  if (link_fifo_watch && rdi_pl_valid[1]) link_fifo_beats++;
end

task automatic test_lk_race_fifo();
  int window;
  link_errors_allowed = 0;
  format_configure(FORMAT3_ONLY, 1'b0, 1'b1);
  for (int x = 0; x < 2; x++) monitor[x].retry = 1'b0;
  wait_link_up(20000, "bring-up");
  source[0][0].limit         = flits;
  source[0][0].valid_percent = 100;
  source[0][0].enable        = 1'b1;
  wait_until_sent(0, 0, 40, 20000, "traffic");
  ready_low_max[1][0] = 0;
  @(negedge clk);
  sink[1][0].hold = 1'b1;
  wait_cycles(flit_cycles_within(5));
  @(negedge clk);
  sink[1][0].hold = 1'b0;
  wait_cycles(4);
  window          = flit_cycles(40);
  link_fifo_watch = 1'b1;
  wait_cycles(window);
  link_fifo_watch = 1'b0;
  $display("  over %0d lclk after the stall: %0d FDI reads and %0d RDI beats at B", window,
           link_fifo_reads, link_fifo_beats);
  if (link_fifo_beats < window - 2 || link_fifo_reads * flit_cycles(1) < window - 2)
    finish_test(1'b0, "window missed: the FIFO was not written and read on the same edges");
  wait_drain(100000);
  if (ready_low_max[1][0] != flit_cycles_within(5))
    finish_test(1'b0, $sformatf("sink stalled %0d lclk", ready_low_max[1][0]));
  expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  expect_register(1, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");
endtask

// ============================================================================
// Counters at their limit
// ============================================================================
// A 32-bit counter cannot reach FFFF_FFFFh through traffic, so its register
// is forced near the limit for one cycle on both sides and released, and it
// counts on from there. The hook exists only where both sides are the RTL.
int          link_preload_index = -1;
logic [31:0] link_preload_value;
event        link_preload_go;
event        link_preload_done;

// The hook reaches into the RTL, which the synthesized netlist lacks
`ifndef BKD_GL
if (PARTNER == 0) begin : g_link_preload
  always @(link_preload_go) begin
    @(negedge clk);
    case (link_preload_index)
      BKD_CNT_NAK_TX: begin
        force g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_TX].u_cnt.cnt_q = link_preload_value;
        force g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_TX].u_cnt.cnt_q = link_preload_value;
        @(negedge clk);
        release g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_TX].u_cnt.cnt_q;
        release g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_TX].u_cnt.cnt_q;
      end
      BKD_CNT_NAK_RX: begin
        force g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_RX].u_cnt.cnt_q = link_preload_value;
        force g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_RX].u_cnt.cnt_q = link_preload_value;
        @(negedge clk);
        release g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_RX].u_cnt.cnt_q;
        release g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_NAK_RX].u_cnt.cnt_q;
      end
      BKD_CNT_PARITY: begin
        force g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_PARITY].u_cnt.cnt_q = link_preload_value;
        force g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_PARITY].u_cnt.cnt_q = link_preload_value;
        @(negedge clk);
        release g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_PARITY].u_cnt.cnt_q;
        release g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_PARITY].u_cnt.cnt_q;
      end
      default: ;
    endcase
    ->link_preload_done;
  end
end
`endif

task automatic link_preload(int index, logic [11:0] address, logic [31:0] value);
  if (PARTNER != 0) finish_test(1'b0, "counter preload needs the RTL adapter on both sides");
`ifdef BKD_GL
  finish_test(1'b0, "counter preload needs the RTL adapter, not the netlist");
`endif
  link_preload_index = index;
  link_preload_value = value;
  fork
    @(link_preload_done);
    ->link_preload_go;
  join
  for (int x = 0; x < 2; x++) expect_register(x, address, '1, value, "counter after the preload");
endtask

// CNT_PARITY starts 3 below the limit, and one beat of B's input then holds
// a mismatch on all four modules, so it must add 4 and stop at the limit.
// CNT_NAK_TX and CNT_NAK_RX start 4 below it under random corruption.
task automatic test_lk_cnt_saturate();
  longint        base;
  longint        beat;
  longint        nak_tx_before[2];
  longint        nak_rx_before[2];
  logic   [31:0] value;
  if (MODULES != 4 || S != 4 || parity_n != 4)
    finish_test(1'b0, "lk_cnt_saturate runs with four modules at 256 bytes and +PARITY_N=4");
  wait_link_up(20000, "bring-up");
  enable_parity(4);
  start_sources(3, flits, 100);
  link_wait_beats(0, 4, 20000, "traffic");

  // Four modules in one beat, 3 below the limit
  link_preload(BKD_CNT_PARITY, BKD_REG_CNT_PARITY, BKD_CNT_MAX - 32'd3);
  base = link_beat_base(0);
  beat = link_parity_beat(4, 0, 0);
  if (link_active_beats(0) + 8 > beat) finish_test(1'b0, "the parity group passed too early");
  for (int p = 0; p < 4; p++) begin
    if (link_parity_beat(4, 0, p) != beat) finish_test(1'b0, "the group spans two beats");
    link_flip(0, base + beat, link_parity_lane(4, 0, p) * 512 + 8 * (16 * p));
  end
  link_wait_beats(0, beat + 4, 200000, "flipped parity group");
  wait_cycles(40);
  expect_register(1, BKD_REG_CNT_PARITY, '1, BKD_CNT_MAX, "CNT_PARITY after four at once");
  expect_register(0, BKD_REG_CNT_PARITY, '1, BKD_CNT_MAX - 32'd3, "CNT_PARITY of A");
  for (int m = 0; m < 4; m++)
    expect_register(1, BKD_REG_CNT_MOD_BASE + 12'(4 * m), '1, 1, $sformatf("CNT_PAR_MOD%0d", m));

  // Nak counters under corruption
  link_preload(BKD_CNT_NAK_TX, BKD_REG_CNT_NAK_TX, BKD_CNT_MAX - 32'd4);
  link_preload(BKD_CNT_NAK_RX, BKD_REG_CNT_NAK_RX, BKD_CNT_MAX - 32'd4);
  for (int x = 0; x < 2; x++) begin
    nak_tx_before[x] = tx_check[x].nak_headers;
    nak_rx_before[x] = monitor[x].nak_rx_cycles.size();
  end
  g_link[0].u_channel.error_every = 20;
  g_link[1].u_channel.error_every = 20;
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  link_clean_tail();
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d sent %0d Nak headers and received %0d since the preload", x,
             tx_check[x].nak_headers - nak_tx_before[x],
             monitor[x].nak_rx_cycles.size() - nak_rx_before[x]);
    if (tx_check[x].nak_headers - nak_tx_before[x] < 8 ||
        monitor[x].nak_rx_cycles.size() - nak_rx_before[x] < 8)
      finish_test(1'b0, "window missed: too few Naks to pass the limit");
    expect_register(x, BKD_REG_CNT_NAK_TX, '1, BKD_CNT_MAX, "CNT_NAK_TX at the limit");
    expect_register(x, BKD_REG_CNT_NAK_RX, '1, BKD_CNT_MAX, "CNT_NAK_RX at the limit");
    apb_write(x, BKD_REG_CNT_NAK_TX, 32'd0);
    expect_register(x, BKD_REG_CNT_NAK_TX, '1, 0, "CNT_NAK_TX after a clear");
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_link(input string name, output bit found);
  found          = 1'b1;
  link_apb_watch = 1'b1;
  case (name)
    "lk_parity_modules":  test_lk_parity_modules();
    "lk_parity_cut":      test_lk_parity_cut();
    "lk_parity_nak":      test_lk_parity_nak();
    "lk_pex_edge":        test_lk_pex_edge();
    "lk_lsm_edge":        test_lk_lsm_edge();
    "lk_pm":              test_lk_pm();
    "lk_state_priority":  test_lk_state_priority();
    "lk_escalation":      test_lk_escalation();
    "lk_err_crc":         test_lk_err_crc();
    "lk_err_overflow":    test_lk_err_overflow();
    "lk_err_no_format":   test_lk_err_no_format();
    "lk_err_tx_hdr":      test_lk_err_tx_hdr();
    "lk_pm_crossing":     test_lk_pm_crossing();
    "lk_reg_reset":       test_lk_reg_reset();
    "lk_reg_access":      test_lk_reg_access();
    "lk_reg_races":       test_lk_reg_races();
    "lk_reg_race_events": test_lk_reg_race_events();
    "lk_parity_timer":    test_lk_parity_timer();
    "lk_reset_first":     test_lk_reset_first();
    "lk_counters":        test_lk_counters();
    "lk_race_ue_ce":      test_lk_race_ue_ce();
    "lk_race_ctrl":       test_lk_race_ctrl();
    "lk_sw_retrain_idle": test_lk_sw_retrain_idle();
    "lk_sw_retrain_race": test_lk_sw_retrain_race();
    "lk_reg_reset_mid":   test_lk_reg_reset_mid();
    "lk_reset_exchange":  test_lk_reset_exchange();
    "lk_err_realign":     test_lk_err_realign();
    "lk_race_fifo":       test_lk_race_fifo();
    "lk_cnt_saturate":    test_lk_cnt_saturate();
    default:              found = 1'b0;
  endcase
endtask
