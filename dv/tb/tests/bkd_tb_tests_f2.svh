// ============================================================================
// bkd_tb_tests_f2.svh : Format 2 and format corner tests
// ============================================================================

// Included inside bkd_tb_top. Sets found when the test name belongs here.

// ============================================================================
// Set-up
// ============================================================================
localparam logic [5:0] FORMAT1_ONLY = 6'b000001;
localparam logic [5:0] FORMAT2_ONLY = 6'b000010;

// Header bits {B1, B0} of the PDS conditions 1 to 3 and of sequence bit 0
localparam logic [15:0] PDS_COND1 = 16'h0010;
localparam logic [15:0] PDS_COND2 = 16'h8000;
localparam logic [15:0] PDS_COND3 = 16'h4000;
localparam logic [15:0] SEQ_BIT0 = 16'h0100;

function automatic logic [31:0] format_ctrl(logic [5:0] formats, bit retry, bit mux);
  logic [31:0] value;
  value                        = ctrl_value(formats);
  value[BKD_CTRL_RETRY_EN_BIT] = retry;
  value[BKD_CTRL_MUX_EN_BIT]   = mux;
  return value;
endfunction

// Written while the PHY still trains, before the exchange samples it
task automatic format_configure(logic [5:0] formats, bit retry, bit mux);
  fork
    apb_write(0, BKD_REG_CTRL, format_ctrl(formats, retry, mux));
    apb_write(1, BKD_REG_CTRL, format_ctrl(formats, retry, mux));
  join
endtask

task automatic format_models(int format, bit retry);
  for (int x = 0; x < 2; x++) monitor[x].retry = retry;
  g_link[0].u_channel.format = format;
  g_link[1].u_channel.format = format;
endtask

// Format resolved, stacks Active
task automatic wait_format(int format, int stacks, int limit, string what);
  int waited;
  waited = 0;
  while (!(fdi_pl_format[0] == format[2:0] && fdi_pl_format[1] == format[2:0] &&
           fdi_pl_state_sts[0][3:0] == BKD_ST_ACTIVE && fdi_pl_state_sts[1][3:0] == BKD_ST_ACTIVE &&
           (stacks == 1 || (stacks_active(
      0
  ) && stacks_active(
      1
  )))) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) begin
    logic [31:0] status;
    logic [31:0] errors;
    apb_read(0, BKD_REG_STATUS, status);
    apb_read(0, BKD_REG_UE_STATUS, errors);
    finish_test(1'b0, $sformatf(
                "%s: Format %0d not running after %0d lclk (formats %0d and %0d, A STATUS %08h UE_STATUS %08h, LinkErrors %0d)",
                what,
                format,
                limit,
                fdi_pl_format[0],
                fdi_pl_format[1],
                status,
                errors,
                u_phy.link_errors
                ));
  end
endtask

task automatic expect_format_status(int x, int format, bit retry, logic [1:0] stack_en);
  logic [31:0] value;
  apb_read(x, BKD_REG_STATUS, value);
  $display("  side %0d STATUS %08h", x, value);
  if (value[BKD_STATUS_FMT_LSB+:BKD_STATUS_FMT_W] != format[2:0] ||
      !value[BKD_STATUS_PEX_DONE_BIT] || value[BKD_STATUS_RETRY_BIT] != retry ||
      value[BKD_STATUS_STACK_EN_LSB+:BKD_STATUS_STACK_EN_W] != stack_en)
    report_error($sformatf(
                 "side %0d STATUS %08h: expected Format %0d, retry %0d, stacks %b",
                 x,
                 value,
                 format,
                 retry,
                 stack_en
                 ));
endtask

