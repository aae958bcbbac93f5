// ============================================================================
// bkd_tb_tests_cov.svh : Top-level tests for coverage holes
// ============================================================================
// verilog_syntax: parse-as-module-body

// ============================================================================
// Register access
// ============================================================================
// Each access starts at a falling edge. Verilator 5.052 loses the PSEL of an
// access that starts in the time step in which the previous one ended, so
// these tests never issue two accesses back to back.
task automatic cov_apb(int x, bit write, logic [11:0] address, logic [31:0] value,
                       output logic [31:0] result, output bit error);
  @(negedge clk);
  if (x == 0) g_side[0].u_apb.access(write, address, value, result, error);
  else g_side[1].u_apb.access(write, address, value, result, error);
endtask

task automatic cov_read(int x, logic [11:0] address, output logic [31:0] value);
  bit error;
  cov_apb(x, 1'b0, address, 32'd0, value, error);
  if (error) report_error($sformatf("side %0d read of %03h answered with PSLVERR", x, address));
endtask

task automatic cov_write(int x, logic [11:0] address, logic [31:0] value);
  logic [31:0] unused;
  bit          error;
  cov_apb(x, 1'b1, address, value, unused, error);
  if (error) report_error($sformatf("side %0d write of %03h answered with PSLVERR", x, address));
endtask

task automatic cov_expect(int x, logic [11:0] address, logic [31:0] expected, string what);
  logic [31:0] value;
  cov_read(x, address, value);
  $display("  side %0d %s %08h", x, what, value);
  if (value != expected)
    report_error($sformatf("side %0d %s reads %08h, expected %08h", x, what, value, expected));
endtask

// ============================================================================
// Counter preload
// ============================================================================
// A 32-bit counter cannot be driven to its limit by traffic, so the
// counter's register is forced near the limit for one cycle and released. The
// register then counts on from that value. The hook is elaborated only where
// both sides are the RTL adapter.
int          cov_preload_index = -1;
logic [31:0] cov_preload_value;
event        cov_preload_go;
event        cov_preload_done;

// The hook reaches into the RTL, which the synthesized netlist lacks
`ifndef BKD_GL
if (PARTNER == 0) begin : g_cov_preload
  always @(cov_preload_go) begin
    @(negedge clk);
    case (cov_preload_index)
      BKD_CNT_REPLAY: begin
        force g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_REPLAY].u_cnt.cnt_q = cov_preload_value;
        force g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_REPLAY].u_cnt.cnt_q = cov_preload_value;
        @(negedge clk);
        release g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_REPLAY].u_cnt.cnt_q;
        release g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_REPLAY].u_cnt.cnt_q;
      end
      BKD_CNT_CRC: begin
        force g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_CRC].u_cnt.cnt_q = cov_preload_value;
        force g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_CRC].u_cnt.cnt_q = cov_preload_value;
        @(negedge clk);
        release g_side[0].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_CRC].u_cnt.cnt_q;
        release g_side[1].g_rtl.u_dut.u_csr.g_cnt[BKD_CNT_CRC].u_cnt.cnt_q;
      end
      default: ;
    endcase
    ->cov_preload_done;
  end
end
`endif

task automatic cov_preload(int index, logic [31:0] value);
  if (PARTNER != 0) finish_test(1'b0, "counter preload needs the RTL adapter on both sides");
`ifdef BKD_GL
  finish_test(1'b0, "counter preload needs the RTL adapter, not the netlist");
`endif
  cov_preload_index = index;
  cov_preload_value = value;
  fork
    @(cov_preload_done);
    ->cov_preload_go;
  join
endtask

// ============================================================================
// Counters: saturation and clear
// ============================================================================
// Both counters start at FFFF_FFFCh and must stop at FFFF_FFFFh (interface
// specification, section 16.9). The run corrupts one flit in ERR_N, so each
// side sees far more than 4 CRC errors and replays.
task automatic test_cov_counter_limit();
  logic [31:0] start;
  start = BKD_CNT_MAX - 32'd3;
  wait_link_up(20000, "bring-up");
  cov_preload(BKD_CNT_CRC, start);
  cov_preload(BKD_CNT_REPLAY, start);
  for (int x = 0; x < 2; x++) begin
    cov_expect(x, BKD_REG_CNT_CRC, start, "CNT_CRC after preload");
    cov_expect(x, BKD_REG_CNT_REPLAY, start, "CNT_REPLAY after preload");
  end

  if (error_every == 0) error_every = 20;
  g_link[0].u_channel.error_every = error_every;
  g_link[1].u_channel.error_every = error_every;
  start_sources(3, flits, 100);
  wait_drain(400000);
  g_link[0].u_channel.error_every = 0;
  g_link[1].u_channel.error_every = 0;
  wait_cycles(50);
  for (int x = 0; x < 2; x++) begin
    if (monitor[1-x].rx_crc_bad < 8)
      finish_test(1'b0, $sformatf(
                  "side %0d received only %0d CRC-bad flits", x, monitor[1-x].rx_crc_bad));
    if (tx_check[x].replays < 8)
      finish_test(1'b0, $sformatf("side %0d replayed only %0d times", x, tx_check[x].replays));
    cov_expect(x, BKD_REG_CNT_CRC, BKD_CNT_MAX, "CNT_CRC at the limit");
    cov_expect(x, BKD_REG_CNT_REPLAY, BKD_CNT_MAX, "CNT_REPLAY at the limit");
  end

  // Any write clears, and a quiet link adds nothing
  for (int x = 0; x < 2; x++) begin
    cov_write(x, BKD_REG_CNT_CRC, 32'h1234_5678);
    cov_write(x, BKD_REG_CNT_REPLAY, 32'd0);
  end
  wait_cycles(50);
  for (int x = 0; x < 2; x++) begin
    cov_expect(x, BKD_REG_CNT_CRC, 32'd0, "CNT_CRC after the clear");
    cov_expect(x, BKD_REG_CNT_REPLAY, 32'd0, "CNT_REPLAY after the clear");
  end
endtask

// ============================================================================
// Refused accesses
// ============================================================================
// An unmapped offset reads 0 with PSLVERR and a write to a read-only register
// is refused with PSLVERR (interface specification, section 16.1)
task automatic test_cov_refused_access();
  logic [31:0] value;
  logic [31:0] cap0;
  logic [31:0] ctrl;
  bit          error;
  for (int x = 0; x < 2; x++) begin
    cov_read(x, BKD_REG_CAP0, cap0);
    cov_read(x, BKD_REG_CTRL, ctrl);

    cov_apb(x, 1'b0, 12'h008, 32'd0, value, error);
    if (!error || value != 32'd0)
      report_error($sformatf(
                   "side %0d read of unmapped 008h: data %08h PSLVERR %0d", x, value, error));
    cov_apb(x, 1'b1, 12'h0FC, 32'hFFFF_FFFF, value, error);
    if (!error) report_error($sformatf("side %0d write of unmapped 0FCh without PSLVERR", x));
    cov_apb(x, 1'b1, BKD_REG_CAP0, ~cap0, value, error);
    if (!error) report_error($sformatf("side %0d write of CAP0 without PSLVERR", x));
    cov_apb(x, 1'b1, BKD_REG_STATUS, 32'hFFFF_FFFF, value, error);
    if (!error) report_error($sformatf("side %0d write of STATUS without PSLVERR", x));

    cov_expect(x, BKD_REG_CAP0, cap0, "CAP0 after the refused write");
    cov_expect(x, BKD_REG_CTRL, ctrl, "CTRL after the refused writes");
  end
  wait_link_up(40000, "bring-up");
  start_sources(3, flits, 100);
  wait_drain(100000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_cov(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cov_counter_limit":  test_cov_counter_limit();
    "cov_refused_access": test_cov_refused_access();
    default:              found = 1'b0;
  endcase
endtask
