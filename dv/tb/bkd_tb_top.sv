// ============================================================================
// bkd_tb_top.sv : two adapters back to back through a PHY model
// ============================================================================
//
// Test              Intent
// ----------------  ----------------------------------------------------------
// bringup           reset to Active on both sides, Format 3 read from STATUS
// bringup_skew      traffic from the first stack Active, skewed PHY, slow sideband
// saturated         both directions saturated, payload share of RDI beats
// random_bp         random FDI source gaps and sink backpressure
// crc_errors        one flit in N corrupted, Naks and replays, exact streams;
//                   with +RETRAIN_AT also a PHY retrain in the middle
// seq_wrap          over 255 flits with slow Acks, full buffer, number wrap
// lost_ack          Acks of an idle tail lost, recovery by the replay timer
// reset_mid         adapter A reset in traffic, FDI and APB at release
// latency           Format 6, empty link, FDI to RDI and RDI to FDI bounds

`define BKD_TB_ADAPTER_PORTS \
        .lclk              (clk), \
        .lrst_n            (adapter_rst_n[x]), \
        .fdi_lp_valid      (fdi_lp_valid[x]), \
        .fdi_lp_lanes      (fdi_lp_lanes[x]), \
        .fdi_lp_data       (fdi_lp_data[x]), \
        .fdi_lp_protid     (fdi_lp_protid[x]), \
        .fdi_pl_ready      (fdi_pl_ready[x]), \
        .fdi_pl_valid      (fdi_pl_valid[x]), \
        .fdi_pl_lanes      (fdi_pl_lanes[x]), \
        .fdi_pl_data       (fdi_pl_data[x]), \
        .fdi_pl_protid     (fdi_pl_protid[x]), \
        .fdi_lp_ready      (fdi_lp_ready[x]), \
        .fdi_lp_state_req  (fdi_lp_state_req[x]), \
        .fdi_pl_state_sts  (fdi_pl_state_sts[x]), \
        .fdi_pl_inband_pres(fdi_pl_inband_pres[x]), \
        .fdi_pl_error      (fdi_pl_error[x]), \
        .fdi_lp_linkerror  (fdi_lp_linkerror[x]), \
        .fdi_pl_format     (fdi_pl_format[x]), \
        .rdi_lp_valid      (rdi_lp_valid[x]), \
        .rdi_lp_data       (rdi_lp_data[x]), \
        .rdi_pl_trdy       (rdi_pl_trdy[x]), \
        .rdi_pl_valid      (rdi_pl_valid[x]), \
        .rdi_pl_data       (rdi_pl_data[x]), \
        .rdi_lp_state_req  (rdi_lp_state_req[x]), \
        .rdi_pl_state_sts  (rdi_pl_state_sts[x]), \
        .rdi_lp_linkerror  (rdi_lp_linkerror[x]), \
        .rdi_pl_stallreq   (rdi_pl_stallreq[x]), \
        .rdi_lp_stallack   (rdi_lp_stallack[x]), \
        .rdi_lp_sb_valid   (rdi_lp_sb_valid[x]), \
        .rdi_lp_sb_data    (rdi_lp_sb_data[x]), \
        .rdi_pl_sb_ready   (rdi_pl_sb_ready[x]), \
        .rdi_pl_sb_valid   (rdi_pl_sb_valid[x]), \
        .rdi_pl_sb_data    (rdi_pl_sb_data[x]), \
        .apb_psel          (apb_psel[x]), \
        .apb_penable       (apb_penable[x]), \
        .apb_pwrite        (apb_pwrite[x]), \
        .apb_paddr         (apb_paddr[x]), \
        .apb_pwdata        (apb_pwdata[x]), \
        .apb_pstrb         (apb_pstrb[x]), \
        .apb_pprot         (apb_pprot[x]), \
        .apb_prdata        (apb_prdata[x]), \
        .apb_pready        (apb_pready[x]), \
        .apb_pslverr       (apb_pslverr[x]), \
        .irq               (irq[x])

module bkd_tb_top #(
    parameter integer RDI_BYTES   = 256,
    parameter integer MODULES     = 1,
    parameter integer RETRY_DEPTH = 128,
    parameter integer STACKS      = 2,
    parameter integer LCLK_KHZ    = 360000,
    parameter integer PARTNER     = 0
);

  import bkd_ref_pkg::*;
  import bkd_tb_pkg::*;

  `include "bkd_defs.vh"
  `include "bkd_regs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;

  // ==========================================================================
  // Clock and resets
  // ==========================================================================
  logic       clk = 1'b0;
  logic       tb_rst_n = 1'b0;
  logic [1:0] adapter_rst_n = 2'b00;

  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Adapter ports, side A = 0 and side B = 1
  // ==========================================================================
  logic [    STACKS-1:0] fdi_lp_valid      [2];
  logic [  STACKS*S-1:0] fdi_lp_lanes      [2];
  logic [  STACKS*W-1:0] fdi_lp_data       [2];
  logic [STACKS*2*S-1:0] fdi_lp_protid     [2];
  logic [    STACKS-1:0] fdi_pl_ready      [2];
  logic [    STACKS-1:0] fdi_pl_valid      [2];
  logic [  STACKS*S-1:0] fdi_pl_lanes      [2];
  logic [  STACKS*W-1:0] fdi_pl_data       [2];
  logic [STACKS*2*S-1:0] fdi_pl_protid     [2];
  logic [    STACKS-1:0] fdi_lp_ready      [2];
  logic [  STACKS*4-1:0] fdi_lp_state_req  [2];
  logic [  STACKS*4-1:0] fdi_pl_state_sts  [2];
  logic [    STACKS-1:0] fdi_pl_inband_pres[2];
  logic [    STACKS-1:0] fdi_pl_error      [2];
  logic [    STACKS-1:0] fdi_lp_linkerror  [2];
  logic [           2:0] fdi_pl_format     [2];

  logic                  rdi_lp_valid      [2];
  logic [         W-1:0] rdi_lp_data       [2];
  logic                  rdi_pl_trdy       [2];
  logic                  rdi_pl_valid      [2];
  logic [         W-1:0] rdi_pl_data       [2];
  logic [           3:0] rdi_lp_state_req  [2];
  logic [           3:0] rdi_pl_state_sts  [2];
  logic                  rdi_lp_linkerror  [2];
  logic                  rdi_pl_stallreq   [2];
  logic                  rdi_lp_stallack   [2];
  logic                  rdi_lp_sb_valid   [2];
  logic [          31:0] rdi_lp_sb_data    [2];
  logic                  rdi_pl_sb_ready   [2];
  logic                  rdi_pl_sb_valid   [2];
  logic [          31:0] rdi_pl_sb_data    [2];

  logic                  apb_psel          [2];
  logic                  apb_penable       [2];
  logic                  apb_pwrite        [2];
  logic [          11:0] apb_paddr         [2];
  logic [          31:0] apb_pwdata        [2];
  logic [           3:0] apb_pstrb         [2];
  logic [           2:0] apb_pprot         [2];
  logic [          31:0] apb_prdata        [2];
  logic                  apb_pready        [2];
  logic                  apb_pslverr       [2];
  logic                  irq               [2];

  logic [         S-1:0] rx_sof            [2];
  logic [         S-1:0] rx_parity         [2];
  logic [         S-1:0] rx_bad            [2];

  // ==========================================================================
  // Adapters, FDI agents and APB masters
  // ==========================================================================
  for (genvar x = 0; x < 2; x++) begin : g_side
    // Side B, or both sides, can be the behavioral partner instead
    if (PARTNER == 2 || (PARTNER == 1 && x == 1)) begin : g_model
      bkd_partner_model #(
          .RDI_BYTES  (RDI_BYTES),
          .MODULES    (MODULES),
          .RETRY_DEPTH(RETRY_DEPTH),
          .STACKS     (STACKS),
          .LCLK_KHZ   (LCLK_KHZ)
      ) u_dut (
          `BKD_TB_ADAPTER_PORTS
      );
    end else begin : g_rtl
      bkd_adapter #(
          .RDI_BYTES  (RDI_BYTES),
          .MODULES    (MODULES),
          .RETRY_DEPTH(RETRY_DEPTH),
          .STACKS     (STACKS),
          .LCLK_KHZ   (LCLK_KHZ)
      ) u_dut (
          `BKD_TB_ADAPTER_PORTS
      );
    end

    bkd_tb_apb u_apb (
        .clk    (clk),
        .psel   (apb_psel[x]),
        .penable(apb_penable[x]),
        .pwrite (apb_pwrite[x]),
        .paddr  (apb_paddr[x]),
        .pwdata (apb_pwdata[x]),
        .pstrb  (apb_pstrb[x]),
        .pprot  (apb_pprot[x]),
        .prdata (apb_prdata[x]),
        .pready (apb_pready[x]),
        .pslverr(apb_pslverr[x])
    );

    for (genvar s = 0; s < STACKS; s++) begin : g_stack
      bkd_tb_fdi_src #(
          .S    (S),
          .SIDE (x),
          .STACK(s)
      ) u_src (
          .clk      (clk),
          .rst_n    (adapter_rst_n[x]),
          .valid    (fdi_lp_valid[x][s]),
          .data     (fdi_lp_data[x][s*W+:W]),
          .ready    (fdi_pl_ready[x][s]),
          .state_sts(fdi_pl_state_sts[x][s*4+:4]),
          .format   (fdi_pl_format[x])
      );

      bkd_tb_fdi_snk #(
          .S    (S),
          .SIDE (x),
          .STACK(s)
      ) u_snk (
          .clk      (clk),
          .rst_n    (adapter_rst_n[x]),
          .valid    (fdi_pl_valid[x][s]),
          .data     (fdi_pl_data[x][s*W+:W]),
          .ready    (fdi_lp_ready[x][s]),
          .state_sts(fdi_pl_state_sts[x][s*4+:4])
      );

      // The protocol layer always asks for Active
      assign fdi_lp_state_req[x][s*4+:4]  = adapter_rst_n[x] ? BKD_REQ_ACTIVE : BKD_REQ_NOP;
      assign fdi_lp_lanes[x][s*S+:S]      = '1;
      assign fdi_lp_protid[x][s*2*S+:2*S] = {S{2'b01}};
      assign fdi_lp_linkerror[x][s]       = 1'b0;
    end
  end

  // ==========================================================================
  // PHY, channels and monitors
  // ==========================================================================
  bkd_phy_model u_phy (
      .clk           (clk),
      .rst_n         (tb_rst_n),
      .adapter_rst_n (adapter_rst_n),
      .lp_state_req_a(rdi_lp_state_req[0]),
      .lp_state_req_b(rdi_lp_state_req[1]),
      .lp_linkerror_a(rdi_lp_linkerror[0]),
      .lp_linkerror_b(rdi_lp_linkerror[1]),
      .lp_stallack_a (rdi_lp_stallack[0]),
      .lp_stallack_b (rdi_lp_stallack[1]),
      .pl_state_sts_a(rdi_pl_state_sts[0]),
      .pl_state_sts_b(rdi_pl_state_sts[1]),
      .pl_stallreq_a (rdi_pl_stallreq[0]),
      .pl_stallreq_b (rdi_pl_stallreq[1])
  );

  for (genvar x = 0; x < 2; x++) begin : g_link
    bkd_channel_model #(
        .S(S)
    ) u_channel (
        .clk      (clk),
        .rst_n    (tb_rst_n),
        .tx_valid (rdi_lp_valid[x]),
        .tx_data  (rdi_lp_data[x]),
        .tx_trdy  (rdi_pl_trdy[x]),
        .tx_sts   (rdi_pl_state_sts[x]),
        .rx_sts   (rdi_pl_state_sts[1-x]),
        .rx_valid (rdi_pl_valid[1-x]),
        .rx_data  (rdi_pl_data[1-x]),
        .rx_sof   (rx_sof[1-x]),
        .rx_parity(rx_parity[1-x]),
        .rx_bad   (rx_bad[1-x])
    );

    bkd_sb_channel u_sideband (
        .clk     (clk),
        .rst_n   (tb_rst_n),
        .tx_valid(rdi_lp_sb_valid[x]),
        .tx_data (rdi_lp_sb_data[x]),
        .tx_ready(rdi_pl_sb_ready[x]),
        .rx_valid(rdi_pl_sb_valid[1-x]),
        .rx_data (rdi_pl_sb_data[1-x])
    );

    bkd_tb_wire_mon #(
        .S     (S),
        .TX    (x),
        .STACKS(STACKS)
    ) u_monitor (
        .clk        (clk),
        .tx_rst_n   (adapter_rst_n[x]),
        .rx_rst_n   (adapter_rst_n[1-x]),
        .tx_valid   (rdi_lp_valid[x]),
        .tx_data    (rdi_lp_data[x]),
        .tx_trdy    (rdi_pl_trdy[x]),
        .tx_sts     (rdi_pl_state_sts[x]),
        .tx_stallack(rdi_lp_stallack[x]),
        .tx_format  (fdi_pl_format[x]),
        .rx_valid   (rdi_pl_valid[1-x]),
        .rx_data    (rdi_pl_data[1-x]),
        .rx_sof     (rx_sof[1-x]),
        .rx_parity  (rx_parity[1-x]),
        .rx_bad     (rx_bad[1-x]),
        .rx_sts     (rdi_pl_state_sts[1-x]),
        .rx_format  (fdi_pl_format[1-x])
    );
  end

  // ==========================================================================
  // Reset checks
  // ==========================================================================
  // No port accepts or offers a transfer while its adapter is in reset
  for (genvar x = 0; x < 2; x++) begin : g_reset_check
    a_fdi_ready_in_reset :
    assert property (@(posedge clk) disable iff (!tb_rst_n) !adapter_rst_n[x] |-> fdi_pl_ready[x] == '0)
    else report_error($sformatf("side %0d FDI ready while in reset", x));

    a_fdi_valid_in_reset :
    assert property (@(posedge clk) disable iff (!tb_rst_n) !adapter_rst_n[x] |-> fdi_pl_valid[x] == '0)
    else report_error($sformatf("side %0d FDI valid while in reset", x));

    a_rdi_valid_in_reset :
    assert property (@(posedge clk) disable iff (!tb_rst_n) !adapter_rst_n[x] |-> !rdi_lp_valid[x])
    else report_error($sformatf("side %0d RDI valid while in reset", x));

    a_sb_valid_in_reset :
    assert property (@(posedge clk) disable iff (!tb_rst_n) !adapter_rst_n[x] |-> !rdi_lp_sb_valid[x])
    else report_error($sformatf("side %0d sideband valid while in reset", x));

    a_apb_ready_in_reset :
    assert property (@(posedge clk) disable iff (!tb_rst_n)
        !adapter_rst_n[x] && apb_psel[x] |-> !apb_pready[x])
    else report_error($sformatf("side %0d APB ready while in reset", x));

    a_stall_quiet :
    assert property (@(posedge clk) disable iff (!tb_rst_n || !adapter_rst_n[x])
        rdi_lp_stallack[x] |-> !rdi_lp_valid[x])
    else report_error($sformatf("side %0d RDI valid while acknowledging a stall", x));
  end

  // Every flit sent before a path through RDI Reset may be lost
  logic [3:0] sts_last[2] = '{BKD_ST_RESET, BKD_ST_RESET};
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      if (rdi_pl_state_sts[x] == BKD_ST_RESET && sts_last[x] != BKD_ST_RESET) mark_all_lossy();
      sts_last[x] = rdi_pl_state_sts[x];
    end
  end

  // State trace
  logic [STACKS*4-1:0] fdi_sts_last                    [2];
  logic [         3:0] rdi_sts_last                    [2];
  bit                  trace = $test$plusargs("TRACE");
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      if (trace && (fdi_pl_state_sts[x] !== fdi_sts_last[x] || rdi_pl_state_sts[x] !== rdi_sts_last[x]))
        $display(
            "[%0d] side %0d RDI %h stacks %h format %0d",
            cycle,
            x,
            rdi_pl_state_sts[x],
            fdi_pl_state_sts[x],
            fdi_pl_format[x]
        );
      fdi_sts_last[x] = fdi_pl_state_sts[x];
      rdi_sts_last[x] = rdi_pl_state_sts[x];
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================
  // Plusargs: +NAME (name printed in the verdict), +CYCLES (watchdog), +FLITS
  // (flits per stack and side), +ERR_N (one flit in N corrupted), +RETRAIN_AT
  // (PHY retrain that many lclk after link-up), +LAT and
  // +SLOW_LAT (channel latency, B to A for the slow one), +EFF_MIN (payload
  // share floor in percent), +FORMAT (3 or 6), +NOP_CHECK (an Ack NOP with
  // no Ack pending fails the test), +TRACE; the PHY and sideband models
  // take +TRAIN, +RETRAIN_DELAY, +SKEW, +SB_LATENCY and +SB_READY_PCT.
  string test_name = "bringup";
  string report_name;
  int    watchdog_cycles = 200000;
  int    flits = 200;
  int    link_errors_allowed = 0;
  real   efficiency_min = 0.0;
  int    error_every = 0;
  int    slow_latency = 0;
  int    expect_format = FMT_STD_END;
  int    retrain_at = 0;
  bit    finished = 1'b0;

  task automatic finish_test(bit pass, string reason);
    if (finished) return;
    finished = 1'b1;
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        $display("  %s", dut_board[x][s].summary());
        $display("  %s", model_board[x][s].summary());
      end
      $display(
          "  side %0d: new %0d replayed %0d replays %0d NOPs %0d handshake NOPs %0d Naks %0d wraps %0d max unacked %0d",
          x, tx_check[x].new_flits, tx_check[x].replayed_flits, tx_check[x].replays,
          tx_check[x].nop_flits, tx_check[x].hs_nops, tx_check[x].nak_headers, tx_check[x].wraps,
          tx_check[x].max_unacked);
      $display(
          "  side %0d: Ack round trip mean %0d max %0d lclk", x,
          tx_check[x].round_trips > 0 ? tx_check[x].round_trip_sum / tx_check[x].round_trips : 0,
          tx_check[x].round_trip_max);
    end
    for (int x = 0; x < 2; x++) begin
      $display("  side %0d reference receiver: accepted %0d duplicates %0d discarded %0d", x,
               rx_model[x].accepted, rx_model[x].duplicates, rx_model[x].discards);
    end
    $display("  Ack NOPs with no Ack pending: %0d from A, %0d from B",
             g_link[0].u_monitor.idle_nops, g_link[1].u_monitor.idle_nops);
    $display("  wire A to B: flits sent %0d received %0d with bad CRC %0d",
             g_link[0].u_monitor.tx_flits, g_link[0].u_monitor.rx_flits,
             g_link[0].u_monitor.rx_crc_bad);
    $display("  wire B to A: flits sent %0d received %0d with bad CRC %0d",
             g_link[1].u_monitor.tx_flits, g_link[1].u_monitor.rx_flits,
             g_link[1].u_monitor.rx_crc_bad);
    $display("  channels: flits corrupted %0d and %0d, beats dropped outside Active %0d and %0d",
             g_link[0].u_channel.flits_corrupted, g_link[1].u_channel.flits_corrupted,
             g_link[0].u_channel.beats_dropped, g_link[1].u_channel.beats_dropped);
    $display("  latency: FDI to RDI at most %0d lclk, RDI to FDI at most %0d lclk", fdi_to_rdi_max,
             rdi_to_fdi_max);
    $display("  PHY: Active entries %0d retrains %0d LinkErrors %0d stalls %0d",
             u_phy.active_entries, u_phy.retrains, u_phy.link_errors, u_phy.stall_count);
    if (pass) begin
      $display("BKD_TEST PASS %s", report_name);
    end else begin
      $error("%s failed: %s", report_name, reason);
      $display("BKD_TEST FAIL %s %s", report_name, reason);
    end
    $finish;
  endtask

  // Stop at the first checker error or PHY fault
  always @(posedge clk) begin
    if (!finished && error_count > 0) finish_test(1'b0, first_error);
    if (!finished && u_phy.fault != "") finish_test(1'b0, {"PHY: ", u_phy.fault});
  end

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    report_name = test_name;
    void'($value$plusargs("NAME=%s", report_name));
    void'($value$plusargs("CYCLES=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    finish_test(1'b0, $sformatf("watchdog: no end after %0d lclk", watchdog_cycles));
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit stacks_active(int x);
    for (int s = 0; s < STACKS; s++) begin
      if (fdi_pl_state_sts[x][s*4+:4] != BKD_ST_ACTIVE) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_link_up(int limit, string what);
    int waited;
    waited = 0;
    while (!(stacks_active(
        0
    ) && stacks_active(
        1
    )) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      finish_test(1'b0, $sformatf(
                  "%s: stacks not Active after %0d lclk (A %h B %h, RDI %h %h)",
                  what,
                  limit,
                  fdi_pl_state_sts[0],
                  fdi_pl_state_sts[1],
                  rdi_pl_state_sts[0],
                  rdi_pl_state_sts[1]
                  ));
  endtask

  function automatic bit sources_done();
    for (int s = 0; s < STACKS; s++) begin
      if (source[0][s].sent < source[0][s].limit) return 1'b0;
      if (source[1][s].sent < source[1][s].limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drain(int limit);
    int waited;
    waited = 0;
    while ((!sources_done() || outstanding_total() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      finish_test(
          1'b0, $sformatf(
          "traffic not delivered within %0d lclk, %0d flits outstanding", limit, outstanding_total()
          ));
  endtask

  task automatic start_sources(int side_mask, int count, int valid_percent);
    for (int s = 0; s < STACKS; s++) begin
      if (side_mask[0]) begin
        source[0][s].limit         = count;
        source[0][s].valid_percent = valid_percent;
        source[0][s].enable        = 1'b1;
      end
      if (side_mask[1]) begin
        source[1][s].limit         = count;
        source[1][s].valid_percent = valid_percent;
        source[1][s].enable        = 1'b1;
      end
    end
  endtask

  task automatic set_sinks(int ready_percent);
    for (int s = 0; s < STACKS; s++) begin
      sink[0][s].ready_percent = ready_percent;
      sink[1][s].ready_percent = ready_percent;
    end
  endtask

  task automatic apb_write(int x, logic [11:0] address, logic [31:0] value);
    if (x == 0) g_side[0].u_apb.write(address, value);
    else g_side[1].u_apb.write(address, value);
  endtask

  task automatic apb_read(int x, logic [11:0] address, output logic [31:0] value);
    if (x == 0) g_side[0].u_apb.read(address, value);
    else g_side[1].u_apb.read(address, value);
  endtask

  function automatic logic [31:0] ctrl_value(logic [5:0] formats);
    logic [31:0] value;
    value                                         = BKD_CTRL_RESET;
    value[BKD_CTRL_FMT_EN_LSB+:BKD_CTRL_FMT_EN_W] = formats;
    return value;
  endfunction

  // Control register of both sides, written while the PHY still trains
  task automatic configure(logic [5:0] formats);
    fork
      apb_write(0, BKD_REG_CTRL, ctrl_value(formats));
      apb_write(1, BKD_REG_CTRL, ctrl_value(formats));
    join
  endtask

  task automatic check_status(int x, int format);
    logic [31:0] value;
    apb_read(x, BKD_REG_STATUS, value);
    if (value[BKD_STATUS_FMT_LSB+:BKD_STATUS_FMT_W] != format[2:0])
      report_error($sformatf(
                   "side %0d STATUS %08h: format %0d, expected %0d",
                   x,
                   value,
                   value[BKD_STATUS_FMT_LSB+:BKD_STATUS_FMT_W],
                   format
                   ));
    if (!value[BKD_STATUS_PEX_DONE_BIT])
      report_error($sformatf("side %0d STATUS %08h: exchange not done", x, value));
    if (!value[BKD_STATUS_RETRY_BIT])
      report_error($sformatf("side %0d STATUS %08h: retry not in effect", x, value));
    if (value[BKD_STATUS_RDI_STS_LSB+:BKD_STATUS_RDI_STS_W] != BKD_ST_ACTIVE)
      report_error($sformatf("side %0d STATUS %08h: RDI not Active", x, value));
    if (value[BKD_STATUS_STACK_EN_LSB+:BKD_STATUS_STACK_EN_W] != ((STACKS == 2) ? 2'b11 : 2'b01))
      report_error($sformatf("side %0d STATUS %08h: stack enables wrong", x, value));
    if (value[BKD_STATUS_LSM0_LSB+:BKD_STATUS_LSM_W] != BKD_ST_ACTIVE)
      report_error($sformatf("side %0d STATUS %08h: stack 0 not Active", x, value));
    if (fdi_pl_format[x] != format[2:0])
      report_error($sformatf("side %0d fdi_pl_format %0d, expected %0d", x, fdi_pl_format[x], format
                   ));
  endtask

  task automatic check_capabilities(int x);
    logic [31:0] value;
    apb_read(x, BKD_REG_CAP0, value);
    if (value[BKD_CAP0_RDI_BYTES_LSB+:BKD_CAP0_RDI_BYTES_W] != RDI_BYTES ||
        value[BKD_CAP0_MODULES_LSB+:BKD_CAP0_MODULES_W] != MODULES ||
        value[BKD_CAP0_STACKS_LSB+:BKD_CAP0_STACKS_W] != STACKS)
      report_error($sformatf("side %0d CAP0 %08h does not match the build", x, value));
    apb_read(x, BKD_REG_CAP1, value);
    if (value[BKD_CAP1_RETRY_DEPTH_LSB+:BKD_CAP1_RETRY_DEPTH_W] != RETRY_DEPTH[7:0])
      report_error($sformatf("side %0d CAP1 %08h: retry depth wrong", x, value));
  endtask

  task automatic read_counter(int x, logic [11:0] address, string what, output logic [31:0] value);
    apb_read(x, address, value);
    $display("  side %0d %s counter %0d", x, what, value);
  endtask

  task automatic end_checks();
    if (u_phy.link_errors > link_errors_allowed)
      finish_test(1'b0, $sformatf("%0d unexpected LinkError entries", u_phy.link_errors));
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (dut_board[x][s].outstanding() != 0)
          finish_test(1'b0, {"flits not delivered: ", dut_board[x][s].summary()});
        if (model_board[x][s].outstanding() != 0)
          finish_test(1'b0, {"flits not accepted by the reference: ", model_board[x][s].summary()});
      end
    end
    if (error_count > 0) finish_test(1'b0, first_error);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  localparam logic [5:0] FORMAT3_ONLY = 6'b000100;
  localparam logic [5:0] ALL_FORMATS = 6'b111111;

  task automatic test_bringup();
    wait_link_up(20000, "bring-up");
    for (int x = 0; x < 2; x++) begin
      check_status(x, FMT_STD_END);
      check_capabilities(x);
    end
    start_sources(3, 16, 100);
    wait_drain(20000);
  endtask

  // Sources wait for their own stack's Active and start at once, so the side
  // that enters Active first sends while the other may still be finishing
  // its sideband handshake
  task automatic test_bringup_skew();
    start_sources(3, flits, 100);
    wait_link_up(40000, "bring-up");
    wait_drain(100000);
  endtask

  task automatic test_saturated();
    real share;
    wait_link_up(20000, "bring-up");
    if (fdi_pl_format[0] != expect_format[2:0])
      finish_test(1'b0, $sformatf(
                  "format %0d resolved, expected %0d", fdi_pl_format[0], expect_format));
    g_link[0].u_channel.error_every = error_every;
    g_link[1].u_channel.error_every = error_every;
    start_sources(3, flits, 100);
    while (!(source[0][0].sent >= flits / 8)) @(posedge clk);
    monitor[0].measure = 1'b1;
    monitor[1].measure = 1'b1;
    while (!(source[0][0].sent >= flits * 7 / 8)) @(posedge clk);
    monitor[0].measure = 1'b0;
    monitor[1].measure = 1'b0;
    wait_drain(50000);
    for (int x = 0; x < 2; x++) begin
      share = 100.0 * monitor[x].payload_blocks /
          (S * (monitor[x].measure_cycles > 0 ? monitor[x].measure_cycles : 1));
      $display("  side %0d payload share of RDI beats %0.2f%% over %0d lclk", x, share,
               monitor[x].measure_cycles);
      if (share < efficiency_min)
        finish_test(1'b0, $sformatf(
                    "side %0d payload share %0.2f%% below %0.1f%%", x, share, efficiency_min));
    end
  endtask

  task automatic test_random_bp();
    wait_link_up(20000, "bring-up");
    set_sinks(60);
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (x == 0) sink[0][s].stall_every = 400;
        else sink[1][s].stall_every = 700;
        if (x == 0) sink[0][s].stall_length = 40;
        else sink[1][s].stall_length = 60;
      end
    end
    start_sources(3, flits, 70);
    wait_drain(400000);
  endtask

  task automatic test_crc_errors();
    logic [31:0] value;
    wait_link_up(20000, "bring-up");
    if (error_every == 0) error_every = 20;

    // Directed single-bit flips in early beats of both directions, in bytes
    // that the CRCs cover
    g_link[0].u_channel.corrupt_beat(g_link[0].u_channel.beats_sent + 3, 20);
    g_link[1].u_channel.corrupt_beat(g_link[1].u_channel.beats_sent + 5, S * 256 + 3);
    g_link[0].u_channel.error_every = error_every;
    g_link[1].u_channel.error_every = error_every;
    set_sinks(90);
    start_sources(3, flits, 90);
    wait_drain(400000);
    g_link[0].u_channel.error_every = 0;
    g_link[1].u_channel.error_every = 0;
    for (int x = 0; x < 2; x++) begin
      if ((x == 0 ? g_link[0].u_channel.flits_corrupted : g_link[1].u_channel.flits_corrupted) == 0)
        finish_test(1'b0, $sformatf("channel %0d corrupted no flit", x));
      if (tx_check[x].replays == 0) finish_test(1'b0, $sformatf("side %0d never replayed", x));
      if (tx_check[1-x].nak_headers == 0)
        finish_test(1'b0, $sformatf("side %0d never sent a Nak", 1 - x));
      read_counter(x, BKD_REG_CNT_REPLAY, "replay", value);
      if (value == 0) report_error($sformatf("side %0d replay counter is 0", x));
      read_counter(x, BKD_REG_CNT_NAK_RX, "Nak received", value);
      if (value == 0) report_error($sformatf("side %0d Nak-received counter is 0", x));
      read_counter(x, BKD_REG_CNT_NAK_TX, "Nak sent", value);
      if (value == 0) report_error($sformatf("side %0d Nak-sent counter is 0", x));
      read_counter(x, BKD_REG_CNT_CRC, "CRC error", value);
      if (value == 0) report_error($sformatf("side %0d CRC error counter is 0", x));
    end
  endtask

  // Every B to A flit is lost for a while after A's last flit leaves, so A
  // loses the Acks of its tail and must recover through its replay timer
  task automatic test_lost_ack();
    int replays_before;
    wait_link_up(20000, "bring-up");
    source[0][0].limit  = flits;
    source[0][0].enable = 1'b1;
    while (tx_check[0].new_flits < flits) @(posedge clk);
    replays_before                  = tx_check[0].replays;
    g_link[1].u_channel.error_every = 1;
    wait_cycles(400 / S);
    g_link[1].u_channel.error_every = 0;
    wait_drain(20000);
    for (int waited = 0; tx_check[0].unacked != 0; waited++) begin
      if (waited > 20000) finish_test(1'b0, "tail of side A never acknowledged");
      @(posedge clk);
    end
    if (tx_check[0].replays == replays_before) finish_test(1'b0, "no replay after the lost Acks");
    if (u_phy.retrains != 0)
      finish_test(1'b0, $sformatf("%0d retrains after a lost Ack", u_phy.retrains));
  endtask

  task automatic test_seq_wrap();
    int full;
    wait_link_up(20000, "bring-up");
    if (slow_latency == 0) slow_latency = (RETRY_DEPTH + 64) * 4 / S;
    g_link[1].u_channel.latency = slow_latency;
    start_sources(1, flits, 100);
    start_sources(2, flits / 8, 50);
    wait_drain(800000);
    full = (RETRY_DEPTH < MAX_UNACKED) ? RETRY_DEPTH : MAX_UNACKED;
    if (tx_check[0].wraps == 0) finish_test(1'b0, "sequence number never wrapped");
    if (tx_check[0].max_unacked < full - 4)
      finish_test(
          1'b0, $sformatf(
          "buffer never filled: at most %0d unacknowledged of %0d", tx_check[0].max_unacked, full));
  endtask

  task automatic test_reset_mid();
    logic [31:0] value;
    logic [31:0] expect_ctrl;
    int          sent_before;
    link_errors_allowed = 4;
    wait_link_up(20000, "bring-up");
    set_sinks(90);
    start_sources(3, flits, 90);
    while (!(source[0][0].sent >= flits / 4)) @(posedge clk);
    wait_cycles($urandom_range(7, 0));

    // Reset of side A in mid-traffic. Stack 0 of side A offers a flit through
    // the reset and after it, which must not be taken before the stack is
    // Active again.
    @(negedge clk);
    adapter_rst_n[0]   = 1'b0;
    source[0][0].offer = 1'b1;
    mark_all_lossy();
    sent_before = source[0][0].sent;
    repeat (16) @(negedge clk);
    adapter_rst_n[0] = 1'b1;

    // First cycle after release: APB write, then a readback
    expect_ctrl      = ctrl_value(FORMAT3_ONLY);
    apb_write(0, BKD_REG_CTRL, expect_ctrl);
    apb_read(0, BKD_REG_CTRL, value);
    if ((value & BKD_CTRL_RW_MASK) != (expect_ctrl & BKD_CTRL_RW_MASK))
      report_error(
          $sformatf(
          "CTRL reads %08h after the write at reset release, expected %08h", value, expect_ctrl));

    while (fdi_pl_state_sts[0][3:0] != BKD_ST_ACTIVE) begin
      if (fdi_pl_ready[0][0] && !finished)
        report_error("side A stack 0 takes an FDI transfer before it is Active after reset");
      @(posedge clk);
    end
    source[0][0].offer = 1'b0;
    if (source[0][0].sent != sent_before)
      report_error("side A FDI accepted a flit before the link came back");

    wait_link_up(100000, "restart after reset");
    check_status(0, FMT_STD_END);
    check_status(1, FMT_STD_END);
    wait_drain(400000);
    if (u_phy.link_errors == 0) finish_test(1'b0, "reset of side A did not restart the link");
  endtask

  task automatic test_latency();
    wait_link_up(20000, "bring-up");
    if (fdi_pl_format[0] != FMT_LAT_FULL[2:0] || fdi_pl_format[1] != FMT_LAT_FULL[2:0])
      finish_test(1'b0, $sformatf(
                  "format %0d resolved, latency is specified in Format 6", fdi_pl_format[0]));
    wait_cycles(200);
    fdi_to_rdi_max          = 0;
    rdi_to_fdi_max          = 0;
    latency_samples         = 0;
    source[0][0].gap_cycles = 80;
    source[0][0].limit      = 20;
    source[0][0].enable     = 1'b1;
    wait_drain(20000);
    $display("  FDI to RDI %0d lclk, RDI to FDI %0d lclk, %0d samples", fdi_to_rdi_max,
             rdi_to_fdi_max, latency_samples);
    if (latency_samples < 20)
      finish_test(1'b0, $sformatf("only %0d latency samples", latency_samples));
    if (fdi_to_rdi_max > 4)
      finish_test(1'b0, $sformatf("FDI to RDI %0d lclk, limit 4", fdi_to_rdi_max));
    if (rdi_to_fdi_max > 6)
      finish_test(1'b0, $sformatf("RDI to FDI %0d lclk, limit 6", rdi_to_fdi_max));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int latency;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("FLITS=%d", flits));
    void'($value$plusargs("ERR_N=%d", error_every));
    void'($value$plusargs("SLOW_LAT=%d", slow_latency));
    void'($value$plusargs("EFF_MIN=%f", efficiency_min));
    void'($value$plusargs("FORMAT=%d", expect_format));
    if (expect_format != FMT_STD_END && expect_format != FMT_LAT_FULL)
      finish_test(1'b0, $sformatf("+FORMAT=%0d: only 3 and 6 are set up", expect_format));
    setup(RETRY_DEPTH, 256 / RDI_BYTES);
    if ($value$plusargs("LAT=%d", latency)) begin
      g_link[0].u_channel.latency = latency;
      g_link[1].u_channel.latency = latency;
    end
    $display("BKD_TB %s: RDI_BYTES %0d MODULES %0d RETRY_DEPTH %0d STACKS %0d", test_name,
             RDI_BYTES, MODULES, RETRY_DEPTH, STACKS);

    // Reset, then the control register while the PHY trains
    repeat (4) @(negedge clk);
    tb_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    adapter_rst_n = 2'b11;
    if (test_name == "latency") expect_format = FMT_LAT_FULL;
    configure((expect_format == FMT_LAT_FULL) ? ALL_FORMATS : FORMAT3_ONLY);

    // PHY-initiated retrain at a chosen lclk after the first link-up
    if ($value$plusargs("RETRAIN_AT=%d", retrain_at)) begin
      fork
        begin
          wait_link_up(40000, "bring-up");
          wait_cycles(retrain_at);
          u_phy.request_retrain();
        end
      join_none
    end

    case (test_name)
      "bringup":      test_bringup();
      "bringup_skew": test_bringup_skew();
      "saturated":    test_saturated();
      "random_bp":    test_random_bp();
      "crc_errors":   test_crc_errors();
      "seq_wrap":     test_seq_wrap();
      "lost_ack":     test_lost_ack();
      "reset_mid":    test_reset_mid();
      "latency":      test_latency();
      default:        finish_test(1'b0, {"unknown test ", test_name});
    endcase
    end_checks();
    finish_test(1'b1, "");
  end

endmodule

`undef BKD_TB_ADAPTER_PORTS
