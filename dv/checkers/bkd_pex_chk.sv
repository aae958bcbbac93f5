// ============================================================================
// bkd_pex_chk.sv : parameter exchange and sideband assertions
// ============================================================================

module bkd_pex_chk #(
    parameter int STACKS   = 2,
    parameter int MODULES  = 1,
    parameter int LCLK_KHZ = 360000
) (
    input logic        lclk,
    input logic        rst_n,
    input logic        rdi_lp_sb_valid,
    input logic [31:0] rdi_lp_sb_data,
    input logic        rdi_pl_sb_ready,
    input logic        lsm_sb_valid,
    input logic [31:0] lsm_sb_msg,
    input logic        pex_sb_taken,
    input logic        lsm_rdi_active,
    input logic        lsm_retrain,
    input logic        lsm_pm_exit,
    input logic        lsm_clear,
    input logic        rdi_pl_sb_valid,
    input logic [31:0] rdi_pl_sb_data,
    input logic        pex_done,
    input logic [ 2:0] cfg_fmt,
    input logic        cfg_retry,
    input logic [ 1:0] cfg_stack_en,
    input logic [ 1:0] cfg_throttle,
    input logic        cfg_par_tx,
    input logic        cfg_par_rx,
    input logic [ 2:0] cfg_par_n,
    input logic        pex_par_done,
    input logic [ 7:0] pex_entry_cnt,
    input logic        pex_ue_timeout,
    input logic        pex_ue_par_timeout,
    input logic        pex_ue_no_format,
    input logic        pex_ce_parity_nak,
    input logic        pex_ce_sb_unexp,
    input logic        pex_fail_q,
    input logic        stall_load,
    input logic        xchg_run
);

  `include "bkd_defs.vh"

  // The timeout count 10*LCLK_KHZ is a 32-bit integer in the RTL and wraps
  // above this bound.
  initial
    assert (LCLK_KHZ >= 1 && LCLK_KHZ <= 214748364)
    else $fatal(1, "LCLK_KHZ = %0d is outside 1 to 214748364", LCLK_KHZ);

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  logic        chk_valid;
  logic        out_stall_d;
  logic [31:0] out_data_d;
  logic        taken_d;
  logic [31:0] lsm_msg_d;
  logic        done_d;
  logic        exchanged_d;
  logic        exchanged;
  logic [ 7:0] cfg_d;
  logic        active_d;
  logic [ 4:0] par_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid   <= 1'b0;
      out_stall_d <= 1'b0;
      out_data_d  <= '0;
      taken_d     <= 1'b0;
      lsm_msg_d   <= '0;
      done_d      <= 1'b0;
      exchanged_d <= 1'b0;
      cfg_d       <= '0;
      active_d    <= 1'b0;
      par_d       <= '0;
    end else begin
      chk_valid   <= 1'b1;
      out_stall_d <= rdi_lp_sb_valid && !rdi_pl_sb_ready;
      out_data_d  <= rdi_lp_sb_data;
      taken_d     <= pex_sb_taken;
      lsm_msg_d   <= lsm_sb_msg;
      done_d      <= pex_done;
      exchanged_d <= exchanged && !lsm_clear;
      cfg_d       <= {cfg_fmt, cfg_retry, cfg_stack_en, cfg_throttle};
      active_d    <= lsm_rdi_active;
      par_d       <= {cfg_par_tx, cfg_par_rx, cfg_par_n};
    end
  end

  // ==========================================================================
  // AdvCap presented and received
  // ==========================================================================
  // The own AdvCap counts from the cycle it is on rdi_lp_sb_valid and the
  // partner's from the cycle after its arrival, in any RDI state. The
  // partner's is kept through Reset and forgotten on entry to Reset.
  logic cap_out_now;
  logic cap_out_seen;
  logic cap_in_seen;
  logic clear_d;

  assign cap_out_now = rdi_lp_sb_valid && rdi_lp_sb_data[31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_CAP};

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cap_out_seen <= 1'b0;
      cap_in_seen  <= 1'b0;
      clear_d      <= 1'b0;
    end else begin
      clear_d <= lsm_clear;
      if (lsm_clear) cap_out_seen <= 1'b0;
      else if (cap_out_now) cap_out_seen <= 1'b1;
      if (rdi_pl_sb_valid && rdi_pl_sb_data[31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_CAP} && !pex_done)
        cap_in_seen <= 1'b1;
      else if (lsm_clear && !clear_d) cap_in_seen <= 1'b0;
    end
  end

  assign exchanged = (cap_out_now || cap_out_seen) && cap_in_seen;

  // ==========================================================================
  // Sideband transmit handshake
  // ==========================================================================
  a_sb_hold :
  assert property (@(posedge lclk) disable iff (!rst_n)
      out_stall_d |-> rdi_lp_sb_valid && rdi_lp_sb_data == out_data_d);

  a_lsm_taken :
  assert property (@(posedge lclk) disable iff (!rst_n)
      pex_sb_taken |-> lsm_sb_valid && (!rdi_lp_sb_valid || rdi_pl_sb_ready));

  a_lsm_forward :
  assert property (@(posedge lclk) disable iff (!rst_n)
      taken_d |-> rdi_lp_sb_valid && rdi_lp_sb_data == lsm_msg_d);

  // ==========================================================================
  // Resolved configuration
  // ==========================================================================
  // The configuration resolves in the cycle after both AdvCaps are there
  a_done_needs_exchange :
  assert property (@(posedge lclk) disable iff (!rst_n)
      chk_valid && pex_done && !done_d |-> exchanged_d);

  a_done_on_exchange :
  assert property (@(posedge lclk) disable iff (!rst_n)
      exchanged && !pex_done && !pex_fail_q && !lsm_clear |=> pex_done || pex_ue_no_format);

  a_cfg_stable :
  assert property (@(posedge lclk) disable iff (!rst_n)
      pex_done && done_d |-> {cfg_fmt, cfg_retry, cfg_stack_en, cfg_throttle} == cfg_d);

  a_par_stable :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_rdi_active && active_d |-> {cfg_par_tx, cfg_par_rx, cfg_par_n} == par_d);

  a_cfg_legal :
  assert property (@(posedge lclk) disable iff (!rst_n)
      pex_done |-> cfg_fmt inside {BKD_FMT_RAW, BKD_FMT_68B, BKD_FMT_STD_END, BKD_FMT_STD_START,
                                   BKD_FMT_LAT_OPT, BKD_FMT_LAT_FULL} &&
                   cfg_stack_en[0] && (STACKS == 2 || !cfg_stack_en[1]));

  a_raw_alone :
  assert property (@(posedge lclk) disable iff (!rst_n)
      pex_done && cfg_fmt == BKD_FMT_RAW |-> !cfg_retry && cfg_stack_en == 2'b01);

  a_not_done :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !pex_done |-> cfg_fmt == BKD_FMT_NONE && cfg_stack_en == 2'b00 && cfg_throttle == 2'b00);

  a_clear :
  assert property (@(posedge lclk) disable iff (!rst_n) lsm_clear |=> !pex_done);

  a_par_n :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (cfg_par_tx || cfg_par_rx) |-> cfg_par_n inside {3'd1, 3'd2, 3'd4} && cfg_par_n <= MODULES);

  a_par_done :
  assert property (@(posedge lclk) disable iff (!rst_n) !pex_par_done |-> lsm_retrain || lsm_pm_exit);

  // Parity is never in effect in Format 1
  a_par_not_raw :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_fmt == BKD_FMT_RAW |-> !cfg_par_tx && !cfg_par_rx);

  // ==========================================================================
  // Active entry count
  // ==========================================================================
  // Entries of the registered RDI status to Active since Reset, the first
  // being 1, modulo 256. The LSMs take the new count in the first Active cycle.
  logic [7:0] entry_seen;
  logic [7:0] entry_expect;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) entry_seen <= 8'd0;
    else if (lsm_clear) entry_seen <= 8'd0;
    else if (lsm_rdi_active && !active_d) entry_seen <= entry_seen + 8'd1;
  end

  assign entry_expect = (lsm_rdi_active && !active_d) ? entry_seen + 8'd1 : entry_seen;

  a_entry_cnt :
  assert property (@(posedge lclk) disable iff (!rst_n)
      chk_valid && lsm_rdi_active |-> pex_entry_cnt == entry_expect);

  // RxRun carries the same count
  a_rx_run_cnt :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rdi_lp_sb_valid && !out_stall_d &&
      rdi_lp_sb_data[31:16] == {BKD_SB_RX_RUN, BKD_SB_SUB_RX_RUN} |->
      rdi_lp_sb_data[15:0] == {8'h00, entry_seen});

  // ==========================================================================
  // Exchange after an adapter reset
  // ==========================================================================
  // lsm_clear shows its reset value in the first cycle, so only later cycles
  // count as an RDI Reset sample
  logic reset_seen;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b0;
    end else if (chk_valid && lsm_clear) begin
      reset_seen <= 1'b1;
    end
  end

  a_cap_after_reset :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rdi_lp_sb_valid && rdi_lp_sb_data[31:24] == BKD_SB_ADVCAP |-> reset_seen);

  // ==========================================================================
  // Unexpected messages
  // ==========================================================================
  // LinkMgmt messages, parity requests and RxRun are never judged here; the
  // LSMs judge LinkMgmt messages
  logic        sb_rx_d;
  logic [31:0] sb_rx_data_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      sb_rx_d      <= 1'b0;
      sb_rx_data_d <= '0;
    end else begin
      sb_rx_d      <= rdi_pl_sb_valid;
      sb_rx_data_d <= rdi_pl_sb_data;
    end
  end

  a_unexp_cause :
  assert property (@(posedge lclk) disable iff (!rst_n)
      pex_ce_sb_unexp |-> sb_rx_d && !(sb_rx_data_d[31:24] inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_RSP_S0}) &&
      !(STACKS == 2 && sb_rx_data_d[31:24] inside {BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S1}) &&
      !(sb_rx_data_d[31:16] == {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ}) &&
      !(sb_rx_data_d[31:16] == {BKD_SB_RX_RUN, BKD_SB_SUB_RX_RUN}));

  a_errors_once :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (pex_ue_timeout |=> !pex_ue_timeout) and (pex_ue_no_format |=> !pex_ue_no_format));

  a_timeout_not_done :
  assert property (@(posedge lclk) disable iff (!rst_n) pex_ue_timeout |-> !pex_done);

  // ==========================================================================
  // Timeout counts
  // ==========================================================================
  // The 8 ms timeouts are counted as 10 ms nominal. The count is taken from
  // LCLK_KHZ here rather than from the RTL constant, so a wrong constant
  // fails these checks.
  localparam longint TIMEOUT_CYCLES = 10 * longint'(LCLK_KHZ);

  logic   xchg_stall;
  logic   par_req_taken;
  longint xchg_count;
  longint par_count;

  assign xchg_stall = rdi_pl_sb_valid && (rdi_pl_sb_data[31:16] == {BKD_SB_ADVCAP, BKD_SB_SUB_STALL});
  assign par_req_taken = rdi_lp_sb_valid && rdi_pl_sb_ready &&
      (rdi_lp_sb_data[31:16] == {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ});

  // Exchange time since the RDI entered Active or the last stall
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) xchg_count <= 0;
    else if (lsm_clear || xchg_stall) xchg_count <= 0;
    else if (xchg_run) xchg_count <= xchg_count + 1;
  end

  // Cycles since the last ParityFeature Req left on the pins, -1 before one
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) par_count <= -1;
    else if (par_req_taken) par_count <= 0;
    else if (par_count >= 0) par_count <= par_count + 1;
  end

  a_xchg_expiry_count :
  assert property (@(posedge lclk) disable iff (!rst_n) pex_ue_timeout |-> $past(
      xchg_run && !xchg_stall && (xchg_count == TIMEOUT_CYCLES - 1)
  ));

  a_xchg_expiry_due :
  assert property (@(posedge lclk) disable iff (!rst_n)
      xchg_run && !xchg_stall && !lsm_clear && (xchg_count == TIMEOUT_CYCLES - 1) |=> pex_ue_timeout);

  a_par_expiry_count :
  assert property (@(posedge lclk) disable iff (!rst_n) pex_ue_par_timeout |-> $past(
      par_count == TIMEOUT_CYCLES - 1
  ));

  c_xchg_expiry :
  cover property (@(posedge lclk) disable iff (!rst_n) pex_ue_timeout);
  c_par_expiry :
  cover property (@(posedge lclk) disable iff (!rst_n) pex_ue_par_timeout);

  c_done :
  cover property (@(posedge lclk) disable iff (!rst_n) $rose(pex_done));
  c_par_tx :
  cover property (@(posedge lclk) disable iff (!rst_n) $rose(cfg_par_tx));
  c_par_nak :
  cover property (@(posedge lclk) disable iff (!rst_n) pex_ce_parity_nak);
  c_stall :
  cover property (@(posedge lclk) disable iff (!rst_n) stall_load);
  c_unexp :
  cover property (@(posedge lclk) disable iff (!rst_n) pex_ce_sb_unexp);

endmodule
