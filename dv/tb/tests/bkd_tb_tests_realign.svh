// ============================================================================
// bkd_tb_tests_realign.svh : Format 2 realignment header rule
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Forged window with a refused header
// ============================================================================
// As txcrc_false_lock, but the forged window carries a header that no first
// flit has (+LOCK_HDR). The receiver of B must pass it by and realign on the
// sender's grid, so it counts no CRC error, and A replays what B missed.
task automatic test_realign_refused();
  int          beats;
  logic [15:0] header;
  logic [31:0] value;

  beats  = 2;
  header = 16'h5000;
  void'($value$plusargs("LOCK_BEATS=%d", beats));
  void'($value$plusargs("LOCK_HDR=%h", header));
  if (header == 16'h0000) finish_test(1'b0, "+LOCK_HDR must not be 0");
  f2_start(1'b1);
  start_sources(3, flits, 100);
  wait_drain(100000);
  wait_cycles(2000);

  g_link[0].u_channel.false_lock_hdr   = header;
  g_link[0].u_channel.false_lock_beats = beats;
  start_sources(3, 2 * flits, 100);
  wait_drain(200000);
  wait_cycles(2000);

  if (g_link[0].u_channel.false_locks != 1)
    finish_test(1'b0, "the channel found no window to forge");
  if (g_link[0].u_monitor.rx_off_grid != 0)
    finish_test(1'b0, "the reference receiver realigned on the refused window");
  if (g_link[1].u_monitor.rx_off_grid != 0)
    finish_test(1'b0, "the receiver of A realigned off the grid");
  if (g_link[0].u_monitor.rx_crc_bad != 0)
    finish_test(
        1'b0, $sformatf(
        "the reference receiver saw %0d CRC errors on the grid", g_link[0].u_monitor.rx_crc_bad));
  if (tx_check[0].replays == 0) finish_test(1'b0, "A did not replay the flits that B missed");

  // B counts CRC errors only after a lock off the grid
  apb_read(1, BKD_REG_CNT_CRC, value);
  $display("  side 1 CNT_CRC %0d", value);
  if (value != 0)
    finish_test(1'b0, $sformatf("side 1 CNT_CRC %0d, so it locked on the refused window", value));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_realign(input string name, output bit found);
  found = 1'b1;
  case (name)
    "realign_refused": test_realign_refused();
    default:           found = 1'b0;
  endcase
endtask
