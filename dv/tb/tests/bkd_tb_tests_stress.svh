// ============================================================================
// bkd_tb_tests_stress.svh : Random runs with Format 2 and pinned draws
// ============================================================================
// verilog_syntax: parse-as-module-body

// The stress run draws what test_random draws, with Format 2 added to the
// formats, and every draw can be pinned by a +PIN_ plusarg so that a failing
// run can be cut down one feature at a time. It reuses the event and trdy
// tasks of bkd_tb_tests_random.svh.

// ============================================================================
// Draws
// ============================================================================
int          stress_format;
int          stress_lane_mix;

// Random streams
int unsigned stress_configure_stream = bkd_seed("stress_configure");
int unsigned stress_settings_stream = bkd_seed("test_stress.settings");
int unsigned stress_events_stream = bkd_seed("test_stress.events");
int unsigned stress_gap_stream = bkd_seed("test_stress.gap");

// Drawn value, or the plusarg's value when it is given
function automatic int pin_or_draw(string name, int drawn);
  int pinned;
  if ($value$plusargs({"PIN_", name, "=%d"}, pinned)) return pinned;
  return drawn;
endfunction

// +PIN_EVENTS lists event kinds as digits (0 PHY retrain, 1 software retrain,
// 2 L1, 3 LinkReset, 4 stall), and any other word means no event
function automatic bit pinned_events(ref random_event_e kinds[$]);
  string list;
  if (!$value$plusargs("PIN_EVENTS=%s", list)) return 1'b0;
  for (int i = 0; i < list.len(); i++) begin
    if (list[i] >= "0" && list[i] <= "4") kinds.push_back(random_event_e'(list[i] - "0"));
  end
  return 1'b1;
endfunction

// ============================================================================
// Set-up
// ============================================================================
// CTRL is written again while the PHY still trains, as in f2_start, because
// the top has already written it for Format 3
task automatic stress_configure();
  logic [5:0] formats;
  stress_format = pin_or_draw(
      "FORMAT",
      (bkd_range(
          stress_configure_stream, 99, 0
      ) < 35) ? FMT_68B : bkd_range(
          stress_configure_stream, FMT_LAT_FULL, FMT_STD_END)
  );
  if (STACKS == 2) begin
    half_mask[0] = pin_or_draw(
        "HALF_A",
        (bkd_range(
            stress_configure_stream, 99, 0
        ) < 25) ? bkd_range(
            stress_configure_stream, 3, 1) : 0
    );
    half_mask[1] = pin_or_draw(
        "HALF_B",
        (bkd_range(
            stress_configure_stream, 99, 0
        ) < 25) ? bkd_range(
            stress_configure_stream, 3, 1) : 0
    );
  end
  stress_lane_mix = pin_or_draw("LANES", bkd_range(stress_configure_stream, 2, 0));

  formats         = (stress_format == FMT_LAT_FULL) ? ALL_FORMATS : 6'(1 << (stress_format - 1));
  fork
    apb_write(0, BKD_REG_CTRL, ctrl_value(formats, half_mask[0]));
    apb_write(1, BKD_REG_CTRL, ctrl_value(formats, half_mask[1]));
  join
  for (int x = 0; x < 2; x++)
    throttle_expect[x] = 2'(half_mask[1-x]) & ((STACKS == 2) ? 2'b11 : 2'b01);
  throttle_watch = (throttle_expect[0] != 0 || throttle_expect[1] != 0);

  if (stress_format == FMT_68B) begin
    format_models(FMT_68B, 1'b1);
    wait_format(FMT_68B, STACKS, 40000, "Format 2 bring-up");
    if (!lanes_wired())
      finish_test(1'b0, "fdi_pl_lanes and fdi_pl_protid are not connected to the FDI sinks");
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) source[x][s].lane_mix = stress_lane_mix;
    end
  end else begin
    expect_format = stress_format;
  end
endtask

// ============================================================================
// Test
// ============================================================================
task automatic test_stress();
  random_event_e kinds         [$];
  random_event_e pinned        [$];
  random_event_e kind;
  int            valid_percent;
  int            ready_percent;
  int            latency;
  int            gap;
  int            events;

  stress_configure();
  wait_link_up(40000, "bring-up");
  if (fdi_pl_format[0] != 3'(stress_format) || fdi_pl_format[1] != 3'(stress_format))
    finish_test(
        1'b0, $sformatf(
        "Formats %0d and %0d resolved, %0d drawn", fdi_pl_format[0], fdi_pl_format[1], stress_format
        ));
  session_watch = 1'b1;

  // Draws
  flits = pin_or_draw("FLITS", bkd_range(stress_settings_stream, 4000, 800));
  valid_percent = pin_or_draw("VALID", bkd_range(stress_settings_stream, 100, 30));
  ready_percent = pin_or_draw("READY", bkd_range(stress_settings_stream, 100, 50));
  random_trdy = pin_or_draw(
      "TRDY",
      (bkd_range(
          stress_settings_stream, 99, 0
      ) < 50) ? bkd_range(
          stress_settings_stream, 100, 60) : 100
  );
  error_every = pin_or_draw(
      "ERR",
      (bkd_range(
          stress_settings_stream, 99, 0
      ) < 60) ? bkd_range(
          stress_settings_stream, 400, 20) : 0
  );
  latency = pin_or_draw("LAT", bkd_range(stress_settings_stream, 200, 4));
  random_parity = pin_or_draw(
      "PARITY",
      (bkd_range(
          stress_settings_stream, 99, 0
      ) < 30) ? (1 << bkd_range(
          stress_settings_stream, $clog2(MODULES), 0)) : 0
  );
  gap = pin_or_draw("GAP", -1);
  events = bkd_range(stress_events_stream, 4, 0);
  for (int i = 0; i < events; i++) begin
    do
    kind = random_event_e'(bkd_range(stress_events_stream, EV_STALL, EV_PHY_RETRAIN));
    while ((kind == EV_LINKRESET && STACKS == 1) || (kind == EV_L1 && random_parity > 0));
    kinds.push_back(kind);
  end

  // Pinned events replace the drawn ones, so the later draws stay the same
  if (pinned_events(pinned)) kinds = pinned;
  random_events = kinds.size();
  $display(
      "  stress: format %0d lanes %0d half %0d %0d flits %0d valid %0d%% ready %0d%% trdy %0d%% error 1 in %0d latency %0d parity %0d gap %0d events %p",
      stress_format, stress_lane_mix, half_mask[0], half_mask[1], flits, valid_percent,
      ready_percent, random_trdy, error_every, latency, random_parity, gap, kinds);

  g_link[0].u_channel.latency = latency;
  g_link[1].u_channel.latency = latency;
  if (random_parity > 0) enable_parity(random_parity);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(ready_percent);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      source[x][s].gap_cycles = (bkd_range(stress_gap_stream, 99, 0) < 20) ?
          bkd_range(stress_gap_stream, 20, 1) : 0;
      if (gap >= 0) source[x][s].gap_cycles = gap;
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

// ============================================================================
// L1 after a lost Ack
// ============================================================================
// The link is drained, then side B sends one more flit and the Ack NOP that
// side A returns for it is corrupted. B's receiver schedules a Nak that no
// later flit can clear, and one of the NOPs that carry it is corrupted on
// its way to A, so A holds such a Nak as well. Both sides are then asked for
// L1.
task automatic test_stress_l1_nak();
  int waited;
  wait_link_up(40000, "bring-up");
  start_sources(3, flits, 100);
  wait_drain(100000);
  wait_cycles(2000);

  // One flit from B, and the next flit from A on the wire is corrupted
  g_link[0].u_channel.force_flits = 1;
  source[1][0].limit              = flits + 1;
  wait_drain(100000);
  wait_cycles(4000);
  if (g_link[0].u_channel.flits_corrupted != 1)
    finish_test(
        1'b0, $sformatf(
        "%0d flits corrupted from A, expected the Ack NOP only", g_link[0].u_channel.flits_corrupted
        ));

  // One of the Nak NOPs that B now sends is corrupted too, so that A holds a
  // Nak of its own
  wait_cycles(pin_or_draw("NAK_GAP", 0));
  g_link[1].u_channel.force_flits = 1;
  wait_cycles(1000);

  // Both sides to L1
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
  waited = 0;
  while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) && waited < 50000)
  begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 50000)
    finish_test(1'b0, $sformatf(
                "RDI not in L1 50000 lclk after the L1 request (RDI %h %h, stacks %h %h)",
                rdi_pl_state_sts[0],
                rdi_pl_state_sts[1],
                fdi_pl_state_sts[0],
                fdi_pl_state_sts[1]
                ));
  wait_cycles(200);

  // Out of L1 and one more round of traffic
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  wait_link_up(40000, "L1 exit");
  resume_sources(flits + 101);
  wait_drain(100000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_stress(input string name, output bit found);
  found = 1'b1;
  case (name)
    "stress":        test_stress();
    "stress_l1_nak": test_stress_l1_nak();
    default:         found = 1'b0;
  endcase
endtask
