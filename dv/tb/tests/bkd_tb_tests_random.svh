// ============================================================================
// bkd_tb_tests_random.svh : Random top-level runs on fixed seeds
// ============================================================================

// Every knob is drawn from the run's seed, so a line of dv/tests.list always
// repeats the same run. rdi_pl_trdy gaps are switched off around each Active
// entry, because the handshake NOP spacing under trdy gaps has its own test
// (dr10_handshake_spacing).
typedef enum int {
  EV_PHY_RETRAIN,
  EV_SW_RETRAIN,
  EV_L1,
  EV_LINKRESET,
  EV_STALL,
  EV_L2,
  EV_DISABLED
} random_event_e;

int random_trdy = 100;
int random_events = 0;
int random_parity = 0;

// Random streams
int unsigned random_setup_stream = bkd_seed("random_setup");
int unsigned random_exit_stream = bkd_seed("random_exit_through_reset");
int unsigned random_event_stream = bkd_seed("random_event");
int unsigned random_holdback_stream = bkd_seed("test_random.holdback");
int unsigned random_settings_stream = bkd_seed("test_random.settings");
int unsigned random_events_stream = bkd_seed("test_random.events");
int unsigned random_gap_stream = bkd_seed("test_random.gap");

// Drawn before the control registers are written
function automatic void random_setup();
  expect_format = bkd_range(random_setup_stream, FMT_LAT_FULL, FMT_STD_END);
  if (STACKS == 2) begin
    half_mask[0] = (bkd_range(random_setup_stream, 99, 0) < 25) ?
        bkd_range(random_setup_stream, 3, 1) : 0;
    half_mask[1] = (bkd_range(random_setup_stream, 99, 0) < 25) ?
        bkd_range(random_setup_stream, 3, 1) : 0;
  end
endfunction

task automatic random_trdy_on();
  g_link[0].u_channel.trdy_percent = random_trdy;
  g_link[1].u_channel.trdy_percent = random_trdy;
endtask

task automatic random_trdy_off();
  g_link[0].u_channel.trdy_percent = 100;
  g_link[1].u_channel.trdy_percent = 100;
endtask

// One side holds its advertisement back for a while at bring-up
task automatic random_holdback(int side, int lclk);
  logic [31:0] value;
  $display("[%0d] hold-back on side %0d for %0d lclk", cycle, side, lclk);
  apb_read(side, BKD_REG_CTRL, value);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
  apb_write(side, BKD_REG_CTRL, value);
  wait_cycles(lclk);
  value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
  apb_write(side, BKD_REG_CTRL, value);
endtask

