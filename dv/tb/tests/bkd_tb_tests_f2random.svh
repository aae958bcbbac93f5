// ============================================================================
// bkd_tb_tests_f2random.svh : Format 2 random runs and partner model modes
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Draws
// ============================================================================
bit          f2random_retry;

// Random streams
int unsigned f2random_configure_stream = bkd_seed("f2random_configure.settings");
int unsigned f2random_holdback_stream = bkd_seed("f2random_configure.holdback");
int unsigned f2random_event_stream = bkd_seed("f2random_event");
int unsigned f2random_settings_stream = bkd_seed("test_random_f2.settings");
int unsigned f2random_events_stream = bkd_seed("test_random_f2.events");

// With retry off nothing recovers the beats still on the channel when the
// RDI leaves Active, so every flit pending then may be lost
task automatic f2random_loss_watch();
  logic [3:0] last[2];
  last = '{BKD_ST_RESET, BKD_ST_RESET};
  forever begin
    @(posedge clk);
    for (int x = 0; x < 2; x++) begin
      if (last[x] == BKD_ST_ACTIVE && rdi_pl_state_sts[x] != BKD_ST_ACTIVE) begin
        mark_all_lossy();
      end
      last[x] = rdi_pl_state_sts[x];
    end
  end
endtask

function automatic logic [31:0] f2random_ctrl(int x);
  logic [31:0] value;
  value = format_ctrl(FORMAT2_ONLY, f2random_retry, 1'b1);
  value[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W] = 2'(half_mask[x]);
  return value;
endfunction

// Written while the PHY still trains, as in stress_configure
task automatic f2random_configure();
  int         lanes;
  logic [1:0] enabled;
  f2random_retry =
      1'(pin_or_draw("RETRY", (bkd_range(f2random_configure_stream, 99, 0) < 70) ? 1 : 0));
  if (STACKS == 2) begin
    half_mask[0] = pin_or_draw(
        "HALF_A",
        (bkd_range(
            f2random_configure_stream, 99, 0
        ) < 25) ? bkd_range(
            f2random_configure_stream, 3, 1) : 0
    );
    half_mask[1] = pin_or_draw(
        "HALF_B",
        (bkd_range(
            f2random_configure_stream, 99, 0
        ) < 25) ? bkd_range(
            f2random_configure_stream, 3, 1) : 0
    );
  end
  lanes = pin_or_draw("LANES", bkd_range(f2random_configure_stream, 2, 0));
  fork
    apb_write(0, BKD_REG_CTRL, f2random_ctrl(0));
    apb_write(1, BKD_REG_CTRL, f2random_ctrl(1));
  join
  if (PARTNER == 1 && pin_or_draw(
          "HOLDBACK", bkd_range(f2random_holdback_stream, 99, 0) < 30
      )) begin
    int side;
    int lclk;
    side = bkd_range(f2random_holdback_stream, 1, 0);
    lclk = bkd_range(f2random_holdback_stream, 2000, 50);
    fork
      random_holdback(side, lclk);
    join_none
  end
  for (int x = 0; x < 2; x++)
    throttle_expect[x] = 2'(half_mask[1-x]) & ((STACKS == 2) ? 2'b11 : 2'b01);
  throttle_watch = (throttle_expect[0] != 0 || throttle_expect[1] != 0);
  fork
    f2_wire_watch(0);
    f2_wire_watch(1);
  join_none

  format_models(FMT_68B, f2random_retry);
  wait_format(FMT_68B, STACKS, 40000, "Format 2 bring-up");
  if (!lanes_wired())
    finish_test(1'b0, "fdi_pl_lanes and fdi_pl_protid are not connected to the FDI sinks");
  enabled = (STACKS == 2) ? 2'b11 : 2'b01;
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) source[x][s].lane_mix = lanes;
    expect_format_status(x, FMT_68B, f2random_retry, enabled);
    expect_register(x, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                    32'(throttle_expect[x]) << BKD_STATUS_THROTTLE_LSB, "STATUS");
  end
  if (!f2random_retry) begin
    fork
      f2random_loss_watch();
    join_none
  end
endtask

// A sink stall with retry off lasts at most four flit times, below the
// lossless bound, because an overflow is then uncorrectable
task automatic f2random_event(random_event_e kind);
  int stack;
  int lclk;
  if (kind != EV_STALL || f2random_retry) begin
    random_event(kind);
    return;
  end
  stack = bkd_range(f2random_event_stream, STACKS - 1, 0);
  lclk  = flit_cycles(bkd_range(f2random_event_stream, 4, 1));
  $display("[%0d] event %s, %0d lclk", cycle, kind.name(), lclk);
  @(negedge clk);
  sink[1][stack].hold = 1'b1;
  wait_cycles(lclk);
  @(negedge clk);
  sink[1][stack].hold = 1'b0;
  wait_cycles(100);
  random_trdy_on();
endtask

// ============================================================================
// Nak fields against the reference receiver
// ============================================================================
// A Nak that stays due while the sender moves F2NAK_BEATS beats must reach a
// header, because the formatter samples it once per beat and a NOP carries it
// when nothing else is sent. Lags are counted in the sender's RDI transfers,
// so that trdy gaps and stalls do not count.
localparam int F2NAK_BEATS = 24;

longint f2nak_base;
int     f2nak_moved  [2][$];
longint f2nak_loss   [2][$];
longint f2nak_discard[2][$];

// The receiver can lose flits that the reference took in, on a FIFO
// overflow and in the receive pipeline when the RDI leaves Active
task automatic f2nak_watch();
  int         moved   [2];
  int         discards[2];
  logic [3:0] state   [2];
  moved      = '{0, 0};
  discards   = '{rx_model[0].discards, rx_model[1].discards};
  state      = '{BKD_ST_RESET, BKD_ST_RESET};
  f2nak_base = -1;
  forever begin
    @(negedge clk);
    history_cycle = cycle;
    if (f2nak_base < 0) f2nak_base = cycle;
    for (int x = 0; x < 2; x++) begin
      if (rdi_lp_valid[x] && rdi_pl_trdy[x]) moved[x]++;
      f2nak_moved[x].push_back(moved[x]);
      if (rx_overflow[x] || (state[x] == BKD_ST_ACTIVE && rdi_pl_state_sts[x] != BKD_ST_ACTIVE))
        f2nak_loss[x].push_back(cycle);
      if (rx_model[x].discards != discards[x]) f2nak_discard[x].push_back(cycle);
      discards[x] = rx_model[x].discards;
      state[x]    = rdi_pl_state_sts[x];
    end
  end
endtask

// Transfers of side x in the lclk after first and before last
function automatic int f2nak_moved_in(int x, longint first, longint last);
  longint from;
  longint upto;
  from = first - f2nak_base;
  upto = last - 1 - f2nak_base;
  if (from < 0) from = 0;
  if (upto >= f2nak_moved[x].size()) upto = f2nak_moved[x].size() - 1;
  if (upto <= from) return 0;
  return f2nak_moved[x][upto] - f2nak_moved[x][from];
endfunction

// Whether a cycle of the list lies after first and up to last
function automatic bit f2nak_cycle_in(longint cycles[$], longint first, longint last);
  foreach (cycles[i]) if (cycles[i] > first && cycles[i] <= last) return 1'b1;
  return 1'b0;
endfunction

function automatic bit f2nak_duplicate_in(int x, bit [7:0] good, longint first, longint last);
  if (!rx_model[x].duplicate_cycles.exists(good)) return 1'b0;
  return f2nak_cycle_in(rx_model[x].duplicate_cycles[good], first, last);
endfunction

function automatic bit f2nak_discard_in(int x, longint first, longint last);
  return f2nak_cycle_in(f2nak_discard[x], first - 1, last);
endfunction

// The Ack/Nak headers of an RTL side against the reference receiver of that
// side. A header names the G of the epoch it was formed in, however late it
// leaves. A Nak needs a Nak due in that epoch, no Ack of an epoch follows a
// Nak of it, and a Nak that stays due long enough is sent. A Nak that the
// next accepted flit clears sooner need not be sent.
//
// After a loss the receiver is behind the reference and may owe a Nak that
// the reference does not, so nothing is judged until it names a G that the
// reference accepted after the loss and never received again as a duplicate,
// which only a flit that both accepted together can give. A replayed copy
// more than 127 numbers behind the reference is a discard there but can be
// new to the receiver, so a discard in the reference after it moved on from
// that G and before the header also keeps the receiver behind.
function automatic void f2nak_check(int x);
  rx_epoch_t   epochs      [$];
  ack_header_t header;
  rx_epoch_t   epoch;
  longint      epoch_end;
  longint      last_loss;
  longint      behind_from;
  longint      behind_spans[$];
  int          loss_index;
  bit          behind;
  int          index;
  int          found;
  int          checked;
  int          naks;
  int          skipped;
  int          cleared;
  int          required;
  bit          carried     [int];
  bit          acked       [int];

  epochs     = rx_model[x].epochs;
  index      = 0;
  loss_index = 0;
  last_loss  = -1;
  behind     = 1'b0;
  checked    = 0;
  naks       = 0;
  skipped    = 0;
  foreach (tx_check[x].headers[h]) begin
    header = tx_check[x].headers[h];
    while (loss_index < f2nak_loss[x].size() && f2nak_loss[x][loss_index] <= header.cycle) begin
      last_loss = f2nak_loss[x][loss_index];
      if (!behind) behind_from = last_loss;
      behind = 1'b1;
      loss_index++;
    end
    while (index + 1 < epochs.size() && epochs[index+1].start <= header.cycle) index++;
    found = -1;
    for (int e = index; e >= 0 && e > index - 256; e--) begin
      if (epochs[e].good == header.good) begin
        found = e;
        break;
      end
    end
    if (found >= 0) begin
      epoch     = epochs[found];
      epoch_end = (found + 1 < epochs.size()) ? epochs[found+1].start : cycle;
    end
    if (behind && found >= 0 && epoch.start > last_loss && !f2nak_duplicate_in(
            x, header.good, last_loss, header.cycle
        ) && !f2nak_discard_in(
            x, epoch_end, header.cycle
        )) begin
      behind = 1'b0;
      behind_spans.push_back(behind_from);
      behind_spans.push_back(header.cycle);
    end
    if (behind) begin
      skipped++;
      continue;
    end
    if (found < 0) begin
      report_error($sformatf(
                   "side %0d sends %s of %0d at lclk %0d, a G its reference receiver never held",
                   x,
                   header.nak ? "Nak" : "Ack",
                   header.good,
                   header.cycle
                   ));
      continue;
    end
    checked++;
    if (header.nak) begin
      naks++;
      carried[found] = 1'b1;
      if (epoch.nak < 0 || epoch.nak > header.cycle)
        report_error($sformatf(
                     "side %0d sends Nak of %0d at lclk %0d with no Nak due at its reference receiver",
                     x,
                     header.good,
                     header.cycle
                     ));
    end else if (carried.exists(found) && !acked.exists(found)) begin
      acked[found] = 1'b1;
      report_error($sformatf(
                   "side %0d sends Ack of %0d at lclk %0d after a Nak of the same G",
                   x,
                   header.good,
                   header.cycle
                   ));
    end
  end
  if (behind) begin
    behind_spans.push_back(behind_from);
    behind_spans.push_back(cycle);
  end

  // Naks due long enough to be sent, outside the spans spent behind
  cleared  = 0;
  required = 0;
  foreach (epochs[e]) begin
    bit judged;
    if (epochs[e].nak < 0) continue;
    epoch_end = (e + 1 < epochs.size()) ? epochs[e+1].start : cycle;
    judged    = 1'b1;
    for (int i = 0; i < behind_spans.size(); i += 2)
    if (behind_spans[i] <= epoch_end && behind_spans[i+1] >= epochs[e].start) judged = 1'b0;
    if (!judged || carried.exists(e)) continue;
    if (f2nak_moved_in(x, epochs[e].nak, epoch_end) < F2NAK_BEATS) begin
      cleared++;
    end else begin
      required++;
      report_error($sformatf(
                   "side %0d never sends the Nak of %0d due from lclk %0d to %0d at its reference receiver",
                   x,
                   epochs[e].good,
                   epochs[e].nak,
                   epoch_end
                   ));
    end
  end
  $display(
      "  side %0d Nak fields: %0d headers checked, %0d Naks, %0d behind after a loss, %0d Naks cleared before a header",
      x, checked, naks, skipped, cleared);
endfunction

// ============================================================================
// Random run
// ============================================================================
task automatic test_random_f2();
  random_event_e kinds         [$];
  random_event_e pinned        [$];
  random_event_e kind;
  int            valid_percent;
  int            ready_percent;
  int            latency;
  int            gap;
  int            events;
  int            flits_max;

  for (int x = 0; x < 2; x++) begin
    rx_model[x].start_record();
    tx_check[x].record = 1'b1;
  end
  fork
    f2nak_watch();
  join_none
  f2random_configure();
  session_watch = 1'b1;

  flits_max     = 1000;
  void'($value$plusargs("FLITS_MAX=%d", flits_max));
  flits = pin_or_draw("FLITS", bkd_range(f2random_settings_stream, flits_max, flits_max / 5));
  valid_percent = pin_or_draw("VALID", bkd_range(f2random_settings_stream, 100, 30));
  ready_percent =
      pin_or_draw("READY", f2random_retry ? bkd_range(f2random_settings_stream, 100, 50) : 100);
  random_trdy = pin_or_draw(
      "TRDY",
      (bkd_range(
          f2random_settings_stream, 99, 0
      ) < 50) ? bkd_range(
          f2random_settings_stream, 100, 60) : 100
  );
  error_every = pin_or_draw(
      "ERR",
      (f2random_retry && bkd_range(
          f2random_settings_stream, 99, 0
      ) < 60) ? bkd_range(
          f2random_settings_stream, 400, 20) : 0
  );
  latency = pin_or_draw("LAT", bkd_range(f2random_settings_stream, 200, 4));
  random_parity = pin_or_draw(
      "PARITY",
      (bkd_range(
          f2random_settings_stream, 99, 0
      ) < 40) ? (1 << bkd_range(
          f2random_settings_stream, $clog2(MODULES), 0)) : 0
  );
  gap = pin_or_draw(
      "GAP",
      (bkd_range(
          f2random_settings_stream, 99, 0
      ) < 20) ? bkd_range(
          f2random_settings_stream, 20, 1) : 0
  );
  events = bkd_range(f2random_events_stream, 4, 0);
  for (int i = 0; i < events; i++) begin
    do
    kind = random_event_e'(bkd_range(f2random_events_stream, EV_STALL, EV_PHY_RETRAIN));
    while (kind == EV_LINKRESET && STACKS == 1);
    kinds.push_back(kind);
  end
  if (PARTNER == 1 && random_parity == 0 && bkd_range(f2random_events_stream, 99, 0) < 40)
    kinds.push_back(random_event_e'(bkd_range(f2random_events_stream, EV_DISABLED, EV_L2)));
  if (pinned_events(pinned)) kinds = pinned;
  random_events = kinds.size();
  $display(
      "  random_f2: retry %0d lanes %0d half %0d %0d flits %0d valid %0d%% ready %0d%% trdy %0d%% error 1 in %0d latency %0d parity %0d gap %0d partner %0d events %p",
      f2random_retry, source[0][0].lane_mix, half_mask[0], half_mask[1], flits, valid_percent,
      ready_percent, random_trdy, error_every, latency, random_parity, gap, PARTNER, kinds);

  g_link[0].u_channel.latency = latency;
  g_link[1].u_channel.latency = latency;
  if (random_parity > 0) enable_parity(random_parity);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(ready_percent);
  for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) source[x][s].gap_cycles = gap;
  random_trdy_on();
  start_sources(3, flits, valid_percent);

  foreach (kinds[i]) begin
    wait_until_sent(0, 0, (i + 1) * flits / (kinds.size() + 1), 400000, "traffic");
    f2random_event(kinds[i]);
  end
  wait_drain(800000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  f2_wire_report();

  // End checks. The partner model's headers are not judged.
  for (int x = 0; x < 2; x++) begin
    if (f2random_retry && (PARTNER == 0 || (PARTNER == 1 && x == 0))) f2nak_check(x);
  end
  if (!f2random_retry && tx_check[0].replays + tx_check[1].replays != 0)
    report_error("replay with retry off");
  for (int x = 0; x < 2; x++) begin
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    if (error_every == 0) expect_register(x, BKD_REG_CNT_PARITY, '1, 0, "parity counter");
  end
endtask

// ============================================================================
// Partner model in Format 2 with parity or with retry off
// ============================================================================
int f2modes_parity_slots[2] = '{0, 0};

// Parity slots each side has sent, so that a run shows it crossed a window
task automatic f2modes_slot_count(int x);
  parity_slots slots;
  slots = new(0);
  forever begin
    @(posedge clk);
    if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE) begin
      slots.n = monitor[x].parity_n;
      slots.restart();
    end else if (rdi_lp_valid[x] && rdi_pl_trdy[x]) begin
      for (int lane = 0; lane < S; lane++) if (slots.next_slot()) f2modes_parity_slots[x]++;
    end
  end
endtask

// +RETRY_OFF and +PARITY_N select the mode, +ERR_N corrupts flits with retry
// on. With no errors the parity counters of both sides must stay at 0, and
// with errors and parity both must count, since a flip of bit 0 of a data
// byte breaks the parity of its group.
task automatic test_f2_modes();
  bit          retry;
  logic [31:0] status;
  retry = !$test$plusargs("RETRY_OFF");
  f2_start(retry, 1);
  fork
    f2modes_slot_count(0);
    f2modes_slot_count(1);
  join_none
  if (parity_n > 0) enable_parity(parity_n);
  if (!retry) error_every = 0;
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(retry ? 80 : 100);
  start_sources(3, flits, 90);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  for (int x = 0; x < 2; x++) begin
    apb_read(x, BKD_REG_STATUS, status);
    if (status[BKD_STATUS_RETRY_BIT] != retry ||
        status[BKD_STATUS_PAR_TX_BIT] != (parity_n > 0) ||
        status[BKD_STATUS_PAR_RX_BIT] != (parity_n > 0))
      report_error($sformatf("side %0d STATUS %08h: retry or parity not as set up", x, status));
    if (error_every == 0) expect_register(x, BKD_REG_CNT_PARITY, '1, 0, "parity counter");
    if (error_every > 0 && parity_n > 0)
      expect_counter_range(x, BKD_REG_CNT_PARITY, "parity", 1, 'hFFFF);
    if (error_every > 0 && tx_check[x].replays == 0)
      report_error($sformatf("side %0d never replayed", x));
    if (!retry && tx_check[x].replays != 0) report_error($sformatf("side %0d replayed", x));
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    for (int s = 0; s < STACKS; s++) begin
      if (dut_board[x][s].sent < flits || dut_board[x][s].matched != dut_board[x][s].sent ||
          model_board[x][s].matched != model_board[x][s].sent)
        report_error({"stream incomplete: ", dut_board[x][s].summary()});
    end
  end
  $display("  parity slots sent: %0d from A, %0d from B", f2modes_parity_slots[0],
           f2modes_parity_slots[1]);
  if (parity_n > 0 && (f2modes_parity_slots[0] == 0 || f2modes_parity_slots[1] == 0))
    report_error("a side sent no parity slot, the run is too short for one window");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_f2random(input string name, output bit found);
  found = 1'b1;
  case (name)
    "random_f2": test_random_f2();
    "f2_modes":  test_f2_modes();
    default:     found = 1'b0;
  endcase
endtask