// The Format 2 lanes and identifiers must reach the FDI agents, or the sinks
// cannot tell which lanes of a transfer hold flits. An input left open
// floats, while the adapter drives its outputs even where they are undefined.
function automatic bit lanes_wired();
  return g_side[0].g_stack[0].u_snk.lanes !== {S{1'bz}} &&
      g_side[0].g_stack[0].u_snk.protid !== {2 * S{1'bz}};
endfunction

task automatic f2_start(bit retry, int lane_mix = 1);
  format_configure(FORMAT2_ONLY, retry, 1'b1);
  format_models(FMT_68B, retry);
  wait_format(FMT_68B, STACKS, 40000, "Format 2 bring-up");
  if (!lanes_wired())
    finish_test(1'b0, "fdi_pl_lanes and fdi_pl_protid are not connected to the FDI sinks");
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) source[x][s].lane_mix = lane_mix;
    expect_format_status(x, FMT_68B, retry, (STACKS == 2) ? 2'b11 : 2'b01);
  end
endtask

function automatic real side_payload_share(int x);
  return 100.0 * monitor[x].payload_blocks /
      (S * (monitor[x].measure_cycles > 0 ? monitor[x].measure_cycles : 1));
endfunction

task automatic measure_share_window(int from_flits, int to_flits);
  for (int x = 0; x < 2; x++) begin
    monitor[x].payload_blocks = 0;
    monitor[x].measure_cycles = 0;
  end
  while (source[0][0].sent < from_flits) @(posedge clk);
  monitor[0].measure = 1'b1;
  monitor[1].measure = 1'b1;
  while (source[0][0].sent < to_flits) @(posedge clk);
  monitor[0].measure = 1'b0;
  monitor[1].measure = 1'b0;
endtask

task automatic expect_counter_range(int x, logic [11:0] address, string what, int low, int high);
  logic [31:0] value;
  read_counter(x, address, what, value);
  if (value < low || value > high)
    report_error($sformatf("side %0d %s counter %0d, expected %0d to %0d", x, what, value, low, high
                 ));
endtask

task automatic wait_stream_idle(int x, int limit, string what);
  int waited;
  waited = 0;
  while ((tx_check[x].unacked != 0 || !monitor[x].tx_may_pause) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    finish_test(1'b0, $sformatf(
                "%s: side %0d not idle, %0d flits unacknowledged", what, x, tx_check[x].unacked));
  wait_cycles(50);
endtask

// One burst of side A stack 0, then the link idles with side A's PDS sent.
// A mask for the PDS is queued only once the FDI has taken the whole burst,
// so that it lands on the PDS that ends the burst and not on one that a
// source gap places inside it.
task automatic burst_a(int count, logic [15:0] pds_mask, int limit, string what);
  int waited;
  int pds_before;
  source[0][0].limit  = source[0][0].sent + count;
  source[0][0].enable = 1'b1;
  waited              = 0;
  while (source[0][0].sent < source[0][0].limit && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  pds_before = monitor[0].tx_pds;
  if (pds_mask != 16'h0000) begin
    g_link[0].u_channel.pds_flips.push_back(pds_mask);
    g_link[0].u_channel.payload_seen = 1'b0;
  end
  while (monitor[0].tx_pds == pds_before && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) finish_test(1'b0, $sformatf("%s: side A sent no PDS after its burst", what));
endtask

// ============================================================================
// Format 2 traffic
// ============================================================================
task automatic test_f2_bringup();
  logic [31:0] fmt_sup;
  f2_start(1'b1);
  fmt_sup = 32'h1 << (BKD_CAP1_FMT_SUP_LSB + 1);
  for (int x = 0; x < 2; x++) begin
    check_capabilities(x);
    expect_register(x, BKD_REG_CAP1, fmt_sup, fmt_sup, "CAP1");
  end
  start_sources(3, flits, 100);
  wait_drain(40000);
  for (int x = 0; x < 2; x++) begin
    if (tx_check[x].hs_nops == 0) finish_test(1'b0, $sformatf("side %0d sent no handshake NOP", x));
    if (tx_check[x].new_flits < flits * STACKS)
      finish_test(1'b0, $sformatf("side %0d sent %0d new flits", x, tx_check[x].new_flits));
    if (tx_check[x].replays != 0)
      finish_test(1'b0, $sformatf("side %0d replayed %0d times", x, tx_check[x].replays));
  end
  if (monitor[0].rx_realigns == 0 || monitor[1].rx_realigns == 0)
    finish_test(1'b0, "a receiver never realigned");
endtask

// +RETRY_OFF runs with retry off. +WINDOW_REPORT prints, beside each
// side's share, the share that the 254-number window allows over the
// transmitter's loop (interface specification, section 2), and the share
// must reach 90% of it, or of 93% where the window allows more.
//
// The loop is the Ack round trip measured on the wires plus at least the
// adapter's own stages. These are a1 to the RDI output register (2, or 3
// with p0 at 512 bytes), the receive stages up to the Ack/Nak register (4,
// or 6 at 512 bytes) and the room register. Leaving out the time for the
// Ack flit to arrive whole keeps the allowed share on the high side. New payload stops while fewer than 2S more
// flits fit (section 12.4), so the window is taken as 2S-1 flits short.
task automatic test_f2_saturated();
  real share        [2];
  real window_share;
  real round_trip;
  int  loop_stages;
  int  window_flits;
  loop_stages = (S == 8) ? 3 + 6 + 1 : 2 + 4 + 1;
  f2_start(!$test$plusargs("RETRY_OFF"), 2);
  if (parity_n > 0) enable_parity(parity_n);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  start_sources(3, flits, 100);
  measure_share_window(flits / 8, flits * 7 / 8);
  for (int x = 0; x < 2; x++) begin
    share[x] = side_payload_share(x);
    $display("  side %0d Format 2 payload share of RDI bytes %0.2f%% over %0d lclk, %0d PDS", x,
             share[x], monitor[x].measure_cycles, monitor[x].tx_pds);
    if ($test$plusargs("WINDOW_REPORT")) begin
      round_trip = (tx_check[x].round_trips > 0) ?
          real'(tx_check[x].round_trip_sum) / tx_check[x].round_trips : 1.0;
      window_flits = tx_check[x].capacity(FMT_68B) - (2 * S - 1);
      window_share = 100.0 * window_flits * 64.0 / ((round_trip + loop_stages) * RDI_BYTES);
      $display(
          "  side %0d window of %0d flits over a %0.1f lclk Ack round trip and %0d stages allows %0.2f%%",
          x, window_flits, round_trip, loop_stages, window_share);
      if (window_share > 93.0) window_share = 93.0;
      if (share[x] < 0.9 * window_share)
        report_error($sformatf(
                     "side %0d Format 2 share %0.2f%% below 90%% of the window share %0.2f%%",
                     x,
                     share[x],
                     window_share
                     ));
    end
  end
  wait_drain(100000);
  for (int x = 0; x < 2; x++) begin
    if (share[x] < efficiency_min)
      finish_test(
          1'b0, $sformatf(
          "side %0d Format 2 payload share %0.2f%% below %0.1f%%", x, share[x], efficiency_min));
  end
endtask

// Pauses after every transfer, each ending in a PDS with an Ack pending
task automatic test_f2_bursty();
  f2_start(1'b1);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      source[x][s].gap_cycles = 12 + 9 * s + 5 * x;
    end
  end
  start_sources(3, flits, 100);
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d PDS %0d implicit PDS %0d, receiver PDS %0d realigned %0d", x,
             monitor[x].tx_pds, monitor[x].tx_implicit, monitor[x].rx_pds, monitor[x].rx_realigns);
    if (monitor[x].tx_pds < 4)
      finish_test(1'b0, $sformatf("side %0d sent only %0d PDS", x, monitor[x].tx_pds));
    if (tx_check[x].replays != 0)
      finish_test(1'b0, $sformatf("side %0d replayed %0d times after pauses", x, tx_check[x].replays
                  ));
    expect_counter_range(x, BKD_REG_CNT_REPLAY, "replay", 0, 0);
    expect_counter_range(x, BKD_REG_CNT_CRC, "CRC error", 0, 0);
  end
endtask

task automatic test_f2_random_bp();
  f2_start(1'b1);
  set_sinks(60);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      sink[x][s].stall_every  = (x == 0) ? 400 : 700;
      sink[x][s].stall_length = (x == 0) ? 20 : 30;
    end
  end
  start_sources(3, flits, 70);
  wait_drain(400000);
endtask

task automatic test_f2_crc_errors();
  f2_start(1'b1);
  if (parity_n > 0) enable_parity(parity_n);
  if (error_every == 0) error_every = 20;
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  set_sinks(90);
  start_sources(3, flits, 90);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d implicit PDS %0d, replays %0d, receiver realigned %0d", x,
             monitor[x].tx_implicit, tx_check[x].replays, monitor[1-x].rx_realigns);
    if ((x == 0 ? g_link[0].u_channel.flits_corrupted : g_link[1].u_channel.flits_corrupted) == 0)
      finish_test(1'b0, $sformatf("channel %0d corrupted no flit", x));
    if (tx_check[x].replays == 0) finish_test(1'b0, $sformatf("side %0d never replayed", x));
    // A replay after a pause may leave its fill out, so this only asks that
    // the run reached a replay inside a running stream
    if (monitor[x].tx_implicit == 0)
      finish_test(1'b0, $sformatf(
                  "side %0d sent no implicit PDS fill in %0d replays", x, tx_check[x].replays));
    expect_counter_range(x, BKD_REG_CNT_REPLAY, "replay", 1, 'hFFFF);
    expect_counter_range(x, BKD_REG_CNT_NAK_RX, "Nak received", 1, 'hFFFF);
    expect_counter_range(x, BKD_REG_CNT_CRC, "CRC error", 1, 'hFFFF);
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// ============================================================================
// PDS corruption
// ============================================================================
// Two PDS from side A each lose exactly two header bits, once leaving
// conditions 3 and 4 and once conditions 1 and 2. Both stay PDS.
task automatic test_f2_pds_2bit();
  logic [15:0] masks[2];
  masks = '{PDS_COND1 | PDS_COND2, PDS_COND3 | SEQ_BIT0};
  f2_start(1'b1);
  burst_a(24, 16'h0000, 20000, "first burst");
  for (int round = 0; round < 2; round++) begin
    wait_stream_idle(0, 20000, "before the corrupted PDS");
    burst_a(8 + round, masks[round], 20000, "burst ending in a corrupted PDS");
  end
  wait_drain(40000);
  if (g_link[0].u_channel.pds_corrupted != 2)
    finish_test(1'b0, $sformatf("%0d PDS corrupted, expected 2", g_link[0].u_channel.pds_corrupted
                ));
  if (monitor[0].rx_crc_bad != 0)
    finish_test(1'b0, "the reference receiver took a corrupted PDS for a flit");
  expect_counter_range(1, BKD_REG_CNT_CRC, "CRC error", 0, 0);
  expect_counter_range(0, BKD_REG_CNT_REPLAY, "replay", 0, 0);
  expect_counter_range(1, BKD_REG_CNT_NAK_TX, "Nak sent", 0, 0);
  if (tx_check[0].replays != 0) finish_test(1'b0, "side A replayed after a two-bit PDS error");
endtask

// Three header bits flipped, condition 4 left
task automatic test_f2_pds_3bit();
  f2_start(1'b1);
  burst_a(24, 16'h0000, 20000, "first burst");
  wait_stream_idle(0, 20000, "before the corrupted PDS");
  burst_a(8, PDS_COND1 | PDS_COND2 | PDS_COND3, 20000, "burst ending in a corrupted PDS");
  wait_stream_idle(0, 20000, "after the corrupted PDS");
  burst_a(8, 16'h0000, 20000, "burst after the corrupted PDS");
  wait_drain(40000);
  if (g_link[0].u_channel.pds_corrupted != 1)
    finish_test(1'b0, $sformatf("%0d PDS corrupted, expected 1", g_link[0].u_channel.pds_corrupted
                ));
  if (monitor[0].rx_crc_bad != 1)
    finish_test(1'b0, $sformatf(
                "the reference receiver saw %0d CRC errors, expected 1", monitor[0].rx_crc_bad));
  expect_counter_range(1, BKD_REG_CNT_CRC, "CRC error", 1, 1);
  expect_counter_range(1, BKD_REG_CNT_NAK_TX, "Nak sent", 1, 'hFFFF);
  if (tx_check[1].nak_headers == 0) finish_test(1'b0, "side B sent no Nak");
endtask

// False PDS from two bits of a payload header, recovered by a replay
task automatic test_f2_false_pds();
  f2_start(1'b1);
  start_sources(1, flits, 100);
  wait_until_sent(0, 0, flits / 4, 40000, "traffic");
  g_link[0].u_channel.hdr_flips.push_back(PDS_COND1 | PDS_COND2);
  wait_drain(100000);
  if (g_link[0].u_channel.headers_corrupted != 1)
    finish_test(1'b0, "no payload header was corrupted");
  if (monitor[0].rx_pds == 0)
    finish_test(1'b0, "the reference receiver did not take the header for a PDS");
  if (tx_check[0].replays == 0) finish_test(1'b0, "side A never replayed after the false PDS");
  expect_counter_range(0, BKD_REG_CNT_REPLAY, "replay", 1, 'hFFFF);
  expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// ============================================================================
// Replay, retrain and timeout
// ============================================================================
task automatic wait_replays_f2(int count, string what);
  int waited;
  waited = 0;
  while (tx_check[0].replays < count && waited < 10000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 10000)
    finish_test(1'b0, $sformatf(
                "%s: side 0 replays %0d, expected %0d", what, tx_check[0].replays, count));
endtask

task automatic test_f2_nak_replay_retrain();
  int replays_before;
  int replayed_before;
  int realigns_before;
  f2_start(1'b1);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 40000, "traffic");

  // First Nak, then a corrupted flit inside the replay it starts
  replays_before                  = tx_check[0].replays;
  g_link[0].u_channel.force_flits = 1;
  wait_replays_f2(replays_before + 1, "first replay");
  replayed_before = tx_check[0].replayed_flits;
  while (tx_check[0].replayed_flits < replayed_before + 2) @(posedge clk);
  g_link[0].u_channel.force_flits = 1;

  // Retrain inside the second replay, then realignment at the Active entry
  wait_replays_f2(replays_before + 2, "replay after the Nak inside a replay");
  replayed_before = tx_check[0].replayed_flits;
  while (tx_check[0].replayed_flits < replayed_before + 2) @(posedge clk);
  realigns_before = monitor[0].rx_realigns;
  u_phy.request_retrain();
  wait_retrain(0, "retrain inside the second replay");
  wait_drain(40000);
  if (g_link[0].u_channel.flits_corrupted != 2)
    finish_test(1'b0, $sformatf(
                "channel corrupted %0d flits, expected 2", g_link[0].u_channel.flits_corrupted));
  if (monitor[0].rx_realigns == realigns_before)
    finish_test(1'b0, "side B never realigned after the retrain");
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
endtask

// Acks of side A's tail are lost before the link idles (DR-3)
task automatic test_f2_lost_ack();
  int replays_before;
  f2_start(1'b1);
  source[0][0].limit  = flits;
  source[0][0].enable = 1'b1;
  while (tx_check[0].new_flits < flits) @(posedge clk);
  replays_before                  = tx_check[0].replays;
  g_link[1].u_channel.error_every = 1;
  wait_cycles(400 / S);
  g_link[1].u_channel.error_every = 0;
  wait_drain(40000);
  for (int waited = 0; tx_check[0].unacked != 0; waited++) begin
    if (waited > 40000) finish_test(1'b0, "tail of side A never acknowledged");
    @(posedge clk);
  end
  if (tx_check[0].replays == replays_before) finish_test(1'b0, "no replay after the lost Acks");
  if (u_phy.retrains != 0)
    finish_test(1'b0, $sformatf("%0d retrains after a lost Ack", u_phy.retrains));
endtask

// ============================================================================
// Retry off
// ============================================================================
task automatic expect_ue_logged(int x, int bit_index, string what);
  logic [31:0] value;
  apb_read(x, BKD_REG_UE_STATUS, value);
  $display("  side %0d UE_STATUS %08h", x, value);
  if (!value[bit_index])
    report_error($sformatf("side %0d UE_STATUS %08h: %s not set", x, value, what));
  apb_read(x, BKD_REG_UE_LOG, value);
  $display("  side %0d UE_LOG %08h", x, value);
  if (!value[BKD_LOG_VALID_BIT] || value[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] != bit_index[2:0])
    report_error($sformatf("side %0d UE_LOG %08h does not hold %s", x, value, what));
endtask

task automatic wait_first_linkerror(int limit, string what);
  int waited;
  waited = 0;
  while (u_phy.link_errors == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit) finish_test(1'b0, $sformatf("%s: no LinkError", what));
endtask

// Retry off, CRC error
task automatic test_f2_noretry_crc();
  link_errors_allowed = 1;
  f2_start(1'b0);
  start_sources(3, flits, 100);
  wait_until_sent(0, 0, flits / 4, 40000, "traffic");
  g_link[0].u_channel.force_flits = 1;
  wait_first_linkerror(4000, "CRC error with retry off");
  if (monitor[0].rx_crc_bad == 0) finish_test(1'b0, "the reference receiver saw no CRC error");
  wait_format(FMT_68B, STACKS, 40000, "restart after LinkError");
  expect_ue_logged(1, BKD_UE_CRC, "UE CRC");
  expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  wait_drain(100000);
endtask

// Retry off, non-zero PDS fill
task automatic test_f2_noretry_realign();
  link_errors_allowed = 1;
  f2_start(1'b0);
  burst_a(16, 16'h0000, 20000, "first burst");
  wait_cycles(200);
  g_link[0].u_channel.fill_flips = 1;
  source[0][0].limit             = source[0][0].sent + 8;
  wait_first_linkerror(20000, "non-zero PDS fill with retry off");
  if (g_link[0].u_channel.fills_corrupted != 1) finish_test(1'b0, "no PDS fill was corrupted");
  if (monitor[0].rx_fill_errors != 1) finish_test(1'b0, "the reference receiver found no bad fill");
  wait_format(FMT_68B, STACKS, 40000, "restart after LinkError");
  expect_ue_logged(1, BKD_UE_REALIGN, "UE REALIGN");
  wait_drain(100000);
endtask

// ============================================================================
// Goodput against the error-free figure at the same round trip
// ============================================================================
// One measurement window of the F2 goodput run, with the corrupted flits,
// replays and Ack round trips of each direction counted inside it
task automatic f2_goodput_window(int from_flits, int to_flits, output real share[2],
                                 output int corrupted[2], output int replays[2],
                                 output longint round_trip[2]);
  longint trip_sum[2];
  int     trips   [2];
  while (source[0][0].sent < from_flits) @(posedge clk);
  corrupted[0] = g_link[0].u_channel.flits_corrupted;
  corrupted[1] = g_link[1].u_channel.flits_corrupted;
  for (int x = 0; x < 2; x++) begin
    replays[x]  = tx_check[x].replays;
    trip_sum[x] = tx_check[x].round_trip_sum;
    trips[x]    = tx_check[x].round_trips;
  end

  measure_share_window(from_flits, to_flits);

  corrupted[0] = g_link[0].u_channel.flits_corrupted - corrupted[0];
  corrupted[1] = g_link[1].u_channel.flits_corrupted - corrupted[1];
  for (int x = 0; x < 2; x++) begin
    share[x]      = side_payload_share(x);
    replays[x]    = tx_check[x].replays - replays[x];
    trips[x]      = tx_check[x].round_trips - trips[x];
    round_trip[x] = (trips[x] > 0) ? (tx_check[x].round_trip_sum - trip_sum[x]) / trips[x] : 0;
  end
endtask

task automatic test_f2_goodput();
  real    clean           [2];
  real    noisy           [2];
  real    ratio           [2];
  int     corrupted       [2];
  int     replays         [2];
  longint round_trip      [2];
  int     clean_corrupted [2];
  int     clean_replays   [2];
  longint clean_round_trip[2];
  int     free_flits;
  int     corrupt_min;
  real    goodput_min;
  free_flits  = 4000;
  corrupt_min = 30;
  goodput_min = 85.0;
  void'($value$plusargs("FREE_FLITS=%d", free_flits));
  void'($value$plusargs("MIN_CORRUPT=%d", corrupt_min));
  void'($value$plusargs("GOODPUT_MIN=%f", goodput_min));
  if (error_every == 0) error_every = 1000;
  f2_start(1'b1, 2);
  start_sources(3, free_flits + flits, 100);

  // Error-free phase
  f2_goodput_window(free_flits / 8, free_flits * 7 / 8, clean, clean_corrupted, clean_replays,
                    clean_round_trip);
  while (source[0][0].sent < free_flits) @(posedge clk);

  // Phase with corrupted flits
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  f2_goodput_window(free_flits + flits / 8, free_flits + flits * 7 / 8, noisy, corrupted, replays,
                    round_trip);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;

  for (int x = 0; x < 2; x++) begin
    ratio[x] = (clean[x] > 0.0) ? 100.0 * noisy[x] / clean[x] : 0.0;
    $display("  side %0d error-free: share %0.2f%%, Ack round trip mean %0d lclk, %0d replays", x,
             clean[x], clean_round_trip[x], clean_replays[x]);
    $display(
        "  side %0d with errors: share %0.2f%%, ratio %0.2f%%, %0d flits corrupted, %0d replays, Ack round trip mean %0d lclk",
        x, noisy[x], ratio[x], corrupted[x], replays[x], round_trip[x]);
  end
  wait_drain(200000);
  for (int x = 0; x < 2; x++) begin
    if (clean_corrupted[x] != 0 || clean_replays[x] != 0)
      report_error($sformatf(
                   "side %0d: %0d flits corrupted and %0d replays in the error-free window",
                   x,
                   clean_corrupted[x],
                   clean_replays[x]
                   ));
    if (corrupted[x] < corrupt_min)
      report_error($sformatf(
                   "side %0d: only %0d flits corrupted in the measurement, %0d needed",
                   x,
                   corrupted[x],
                   corrupt_min
                   ));
    if (ratio[x] < goodput_min)
      report_error($sformatf(
                   "side %0d goodput ratio %0.2f%% below %0.1f%%", x, ratio[x], goodput_min));
  end
endtask

// ============================================================================
// Formats 1, 4, 5 and 6
// ============================================================================
// Saturated traffic with errors in the +FORMAT format
task automatic test_format_errors();
  logic [31:0] value;
  wait_link_up(20000, "bring-up");
  for (int x = 0; x < 2; x++) begin
    check_status(x, expect_format);
    check_capabilities(x);
  end
  if (error_every == 0) error_every = 20;
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  start_sources(3, flits, 100);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;

  // Wait for corrupted flits still on the channel or in the receive pipeline
  // to be counted before the counters are read
  wait_cycles(200);
  for (int x = 0; x < 2; x++) begin
    if ((x == 0 ? g_link[0].u_channel.flits_corrupted : g_link[1].u_channel.flits_corrupted) == 0)
      finish_test(1'b0, $sformatf("channel %0d corrupted no flit", x));
    if (tx_check[x].replays == 0) finish_test(1'b0, $sformatf("side %0d never replayed", x));
    read_counter(x, BKD_REG_CNT_CRC, "CRC error", value);
    if (value != monitor[1-x].rx_crc_bad)
      report_error(
          $sformatf(
          "side %0d counted %0d CRC errors, the reference %0d", x, value, monitor[1-x].rx_crc_bad));
    expect_counter_range(x, BKD_REG_CNT_REPLAY, "replay", 1, 'hFFFF);
  end
endtask

// Raw beats with errors, stack 0 both ways
task automatic test_f1_raw();
  int waited;
  format_configure(FORMAT1_ONLY, 1'b1, 1'b0);
  format_models(FMT_RAW, 1'b0);
  wait_format(FMT_RAW, 1, 40000, "Format 1 bring-up");
  for (int x = 0; x < 2; x++) expect_format_status(x, FMT_RAW, 1'b0, 2'b01);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  for (int x = 0; x < 2; x++) begin
    source[x][0].limit  = flits;
    source[x][0].enable = 1'b1;
  end
  waited = 0;
  while ((source[0][0].sent < flits || source[1][0].sent < flits || outstanding_total() != 0) &&
         waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 200000)
    finish_test(1'b0, $sformatf("%0d raw beats outstanding", outstanding_total()));
  for (int x = 0; x < 2; x++) begin
    $display("  side %0d raw beats sent %0d, received by the partner %0d, corrupted %0d", x,
             model_board[x][0].sent, dut_board[x][0].sent, monitor[x].rx_raw_corrupted);
    if (dut_board[x][0].sent != model_board[x][0].sent)
      finish_test(1'b0, $sformatf("side %0d: beats lost on the link", x));
    if (error_every > 0 && monitor[x].rx_raw_corrupted == 0)
      finish_test(1'b0, $sformatf("no corrupted beat from side %0d", x));
    expect_counter_range(x, BKD_REG_CNT_CRC, "CRC error", 0, 0);
    expect_counter_range(x, BKD_REG_CNT_REPLAY, "replay", 0, 0);
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end
endtask

// Format 1 with and without multiplexing
task automatic test_f1_two_stacks();
  link_errors_allowed = 8;
  format_configure(FORMAT1_ONLY, 1'b1, 1'b1);
  format_models(FMT_RAW, 1'b0);
  wait_first_linkerror(40000, "Format 1 with two stacks");
  if (fdi_pl_format[0] != 3'd0 || fdi_pl_format[1] != 3'd0)
    finish_test(1'b0, $sformatf(
                "formats %0d and %0d resolved with two stacks", fdi_pl_format[0], fdi_pl_format[1]
                ));
  for (int x = 0; x < 2; x++) expect_ue_logged(x, BKD_UE_NO_FORMAT, "UE NO_FORMAT");
  format_configure(FORMAT1_ONLY, 1'b1, 1'b0);
  wait_format(FMT_RAW, 1, 40000, "Format 1 without multiplexing");
  for (int x = 0; x < 2; x++) expect_format_status(x, FMT_RAW, 1'b0, 2'b01);
  for (int x = 0; x < 2; x++) begin
    source[x][0].limit  = flits;
    source[x][0].enable = 1'b1;
  end
  for (
      int waited = 0;
      source[0][0].sent < flits || source[1][0].sent < flits || outstanding_total() != 0;
      waited++
  ) begin
    if (waited > 100000) finish_test(1'b0, "raw beats not delivered");
    @(posedge clk);
  end
endtask

// ============================================================================
// Reference model check
// ============================================================================
// Retry-off receive of a whole stream
function automatic void f2_model_noretry(input byte unsigned stream[$], output int fills,
                                         output int realigns, output logic [15:0] header,
                                         output longint position);
  logic         [511:0] block;
  f2_rx_stream          rx;
  f2_rx_event_t         event_in;
  rx       = new();
  rx.retry = 1'b0;
  fills    = 0;
  realigns = 0;
  header   = '0;
  position = -1;
  for (int b = 0; b < stream.size() / 64; b++) begin
    for (int i = 0; i < 64; i++) block[i*8+:8] = stream[b*64+i];
    rx.block(block, 1'b0);
    if ((b + 1) % S == 0) rx.end_beat();
    while (rx.next(
        8'd0, event_in
    )) begin
      if (event_in.kind == RXE_FILL_ERROR) fills++;
      if (event_in.kind == RXE_REALIGN_ERROR) begin
        realigns++;
        header   = event_in.hdr;
        position = event_in.position;
      end
    end
  end
endfunction

// The stream below lays out its fill byte by byte, apart from f2_fill_end
int unsigned f2_model_stream = bkd_seed("test_f2_model");

task automatic test_f2_model();
  byte unsigned         stream           [$];
  logic         [511:0] block;
  flit_t                view;
  flit_t                flits_in         [$];
  int                   pds_at           [$];
  int                   beat_bytes;
  f2_tx_stream          tx;
  f2_rx_stream          rx;
  f2_rx_event_t         event_in;
  int                   taken;
  int                   found_pds;
  logic         [ 15:0] hdr;
  bit           [  7:0] expect_seq;
  logic         [ 15:0] crc;
  int                   pds_at_first;
  int                   second_group;
  int                   found_fill;
  int                   found_realign;
  int                   flit_at          [$];
  logic         [ 15:0] first_header;
  logic         [ 15:0] realign_header;
  longint               realign_position;

  // CRC check values of the specification
  view       = '0;
  view[0+:8] = 8'h01;
  crc        = crc16(view, 0, 128);
  if (crc != 16'h8039) report_error($sformatf("CRC of byte 0 = 01h is %04h", crc));
  view = '0;
  for (int i = 0; i < 128; i++) view[i*8+:8] = 8'(i);
  crc = crc16(view, 0, 128);
  if (crc != 16'h249F) report_error($sformatf("CRC of bytes i = i is %04h", crc));
  view = '1;
  crc  = crc16(view, 0, 128);
  if (crc != 16'h002E) report_error($sformatf("CRC of all FFh is %04h", crc));

  // PDS encoding and conditions
  hdr = pds_make(8'h5A);
  if (hdr != 16'hCA15) report_error($sformatf("PDS of 5Ah is %04h", hdr));
  if (pds_conditions(
          hdr, 8'h5A
      ) != 4 || !pds_found(
          hdr ^ PDS_COND1 ^ PDS_COND2, 1'b1, 8'h5A
      ) || pds_found(
          hdr ^ PDS_COND1 ^ PDS_COND2 ^ PDS_COND3, 1'b1, 8'h5A
      ) || !pds_found(
          hdr ^ PDS_COND3 ^ SEQ_BIT0, 1'b1, 8'h00
      ) || pds_found(
          hdr ^ PDS_COND2, 1'b0, 8'h5A
      ) || pds_found(
          hdr_make(2'b01, 1'b0, CMD_EXPLICIT, 8'h5A), 1'b1, 8'h5A
      ))
    report_error("PDS conditions wrong");
  if (f2_fill_end(
          0
      ) != 256 || f2_fill_end(
          60
      ) != 256 || f2_fill_end(
          64
      ) != 256 || f2_fill_end(
          196
      ) != 512 || f2_fill_end(
          124
      ) != 256 || f2_fill_end(
          128
      ) != 512 || f2_fill_end(
          128, 1'b1
      ) != 256 || f2_fill_end(
          132, 1'b1
      ) != 512 || f2_fill_end(
          0, 1'b1
      ) != 256)
    report_error("PDS fill end wrong");

  // Stream: 21 flits, PDS, 5 flits, implicit PDS, 3 flits, PDS, on beats of S blocks
  beat_bytes = 64 * S;
  for (int group = 0; group < 3; group++) begin
    int count;
    count = (group == 0) ? 21 : (group == 1) ? 5 : 3;
    if (group == 1) second_group = stream.size();
    for (int k = 0; k < count; k++) begin
      view = '0;
      for (int i = 0; i < 16; i++) view[i*32+:32] = bkd_next(f2_model_stream);
      view[F2_PAYLOAD_BITS+:2] = 2'b01;
      hdr                      = hdr_make(2'b01, 1'b0, CMD_EXPLICIT, 8'(flits_in.size() + 1));
      view                     = f2_seal(view, hdr);
      flits_in.push_back(view);
      flit_at.push_back(stream.size());
      for (int i = 0; i < F2_BYTES; i++) stream.push_back(view[i*8+:8]);
    end
    if (group == 0) pds_at_first = stream.size();
    pds_at.push_back(stream.size());
    hdr = (group == 1) ? 16'h0000 : pds_make(8'(flits_in.size() + 1));
    stream.push_back(hdr[7:0]);
    stream.push_back(hdr[15:8]);
    while (stream.size() % 64 != 0) stream.push_back(8'h00);
    repeat (128) stream.push_back(8'h00);
    while (stream.size() % 256 != 0) stream.push_back(8'h00);
    while (stream.size() % beat_bytes != 0) stream.push_back(8'h00);
  end

  tx         = new();
  rx         = new();
  taken      = 0;
  found_pds  = 0;
  expect_seq = 8'd1;
  for (int b = 0; b < stream.size() / 64; b++) begin
    for (int i = 0; i < 64; i++) block[i*8+:8] = stream[b*64+i];
    tx.block(block, b);
    rx.block(block, 1'b0);
    if ((b + 1) % S == 0) begin
      tx.end_beat();
      rx.end_beat();
    end
    while (rx.next(
        expect_seq, event_in
    )) begin
      if (event_in.kind == RXE_FLIT) begin
        if (!event_in.crc_ok || event_in.flit != flits_in[taken])
          report_error($sformatf("receive model: flit %0d wrong", taken));
        taken++;
        expect_seq = 8'(taken + 1);
      end
      if (event_in.kind == RXE_PDS || event_in.kind == RXE_ZERO) found_pds++;
    end
  end
  while (tx.errors.size() > 0) report_error({"transmit model: ", tx.errors.pop_front()});
  if (tx.done.size() != flits_in.size() + 3 || tx.pds_count != 2 || tx.implicit_count != 1)
    report_error($sformatf(
                 "transmit model: %0d units, %0d PDS, %0d implicit",
                 tx.done.size(),
                 tx.pds_count,
                 tx.implicit_count
                 ));
  foreach (tx.done[i]) begin
    if (tx.done[i].kind != F2_FLIT && pds_at.size() > 0) begin
      if (tx.done[i].position != pds_at[0])
        report_error($sformatf(
                     "transmit model: PDS at %0d, built at %0d", tx.done[i].position, pds_at[0]));
      void'(pds_at.pop_front());
    end
  end
  if (!tx.may_pause()) report_error("transmit model: the stream cannot pause after its last PDS");
  if (taken != flits_in.size() || found_pds != 3)
    report_error($sformatf("receive model: %0d flits and %0d PDS", taken, found_pds));

  // Retry off: the same stream with zero sequence fields
  foreach (flits_in[k]) begin
    view = f2_seal(fdi_view(FMT_68B, flits_in[k]), hdr_make(2'b01, 1'b0, CMD_EXPLICIT, 8'h00));
    for (int i = 0; i < F2_BYTES; i++) stream[flit_at[k]+i] = view[i*8+:8];
  end
  first_header = {stream[second_group+1], stream[second_group]};

  // A clean pass finds nothing. Then byte 10 after the first PDS is made
  // non-zero and either the first flit of the next group or its follower is
  // corrupted. Both faults are found once, and the realignment error logs the
  // first flit's header.
  for (int pass = 0; pass < 3; pass++) begin
    byte unsigned corrupted[$];
    string        label;
    label     = (pass == 0) ? "nothing" : (pass == 1) ? "first flit" : "follower";
    corrupted = stream;
    if (pass > 0) begin
      corrupted[pds_at_first+10] ^= 8'h02;
      corrupted[second_group+(pass-1)*F2_BYTES+5] ^= 8'h01;
    end
    f2_model_noretry(corrupted, found_fill, found_realign, realign_header, realign_position);
    if (found_fill != int'(pass > 0) || found_realign != int'(pass > 0))
      report_error($sformatf(
                   "receive model with retry off, %s corrupted: %0d bad fills and %0d realignment errors",
                   label,
                   found_fill,
                   found_realign
                   ));
    else if (pass > 0 && (realign_header != first_header || realign_position != second_group))
      report_error($sformatf(
                   "receive model with retry off, %s corrupted: header %04h at byte %0d logged, expected %04h at byte %0d",
                   label,
                   realign_header,
                   realign_position,
                   first_header,
                   second_group
                   ));
  end
  $display("  model: %0d bytes, %0d flits, %0d PDS checked at %0d bytes a beat", stream.size(),
           taken, found_pds, beat_bytes);
endtask

// ============================================================================
// Format 2 stack multiplexing
// ============================================================================
// The harness tap cuts 256-byte flits only, so these tests decode each
// side's Format 2 stream again with the reference stream model. The last
// stack sent is kept across PDS and implicit PDS and forgotten outside Active.
bit f2_wire_measure = 1'b0;
int f2_wire_last[2] = '{-1, -1};
int f2_wire_last_payload[2] = '{-1, -1};
bit f2_wire_paused[2] = '{1'b0, 1'b0};
bit f2_wire_resumed[2] = '{1'b0, 1'b0};
int f2_wire_checked[2] = '{0, 0};
int f2_wire_breaks[2] = '{0, 0};
int f2_wire_pause_checks[2] = '{0, 0};
int f2_wire_replay_checks[2] = '{0, 0};
int f2_wire_replay_tight[2] = '{0, 0};
int f2_wire_restarts[2] = '{0, 0};
longint f2_wire_stack_flits[2][2] = '{'{0, 0}, '{0, 0}};
longint f2_wire_nops[2] = '{0, 0};
bit f2_wire_seen[2][logic [63:0]];

function automatic void f2_wire_unit(int x, f2_unit_t unit);
  hdr_t        h;
  bit          throttled;
  bit          after_pause;
  bit          replayed;
  logic [63:0] key;

  // Boundaries between two flit positions
  if (unit.kind == F2_PDS) begin
    f2_wire_paused[x]  = 1'b1;
    f2_wire_resumed[x] = 1'b1;
    return;
  end
  if (unit.kind == F2_IMPLICIT) return;
  after_pause       = f2_wire_paused[x];
  f2_wire_paused[x] = 1'b0;

  // A flit position right after a PDS, behind a throttled stack's flit
  if (after_pause && f2_wire_last[x] >= 0 && throttle_expect[x][f2_wire_last[x]])
    f2_wire_pause_checks[x]++;

  h = hdr_decode(unit.hdr);
  if (h.protid == 2'b00) begin
    if (f2_wire_measure) f2_wire_nops[x]++;
    f2_wire_last[x] = -1;
    return;
  end

  // Payloads are random, so a payload seen before is a replayed flit
  key                  = flit_key(fdi_view(FMT_68B, unit.flit));
  replayed             = f2_wire_seen[x].exists(key);
  f2_wire_seen[x][key] = 1'b1;

  throttled            = throttle_expect[x][h.stack_id];
  if (throttled) begin
    f2_wire_checked[x]++;
    if (replayed) begin
      f2_wire_replay_checks[x]++;
      if (f2_wire_last_payload[x] == int'(h.stack_id)) f2_wire_replay_tight[x]++;
    end
    if (f2_wire_last[x] == int'(h.stack_id)) begin
      f2_wire_breaks[x]++;
      report_error($sformatf(
                   "side %0d sends two Format 2 flits of throttled stack %0d in a row%s, lclk %0d",
                   x,
                   h.stack_id,
                   replayed ? " in a replay" : after_pause ? " across a PDS" : "",
                   unit.cycle
                   ));
    end
    if (f2_wire_resumed[x] && f2_wire_last_payload[x] == int'(h.stack_id)) f2_wire_restarts[x]++;
  end
  f2_wire_resumed[x] = 1'b0;
  if (f2_wire_measure) f2_wire_stack_flits[x][h.stack_id]++;
  f2_wire_last[x]         = int'(h.stack_id);
  f2_wire_last_payload[x] = int'(h.stack_id);
endfunction

task automatic f2_wire_watch(int x);
  parity_slots slots;
  f2_tx_stream stream;
  slots  = new(0);
  stream = new();
  forever begin
    @(posedge clk);
    if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE || !adapter_rst_n[x] || fdi_pl_format[x] != FMT_68B)
    begin
      slots.n = monitor[x].parity_n;
      slots.restart();
      stream.restart();
      f2_wire_last[x]         = -1;
      f2_wire_last_payload[x] = -1;
      f2_wire_paused[x]       = 1'b0;
      f2_wire_resumed[x]      = 1'b0;
    end else if (rdi_lp_valid[x] && rdi_pl_trdy[x]) begin
      for (int lane = 0; lane < S; lane++) begin
        if (!slots.next_slot()) stream.block(rdi_lp_data[x][lane*512+:512], cycle);
      end
      stream.end_beat();

      // Fill errors are the wire monitor's to report
      stream.errors.delete();
      while (stream.done.size() > 0) f2_wire_unit(x, stream.done.pop_front());
    end
  end
endtask

function automatic logic [31:0] f2_mux_ctrl(int x);
  logic [31:0] value;
  value                                                 = format_ctrl(FORMAT2_ONLY, 1'b1, 1'b1);
  value[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W] = 2'(half_mask[x]);
  return value;
endfunction

// Format 2 bring-up with each side's STACK_HALF, wire decoders running
task automatic f2_mux_start(int lane_mix);
  if (STACKS != 2) finish_test(1'b0, "Format 2 multiplexing needs STACKS = 2");
  fork
    f2_wire_watch(0);
    f2_wire_watch(1);
  join_none
  fork
    apb_write(0, BKD_REG_CTRL, f2_mux_ctrl(0));
    apb_write(1, BKD_REG_CTRL, f2_mux_ctrl(1));
  join
  format_models(FMT_68B, 1'b1);
  wait_format(FMT_68B, STACKS, 40000, "Format 2 bring-up");
  if (!lanes_wired())
    finish_test(1'b0, "fdi_pl_lanes and fdi_pl_protid are not connected to the FDI sinks");
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) source[x][s].lane_mix = lane_mix;
    expect_format_status(x, FMT_68B, 1'b1, 2'b11);
    expect_register(x, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB,
                    32'(throttle_expect[x]) << BKD_STATUS_THROTTLE_LSB, "STATUS");
  end
endtask

// Every flit of each running stack delivered, once and in order
task automatic f2_mux_delivered(int idle_stack);
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      if (s == idle_stack) continue;
      if (dut_board[x][s].sent < source[x][s].limit || dut_board[x][s].matched != dut_board[x][s].sent
          || dut_board[x][s].lost != 0)
        report_error({"stream incomplete: ", dut_board[x][s].summary()});
    end
  end
endtask

function automatic void f2_wire_report();
  for (int x = 0; x < 2; x++)
  $display(
      "  side %0d wire: throttled flits checked %0d, replayed %0d (%0d behind their own stack), after a PDS %0d, restarts %0d, breaks %0d",
      x,
      f2_wire_checked[x],
      f2_wire_replay_checks[x],
      f2_wire_replay_tight[x],
      f2_wire_pause_checks[x],
      f2_wire_restarts[x],
      f2_wire_breaks[x]
  );
endfunction

// Stacks of both sides saturated, or one idle with +IDLE_STACK, throttled
// by +HALF_A and +HALF_B, with channel errors by +ERR_N. Shares are taken
// over the middle three quarters of the traffic.
task automatic test_f2_mux();
  real    share      [2];
  real    ceiling    [2];
  real    split      [2];
  real    positions  [2];
  int     idle_stack;
  int     busy_stack;
  bit     lone;
  longint total;

  idle_stack = -1;
  void'($value$plusargs("IDLE_STACK=%d", idle_stack));
  busy_stack = (idle_stack == 0) ? 1 : 0;
  lone       = (idle_stack >= 0);
  f2_mux_start(2);
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  for (int x = 0; x < 2; x++) begin
    for (int s = 0; s < STACKS; s++) begin
      if (s == idle_stack) continue;
      source[x][s].limit         = flits;
      source[x][s].valid_percent = 100;
      source[x][s].enable        = 1'b1;
    end
  end

  // Measurement window
  for (int x = 0; x < 2; x++) begin
    monitor[x].payload_blocks = 0;
    monitor[x].measure_cycles = 0;
  end
  while (source[0][busy_stack].sent < flits / 8) @(posedge clk);
  monitor[0].measure = 1'b1;
  monitor[1].measure = 1'b1;
  f2_wire_measure    = 1'b1;
  while (source[0][busy_stack].sent < flits * 7 / 8) @(posedge clk);
  monitor[0].measure = 1'b0;
  monitor[1].measure = 1'b0;
  f2_wire_measure    = 1'b0;

  // A lone throttled stack fills every other flit position at most
  for (int x = 0; x < 2; x++) begin
    share[x]     = side_payload_share(x);
    ceiling[x]   = 100.0 * 64.0 / 68.0 * ((lone && throttle_expect[x][busy_stack]) ? 0.5 : 1.0);
    total        = f2_wire_stack_flits[x][0] + f2_wire_stack_flits[x][1];
    split[x]     = 100.0 * f2_wire_stack_flits[x][0] / (total > 0 ? total : 1);
    positions[x] = 100.0 * total / (total + f2_wire_nops[x] > 0 ? total + f2_wire_nops[x] : 1);
    $display(
        "  side %0d payload share %0.2f%% (ceiling %0.2f%%), stack 0 %0.1f%% of %0d flits, flit positions used %0.1f%%",
        x, share[x], ceiling[x], split[x], total, positions[x]);
  end
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  f2_wire_report();

  for (int x = 0; x < 2; x++) begin
    total = f2_wire_stack_flits[x][0] + f2_wire_stack_flits[x][1];
    if (total == 0) report_error($sformatf("side %0d sent no flit in the window", x));
    if (share[x] > ceiling[x] + 0.5)
      report_error($sformatf("side %0d payload share %0.2f%% above %0.2f%%", x, share[x], ceiling[x]
                   ));
    if (error_every == 0 && share[x] < ceiling[x] * efficiency_min / 100.0)
      report_error($sformatf(
                   "side %0d payload share %0.2f%% below %0.1f%% of %0.2f%%",
                   x,
                   share[x],
                   efficiency_min,
                   ceiling[x]
                   ));
    if (!lone && (split[x] < 45.0 || split[x] > 55.0))
      report_error($sformatf("side %0d gives stack 0 %0.1f%% of its flits", x, split[x]));
    if (lone && f2_wire_stack_flits[x][idle_stack] != 0)
      report_error($sformatf("side %0d sent flits of idle stack %0d", x, idle_stack));
    if (lone && throttle_expect[x][busy_stack] && positions[x] > 50.5)
      report_error($sformatf(
                   "side %0d throttled stack %0d holds %0.1f%% of the flit positions",
                   x,
                   busy_stack,
                   positions[x]
                   ));
    if (throttle_expect[x] != 0 && f2_wire_checked[x] == 0)
      report_error($sformatf("side %0d: no throttled flit reached the wire check", x));
    if (error_every == 0) expect_counter_range(x, BKD_REG_CNT_REPLAY, "replay", 0, 0);
    expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  end

  // Replays must have met the throttle rule at least once
  if (error_every > 0) begin
    for (int x = 0; x < 2; x++) begin
      if (tx_check[x].replays == 0) report_error($sformatf("side %0d never replayed", x));
    end
    if (throttle_watch && f2_wire_replay_tight[0] + f2_wire_replay_tight[1] == 0)
      report_error("no replayed flit followed a flit of its own throttled stack");
  end
  f2_mux_delivered(idle_stack);
endtask

// Bursts of side A stack 0, throttled, with a pause after each, so that
// the stream restarts with the stack sent last before the PDS
task automatic test_f2_mux_pause();
  int bursts_min;
  f2_mux_start(1);
  if (!throttle_expect[0][0])
    finish_test(1'b0, "f2_mux_pause needs stack 0 throttled from A (+HALF_B=1)");
  source[0][0].gap_cycles = 40 + flit_cycles(12);
  source[0][0].limit      = flits;
  source[0][0].enable     = 1'b1;
  wait_drain(400000);
  wait_cycles(100);
  f2_wire_report();
  $display("  side 0 PDS %0d implicit PDS %0d", monitor[0].tx_pds, monitor[0].tx_implicit);

  // Transfers hold 1 to S flits, S/2 on average
  bursts_min = flits / (2 * S);
  if (f2_wire_restarts[0] < bursts_min)
    report_error($sformatf(
                 "only %0d restarts with the stack sent before the PDS, expected %0d",
                 f2_wire_restarts[0],
                 bursts_min
                 ));
  if (monitor[0].tx_pds < f2_wire_restarts[0])
    report_error($sformatf(
                 "%0d restarts after a PDS but only %0d PDS", f2_wire_restarts[0], monitor[0].tx_pds
                 ));
  if (f2_wire_checked[0] < flits)
    report_error($sformatf("wire check saw %0d of %0d flits", f2_wire_checked[0], flits));
  if (tx_check[0].replays != 0) report_error("side A replayed without errors");
  expect_counter_range(0, BKD_REG_CNT_REPLAY, "replay", 0, 0);
  expect_register(1, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  f2_mux_delivered(1);
endtask

// ============================================================================
// Corrupted explicit flit after a PDS (R2)
// ============================================================================
localparam int R2_ROUNDS = 64;

// Side A's stream as sent, decoded from the RDI before the channel
f2_unit_t r2_units[$];

task automatic r2_wire_watch();
  parity_slots slots;
  f2_tx_stream stream;
  slots  = new(0);
  stream = new();
  forever begin
    @(posedge clk);
    if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE || !adapter_rst_n[0] || fdi_pl_format[0] != FMT_68B)
    begin
      slots.restart();
      stream.restart();
    end else if (rdi_lp_valid[0] && rdi_pl_trdy[0]) begin
      for (int lane = 0; lane < S; lane++) begin
        if (!slots.next_slot()) stream.block(rdi_lp_data[0][lane*512+:512], cycle);
      end
      stream.end_beat();
      stream.errors.delete();
      while (stream.done.size() > 0) r2_units.push_back(stream.done.pop_front());
    end
  end
endtask

function automatic bit r2_payload(f2_unit_t unit);
  return unit.kind == F2_FLIT && hdr_decode(unit.hdr).protid != 2'b00;
endfunction

function automatic string r2_unit_text(f2_unit_t unit);
  case (unit.kind)
    F2_PDS:      return "PDS";
    F2_IMPLICIT: return "implicit PDS";
    default:     return hdr_text(unit.hdr);
  endcase
endfunction

// The target is the first payload flit sent after mark. It must be explicit
// and the first payload since a PDS, and two CRC-good flits must lie between
// the two. With fewer the target is the realignment candidate or its
// follower, so the receiver drops it with no CRC error and never applies the
// sequence rules to the implicit flit behind it.
function automatic string r2_stimulus_check(int mark);
  int   target;
  int   next;
  int   pds;
  int   lead_nops;
  hdr_t head;

  target = -1;
  for (int i = mark; i < r2_units.size(); i++) begin
    if (r2_payload(r2_units[i])) begin
      target = i;
      break;
    end
  end
  if (target < 0) return "no payload flit from side A after the mask was queued";
  for (int i = (target > 2) ? target - 3 : 0; i < target + 4 && i < r2_units.size(); i++)
  $display("    %s%s", (i == target) ? "target " : "", r2_unit_text(r2_units[i]));
  head = hdr_decode(r2_units[target].hdr);
  if (head.cmd != CMD_EXPLICIT) return "the target flit is not explicit";

  pds       = -1;
  lead_nops = 0;
  for (int i = target - 1; i >= 0; i--) begin
    if (r2_units[i].kind == F2_PDS) begin
      pds = i;
      break;
    end
    if (r2_units[i].kind == F2_IMPLICIT) return "an implicit PDS precedes the target flit";
    if (r2_payload(r2_units[i])) return "a payload flit precedes the target flit since the PDS";
    lead_nops++;
  end
  if (pds < 0) return "no PDS precedes the target flit";
  if (lead_nops < 2)
    return $sformatf(
        "the target flit is flit %0d after the PDS, not the third or later", lead_nops + 1
    );

  next = -1;
  for (int i = target + 1; i < r2_units.size(); i++) begin
    if (r2_units[i].kind != F2_FLIT) return "the stream pauses after the target flit";
    if (r2_payload(r2_units[i])) begin
      next = i;
      break;
    end
  end
  if (next < 0) return "no payload flit follows the target flit";
  head = hdr_decode(r2_units[next].hdr);
  if (head.cmd != CMD_ACK && head.cmd != CMD_NAK)
    return "the flit after the target carries no Ack/Nak command";
  return "";
endfunction

// Side B streams to A so that A's stream runs with Ack NOPs and A keeps an
// Ack pending. A then sends a short burst, which odd rounds split after
// its first transfer. Whether the burst starts behind an Ack NOP or
// right after a PDS, and whether the transmitter sees a fresh Ack when it
// forms the next flit, depend on timing (an Ack reaches the transmitter
// several lclk after its flit arrives). The start is swept over the rounds,
// and every round is judged from the wire.
task automatic test_r2_pds_explicit_corrupt();
  logic  [31:0] crc_before;
  logic  [31:0] crc_after;
  logic  [31:0] replay_before;
  logic  [31:0] replay_after;
  logic  [31:0] value;
  int           mark;
  int           crc_model;
  int           discards_before;
  int           replays_before;
  int           replayed_before;
  int           naks_before;
  int           accepted_before;
  int           corrupted_before;
  int           waited;
  int           reached;
  string        problem;

  fork
    r2_wire_watch();
  join_none
  f2_start(1'b1);
  burst_a(8, 16'h0000, 20000, "first burst");
  reached = 0;

  for (int round = 0; round < R2_ROUNDS; round++) begin
    wait_stream_idle(0, 40000, "before the round");
    wait_stream_idle(1, 40000, "before the round");

    // Counts before the round
    read_counter(1, BKD_REG_CNT_CRC, "CRC error", crc_before);
    read_counter(0, BKD_REG_CNT_REPLAY, "replay", replay_before);
    crc_model        = monitor[0].rx_crc_bad;
    discards_before  = rx_model[1].discards;
    replays_before   = tx_check[0].replays;
    replayed_before  = tx_check[0].replayed_flits;
    naks_before      = tx_check[1].nak_headers;
    accepted_before  = rx_model[0].accepted;
    corrupted_before = g_link[0].u_channel.headers_corrupted;

    // One sequence bit of A's next payload header, which breaks the CRC and
    // meets no PDS condition. Queued while A is paused.
    mark             = r2_units.size();
    g_link[0].u_channel.hdr_flips.push_back(SEQ_BIT0);

    // B streams, then A sends after a delay that the rounds sweep
    source[1][0].limit  = source[1][0].sent + 400;
    source[1][0].enable = 1'b1;
    waited              = 0;
    while (rx_model[0].accepted < accepted_before + 16 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) finish_test(1'b0, "side A received nothing from side B");
    wait_cycles(round / 2);
    source[0][0].lane_mix = 1;
    source[0][0].limit    = source[0][0].sent + ((round % 2 == 0) ? 4 : 1);
    source[0][0].enable   = 1'b1;
    while (source[0][0].sent < source[0][0].limit) @(posedge clk);
    if (round % 2 == 1) source[0][0].limit = source[0][0].sent + 3;
    wait_drain(100000);
    wait_stream_idle(0, 40000, "after the round");
    wait_stream_idle(1, 40000, "after the round");

    if (g_link[0].u_channel.headers_corrupted != corrupted_before + 1)
      finish_test(1'b0, $sformatf("round %0d corrupted no header", round));
    $display("  round %0d, A starts %0d lclk after B's flits arrive", round, round / 2);
    problem = r2_stimulus_check(mark);
    if (problem != "") begin
      $display("  round %0d: stimulus not reached, %s", round, problem);
      continue;
    end
    reached++;

    // Reference receiver: one CRC error, then the implicit flit dropped
    crc_model = monitor[0].rx_crc_bad - crc_model;
    $display("  round %0d: reference receiver B saw %0d CRC errors and %0d discards", round,
             crc_model, rx_model[1].discards - discards_before);
    if (crc_model != 1)
      report_error($sformatf("the reference receiver saw %0d CRC errors, expected 1", crc_model));
    if (rx_model[1].discards - discards_before < 2)
      report_error("the reference receiver kept the implicit flit after the CRC error");

    // Design: CE CRC, Nak, one replay from the target
    read_counter(1, BKD_REG_CNT_CRC, "CRC error", crc_after);
    read_counter(0, BKD_REG_CNT_REPLAY, "replay", replay_after);
    $display("  round %0d: side B CRC errors %0d, side A replays %0d (%0d flits)", round,
             crc_after - crc_before, replay_after - replay_before,
             tx_check[0].replayed_flits - replayed_before);
    if (crc_after - crc_before != crc_model)
      report_error(
          $sformatf(
          "side B counted %0d CRC errors, the reference %0d", crc_after - crc_before, crc_model));
    if (tx_check[1].nak_headers == naks_before) report_error("side B sent no Nak");
    if (tx_check[0].replays - replays_before != 1 || replay_after - replay_before != 1)
      report_error($sformatf(
                   "side A replayed %0d times (CNT_REPLAY %0d), expected 1",
                   tx_check[0].replays - replays_before,
                   replay_after - replay_before
                   ));
    if (tx_check[0].replayed_flits - replayed_before < 2)
      report_error($sformatf(
                   "side A replayed %0d flits, expected the target and its successor",
                   tx_check[0].replayed_flits - replayed_before
                   ));
  end

  $display("  stimulus reached in %0d of %0d rounds", reached, R2_ROUNDS);
  if (reached == 0) finish_test(1'b0, $sformatf("stimulus not reached in %0d rounds", R2_ROUNDS));
  apb_read(1, BKD_REG_CE_STATUS, value);
  if (!value[BKD_CE_CRC]) report_error($sformatf("side B CE_STATUS %08h: CRC not set", value));
  for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  if (u_phy.retrains != 0) report_error($sformatf("%0d retrains", u_phy.retrains));

  // Delivered streams of stack 0, both ways
  for (int x = 0; x < 2; x++) begin
    if (dut_board[x][0].matched != dut_board[x][0].sent || dut_board[x][0].lost != 0 ||
        dut_board[x][0].sent < source[x][0].limit)
      report_error({"stream incomplete: ", dut_board[x][0].summary()});
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_f2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "f2_model":                test_f2_model();
    "f2_bringup":              test_f2_bringup();
    "f2_saturated":            test_f2_saturated();
    "f2_bursty":               test_f2_bursty();
    "f2_random_bp":            test_f2_random_bp();
    "f2_crc_errors":           test_f2_crc_errors();
    "f2_pds_2bit":             test_f2_pds_2bit();
    "f2_pds_3bit":             test_f2_pds_3bit();
    "f2_false_pds":            test_f2_false_pds();
    "f2_nak_replay_retrain":   test_f2_nak_replay_retrain();
    "f2_lost_ack":             test_f2_lost_ack();
    "f2_noretry_crc":          test_f2_noretry_crc();
    "f2_noretry_realign":      test_f2_noretry_realign();
    "f2_goodput":              test_f2_goodput();
    "f2_mux":                  test_f2_mux();
    "f2_mux_pause":            test_f2_mux_pause();
    "r2_pds_explicit_corrupt": test_r2_pds_explicit_corrupt();
    "format_errors":           test_format_errors();
    "f1_raw":                  test_f1_raw();
    "f1_two_stacks":           test_f1_two_stacks();
    default:                   found = 1'b0;
  endcase
endtask
