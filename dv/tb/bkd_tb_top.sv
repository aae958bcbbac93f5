// ============================================================================
// bkd_tb_top.sv : two adapters back to back through a PHY model
// ============================================================================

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

  import bkd_rand_pkg::*;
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
  bit     finished = 1'b0;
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
  logic                  linkerror_request [2] [2];
  initial begin
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < 2; s++) begin
        state_request[x][s]     = BKD_REQ_ACTIVE;
        linkerror_request[x][s] = 1'b0;
      end
    end
  end

  // PHY view of the state requests, and the sideband inputs before injection
  logic [ 3:0] phy_state_req  [2];
  logic        sb_line_valid  [2];
  logic [31:0] sb_line_data   [2];
  logic        sb_inject_valid[2] = '{1'b0, 1'b0};
  logic [31:0] sb_inject_data [2] = '{32'd0, 32'd0};

  // Receive FIFO overflow of each side, for the clean link below
  logic        rx_overflow    [2];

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

      // The partner model's FIFOs never overflow
      assign rx_overflow[x] = 1'b0;

      always @(posedge clk)
        if (!finished && u_dut.fault != "")
          finish_test(1'b0, {"partner model: ", u_dut.fault});
    end else begin : g_rtl
      // The netlist of the gate-level build has its parameters built in
      bkd_adapter #(
`ifndef BKD_GL
          .RDI_BYTES  (RDI_BYTES),
          .MODULES    (MODULES),
          .RETRY_DEPTH(RETRY_DEPTH),
          .STACKS     (STACKS),
          .LCLK_KHZ   (LCLK_KHZ)
`endif
      ) u_dut (
          `BKD_TB_ADAPTER_PORTS
      );

`ifndef BKD_GL
      assign rx_overflow[x] = u_dut.u_rxseq.rxs_ce_overflow || u_dut.u_rxseq.rxs_ue_overflow;
`else
      assign rx_overflow[x] = 1'b0;
`endif
    end

    bkd_tb_sb_mon #(
        .SIDE   (x),
        .STACKS (STACKS),
        .MODULES(MODULES)
    ) u_sb_mon (
        .clk      (clk),
        .rst_n    (adapter_rst_n[x]),
        .valid    (rdi_lp_sb_valid[x]),
        .data     (rdi_lp_sb_data[x]),
        .ready    (rdi_pl_sb_ready[x]),
        .rx_valid (rdi_pl_sb_valid[x]),
        .rx_data  (rdi_pl_sb_data[x]),
        .rdi_state(rdi_pl_state_sts[x])
    );

    always @(posedge clk)
      if (!finished && u_sb_mon.fault != "")
        finish_test(1'b0, {"sideband monitor: ", u_sb_mon.fault});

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
          .lanes    (fdi_lp_lanes[x][s*S+:S]),
          .protid   (fdi_lp_protid[x][s*2*S+:2*S]),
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
          .lanes    (fdi_pl_lanes[x][s*S+:S]),
          .protid   (fdi_pl_protid[x][s*2*S+:2*S]),
          .ready    (fdi_lp_ready[x][s]),
          .state_sts(fdi_pl_state_sts[x][s*4+:4])
      );

      // The protocol layer asks for Active unless a test says otherwise
      assign fdi_lp_state_req[x][s*4+:4] = adapter_rst_n[x] ? state_request[x][s] : BKD_REQ_NOP;
      assign fdi_lp_linkerror[x][s]      = linkerror_request[x][s];
    end
  end

  // ==========================================================================
  // PHY, channels and monitors
  // ==========================================================================
  bkd_phy_model u_phy (
      .clk           (clk),
      .rst_n         (tb_rst_n),
      .adapter_rst_n (adapter_rst_n),
      .lp_state_req_a(phy_state_req[0]),
      .lp_state_req_b(phy_state_req[1]),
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

    // The PHY holds no beat across a state change. Beats still on the line
    // while the receiving RDI is out of Active are dropped, so that none is
    // delivered after a Retrain or L1 exit whatever the channel latency.
    always @(negedge clk) begin
      if (rdi_pl_state_sts[1-x] != BKD_ST_ACTIVE && u_channel.line.size() > 0) begin
        u_channel.beats_dropped += u_channel.line.size();
        u_channel.line.delete();
      end
    end

    bkd_sb_channel u_sideband (
        .clk     (clk),
        .rst_n   (tb_rst_n),
        .tx_valid(rdi_lp_sb_valid[x]),
        .tx_data (rdi_lp_sb_data[x]),
        .tx_ready(rdi_pl_sb_ready[x]),
        .rx_valid(sb_line_valid[1-x]),
        .rx_data (sb_line_data[1-x])
    );

    assign rdi_pl_sb_valid[1-x] = sb_line_valid[1-x] | sb_inject_valid[1-x];
    assign rdi_pl_sb_data[1-x]  = sb_inject_valid[1-x] ? sb_inject_data[1-x] : sb_line_data[1-x];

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
  // PHY requests and sideband injection
  // ==========================================================================
  // With +RETRAIN_SERVE=N the PHY sees a Retrain request only after the
  // adapter has held it for N lclk, as a PHY that is slow to retrain would
  int retrain_serve = 0;
  int retrain_held      [2] = '{0, 0};
  initial void'($value$plusargs("RETRAIN_SERVE=%d", retrain_serve));

  for (genvar x = 0; x < 2; x++) begin : g_phy_request
    always @(posedge clk) begin
      retrain_held[x] <= (rdi_lp_state_req[x] == BKD_REQ_RETRAIN) ? retrain_held[x] + 1 : 0;
    end
    assign phy_state_req[x] = (rdi_lp_state_req[x] == BKD_REQ_RETRAIN &&
                               retrain_held[x] < retrain_serve) ? BKD_REQ_ACTIVE :
        rdi_lp_state_req[x];
  end

  // One message into side x's sideband input, with the line from the
  // partner held so that no message of its own arrives in that cycle
  task automatic inject_sideband(int x, logic [31:0] word);
    if (x == 0) g_link[1].u_sideband.hold = 1'b1;
    else g_link[0].u_sideband.hold = 1'b1;
    repeat (2) @(negedge clk);
    sb_inject_valid[x] = 1'b1;
    sb_inject_data[x]  = word;
    @(negedge clk);
    sb_inject_valid[x] = 1'b0;
    if (x == 0) g_link[1].u_sideband.hold = 1'b0;
    else g_link[0].u_sideband.hold = 1'b0;
  endtask

  // ==========================================================================
  // Transmit flit tap
  // ==========================================================================
  // Each side's RDI transfers are cut into flits the way the wire monitor
  // does, so that the tests see the order of stacks and NOPs on the wire.
  // A throttled stack never sends two flits in a row, across pauses too,
  // and the last stack is forgotten when the RDI leaves Active.
  logic   [1:0] throttle_expect       [2] = '{2'b00, 2'b00};
  bit           throttle_watch = 1'b0;
  int           tap_last_stack        [2] = '{-1, -1};
  longint       tap_stack_flits       [2]                   [2] = '{'{0, 0}, '{0, 0}};
  int           tap_hs_nops           [2] = '{0, 0};
  longint       tap_hs_last           [2] = '{-1, -1};
  longint       tap_hs_gap_min        [2] = '{-1, -1};
  int           tap_breaks            [2] = '{0, 0};
  int           tap_last_payload      [2] = '{-1, -1};
  bit           tap_paused            [2] = '{1'b0, 1'b0};
  int           tap_restarts          [2] = '{0, 0};

  for (genvar x = 0; x < 2; x++) begin : g_tap
    parity_slots slots = new(0);
    flit_t       flit;
    int          blocks = 0;
    longint      first_cycle;

    function automatic void take_flit(int fmt);
      logic [15:0] raw;
      hdr_t        h;
      raw = flit_hdr(fmt, flit);
      h   = hdr_decode(raw);
      if (raw == 16'h0000) return;
      if (h.protid == 2'b00) begin
        if (h.stack_id) begin
          if (tap_hs_last[x] >= 0 &&
              (tap_hs_gap_min[x] < 0 || first_cycle - tap_hs_last[x] < tap_hs_gap_min[x]))
            tap_hs_gap_min[x] = first_cycle - tap_hs_last[x];
          tap_hs_last[x] = first_cycle;
          tap_hs_nops[x]++;
        end
        tap_last_stack[x] = -1;
        return;
      end
      if (throttle_watch && throttle_expect[x][h.stack_id] && tap_last_stack[x] == int'(h.stack_id))
      begin
        tap_breaks[x]++;
        report_error($sformatf(
                     "side %0d sends two flits of throttled stack %0d in a row, lclk %0d",
                     x,
                     h.stack_id,
                     first_cycle
                     ));
      end
      if (monitor[x].measure) tap_stack_flits[x][h.stack_id]++;
      if (tap_paused[x] && tap_last_payload[x] == int'(h.stack_id) && throttle_expect[x][h.stack_id])
        tap_restarts[x]++;
      tap_last_stack[x]   = int'(h.stack_id);
      tap_last_payload[x] = int'(h.stack_id);
      tap_paused[x]       = 1'b0;
    endfunction

    always @(posedge clk) begin
      if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE || !adapter_rst_n[x]) begin
        slots.n = monitor[x].parity_n;
        slots.restart();
        blocks              = 0;
        tap_last_stack[x]   = -1;
        tap_last_payload[x] = -1;
        tap_hs_last[x]      = -1;
      end
      if (rdi_pl_state_sts[x] == BKD_ST_ACTIVE && !rdi_lp_valid[x] && blocks == 0)
        tap_paused[x] = 1'b1;
      if (rdi_lp_valid[x] && rdi_pl_trdy[x] && adapter_rst_n[x] &&
          fdi_pl_format[x] >= FMT_STD_END && fdi_pl_format[x] <= FMT_LAT_FULL) begin
        for (int lane = 0; lane < S; lane++) begin
          if (!slots.next_slot()) begin
            if (blocks == 0) first_cycle = cycle;
            flit[blocks*512+:512] = rdi_lp_data[x][lane*512+:512];
            blocks++;
            if (blocks == 4) begin
              take_flit(int'(fdi_pl_format[x]));
              blocks = 0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // LSM ordering
  // ==========================================================================
  // No LSM is Active or Active.PMNAK unless the registered RDI status, the
  // RDI state of the previous lclk, is Active
  bit         order_watch = 1'b0;
  int         order_breaks = 0;
  logic [3:0] rdi_sts_prev       [2] = '{BKD_ST_RESET, BKD_ST_RESET};
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      for (int s = 0; s < STACKS; s++) begin
        if (order_watch && adapter_rst_n[x] && rdi_sts_prev[x] != BKD_ST_ACTIVE &&
            (fdi_pl_state_sts[x][s*4+:4] == BKD_ST_ACTIVE ||
             fdi_pl_state_sts[x][s*4+:4] == BKD_ST_PMNAK)) begin
          order_breaks++;
          report_error($sformatf(
                       "side %0d stack %0d in state %h with the registered RDI status %h, lclk %0d",
                       x,
                       s,
                       fdi_pl_state_sts[x][s*4+:4],
                       rdi_sts_prev[x],
                       cycle
                       ));
        end
      end
      rdi_sts_prev[x] = rdi_pl_state_sts[x];
    end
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
  longint first_rx_beat        [2] = '{-1, -1};
  longint first_linkerror      [2] = '{-1, -1};
  bit     retrain_requested    [2] = '{1'b0, 1'b0};
  longint first_retrain_request[2] = '{-1, -1};
  longint stall_arrivals       [2]                 [$];
  always @(posedge clk) begin
    for (int x = 0; x < 2; x++) begin
      if (rdi_pl_valid[x] && first_rx_beat[x] < 0) first_rx_beat[x] = cycle;
      if (rdi_lp_linkerror[x] && first_linkerror[x] < 0) first_linkerror[x] = cycle;
      if (adapter_rst_n[x] && rdi_lp_state_req[x] == BKD_REQ_RETRAIN) begin
        retrain_requested[x] = 1'b1;
        if (first_retrain_request[x] < 0) first_retrain_request[x] = cycle;
      end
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
        state == BKD_ST_L1 || state == BKD_ST_L2;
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
  // Clean link
  // ==========================================================================
  // link_clean is 1 in an lclk in which both RDIs are Active with no stall
  // request, neither channel has sent a corrupted beat and neither receiver
  // has dropped a flit for a full FIFO. The retry checker arms its progress
  // bound on it, and the bound counts the lclk in which both rdi_pl_trdy are
  // high. link_latency is the channel latency of both directions together.
  logic   link_clean = 1'b0;
  logic   link_trdy;
  int     link_latency;
  longint corrupt_seen      [2] = '{0, 0};

  always @(posedge clk) begin
    bit quiet;
    quiet = tb_rst_n;
    if (g_link[0].u_channel.beats_corrupted != corrupt_seen[0] ||
        g_link[1].u_channel.beats_corrupted != corrupt_seen[1])
      quiet = 1'b0;
    corrupt_seen[0] = g_link[0].u_channel.beats_corrupted;
    corrupt_seen[1] = g_link[1].u_channel.beats_corrupted;
    for (int x = 0; x < 2; x++) begin
      if (rdi_pl_state_sts[x] != BKD_ST_ACTIVE || rdi_pl_stallreq[x] || rx_overflow[x])
        quiet = 1'b0;
    end
    link_clean <= quiet;
  end

  assign link_trdy    = rdi_pl_trdy[0] && rdi_pl_trdy[1];
  assign link_latency = g_link[0].u_channel.latency + g_link[1].u_channel.latency;

  // ==========================================================================
  // Test control
  // ==========================================================================
  // Harness plusargs
  //   +TEST, +NAME             test to run, name in the verdict
  //   +CYCLES                  watchdog in lclk
  //   +FLITS                   flits per stack and side
  //   +ERR_N                   one flit in N corrupted
  //   +RETRAIN_AT              PHY retrain that many lclk after link-up
  //   +RETRAIN_SERVE           lclk a Retrain request waits before the PHY sees it
  //   +LAT, +SLOW_LAT          channel latency, both ways and B to A
  //   +SB_LAT_AB, +SB_LAT_BA   sideband latency of one direction
  //   +EFF_MIN                 payload share floor in percent
  //   +FORMAT                  3 to 6
  //   +HALF_A, +HALF_B         CTRL.STACK_HALF of each side
  //   +PARITY_N                parity set up after bring-up
  //   +TRDY_START              rdi_pl_trdy high in that share of lclk, from reset
  //   +NOP_CHECK, +TRACE       Ack NOPs with no Ack pending fail, state trace
  // The PHY and sideband models take +TRAIN, +RETRAIN_DELAY, +SKEW,
  // +EXIT_SKEW, +SB_LATENCY and +SB_READY_PCT. Plusargs of a single test are read in it.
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
  int    half_mask                   [2] = '{0, 0};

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
    $display(
        "  wire A to B: flits sent %0d received %0d with bad CRC %0d realigned off the grid %0d",
        g_link[0].u_monitor.tx_flits, g_link[0].u_monitor.rx_flits, g_link[0].u_monitor.rx_crc_bad,
        g_link[0].u_monitor.rx_off_grid);
    $display(
        "  wire B to A: flits sent %0d received %0d with bad CRC %0d realigned off the grid %0d",
        g_link[1].u_monitor.tx_flits, g_link[1].u_monitor.rx_flits, g_link[1].u_monitor.rx_crc_bad,
        g_link[1].u_monitor.rx_off_grid);
    $display("  channels: flits corrupted %0d and %0d, beats dropped outside Active %0d and %0d",
             g_link[0].u_channel.flits_corrupted, g_link[1].u_channel.flits_corrupted,
             g_link[0].u_channel.beats_dropped, g_link[1].u_channel.beats_dropped);
    $display("  latency: FDI to RDI at most %0d lclk, RDI to FDI at most %0d lclk", fdi_to_rdi_max,
             rdi_to_fdi_max);
    $display("  PHY: Active entries %0d retrains %0d LinkErrors %0d stalls %0d",
             u_phy.active_entries, u_phy.retrains, u_phy.link_errors, u_phy.stall_count);
    // A sideband fault of the final edge still fails the run
    if (pass && g_side[0].u_sb_mon.fault != "") begin
      pass   = 1'b0;
      reason = {"sideband monitor: ", g_side[0].u_sb_mon.fault};
    end else if (pass && g_side[1].u_sb_mon.fault != "") begin
      pass   = 1'b0;
      reason = {"sideband monitor: ", g_side[1].u_sb_mon.fault};
    end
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
        source[0][s].pair_percent  = valid_percent;
        source[0][s].enable        = 1'b1;
      end
      if (side_mask[1]) begin
        source[1][s].limit         = count;
        source[1][s].valid_percent = valid_percent;
        source[1][s].pair_percent  = valid_percent;
        source[1][s].enable        = 1'b1;
      end
    end
  endtask

  task automatic resume_sources(int count);
    for (int x = 0; x < 2; x++) for (int s = 0; s < STACKS; s++) source[x][s].limit = count;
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

  function automatic logic [31:0] ctrl_value(logic [5:0] formats, int half = 0);
    logic [31:0] value;
    value                                                 = BKD_CTRL_RESET;
    value[BKD_CTRL_FMT_EN_LSB+:BKD_CTRL_FMT_EN_W]         = formats;
    value[BKD_CTRL_STACK_HALF_LSB+:BKD_CTRL_STACK_HALF_W] = 2'(half);
    return value;
  endfunction

  // Control register of both sides, written while the PHY still trains
  task automatic configure(logic [5:0] formats);
    fork
      apb_write(0, BKD_REG_CTRL, ctrl_value(formats, half_mask[0]));
      apb_write(1, BKD_REG_CTRL, ctrl_value(formats, half_mask[1]));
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
  // Helpers of the review and corner tests
  // ==========================================================================
  // A flit time is 512/RDI_BYTES half-lclk, half an lclk at 512 bytes.
  // flit_cycles gives n flit times in lclk, rounded up.
  function automatic int flit_half();
    return 512 / RDI_BYTES;
  endfunction

  function automatic int flit_cycles(int n);
    return (n * flit_half() + 1) / 2;
  endfunction

  // The longest whole number of lclk within n flit times, for stalls
  function automatic int flit_cycles_within(int n);
    return (n * flit_half()) / 2;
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
  // Tests
  // ==========================================================================
  localparam logic [5:0] FORMAT3_ONLY = 6'b000100;
  localparam logic [5:0] ALL_FORMATS = 6'b111111;

  `include "bkd_tb_tests_base.svh"
  `include "bkd_tb_tests_retry.svh"
  `include "bkd_tb_tests_lm_period.svh"
  `include "bkd_tb_tests_f2.svh"
  `include "bkd_tb_tests_repair_link.svh"
  `include "bkd_tb_tests_state.svh"
  `include "bkd_tb_tests_parity.svh"
  `include "bkd_tb_tests_mux.svh"
  `include "bkd_tb_tests_random.svh"
  `include "bkd_tb_tests_link.svh"
  `include "bkd_tb_tests_cov.svh"
  `include "bkd_tb_tests_corner.svh"
  `include "bkd_tb_tests_stress.svh"
  `include "bkd_tb_tests_txcrc.svh"
  `include "bkd_tb_tests_progress.svh"
  `include "bkd_tb_tests_realign.svh"
  `include "bkd_tb_tests_f2random.svh"
  `include "bkd_tb_tests_session.svh"
  `include "bkd_tb_tests_partner.svh"
  `include "bkd_tb_tests_wide.svh"
  `include "bkd_tb_tests_repair_data.svh"
  `include "bkd_tb_tests_repair_f2.svh"
  `include "bkd_tb_tests_parity_stall.svh"
  `include "bkd_tb_tests_nak_drain.svh"
  `include "bkd_tb_tests_pds_reset.svh"
  `include "bkd_tb_tests_sb_words.svh"
  `include "bkd_tb_tests_lm_down.svh"
  `include "bkd_tb_tests_lm_cross.svh"
  `include "bkd_tb_tests_lm_restart.svh"
  `include "bkd_tb_tests_lm_again.svh"
  `include "bkd_tb_tests_lm_edge.svh"
  `include "bkd_tb_tests_sb_hold.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int latency;
    int setting;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("FLITS=%d", flits));
    void'($value$plusargs("ERR_N=%d", error_every));
    void'($value$plusargs("SLOW_LAT=%d", slow_latency));
    void'($value$plusargs("EFF_MIN=%f", efficiency_min));
    void'($value$plusargs("FORMAT=%d", expect_format));
    void'($value$plusargs("PARITY_N=%d", parity_n));
    void'($value$plusargs("HALF_A=%d", half_mask[0]));
    void'($value$plusargs("HALF_B=%d", half_mask[1]));
    if (expect_format < FMT_STD_END || expect_format > FMT_LAT_FULL)
      finish_test(1'b0, $sformatf("+FORMAT=%0d: only 3 to 6 are set up", expect_format));
    setup(RETRY_DEPTH, 512 / RDI_BYTES);
    if ($value$plusargs("LAT=%d", latency)) begin
      g_link[0].u_channel.latency = latency;
      g_link[1].u_channel.latency = latency;
    end
    $display("BKD_TB %s: RDI_BYTES %0d MODULES %0d RETRY_DEPTH %0d STACKS %0d", test_name,
             RDI_BYTES, MODULES, RETRY_DEPTH, STACKS);

    // Reset, then the control register while the PHY trains
    repeat (4) @(negedge clk);

    // One-way settings, applied after the models have read their own plusargs
    if ($value$plusargs("SB_LAT_AB=%d", setting)) g_link[0].u_sideband.latency = setting;
    if ($value$plusargs("SB_LAT_BA=%d", setting)) g_link[1].u_sideband.latency = setting;
    if ($value$plusargs("TRDY_START=%d", setting)) begin
      g_link[0].u_channel.trdy_percent = setting;
      g_link[1].u_channel.trdy_percent = setting;
    end
    tb_rst_n = 1'b1;
    repeat (4) @(negedge clk);
    adapter_rst_n = 2'b11;
    if (test_name == "latency") expect_format = FMT_LAT_FULL;
    if (test_name == "random") random_setup();
    configure((expect_format == FMT_LAT_FULL) ? ALL_FORMATS : 6'(1 << (expect_format - 1)));

    // A stack the partner receives at 50% is throttled on the wire
    for (int x = 0; x < 2; x++)
    throttle_expect[x] = 2'(half_mask[1-x]) & ((STACKS == 2) ? 2'b11 : 2'b01);
    throttle_watch = (throttle_expect[0] != 0 || throttle_expect[1] != 0);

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
      "bringup":               test_bringup();
      "bringup_skew":          test_bringup_skew();
      "saturated":             test_saturated();
      "random_bp":             test_random_bp();
      "crc_errors":            test_crc_errors();
      "seq_wrap":              test_seq_wrap();
      "lost_ack":              test_lost_ack();
      "reset_mid":             test_reset_mid();
      "latency":               test_latency();
      "idle_reverse":          test_idle_reverse();
      "nak_replay_retrain":    test_nak_replay_retrain();
      "rx_backpressure":       test_rx_backpressure();
      "stack_linkreset":       test_stack_linkreset();
      "linkreset_stale":       test_linkreset_stale();
      "retrain_no_loss":       test_retrain_no_loss();
      "handshake_skew":        test_handshake_skew();
      "replay_limit":          test_replay_limit();
      "pex_stall":             test_pex_stall();
      "error_log":             test_error_log();
      "parity":                test_parity();
      "parity_retrain":        test_parity_retrain();
      "timeout_nak":           test_timeout_nak();
      "nak_at_timeout":        test_nak_at_timeout();
      "handshake_nak":         test_handshake_nak_repeat();
      "retrain_unsent":        test_retrain_unsent_flit();
      "linkreset_crossing":    test_linkreset_crossing();
      "ack_ends_replay":       test_ack_ends_replay();
      "active_ordering":       test_active_ordering();
      "exit_ordering":         test_exit_ordering();
      "linkerror_priority":    test_linkerror_priority();
      "sb_unexpected":         test_sb_unexpected();
      "sb_unexpected_retrain": test_sb_unexpected_retrain();
      "sb_words":              test_sb_words();
      "retrain_late":          test_retrain_late();
      "handshake_spacing":     test_handshake_spacing();
      "parity_l1":             test_parity_l1();
      "mux":                   test_mux();
      "mux_pause":             test_mux_pause();
      "goodput":               test_goodput();
      "random":                test_random();
      default: begin
        run_tests_f2(test_name, found_test);
        if (!found_test) run_tests_link(test_name, found_test);
        if (!found_test) run_tests_cov(test_name, found_test);
        if (!found_test) run_tests_corner(test_name, found_test);
        if (!found_test) run_tests_stress(test_name, found_test);
        if (!found_test) run_tests_txcrc(test_name, found_test);
        if (!found_test) run_tests_progress(test_name, found_test);
        if (!found_test) run_tests_realign(test_name, found_test);
        if (!found_test) run_tests_f2random(test_name, found_test);
        if (!found_test) run_tests_session(test_name, found_test);
        if (!found_test) run_tests_partner(test_name, found_test);
        if (!found_test) run_tests_wide(test_name, found_test);
        if (!found_test) run_tests_repair_link(test_name, found_test);
        if (!found_test) run_tests_repair_data(test_name, found_test);
        if (!found_test) run_tests_repair_f2(test_name, found_test);
        if (!found_test) run_tests_lm_period(test_name, found_test);
        if (!found_test) run_tests_parity_stall(test_name, found_test);
        if (!found_test) run_tests_nak_drain(test_name, found_test);
        if (!found_test) run_tests_pds_reset(test_name, found_test);
        if (!found_test) run_tests_lm_down(test_name, found_test);
        if (!found_test) run_tests_lm_cross(test_name, found_test);
        if (!found_test) run_tests_lm_restart(test_name, found_test);
        if (!found_test) run_tests_lm_again(test_name, found_test);
        if (!found_test) run_tests_lm_edge(test_name, found_test);
        if (!found_test) run_tests_sb_hold(test_name, found_test);
        if (!found_test) finish_test(1'b0, {"unknown test ", test_name});
      end
    endcase
    end_checks();
    finish_test(1'b1, "");
  end

endmodule

`undef BKD_TB_ADAPTER_PORTS