// L2 or Disabled on every stack of both sides, left through RDI Reset
task automatic random_exit_through_reset(logic [3:0] request, logic [3:0] state);
  int waited;
  random_trdy_off();
  @(negedge clk);
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = request;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == state && rdi_pl_state_sts[1] == state) && waited < 50000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 50000) finish_test(1'b0, $sformatf("RDI state %h not entered", state));
  wait_cycles(bkd_range(random_exit_stream, 300, 20));
  @(negedge clk);
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  wait_link_up(40000, "exit through Reset");
endtask

task automatic random_event(random_event_e kind);
  int retrains_before;
  int closures_before;
  int stack;
  int waited;
  int lclk;
  $display("[%0d] event %s", cycle, kind.name());
  case (kind)
    EV_PHY_RETRAIN: begin
      random_trdy_off();
      retrains_before = u_phy.retrains;
      u_phy.request_retrain();
      wait_retrain(retrains_before, "PHY retrain");
    end
    EV_SW_RETRAIN: begin
      random_trdy_off();
      retrains_before = u_phy.retrains;
      software_retrain(bkd_range(random_event_stream, 1, 0));
      wait_retrain(retrains_before, "software retrain");
    end
    EV_L1: begin
      random_trdy_off();
      for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
      waited = 0;
      while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) &&
             waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 50000) finish_test(1'b0, "L1 not entered");
      wait_cycles(bkd_range(random_event_stream, 300, 20));
      for (int x = 0; x < 2; x++)
      for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
      wait_link_up(40000, "L1 exit");
    end
    EV_LINKRESET: begin
      stack           = bkd_range(random_event_stream, STACKS - 1, 0);
      closures_before = session_closures[stack];
      set_request(0, stack, BKD_REQ_LINKRESET);
      if (bkd_range(random_event_stream, 1, 0)) state_request[1][stack] = BKD_REQ_LINKRESET;
      waited = 0;
      while (session_closures[stack] == closures_before && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) finish_test(1'b0, $sformatf("stack %0d LinkReset not reached", stack));
      wait_cycles(bkd_range(random_event_stream, 300, 20));
      set_request(0, stack, BKD_REQ_ACTIVE);
      state_request[1][stack] = BKD_REQ_ACTIVE;
      wait_link_up(40000, "stack restart");
    end
    EV_L2:       random_exit_through_reset(BKD_REQ_L2, BKD_ST_L2);
    EV_DISABLED: random_exit_through_reset(BKD_REQ_DISABLED, BKD_ST_DISABLED);
    EV_STALL: begin
      stack = bkd_range(random_event_stream, STACKS - 1, 0);
      lclk  = flit_cycles(bkd_range(random_event_stream, 60, 1));
      @(negedge clk);
      sink[1][stack].hold = 1'b1;
      wait_cycles(lclk);
      @(negedge clk);
      sink[1][stack].hold = 1'b0;
    end
    default:     ;
  endcase
  wait_cycles(100);
  random_trdy_on();
endtask

task automatic test_random();
  random_event_e kinds         [$];
  random_event_e kind;
  int            valid_percent;
  int            ready_percent;
  int            latency;
  int            flits_max;
  if (PARTNER == 1 && bkd_range(random_holdback_stream, 99, 0) < 30)
    random_holdback(bkd_range(random_holdback_stream, 1, 0), bkd_range(
                    random_holdback_stream, 2000, 50));
  wait_link_up(40000, "bring-up");
  session_watch = 1'b1;

  // Draws
  flits         = bkd_range(random_settings_stream, 4000, 800);
  if ($value$plusargs("FLITS_MAX=%d", flits_max) && flits > flits_max) flits = flits_max;
  valid_percent = bkd_range(random_settings_stream, 100, 30);
  ready_percent = bkd_range(random_settings_stream, 100, 50);
  random_trdy = (bkd_range(random_settings_stream, 99, 0) < 50) ?
      bkd_range(random_settings_stream, 100, 60) : 100;
  error_every = (bkd_range(random_settings_stream, 99, 0) < 60) ?
      bkd_range(random_settings_stream, 400, 20) : 0;
  latency = bkd_range(random_settings_stream, 200, 4);
  random_parity = (bkd_range(random_settings_stream, 99, 0) < 30) ?
      (1 << bkd_range(random_settings_stream, $clog2(MODULES), 0)) : 0;
  random_events = bkd_range(random_events_stream, 4, 0);
  for (int i = 0; i < random_events; i++) begin
    do
    kind = random_event_e'(bkd_range(random_events_stream, EV_STALL, EV_PHY_RETRAIN));
    while ((kind == EV_LINKRESET && STACKS == 1) || (kind == EV_L1 && random_parity > 0));
    kinds.push_back(kind);
  end
  if (PARTNER == 1 && random_parity == 0 && bkd_range(random_events_stream, 99, 0) < 40)
    kinds.push_back(random_event_e'(bkd_range(random_events_stream, EV_DISABLED, EV_L2)));
  $display(
      "  random: format %0d half %0d %0d flits %0d valid %0d%% ready %0d%% trdy %0d%% error 1 in %0d latency %0d parity %0d events %p",
      expect_format, half_mask[0], half_mask[1], flits, valid_percent, ready_percent, random_trdy,
      error_every, latency, random_parity, kinds);

  g_link[0].u_channel.latency = latency;
  g_link[1].u_channel.latency = latency;
  if (random_parity > 0) enable_parity(random_parity);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(ready_percent);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      source[x][s].gap_cycles = (bkd_range(random_gap_stream, 99, 0) < 20) ?
          bkd_range(random_gap_stream, 20, 1) : 0;
    end
  end
  random_trdy_on();
  start_sources(3, flits, valid_percent);

  foreach (kinds[i]) begin
    wait_until_sent(0, 0, (i + 1) * flits / (kinds.size() + 1), 400000, "traffic");
    random_event(kinds[i]);
  end
  wait_drain(800000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  if (error_every > 0 && g_link[0].u_channel.flits_corrupted + g_link[1].u_channel.flits_corrupted > 0 &&
      tx_check[0].replays + tx_check[1].replays == 0)
    report_error("flits corrupted but nothing replayed");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask
