// ============================================================================
// bkd_tb_top.sv : two adapters back to back through a PHY model
// ============================================================================
//
// Test                Intent
// ------------------  ----------------------------------------------------------
// bringup             reset to Active on both sides, Format 3 read from STATUS
// bringup_skew        traffic from the first stack Active, skewed PHY, slow sideband
// saturated           both directions saturated, payload share of RDI beats
// random_bp           random FDI source gaps and sink backpressure
// crc_errors          one flit in N corrupted, Naks and replays, exact streams;
//                     with +RETRAIN_AT also a PHY retrain in the middle
// seq_wrap            over 255 flits with slow Acks, full buffer, number wrap
// lost_ack            Acks of an idle tail lost, recovery by the replay timer
// reset_mid           adapter A reset in traffic, FDI and APB at release
// latency             Format 6, empty link, FDI to RDI and RDI to FDI bounds
// idle_reverse        one direction saturated, the other idle, Acks on NOPs
// nak_replay_retrain  Nak inside a replay, then a retrain inside the next one
// rx_backpressure     sink stall at the receive bound (no replay) and far past it
// stack_linkreset     LinkReset of stack 1 under errors, new session exact
// linkreset_stale     stack 0 LinkReset behind a stack 1 overflow, RDI Active
// retrain_no_loss     PHY and software retrains saturated, then L1 entry and exit
// handshake_skew      partner handshake NOPs before the local handshake starts
// replay_limit        every flit corrupted until Retrain, or until LinkError
// pex_stall           AdvCap stall one lclk before the timeout, or expiry
// error_log           exchange timeout, UE log and interrupt until cleared
// parity              parity on, then one flipped parity bit on a chosen module
// parity_retrain      PHY retrain while parity has moved the flit grid
// timeout_nak         tail loss, the Nak crosses the timeout replay
// nak_at_timeout      tail loss, the Nak meets the timer at 375
// handshake_nak       retrain with a Nak scheduled, handshake ends on it
// retrain_unsent      REPLAY_LIMIT 1, a counted replay, then a PHY retrain
// linkreset_crossing  both sides request LinkReset of stack 1 together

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
  logic [1:0] adapter_rst_n = 2'b11;

  // The adapters' reset falls after time 0, so that their asynchronous resets
  // see an edge even when the simulator starts them from a random state.
  initial #0 adapter_rst_n = 2'b00;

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

  // Protocol layer requests, Active unless a test says otherwise
  logic [           3:0] state_request     [2] [2];
  initial begin
    for (int x = 0; x < 2; x++) for (int s = 0; s < 2; s++) state_request[x][s] = BKD_REQ_ACTIVE;
  end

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

      // The protocol layer asks for Active unless a test says otherwise
      assign fdi_lp_state_req[x][s*4+:4]  = adapter_rst_n[x] ? state_request[x][s] : BKD_REQ_NOP;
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

  // Event record for the directed tests
  longint first_rx_beat    [2] = '{-1, -1};
  longint first_linkerror  [2] = '{-1, -1};
  bit     retrain_requested[2] = '{1'b0, 1'b0};
  longint stall_arrivals   [2]                 [$];
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      if (rdi_pl_valid[x] && first_rx_beat[x] < 0) first_rx_beat[x] = cycle;
      if (rdi_lp_linkerror[x] && first_linkerror[x] < 0) first_linkerror[x] = cycle;
      if (adapter_rst_n[x] && rdi_lp_state_req[x] == BKD_REQ_RETRAIN) retrain_requested[x] = 1'b1;
      if (rdi_pl_sb_valid[x] && rdi_pl_sb_data[x][31:24] == BKD_SB_ADVCAP &&
          rdi_pl_sb_data[x][23:16] == BKD_SB_SUB_STALL)
        stall_arrivals[x].push_back(cycle);
    end
  end

  // Longest run of FDI receive ready low, per side and stack
  int ready_low_run[2][2] = '{'{0, 0}, '{0, 0}};
  int ready_low_max[2][2] = '{'{0, 0}, '{0, 0}};
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        ready_low_run[x][s] = fdi_lp_ready[x][s] ? 0 : ready_low_run[x][s] + 1;
        if (ready_low_run[x][s] > ready_low_max[x][s]) ready_low_max[x][s] = ready_low_run[x][s];
      end
    end
  end

  // Session boundary of each stack. Once both sides' LSMs of a stack are in a
  // state that does not keep its FIFO, every flit still pending for that
  // stack belongs to the old session. The FDI must never deliver it, while
  // the reference receiver may still accept it by sequence number.
  bit session_watch = 1'b0;
  bit session_open         [2] = '{1'b1, 1'b1};
  int session_closures     [2] = '{0, 0};
  int stale_at_close       [2]                 [2];

  function automatic bit fifo_kept(logic [3:0] state);
    return state == BKD_ST_ACTIVE || state == BKD_ST_PMNAK || state == BKD_ST_RETRAIN ||
        state == BKD_ST_L1;
  endfunction

  always @(posedge clk) begin
    logic [3:0] state_a;
    logic [3:0] state_b;
    if (session_watch) begin
      for (int s = 0; s < STACKS; s++) begin
        state_a = fdi_pl_state_sts[0][s*4+:4];
        state_b = fdi_pl_state_sts[1][s*4+:4];
        if (session_open[s] && !fifo_kept(state_a) && !fifo_kept(state_b)) begin
          for (int x = 0; x < 2; x++) begin
            stale_at_close[x][s] = dut_board[x][s].close_session();
            model_board[x][s].mark_lossy();
          end
          session_open[s] = 1'b0;
          session_closures[s]++;
          $display("[%0d] stack %0d session closed, %0d and %0d flits pending from A and B", cycle,
                   s, stale_at_close[0][s], stale_at_close[1][s]);
        end else if (!session_open[s] && state_a == BKD_ST_ACTIVE && state_b == BKD_ST_ACTIVE) begin
          session_open[s] = 1'b1;
        end
      end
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
      if (trace && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x])
        $display("[%0d] side %0d sideband out %08h", cycle, x, rdi_lp_sb_data[x]);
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
  // share floor in percent), +FORMAT (3 to 6), +NOP_CHECK (an Ack NOP with
  // no Ack pending fails the test), +PARITY_N (parity set up after
  // bring-up), +TRACE; the PHY and sideband models take +TRAIN,
  // +RETRAIN_DELAY, +SKEW, +SB_LATENCY and +SB_READY_PCT. Single tests take
  // +WRAP_NAK (seq_wrap), +STALL_LCLK (rx_backpressure), +BOTH_SIDES
  // (stack_linkreset, linkreset_stale), +HS_CORRUPT (handshake_skew),
  // +BAD_FOREVER (replay_limit), +EXPIRE (pex_stall, error_log), +FLIP_BYTE,
  // +FLIP_SKIP and +TRDY_PCT (parity, share of lclk with rdi_pl_trdy high),
  // +NAK_LEAD and +NAK_DELAY (nak_at_timeout).
  bit    found_test;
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
  int    parity_n = 0;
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
    real share[2];
    wait_link_up(20000, "bring-up");
    if (fdi_pl_format[0] != expect_format[2:0])
      finish_test(1'b0, $sformatf(
                  "format %0d resolved, expected %0d", fdi_pl_format[0], expect_format));
    if (parity_n > 0) enable_parity(parity_n);
    g_link[0].u_channel.error_every = error_every;
    g_link[1].u_channel.error_every = error_every;
    start_sources(3, flits, 100);
    while (!(source[0][0].sent >= flits / 8)) @(posedge clk);
    monitor[0].measure = 1'b1;
    monitor[1].measure = 1'b1;
    while (!(source[0][0].sent >= flits * 7 / 8)) @(posedge clk);
    monitor[0].measure = 1'b0;
    monitor[1].measure = 1'b0;

    // Shares are printed before the drain so that a later failure keeps them
    for (int x = 0; x < 2; x++) begin
      share[x] = 100.0 * monitor[x].payload_blocks /
          (S * (monitor[x].measure_cycles > 0 ? monitor[x].measure_cycles : 1));
      $display("  side %0d payload share of RDI beats %0.2f%% over %0d lclk", x, share[x],
               monitor[x].measure_cycles);
    end
    wait_drain(50000);
    for (int x = 0; x < 2; x++) begin
      if (share[x] < efficiency_min)
        finish_test(1'b0, $sformatf(
                    "side %0d payload share %0.2f%% below %0.1f%%", x, share[x], efficiency_min));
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

    // With +WRAP_NAK the flit after number 250 is corrupted, so the replay
    // of a full buffer runs across the wrap
    if ($test$plusargs("WRAP_NAK")) begin
      while (tx_check[0].newest_seq < 250) @(posedge clk);
      g_link[0].u_channel.force_flits = 1;
    end
    wait_drain(800000);
    full = (RETRY_DEPTH < MAX_UNACKED) ? RETRY_DEPTH : MAX_UNACKED;
    $display("  side 0 wrapped %0d times, at most %0d unacknowledged at a wrap, buffer %0d",
             tx_check[0].wraps, tx_check[0].wrap_unacked_max, full);
    $display("  side 0 full with the window across the wrap %0d times",
             tx_check[0].full_across_wrap);
    if ($test$plusargs("WRAP_NAK") && tx_check[0].replays == 0)
      finish_test(1'b0, "no replay across the wrap");
    if (tx_check[0].wraps == 0) finish_test(1'b0, "sequence number never wrapped");
    if (tx_check[0].full_across_wrap == 0)
      finish_test(1'b0, "the buffer never filled with its window across the wrap");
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
  // Helpers of the review and corner tests
  // ==========================================================================
  function automatic int flit_lclk();
    return 256 / RDI_BYTES;
  endfunction

  function automatic int window_full();
    return (RETRY_DEPTH < MAX_UNACKED) ? RETRY_DEPTH : MAX_UNACKED;
  endfunction

  task automatic wait_until_sent(int x, int s, int count, int limit, string what);
    int waited;
    waited = 0;
    while (source[x][s].sent < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      finish_test(
          1'b0, $sformatf(
          "%s: side %0d stack %0d sent only %0d of %0d flits", what, x, s, source[x][s].sent, count
          ));
  endtask

  task automatic set_request(int x, int s, logic [3:0] request);
    @(negedge clk);
    state_request[x][s] = request;
  endtask

  task automatic software_retrain(int x);
    logic [31:0] value;
    apb_read(x, BKD_REG_CTRL, value);
    value[BKD_CTRL_SW_RETRAIN_BIT] = 1'b1;
    apb_write(x, BKD_REG_CTRL, value);
  endtask

  task automatic expect_register(int x, logic [11:0] address, logic [31:0] mask,
                                 logic [31:0] expected, string what);
    logic [31:0] value;
    apb_read(x, address, value);
    $display("  side %0d %s %08h", x, what, value);
    if ((value & mask) != (expected & mask))
      report_error(
          $sformatf(
          "side %0d %s reads %08h, expected %08h under mask %08h", x, what, value, expected, mask));
  endtask

  // Wait for a retrain to be taken and for both sides to be Active again
  task automatic wait_retrain(int retrains_before, string what);
    int waited;
    waited = 0;
    while (u_phy.retrains <= retrains_before && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) finish_test(1'b0, $sformatf("%s: no retrain taken", what));
    for (bit up = stacks_active(0); up && waited < 20000; up = stacks_active(0)) begin
      @(posedge clk);
      waited++;
    end
    wait_link_up(20000, what);
  endtask

  // Parity is set up in Retrain, so the control register is written and a
  // software retrain requested; the monitors and channels pick up N while
  // the RDI is out of Active
  task automatic enable_parity(int n);
    logic [31:0] value;
    logic [31:0] status_mask;
    int          retrains_before;
    for (int x = 0; x < 2; x++) begin
      apb_read(x, BKD_REG_CTRL, value);
      value[BKD_CTRL_PAR_EN_BIT]                  = 1'b1;
      value[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W] = 3'(n);
      apb_write(x, BKD_REG_CTRL, value);
      monitor[x].parity_n = n;
    end
    g_link[0].u_channel.parity_n = n;
    g_link[1].u_channel.parity_n = n;
    retrains_before              = u_phy.retrains;
    software_retrain(0);
    wait_retrain(retrains_before, "parity set-up retrain");
    status_mask = (32'd1 << BKD_STATUS_PAR_TX_BIT) | (32'd1 << BKD_STATUS_PAR_RX_BIT);
    for (int x = 0; x < 2; x++)
      expect_register(x, BKD_REG_STATUS, status_mask, status_mask, "STATUS");
  endtask

  task automatic check_parity_counters(int x, int module_index, int expected);
    logic [31:0] value;
    for (int m = 0; m < 4; m++) begin
      apb_read(x, BKD_REG_CNT_MOD_BASE + 12'(4 * m), value);
      if (value != ((m == module_index) ? expected : 0))
        report_error($sformatf(
                     "side %0d module %0d parity counter %0d, expected %0d",
                     x,
                     m,
                     value,
                     (m == module_index) ? expected : 0
                     ));
    end
    apb_read(x, BKD_REG_CNT_PARITY, value);
    $display("  side %0d parity counter %0d", x, value);
    if ((expected == 0) != (value == 0))
      report_error(
          $sformatf(
          "side %0d parity counter %0d, expected %0s", x, value, expected == 0 ? "0" : "non-zero"));
  endtask

  // Both RDIs stay Active, with no stall, retrain or LinkError, for a time
  task automatic hold_quiet(int lclk, string what);
    int stalls_before;
    stalls_before = u_phy.stall_count;
    repeat (lclk) begin
      @(posedge clk);
      if (rdi_pl_state_sts[0] != BKD_ST_ACTIVE || rdi_pl_state_sts[1] != BKD_ST_ACTIVE ||
          u_phy.stall_count != stalls_before || u_phy.link_errors != 0 || retrain_requested[0] ||
          retrain_requested[1])
        finish_test(1'b0, $sformatf(
                    "%s: RDI %h and %h, stalls %0d, LinkErrors %0d, Retrain requested %0d %0d",
                    what,
                    rdi_pl_state_sts[0],
                    rdi_pl_state_sts[1],
                    u_phy.stall_count - stalls_before,
                    u_phy.link_errors,
                    retrain_requested[0],
                    retrain_requested[1]
                    ));
    end
  endtask

  // ==========================================================================
  // Review and corner tests
  // ==========================================================================
  task automatic test_idle_reverse();
    real share;
    wait_link_up(20000, "bring-up");
    start_sources(1, flits, 100);
    while (!(source[0][0].sent >= flits / 8)) @(posedge clk);
    monitor[0].measure = 1'b1;
    while (!(source[0][0].sent >= flits * 7 / 8)) @(posedge clk);
    monitor[0].measure = 1'b0;
    wait_drain(50000);
    share = 100.0 * monitor[0].payload_blocks /
        (S * (monitor[0].measure_cycles > 0 ? monitor[0].measure_cycles : 1));
    $display("  side 0 payload share %0.2f%% over %0d lclk, at most %0d of %0d unacknowledged",
             share, monitor[0].measure_cycles, tx_check[0].max_unacked, window_full());
    if (share < efficiency_min)
      finish_test(1'b0, $sformatf(
                  "side 0 payload share %0.2f%% below %0.1f%%", share, efficiency_min));
    if (tx_check[0].max_unacked >= window_full())
      finish_test(1'b0, $sformatf(
                  "retry buffer of side 0 filled (%0d unacknowledged)", tx_check[0].max_unacked));
    if (tx_check[1].new_flits != 0)
      finish_test(1'b0, $sformatf("side 1 sent %0d payload flits", tx_check[1].new_flits));
    if (tx_check[1].nop_flits - tx_check[1].hs_nops == 0)
      finish_test(1'b0, "side 1 sent no Ack NOP");
    if (tx_check[0].replays != 0)
      finish_test(1'b0, $sformatf("side 0 replayed %0d times", tx_check[0].replays));
    expect_register(0, BKD_REG_CNT_REPLAY, '1, 0, "replay counter");
  endtask

  task automatic wait_replays(int count, string what);
    int waited;
    waited = 0;
    while (tx_check[0].replays < count && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000)
      finish_test(1'b0, $sformatf(
                  "%s: side 0 replays %0d, expected %0d", what, tx_check[0].replays, count));
  endtask

  task automatic test_nak_replay_retrain();
    int replays_before;
    int replayed_before;
    wait_link_up(20000, "bring-up");
    start_sources(3, flits, 100);
    wait_until_sent(0, 0, flits / 4, 20000, "traffic");

    // First Nak, then a corrupted flit inside the replay it starts
    replays_before                  = tx_check[0].replays;
    g_link[0].u_channel.force_flits = 1;
    wait_replays(replays_before + 1, "first replay");
    replayed_before = tx_check[0].replayed_flits;
    while (tx_check[0].replayed_flits < replayed_before + 2) @(posedge clk);
    g_link[0].u_channel.force_flits = 1;

    // Retrain inside the second replay
    wait_replays(replays_before + 2, "replay after the Nak inside a replay");
    replayed_before = tx_check[0].replayed_flits;
    while (tx_check[0].replayed_flits < replayed_before + 2) @(posedge clk);
    u_phy.request_retrain();
    wait_retrain(0, "retrain inside the second replay");
    wait_drain(20000);
    if (g_link[0].u_channel.flits_corrupted != 2)
      finish_test(1'b0, $sformatf(
                  "channel corrupted %0d flits, expected 2", g_link[0].u_channel.flits_corrupted));
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  task automatic test_rx_backpressure();
    int          bound;
    logic [31:0] value;
    wait_link_up(20000, "bring-up");
    bound = 5 * flit_lclk();
    void'($value$plusargs("STALL_LCLK=%d", bound));
    expect_register(0, BKD_REG_STATUS, BKD_STATUS_THROTTLE_W'('1) << BKD_STATUS_THROTTLE_LSB, 0,
                    "STATUS");

    // Within the bound, one stack at the full advertised rate
    source[0][0].limit         = flits;
    source[0][0].valid_percent = 100;
    source[0][0].enable        = 1'b1;
    wait_cycles(20);
    ready_low_max[1][0] = 0;
    for (int round = 0; round < 3; round++) begin
      wait_cycles(80);
      @(negedge clk);
      sink[1][0].hold = 1'b1;
      wait_cycles(bound);
      @(negedge clk);
      sink[1][0].hold     = 1'b0;
      source[0][0].enable = 1'b0;
      wait_cycles(60);
      source[0][0].enable = 1'b1;
    end
    wait_until_sent(0, 0, flits / 2, 50000, "traffic");
    wait_cycles(100);
    $display("  sink of B stack 0 held ready low for at most %0d lclk", ready_low_max[1][0]);
    if (ready_low_max[1][0] != bound)
      finish_test(1'b0, $sformatf("sink stalled %0d lclk, wanted %0d", ready_low_max[1][0], bound));
    if (tx_check[0].replays != 0)
      report_error($sformatf("%0d replays after stalls of %0d lclk", tx_check[0].replays, bound));
    expect_register(0, BKD_REG_CNT_REPLAY, '1, 0, "replay counter after stalls within the bound");
    expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 0, "CE_STATUS");

    // Far past the bound
    @(negedge clk);
    sink[1][0].hold = 1'b1;
    wait_cycles(50 * bound);
    @(negedge clk);
    sink[1][0].hold = 1'b0;
    wait_drain(100000);
    apb_read(0, BKD_REG_CNT_REPLAY, value);
    $display("  side 0 replay counter %0d after a stall of %0d lclk", value, 50 * bound);
    if (value == 0) report_error("no replay after a stall far past the bound");
    expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 32'd1 << BKD_CE_OVERFLOW,
                    "CE_STATUS");
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  // With +BOTH_SIDES the protocol layers of both sides take the stack down
  // and bring it back together; otherwise only side A does
  task automatic test_stack_linkreset();
    int sent_before;
    int waited;
    bit both_sides;
    wait_link_up(20000, "bring-up");
    session_watch = 1'b1;
    if (error_every == 0) error_every = 40;
    g_link[0].u_channel.error_every = error_every;
    g_link[1].u_channel.error_every = error_every;
    set_sinks(90);
    start_sources(3, flits, 90);
    wait_until_sent(0, 1, flits / 4, 50000, "traffic");

    both_sides = $test$plusargs("BOTH_SIDES");
    set_request(0, 1, BKD_REQ_LINKRESET);
    if (both_sides) state_request[1][1] = BKD_REQ_LINKRESET;
    waited = 0;
    while (session_closures[1] == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000)
      finish_test(
          1'b0, $sformatf(
          "stack 1 LinkReset not reached (A %h B %h)", fdi_pl_state_sts[0], fdi_pl_state_sts[1]));
    if (fdi_pl_state_sts[0][4+:4] != BKD_ST_LINKRESET)
      report_error($sformatf(
                   "side A stack 1 in state %h, expected LinkReset", fdi_pl_state_sts[0][4+:4]));

    // Stack 0 keeps running while stack 1 is down
    sent_before = source[0][0].sent;
    wait_cycles(400);
    if (source[0][0].sent == sent_before)
      report_error("stack 0 stopped during the stack 1 LinkReset");
    if (fdi_pl_state_sts[0][0+:4] != BKD_ST_ACTIVE || fdi_pl_state_sts[1][0+:4] != BKD_ST_ACTIVE)
      report_error("stack 0 left Active during the stack 1 LinkReset");

    set_request(0, 1, BKD_REQ_ACTIVE);
    state_request[1][1] = BKD_REQ_ACTIVE;
    wait_link_up(20000, "stack 1 restart");
    wait_drain(200000);
    g_link[0].u_channel.error_every = 0;
    g_link[1].u_channel.error_every = 0;
    if (dut_board[0][1].matched == 0 || source[0][1].sent <= stale_at_close[0][1])
      report_error("stack 1 new session carried no flit");
    if (u_phy.active_entries - u_phy.retrains != 1)
      report_error($sformatf("RDI brought up %0d times", u_phy.active_entries));
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  task automatic test_linkreset_stale();
    int waited;
    bit both_sides;
    wait_link_up(20000, "bring-up");
    session_watch = 1'b1;
    start_sources(3, flits, 100);
    wait_until_sent(0, 0, flits / 4, 50000, "traffic");

    // Stack 1 of B stops taking flits, its FIFO fills and its flits and the
    // stack 0 flits behind them are discarded and replayed
    @(negedge clk);
    sink[1][1].hold = 1'b1;
    wait_cycles(100);
    expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_OVERFLOW, 32'd1 << BKD_CE_OVERFLOW,
                    "CE_STATUS with stack 1 stalled");

    both_sides = $test$plusargs("BOTH_SIDES");
    set_request(0, 0, BKD_REQ_LINKRESET);
    if (both_sides) state_request[1][0] = BKD_REQ_LINKRESET;
    waited = 0;
    while (session_closures[0] == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) finish_test(1'b0, "stack 0 LinkReset not reached");
    if (stale_at_close[0][0] == 0)
      finish_test(1'b0, "no stack 0 flit of A was pending at the LinkReset");

    // Stack 0 asks for Active again, which must wait for its old flits
    wait_cycles(50);
    set_request(0, 0, BKD_REQ_ACTIVE);
    state_request[1][0] = BKD_REQ_ACTIVE;
    repeat (100) begin
      @(posedge clk);
      if (fdi_pl_state_sts[0][0+:4] == BKD_ST_ACTIVE)
        report_error("side A stack 0 Active while its old flits are unacknowledged");
    end

    @(negedge clk);
    sink[1][1].hold = 1'b0;
    wait_link_up(20000, "stack 0 restart");
    wait_drain(200000);
    if (u_phy.active_entries != 1 || u_phy.stall_count != 0)
      report_error(
          $sformatf(
          "RDI left Active (%0d entries, %0d stalls)", u_phy.active_entries, u_phy.stall_count));
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  task automatic test_retrain_no_loss();
    int sent_before[2][2];
    int waited;
    wait_link_up(20000, "bring-up");
    start_sources(3, flits, 100);

    wait_until_sent(0, 0, flits / 4, 50000, "traffic");
    u_phy.request_retrain();
    wait_retrain(0, "PHY retrain");
    wait_until_sent(0, 0, flits / 2, 50000, "traffic");
    software_retrain(1);
    wait_retrain(1, "software retrain");
    wait_drain(100000);
    if (!retrain_requested[1]) report_error("side B never requested the software Retrain");

    // L1 with the link idle, left with traffic waiting
    for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_L1;
    waited = 0;
    while (!(rdi_pl_state_sts[0] == BKD_ST_L1 && rdi_pl_state_sts[1] == BKD_ST_L1) && waited < 20000)
    begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000)
      finish_test(1'b0, $sformatf(
                  "L1 not entered: RDI %h %h, stacks %h %h",
                  rdi_pl_state_sts[0],
                  rdi_pl_state_sts[1],
                  fdi_pl_state_sts[0],
                  fdi_pl_state_sts[1]
                  ));
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (fdi_pl_state_sts[x][s*4+:4] != BKD_ST_L1)
          report_error($sformatf(
                       "side %0d stack %0d in state %h during L1", x, s, fdi_pl_state_sts[x][s*4+:4]
                       ));
        sent_before[x][s]  = source[x][s].sent;
        source[x][s].limit = source[x][s].sent + flits / 4;
      end
    end
    wait_cycles(200);
    for (int x = 0; x < 2; x++)
      for (int s = 0; s < STACKS; s++)
        if (source[x][s].sent != sent_before[x][s])
          report_error($sformatf("side %0d stack %0d took a flit in L1", x, s));
    for (int x = 0; x < 2; x++)
      for (int s = 0; s < STACKS; s++) state_request[x][s] = BKD_REQ_ACTIVE;
    wait_link_up(20000, "L1 exit");
    wait_drain(100000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  task automatic test_handshake_skew();
    logic [31:0] status;
    logic [31:0] mask;
    if ($test$plusargs("HS_CORRUPT")) g_link[0].u_channel.force_flits = 1;
    wait_link_up(40000, "bring-up");
    $display("  first beat from B at A %0d, first handshake NOP of A %0d, first flit of A %0d",
             first_rx_beat[0], monitor[0].first_hs_tx, monitor[0].first_tx);
    if (first_rx_beat[0] < 0 || monitor[0].first_hs_tx >= 0 &&
        first_rx_beat[0] >= monitor[0].first_hs_tx)
      finish_test(1'b0, "skew did not bring B's handshake NOP to A before A's handshake");
    if ($test$plusargs("HS_CORRUPT")) begin
      if (monitor[0].first_hs_tx != monitor[0].first_tx)
        finish_test(1'b0, "the first flit of A was not a handshake NOP");
      if (g_link[0].u_channel.flits_corrupted != 1)
        finish_test(1'b0, "A's handshake NOP was not corrupted");
    end

    // 128 handshake flits at one per four flit times is 512 flit times
    hold_quiet(800 * flit_lclk(), "after bring-up");
    mask = BKD_STATUS_RDI_STS_W'('1) << BKD_STATUS_RDI_STS_LSB |
        BKD_STATUS_LSM_W'('1) << BKD_STATUS_LSM0_LSB;
    status = BKD_ST_ACTIVE << BKD_STATUS_RDI_STS_LSB | BKD_ST_ACTIVE << BKD_STATUS_LSM0_LSB;
    for (int x = 0; x < 2; x++) begin
      expect_register(x, BKD_REG_STATUS, mask, status, "STATUS");
      expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    end
    start_sources(3, flits, 100);
    wait_drain(50000);
  endtask

  task automatic test_replay_limit();
    logic [31:0] value       [2];
    int          waited;
    bit          forever_bad;
    forever_bad = $test$plusargs("BAD_FOREVER");
    wait_link_up(20000, "bring-up");
    start_sources(3, flits, 100);
    wait_until_sent(0, 0, flits / 4, 50000, "traffic");
    g_link[0].u_channel.error_every = 1;

    if (!forever_bad) begin
      waited = 0;
      while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      g_link[0].u_channel.error_every = 0;
      if (waited >= 50000) finish_test(1'b0, "no Retrain with every flit corrupted");
      if (!retrain_requested[0]) report_error("side A did not request the Retrain");
      $display("  RDI left Active %0d lclk after the channel went bad, %0d replays", waited,
               tx_check[0].replays);
      wait_link_up(20000, "recovery");
      wait_drain(100000);
      for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    end else begin
      link_errors_allowed = 1;
      waited              = 0;
      while (u_phy.link_errors == 0 && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 200000) finish_test(1'b0, "no LinkError with a channel that stays bad");
      $display("  LinkError after %0d retrains, requested at lclk %0d by A and %0d by B",
               u_phy.retrains, first_linkerror[0], first_linkerror[1]);
      for (int x = 0; x < 2; x++) begin
        apb_read(x, BKD_REG_UE_STATUS, value[x]);
        $display("  side %0d UE_STATUS %08h", x, value[x]);
        if (first_linkerror[x] >= 0 &&
            (first_linkerror[1-x] < 0 || first_linkerror[x] <= first_linkerror[1-x]) &&
            !value[x][BKD_UE_RETRAIN_LIM])
          report_error($sformatf("side %0d requested LinkError without UE RETRAIN_LIM", x));
      end
      if (!value[0][BKD_UE_RETRAIN_LIM] && !value[1][BKD_UE_RETRAIN_LIM])
        report_error("UE RETRAIN_LIM set on neither side");
      if (u_phy.retrains < 2)
        report_error($sformatf("only %0d retrains before LinkError", u_phy.retrains));
      g_link[0].u_channel.error_every = 0;
      for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) source[x][s].enable = 1'b0;
      waited = 0;
      while (rdi_pl_state_sts[0] != BKD_ST_RESET && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) finish_test(1'b0, "RDI did not return to Reset after LinkError");
      wait_cycles(2);
    end
  endtask

  // The exchange timer of A restarts on each AdvCap stall from B; B holds
  // its advertisement back, and the sideband line from B holds its second
  // stall so that it arrives one lclk before the timeout, or never
  task automatic test_pex_stall();
    logic   [31:0] value;
    longint        last;
    longint        expiry;
    longint        target;
    bit            expire;
    int            waited;
    expire                       = $test$plusargs("EXPIRE");
    expiry                       = 8 * LCLK_KHZ;
    value                        = ctrl_value(FORMAT3_ONLY);
    value[BKD_CTRL_HOLDBACK_BIT] = 1'b1;
    apb_write(1, BKD_REG_CTRL, value);

    waited = 0;
    while (stall_arrivals[0].size() == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) finish_test(1'b0, "no AdvCap stall reached A");
    g_link[1].u_sideband.hold = 1'b1;
    last                      = stall_arrivals[0][0];

    if (!expire) begin
      // Arrival is seen one lclk after the release
      target = last + expiry - 1;
      while (cycle < target - 1) @(posedge clk);
      g_link[1].u_sideband.hold = 1'b0;
      while (stall_arrivals[0].size() < 2 && cycle < target + 10) @(posedge clk);
      g_link[1].u_sideband.hold = 1'b1;
      if (stall_arrivals[0].size() < 2 || stall_arrivals[0][1] != target)
        finish_test(1'b0, $sformatf(
                    "second stall arrived at %0d, wanted %0d",
                    stall_arrivals[0].size() < 2 ? -1 : stall_arrivals[0][1],
                    target
                    ));
      $display("  stalls reached A at lclk %0d and %0d, %0d lclk apart", last,
               stall_arrivals[0][1], stall_arrivals[0][1] - last);
      wait_cycles(100);
      if (first_linkerror[0] >= 0) finish_test(1'b0, "A requested LinkError");
      expect_register(0, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
      expect_register(0, BKD_REG_STATUS, 32'd1 << BKD_STATUS_PEX_DONE_BIT, 0, "STATUS");
      value[BKD_CTRL_HOLDBACK_BIT] = 1'b0;
      apb_write(1, BKD_REG_CTRL, value);
      g_link[1].u_sideband.hold = 1'b0;
      wait_link_up(20000, "bring-up after the hold-back");
      start_sources(3, flits, 100);
      wait_drain(50000);
      for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    end else begin
      link_errors_allowed = 1;
      while (first_linkerror[0] < 0 && cycle < last + 2 * expiry) @(posedge clk);
      if (first_linkerror[0] < 0) finish_test(1'b0, "no LinkError after the exchange timeout");
      $display("  LinkError requested %0d lclk after the last stall (8 ms is %0d lclk)",
               first_linkerror[0] - last, expiry);
      if (first_linkerror[0] - last < expiry)
        report_error($sformatf("timeout after %0d lclk, under 8 ms", first_linkerror[0] - last));
      if (first_linkerror[0] - last > expiry * 3 / 2 + 4)
        report_error($sformatf("timeout after %0d lclk, over 12 ms", first_linkerror[0] - last));
      expect_register(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT,
                      32'd1 << BKD_UE_PEX_TIMEOUT, "UE_STATUS");
      expect_register(1, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT, 0, "UE_STATUS");
    end
  endtask

  // Exchange timeout on A, then its first-error log and interrupt, held
  // until software clears the logged status bit
  task automatic test_error_log();
    logic [31:0] logged;
    logic [31:0] status;
    if (!$test$plusargs("EXPIRE")) finish_test(1'b0, "error_log runs with +EXPIRE");
    test_pex_stall();

    logged                                 = '0;
    logged[BKD_LOG_VALID_BIT]              = 1'b1;
    logged[BKD_LOG_ERR_LSB+:BKD_LOG_ERR_W] = BKD_LOG_ERR_W'(BKD_UE_PEX_TIMEOUT);
    for (int pass = 0; pass < 2; pass++) begin
      expect_register(0, BKD_REG_UE_LOG, '1, logged, "UE_LOG");
      expect_register(0, BKD_REG_IRQ_STATUS, 32'h3, 32'd1 << BKD_IRQ_STATUS_UE_BIT, "IRQ_STATUS");
      if (irq[0] !== 1'b1) report_error("side 0 irq low with an unmasked UE status bit");
      wait_cycles(200);
    end
    expect_register(1, BKD_REG_UE_LOG, '1, 0, "UE_LOG");
    if (irq[1] !== 1'b0) report_error("side 1 irq high with no unmasked status bit");

    // Clearing the logged bit releases the log and drops the interrupt
    apb_read(0, BKD_REG_UE_STATUS, status);
    apb_write(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT);
    wait_cycles(2);
    expect_register(0, BKD_REG_UE_STATUS, 32'd1 << BKD_UE_PEX_TIMEOUT, 0, "UE_STATUS");
    if (status == (32'd1 << BKD_UE_PEX_TIMEOUT)) begin
      expect_register(0, BKD_REG_UE_LOG, '1, 0, "UE_LOG");
      expect_register(0, BKD_REG_IRQ_STATUS, 32'h3, 0, "IRQ_STATUS");
      if (irq[0] !== 1'b0) report_error("side 0 irq high after its only status bit was cleared");
    end else begin
      report_error($sformatf("side 0 UE_STATUS %08h, only PEX_TIMEOUT expected", status));
    end
  endtask

  task automatic test_parity();
    int trdy_percent;
    int flip_byte;
    int flip_skip;
    int module_index;
    int window_beats;
    int waited;
    wait_link_up(20000, "bring-up");
    enable_parity(parity_n);
    window_beats = 1025 * parity_n / S;

    // PHY backpressure once the link is up, so the handshake keeps its NOP spacing
    if ($value$plusargs("TRDY_PCT=%d", trdy_percent)) begin
      g_link[0].u_channel.trdy_percent = trdy_percent;
      g_link[1].u_channel.trdy_percent = trdy_percent;
    end
    start_sources(3, flits, 100);

    waited = 0;
    while (g_link[0].u_channel.active_beats < 2 * window_beats + 4 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) finish_test(1'b0, "two parity windows never completed");
    wait_cycles(20);
    for (int x = 0; x < 2; x++) check_parity_counters(x, 0, 0);
    expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");

    if ($value$plusargs("FLIP_BYTE=%d", flip_byte)) begin
      flip_skip = 1;
      void'($value$plusargs("FLIP_SKIP=%d", flip_skip));
      g_link[0].u_channel.parity_flip_byte = flip_byte;
      g_link[0].u_channel.parity_flip_skip = flip_skip;
      waited                               = 0;
      while (g_link[0].u_channel.parity_flip_lane < 0 && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 200000) finish_test(1'b0, "no parity slot to flip");
      module_index = (g_link[0].u_channel.parity_flip_lane * 64 + flip_byte) /
          (RDI_BYTES / MODULES);
      $display("  bit 0 of byte %0d flipped in lane %0d, module %0d", flip_byte,
               g_link[0].u_channel.parity_flip_lane, module_index);
      wait_cycles(50);
      check_parity_counters(1, module_index, 1);
      expect_register(1, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 32'd1 << BKD_CE_PARITY,
                      "CE_STATUS");
    end
    wait_drain(400000);
    check_parity_counters(0, 0, 0);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  // After the first parity slot at S = 4, N = 1 every flit straddles two
  // beats, so the retrain stall meets a stream that cannot pause at once
  task automatic test_parity_retrain();
    int waited;
    wait_link_up(20000, "bring-up");
    enable_parity(1);
    start_sources(3, flits, 100);
    waited = 0;
    while (!(g_link[0].u_channel.active_beats > 1025 / S + 8 &&
             g_link[0].u_channel.block_in_flit != 0) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100000) finish_test(1'b0, "stream never reached a flit across beats");
    $display("  retrain at beat %0d since Active entry, block %0d of a flit",
             g_link[0].u_channel.active_beats, g_link[0].u_channel.block_in_flit);
    u_phy.request_retrain();
    wait_retrain(1, "retrain with the flit grid moved");
    wait_drain(200000);
    for (int x = 0; x < 2; x++) begin
      check_parity_counters(x, 0, 0);
      expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_PARITY, 0, "CE_STATUS");
      expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
    end
  endtask

  // ==========================================================================
  // Model counterexamples
  // ==========================================================================
  function automatic bit [7:0] seq_prev(bit [7:0] n);
    return (n == 8'd1) ? 8'd255 : n - 8'd1;
  endfunction

  task automatic wait_unacked_zero(int x, int limit, string what);
    int waited;
    waited = 0;
    while (tx_check[x].unacked != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit)
      finish_test(1'b0, $sformatf(
                  "%s: side %0d still has %0d flits unacknowledged", what, x, tx_check[x].unacked));
  endtask

  task automatic read_replay_counter(int x, output logic [31:0] value);
    apb_read(x, BKD_REG_CNT_REPLAY, value);
  endtask

  // Exactly one replay of side A since the counts given, on the wire and in
  // the replay counter, then the streams drain
  task automatic expect_one_replay(logic [31:0] count_before, int replays_before);
    logic [31:0] count_after;
    read_replay_counter(0, count_after);
    $display("  side 0 CNT_REPLAY %0d before, %0d after", count_before, count_after);
    if (tx_check[0].replays - replays_before != 1)
      report_error($sformatf(
                   "%0d replays on the wire, expected 1", tx_check[0].replays - replays_before));
    if (count_after - count_before != 1)
      report_error($sformatf("CNT_REPLAY rose by %0d, expected 1", count_after - count_before));
    wait_drain(20000);
  endtask

  // Side A sends two flits and the first is corrupted, while every flit from
  // B to A is corrupted, so only the replay timer of A can recover the loss.
  // The corruption of B to A ends at the first replay of A, or earlier when
  // the caller ends it. The flits from B in flight at that point are already
  // corrupted, so the first clean Nak lands a channel latency later.
  task automatic tail_loss_round(output longint sent_at, output longint replay_at,
                                 output longint nak_at);
    int       naks_before;
    int       replays_before;
    int       new_before;
    int       corrupted_before;
    int       waited;
    bit [7:0] lost_seq;

    wait_unacked_zero(0, 20000, "before the tail loss");

    // A keeps sending Nak NOPs after an earlier round until it accepts a
    // flit, and one of them would take the corruption meant for the lost flit
    if (rx_model[0].nak_scheduled) begin
      source[1][0].limit  = source[1][0].sent + 1;
      source[1][0].enable = 1'b1;
      waited              = 0;
      while (rx_model[0].nak_scheduled && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 2000) finish_test(1'b0, "Nak of an earlier round never cleared at A");
    end
    wait_cycles(40);

    // Lost flit, then one more
    naks_before      = monitor[0].nak_rx_cycles.size();
    replays_before   = monitor[0].replay_tx_cycles.size();
    new_before       = tx_check[0].new_flits;
    corrupted_before = g_link[0].u_channel.flits_corrupted;
    @(negedge clk);
    g_link[0].u_channel.force_flits = 1;
    source[0][0].limit              = source[0][0].sent + 2;
    source[0][0].enable             = 1'b1;
    while (tx_check[0].new_flits == new_before) @(posedge clk);
    g_link[1].u_channel.error_every = 1;
    lost_seq                        = tx_check[0].newest_seq;
    sent_at                         = tx_check[0].sent_cycle[lost_seq];
    waited                          = 0;
    while (tx_check[0].new_flits < new_before + 2 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 1000) finish_test(1'b0, "the flit after the lost one was not sent");
    wait_cycles(30);
    if (g_link[0].u_channel.flits_corrupted != corrupted_before + 1 ||
        rx_model[1].expect_seq != lost_seq)
      finish_test(1'b0, $sformatf(
                  "flit %0d was not the one lost (corrupted %0d, B expects %0d)",
                  lost_seq,
                  g_link[0].u_channel.flits_corrupted - corrupted_before,
                  rx_model[1].expect_seq
                  ));

    // Timeout, with the Nak held back
    waited = 0;
    while (monitor[0].replay_tx_cycles.size() == replays_before && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000) finish_test(1'b0, "no replay after the tail loss");
    g_link[1].u_channel.error_every = 0;
    replay_at                       = monitor[0].replay_tx_cycles[replays_before];
    wait_unacked_zero(0, 20000, "after the tail loss");
    nak_at = -1;
    if (monitor[0].nak_rx_cycles.size() > naks_before)
      nak_at = monitor[0].nak_rx_cycles[naks_before];
    $display("  flit %0d lost, sent at %0d, first replay at %0d (%0d later), first Nak at A %0d",
             lost_seq, sent_at, replay_at, replay_at - sent_at, nak_at);
    $display("  side 0 replays in this round %0d",
             monitor[0].replay_tx_cycles.size() - replays_before);
  endtask

  // The timeout replay starts first and the Nak of the same loss crosses it
  task automatic test_timeout_nak();
    logic   [31:0] count_before;
    longint        sent_at;
    longint        replay_at;
    longint        nak_at;
    int            replays_before;
    wait_link_up(20000, "bring-up");
    read_replay_counter(0, count_before);
    replays_before = tx_check[0].replays;
    tail_loss_round(sent_at, replay_at, nak_at);
    if (nak_at < 0) finish_test(1'b0, "window missed: no Nak reached A after the timeout replay");
    if (nak_at <= replay_at)
      finish_test(
          1'b0, $sformatf(
          "window missed: Nak at %0d, not after the timeout replay at %0d", nak_at, replay_at));
    $display("  window hit: the Nak lands %0d lclk after the timeout replay left A",
             nak_at - replay_at);
    expect_one_replay(count_before, replays_before);
  endtask

  // A first round measures the timeout after a tail loss. The second round
  // releases the Nak so that it reaches the replay decision in the cycle in
  // which the timer reaches 375. +NAK_LEAD is the lclk from the end of the
  // corruption to that decision. B sends its Nak NOPs every few lclk, so
  // +NAK_DELAY adds lclk to the B to A latency at the same moment to move
  // the first clean Nak between two of them.
  task automatic test_nak_at_timeout();
    logic   [31:0] count_before;
    longint        sent_at;
    longint        replay_at;
    longint        nak_at;
    longint        timeout_lclk;
    longint        expected_at;
    int            lead;
    int            delay;
    int            replays_before;
    wait_link_up(20000, "bring-up");
    tail_loss_round(sent_at, replay_at, nak_at);
    timeout_lclk = replay_at - sent_at;

    lead         = 20;
    delay        = 0;
    void'($value$plusargs("NAK_LEAD=%d", lead));
    void'($value$plusargs("NAK_DELAY=%d", delay));
    read_replay_counter(0, count_before);
    replays_before = tx_check[0].replays;
    wait_unacked_zero(0, 20000, "before the timed round");
    wait_cycles(40);

    // The lost flit goes out within a few lclk of the source start, so the
    // stop time is taken from the moment it is seen on the wire
    fork
      begin
        longint stop_at;
        int     new_before;
        new_before = tx_check[0].new_flits;
        while (tx_check[0].new_flits == new_before) @(posedge clk);
        stop_at = tx_check[0].sent_cycle[tx_check[0].newest_seq] + timeout_lclk - lead;
        while (cycle < stop_at) @(posedge clk);
        g_link[1].u_channel.latency += delay;
        g_link[1].u_channel.error_every = 0;
      end
    join_none
    tail_loss_round(sent_at, replay_at, nak_at);
    expected_at = sent_at + timeout_lclk;

    // The Nak takes 9 lclk from the receive port to the RDI output register,
    // and the monitor sees that register one lclk later
    $display("  timeout replay due at %0d, replay at %0d, Nak at A %0d (decision at %0d)",
             expected_at, replay_at, nak_at, nak_at + 10);
    if (nak_at < 0) finish_test(1'b0, "window missed: no Nak reached A");
    if (nak_at + 10 != expected_at)
      finish_test(1'b0, $sformatf(
                  "window missed: the Nak reaches the replay decision %0d lclk from the timeout, adjust +NAK_LEAD",
                  nak_at + 10 - expected_at
                  ));
    $display("  window hit: the Nak and the timer reach the replay decision in the same lclk");
    if (replay_at != expected_at)
      report_error($sformatf("replay at %0d, due at %0d", replay_at, expected_at));
    expect_one_replay(count_before, replays_before);
  endtask

  // B has a Nak scheduled for a lost flit of A when the PHY retrains, and
  // every flit from B to A is corrupted until then, so A first learns of the
  // Nak from the NOP that ends its handshake
  task automatic test_handshake_nak_repeat();
    logic   [31:0] count_before;
    logic   [31:0] count_after;
    int            new_before;
    int            naks_before;
    int            replays_before;
    int            retrains_before;
    int            waited;
    longint        replay_at;
    int            copies;
    wait_link_up(20000, "bring-up");
    source[0][0].limit  = 8;
    source[0][0].enable = 1'b1;
    wait_drain(20000);
    wait_unacked_zero(0, 20000, "before the loss");
    wait_cycles(40);

    // Lost flit and three more, Naks from B held back
    new_before = tx_check[0].new_flits;
    @(negedge clk);
    g_link[0].u_channel.force_flits = 1;
    source[0][0].limit              = source[0][0].sent + 4;
    while (tx_check[0].new_flits == new_before) @(posedge clk);
    g_link[1].u_channel.error_every = 1;
    waited                          = 0;
    while ((tx_check[0].new_flits < new_before + 4 || !rx_model[1].nak_scheduled) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) finish_test(1'b0, "B never scheduled a Nak for the lost flit");
    wait_cycles(20);
    if (g_link[0].u_channel.flits_corrupted != 1)
      finish_test(1'b0, $sformatf(
                  "%0d flits of A corrupted, expected 1", g_link[0].u_channel.flits_corrupted));

    // Retrain with the Nak still scheduled at B
    read_replay_counter(0, count_before);
    replays_before  = monitor[0].replay_tx_cycles.size();
    retrains_before = u_phy.retrains;
    if (replays_before != 0 || tx_check[0].unacked != 4)
      finish_test(1'b0, $sformatf(
                  "A replayed %0d times or holds %0d flits before the retrain",
                  replays_before,
                  tx_check[0].unacked
                  ));
    u_phy.request_retrain();
    while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE) @(posedge clk);
    g_link[1].u_channel.error_every = 0;
    naks_before                     = monitor[0].nak_rx_cycles.size();
    wait_retrain(retrains_before, "retrain with a Nak scheduled");
    wait_unacked_zero(0, 20000, "after the retrain");
    wait_drain(20000);

    if (monitor[0].replay_tx_cycles.size() == replays_before)
      finish_test(1'b0, "no replay after the handshake");
    replay_at = monitor[0].replay_tx_cycles[replays_before];
    copies    = 0;
    foreach (monitor[0].nak_rx_cycles[i])
      if (i >= naks_before && monitor[0].nak_rx_cycles[i] > replay_at) copies++;
    $display(
        "  handshake replay at %0d, %0d Naks reached A after the Active entry, %0d after the replay",
        replay_at, monitor[0].nak_rx_cycles.size() - naks_before, copies);
    if (monitor[0].nak_rx_cycles.size() == naks_before || monitor[0].nak_rx_cycles[naks_before] > replay_at)
      finish_test(1'b0, "window missed: the handshake of A did not end on a Nak");
    if (copies == 0)
      finish_test(1'b0, "window missed: no copy of the Nak crossed the handshake replay");
    $display("  window hit: the handshake ended on a Nak and %0d copies followed the replay",
             copies);

    read_replay_counter(0, count_after);
    $display("  side 0 CNT_REPLAY %0d before the retrain, %0d after", count_before, count_after);
    if (monitor[0].replay_tx_cycles.size() - replays_before != 1)
      report_error($sformatf(
                   "%0d replays on the wire after the retrain, expected 1",
                   monitor[0].replay_tx_cycles.size() - replays_before
                   ));
    if (count_after - count_before != 1)
      report_error(
          $sformatf(
          "CNT_REPLAY rose by %0d, expected 1 (the handshake replay)", count_after - count_before));
    if (retrain_requested[0]) report_error("side A requested a Retrain");
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  // REPLAY_LIMIT of 1 with one replay counted, then a PHY retrain under
  // saturated traffic. A count kept over the Active entry, or a counted
  // handshake replay, turns the next Nak into a Retrain request.
  task automatic test_retrain_unsent_flit();
    logic [31:0] value;
    int          replays_before;
    int          retrains_before;
    int          unsent;
    int          waited;
    wait_link_up(20000, "bring-up");
    apb_read(0, BKD_REG_RETRY_CTRL, value);
    value[BKD_RETRY_CTRL_REPLAY_LIMIT_LSB+:BKD_RETRY_CTRL_REPLAY_LIMIT_W] = 4'd1;
    apb_write(0, BKD_REG_RETRY_CTRL, value);
    expect_register(0, BKD_REG_RETRY_CTRL, 32'hF << BKD_RETRY_CTRL_REPLAY_LIMIT_LSB,
                    32'd1 << BKD_RETRY_CTRL_REPLAY_LIMIT_LSB, "RETRY_CTRL");
    start_sources(1, flits, 100);
    wait_until_sent(0, 0, flits / 8, 20000, "traffic");

    // One counted replay
    replays_before                  = tx_check[0].replays;
    g_link[0].u_channel.force_flits = 1;
    wait_replays(replays_before + 1, "Nak replay");
    wait_cycles(100);
    if (retrain_requested[0]) finish_test(1'b0, "side A requested Retrain after one replay");

    // PHY retrain in saturated traffic
    retrains_before = u_phy.retrains;
    u_phy.request_retrain();
    while (rdi_pl_state_sts[0] == BKD_ST_ACTIVE) @(posedge clk);
    wait_cycles(4);
    unsent = -tx_check[0].new_flits;
    for (int s = 0; s < STACKS; s++) unsent += source[0][s].sent;
    $display("  RDI left Active with %0d flits taken from the FDI and not yet sent", unsent);
    if (unsent == 0)
      finish_test(1'b0, "window missed: no flit was waiting when the RDI left Active");
    wait_retrain(retrains_before, "PHY retrain");
    retrain_requested[0] = 1'b0;
    retrain_requested[1] = 1'b0;

    // The next Nak must replay, not escalate
    wait_cycles(50);
    replays_before                  = tx_check[0].replays;
    g_link[0].u_channel.force_flits = 1;
    wait_replays(replays_before + 1, "Nak replay after the retrain");
    waited = 0;
    while (!sources_done() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_drain(50000);
    wait_cycles(200);
    if (retrain_requested[0]) report_error("side A requested Retrain after the link returned");
    if (u_phy.retrains != retrains_before + 1)
      report_error($sformatf("%0d retrains, expected 1", u_phy.retrains - retrains_before));
    read_counter(0, BKD_REG_CNT_REPLAY, "replay", value);
    expect_register(0, BKD_REG_STATUS, BKD_STATUS_RDI_STS_W'('1) << BKD_STATUS_RDI_STS_LSB,
                    BKD_ST_ACTIVE << BKD_STATUS_RDI_STS_LSB, "STATUS");
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  // LinkMgmt Req LinkReset of stack 1, sent and received, per side
  bit     linkreset_watch = 1'b0;
  longint linkreset_sent         [2] = '{-1, -1};
  longint linkreset_seen         [2] = '{-1, -1};
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      if (linkreset_watch && rdi_lp_sb_valid[x] && rdi_pl_sb_ready[x] &&
          rdi_lp_sb_data[x][31:24] == BKD_SB_LM_REQ_S1 &&
          rdi_lp_sb_data[x][23:16] == 8'(BKD_ST_LINKRESET) && linkreset_sent[x] < 0)
        linkreset_sent[x] = cycle;
      if (linkreset_watch && rdi_pl_sb_valid[x] && rdi_pl_sb_data[x][31:24] == BKD_SB_LM_REQ_S1 &&
          rdi_pl_sb_data[x][23:16] == 8'(BKD_ST_LINKRESET) && linkreset_seen[x] < 0)
        linkreset_seen[x] = cycle;
    end
  end

  task automatic test_linkreset_crossing();
    int waited;
    wait_link_up(20000, "bring-up");
    session_watch = 1'b1;
    set_sinks(90);
    start_sources(3, flits, 90);
    wait_until_sent(0, 1, flits / 4, 50000, "traffic");
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_CE_STATUS, '1, 0, "CE_STATUS");

    // Both protocol layers in the same cycle
    linkreset_watch = 1'b1;
    @(negedge clk);
    state_request[0][1] = BKD_REQ_LINKRESET;
    state_request[1][1] = BKD_REQ_LINKRESET;
    waited              = 0;
    while (!(fdi_pl_state_sts[0][4+:4] == BKD_ST_LINKRESET &&
             fdi_pl_state_sts[1][4+:4] == BKD_ST_LINKRESET) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 5000)
      finish_test(1'b0, $sformatf(
                  "stack 1 not in LinkReset on both sides (A %h B %h)",
                  fdi_pl_state_sts[0][4+:4],
                  fdi_pl_state_sts[1][4+:4]
                  ));

    // Let the crossing responses arrive
    wait_cycles(500);
    $display(
        "  Req LinkReset sent by A at %0d, seen by A at %0d, sent by B at %0d, seen by B at %0d",
        linkreset_sent[0], linkreset_seen[0], linkreset_sent[1], linkreset_seen[1]);
    for (int x = 0; x < 2; x++) begin
      if (linkreset_sent[x] < 0 || linkreset_seen[x] < 0 || linkreset_seen[x] <= linkreset_sent[x])
        finish_test(1'b0, $sformatf(
                    "window missed: side %0d did not send its Req before the partner's arrived", x
                    ));
    end
    $display("  window hit: the two Req LinkReset crossed on the sideband");
    for (int x = 0; x < 2; x++) begin
      if (fdi_pl_state_sts[x][4+:4] != BKD_ST_LINKRESET)
        report_error($sformatf(
                     "side %0d stack 1 left LinkReset (state %h)", x, fdi_pl_state_sts[x][4+:4]));
      expect_register(x, BKD_REG_CE_STATUS, 32'd1 << BKD_CE_SB_UNEXP, 0, "CE_STATUS");
      expect_register(x, BKD_REG_STATUS, BKD_STATUS_LSM_W'('1) << BKD_STATUS_LSM1_LSB,
                      BKD_ST_LINKRESET << BKD_STATUS_LSM1_LSB, "STATUS");
    end

    // Back to Active and drain
    @(negedge clk);
    state_request[0][1] = BKD_REQ_ACTIVE;
    state_request[1][1] = BKD_REQ_ACTIVE;
    wait_link_up(20000, "stack 1 restart");

    // A crossed response kept by either LSM must not take stack 1 down again
    repeat (500) begin
      @(posedge clk);
      if (!stacks_active(0) || !stacks_active(1))
        finish_test(
            1'b0, $sformatf(
            "stack states %h and %h after the restart", fdi_pl_state_sts[0], fdi_pl_state_sts[1]));
    end
    wait_drain(200000);
    for (int x = 0; x < 2; x++) expect_register(x, BKD_REG_UE_STATUS, '1, 0, "UE_STATUS");
  endtask

  `include "bkd_tb_tests_f2.svh"
  `include "bkd_tb_tests_link.svh"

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
    void'($value$plusargs("PARITY_N=%d", parity_n));
    if (expect_format < FMT_STD_END || expect_format > FMT_LAT_FULL)
      finish_test(1'b0, $sformatf("+FORMAT=%0d: only 3 to 6 are set up", expect_format));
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
    configure((expect_format == FMT_LAT_FULL) ? ALL_FORMATS : 6'(1 << (expect_format - 1)));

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
      "bringup":            test_bringup();
      "bringup_skew":       test_bringup_skew();
      "saturated":          test_saturated();
      "random_bp":          test_random_bp();
      "crc_errors":         test_crc_errors();
      "seq_wrap":           test_seq_wrap();
      "lost_ack":           test_lost_ack();
      "reset_mid":          test_reset_mid();
      "latency":            test_latency();
      "idle_reverse":       test_idle_reverse();
      "nak_replay_retrain": test_nak_replay_retrain();
      "rx_backpressure":    test_rx_backpressure();
      "stack_linkreset":    test_stack_linkreset();
      "linkreset_stale":    test_linkreset_stale();
      "retrain_no_loss":    test_retrain_no_loss();
      "handshake_skew":     test_handshake_skew();
      "replay_limit":       test_replay_limit();
      "pex_stall":          test_pex_stall();
      "error_log":          test_error_log();
      "parity":             test_parity();
      "parity_retrain":     test_parity_retrain();
      "timeout_nak":        test_timeout_nak();
      "nak_at_timeout":     test_nak_at_timeout();
      "handshake_nak":      test_handshake_nak_repeat();
      "retrain_unsent":     test_retrain_unsent_flit();
      "linkreset_crossing": test_linkreset_crossing();
      default: begin
        run_tests_f2(test_name, found_test);
        if (!found_test) run_tests_link(test_name, found_test);
        if (!found_test) finish_test(1'b0, {"unknown test ", test_name});
      end
    endcase
    end_checks();
    finish_test(1'b1, "");
  end

endmodule

`undef BKD_TB_ADAPTER_PORTS
