// ============================================================================
// bkd_tb_tests_txcrc.svh : Format 2 framing and transmit CRC checks
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Forged follower
// ============================================================================
// Rewrites the flit position after the channel's forged window into a NOP
// with a good CRC, so that the pair passes the realignment test, and gives
// the position after the pair the same header with its CRC left as it is.
// That third position is then a flit with a bad CRC on the false grid rather
// than a chance PDS, so the effect of the lock is known. The beat
// that carries the window is the newest one in the channel's line at the
// falling edge after the forgery. At 128 bytes the CRC bytes of the
// follower lie in the next beat, which is patched when it arrives.
task automatic forge_follower(input logic [15:0] header);
  flit_t         window;
  logic   [15:0] crc;
  longint        due;
  int            at;
  int            next;
  int            first_bits;
  int            waited;
  int            lane;

  waited = 0;
  while (g_link[0].u_channel.false_locks == 0 && waited < 200000) begin
    @(negedge clk);
    waited++;
  end
  if (g_link[0].u_channel.false_locks == 0) finish_test(1'b0, "the channel forged no window");
  at                                                = g_link[0].u_channel.line.size() - 1;
  due                                               = g_link[0].u_channel.line[at].due;
  g_link[0].u_channel.line[at].data[F2_BYTES*8+:16] = header;
  // The lane is indexed by a variable, because a constant index past the
  // beat of a narrow build does not compile in every simulator
  lane                                              = 1;
  if (lane < S) g_link[0].u_channel.line[at].bad[lane] = 1'b1;

  // Header and CRC in the same beat
  window = '0;
  if (RDI_BYTES >= 2 * F2_BYTES) begin
    window[0+:528] = g_link[0].u_channel.line[at].data[F2_BYTES*8+:528];
    crc = crc16(window, 0, 66);
    g_link[0].u_channel.line[at].data[F2_BYTES*8+528+:16] = crc;
    g_link[0].u_channel.line[at].data[2*F2_BYTES*8+:16] = header;
    lane = 2;
    if (lane < S) g_link[0].u_channel.line[at].bad[lane] = 1'b1;
    return;
  end

  // The line is popped at the front while the next beat is awaited, so both
  // beats are found again by their due cycle
  next = -1;
  while (next < 0) begin
    @(negedge clk);
    at = -1;
    foreach (g_link[0].u_channel.line[i]) begin
      if (g_link[0].u_channel.line[i].due == due) at = i;
      if (g_link[0].u_channel.line[i].due > due && next < 0) next = i;
    end
    if (at < 0) finish_test(1'b0, "the forged beat left the channel before the next one came");
  end
  first_bits = RDI_BYTES * 8 - F2_BYTES * 8;
  for (int bit_index = 0; bit_index < first_bits; bit_index++)
    window[bit_index] = g_link[0].u_channel.line[at].data[F2_BYTES*8+bit_index];
  for (int bit_index = 0; bit_index < 528 - first_bits; bit_index++)
    window[first_bits+bit_index] = g_link[0].u_channel.line[next].data[bit_index];
  crc                                                               = crc16(window, 0, 66);
  g_link[0].u_channel.line[next].data[(528-first_bits)+:16]         = crc;
  g_link[0].u_channel.line[next].data[(2*F2_BYTES-RDI_BYTES)*8+:16] = header;
  g_link[0].u_channel.line[next].bad[0]                             = 1'b1;
endtask

// ============================================================================
// Forged windows inside flits
// ============================================================================
// The channel corrupts the first flit after a pause from A and forges a
// window with a good CRC inside a later flit (+LOCK_BEATS beats on). The
// flit position after that window fails its CRC, so the receiver of B must
// pass the window by, count no CRC error and realign on the sender's grid,
// and A replays what B missed.
//
// With +PAIR the position after the window is forged too, into a NOP with a
// good CRC. The pair passes the realignment test, so B locks off the grid
// as the reference receiver does, drops the windows after it by their CRC
// and recovers by a replay. The wire monitor must not take those windows for
// flits that left A with a bad CRC.
task automatic test_txcrc_false_lock();
  int          beats;
  int          crc_bad;
  bit          pair;
  logic [31:0] value;

  beats = 2;
  void'($value$plusargs("LOCK_BEATS=%d", beats));
  pair = $test$plusargs("PAIR");
  f2_start(1'b1);
  start_sources(3, flits, 100);
  wait_drain(100000);
  wait_cycles(2000);

  g_link[0].u_monitor.rx_off_grid_expected = pair ? 1 : 0;
  g_link[0].u_channel.false_lock_beats     = beats;
  start_sources(3, 2 * flits, 100);
  if (pair) forge_follower(16'h1000);
  wait_drain(200000);
  wait_cycles(2000);

  if (g_link[0].u_channel.false_locks != 1)
    finish_test(1'b0, "the channel found no window to forge");
  g_link[0].u_monitor.check_off_grid();
  g_link[1].u_monitor.check_off_grid();
  if (tx_check[0].replays == 0) finish_test(1'b0, "A did not replay the flits that B missed");
  crc_bad = g_link[0].u_monitor.rx_crc_bad;
  apb_read(1, BKD_REG_CNT_CRC, value);
  $display("  side 1 CNT_CRC %0d, reference %0d", value, crc_bad);

  if (!pair) begin
    if (crc_bad != 0)
      finish_test(1'b0, $sformatf("the reference receiver saw %0d CRC errors", crc_bad));
    if (value != 0)
      finish_test(1'b0, $sformatf("side 1 CNT_CRC %0d, so it locked on the refused window", value));
    return;
  end

  // Nothing else is corrupted, and a realigning receiver drops failed flits
  // without counting them, so B counts CRC errors only if it locked on the
  // forged pair. It may count fewer than the reference, because it also
  // realigns after a header that proves not to be a PDS.
  if (crc_bad == 0) finish_test(1'b0, "no window after the false lock failed its CRC");
  if (value == 0 || value > crc_bad)
    finish_test(1'b0, $sformatf("side 1 CNT_CRC %0d against %0d in the reference", value, crc_bad));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_txcrc(input string name, output bit found);
  found = 1'b1;
  case (name)
    "txcrc_false_lock": test_txcrc_false_lock();
    default:            found = 1'b0;
  endcase
endtask
