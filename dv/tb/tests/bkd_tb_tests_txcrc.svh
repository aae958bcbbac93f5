// ============================================================================
// bkd_tb_tests_txcrc.svh : Format 2 framing and transmit CRC checks
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Realignment off the sender's grid
// ============================================================================
// The channel corrupts the first flit after a pause from A and forges a
// window with a good CRC inside a later flit (+LOCK_BEATS beats on). The
// receiver of B must lock there, as the reference receiver does, drop the
// windows after it by their CRC and recover by a replay. The wire monitor
// must not take those windows for flits that left A with a bad CRC.
task automatic test_txcrc_false_lock();
  int          beats;
  int          crc_bad;
  logic [31:0] value;

  beats = 2;
  void'($value$plusargs("LOCK_BEATS=%d", beats));
  f2_start(1'b1);
  start_sources(3, flits, 100);
  wait_drain(100000);
  wait_cycles(2000);

  g_link[0].u_channel.false_lock_beats = beats;
  start_sources(3, 2 * flits, 100);
  wait_drain(200000);
  wait_cycles(2000);

  if (g_link[0].u_channel.false_locks != 1)
    finish_test(1'b0, "the channel found no window to forge");
  if (g_link[0].u_monitor.rx_off_grid != 1)
    finish_test(1'b0, $sformatf(
                "the reference receiver realigned off the grid %0d times, expected once",
                g_link[0].u_monitor.rx_off_grid
                ));
  if (g_link[1].u_monitor.rx_off_grid != 0)
    finish_test(1'b0, "the receiver of A realigned off the grid");
  crc_bad = g_link[0].u_monitor.rx_crc_bad;
  if (crc_bad == 0) finish_test(1'b0, "no window after the false lock failed its CRC");
  if (tx_check[0].replays == 0) finish_test(1'b0, "A did not replay after the false lock");

  // Nothing else is corrupted, and a realigning receiver drops failed flits
  // without counting them, so B counts CRC errors only if it locked on the
  // forged window. It may count fewer than the reference, because it also
  // realigns after a header that proves not to be a PDS.
  apb_read(1, BKD_REG_CNT_CRC, value);
  $display("  side 1 CNT_CRC %0d, reference %0d", value, crc_bad);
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
