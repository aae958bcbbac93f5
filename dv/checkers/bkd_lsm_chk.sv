// ============================================================================
// bkd_lsm_chk.sv : link state machine assertions
// ============================================================================

module bkd_lsm_chk #(
    parameter int STACKS   = 2,
    parameter int LCLK_KHZ = 360000
) (
    input logic                lclk,
    input logic                rst_n,
    input logic [         3:0] rdi_pl_state_sts,
    input logic [         3:0] rdi_lp_state_req,
    input logic                rdi_lp_linkerror,
    input logic [4*STACKS-1:0] fdi_state_req,
    input logic [  STACKS-1:0] fdi_linkerror_req,
    input logic [4*STACKS-1:0] lsm_state,
    input logic                lsm_sb_valid,
    input logic [        31:0] lsm_sb_msg,
    input logic                pex_sb_taken,
    input logic                pex_lm_valid,
    input logic [        31:0] pex_lm_msg,
    input logic                pex_done,
    input logic [         1:0] cfg_stack_en,
    input logic                pex_par_done,
    input logic                pex_rx_run,
    input logic [         7:0] pex_entry_cnt,
    input logic                rxu_beat_valid_u0,
    input logic [         7:0] ue_event,
    input logic                rtx_empty,
    input logic                txp_paused,
    input logic                rxs_nak_only,
    input logic [         3:0] lsm_rdi_sts,
    input logic                lsm_rdi_active,
    input logic                lsm_retrain,
    input logic                dp_run,
    input logic                dp_start,
    input logic                dp_tx_run,
    input logic                dp_tx_start,
    input logic                lsm_clear,
    input logic [  STACKS-1:0] lsm_tx_en,
    input logic [  STACKS-1:0] lsm_rx_keep,
    input logic [  STACKS-1:0] lsm_flush,
    input logic                lsm_ce_sb_unexp,
    input logic                lsm_first_q,
    input logic                all_linkerror,
    input logic                any_active,
    input logic                pex_sb_sent,
    input logic [  STACKS-1:0] stack_timeout
);

  `include "bkd_defs.vh"

  // The timeout count 10*LCLK_KHZ is a 32-bit integer in the RTL and wraps
  // above this bound.
  initial
    assert (LCLK_KHZ >= 1 && LCLK_KHZ <= 214748364)
    else $fatal(1, "LCLK_KHZ = %0d is outside 1 to 214748364", LCLK_KHZ);

  // ==========================================================================
  // Registered RDI status
  // ==========================================================================
  // Copies of the previous cycle, so that the checks do not depend on how a
  // simulator samples across a reset edge
  logic       chk_valid;
  logic [3:0] rdi_d;
  logic       dp_run_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid <= 1'b0;
      rdi_d     <= BKD_ST_RESET;
      dp_run_d  <= 1'b0;
    end else begin
      chk_valid <= 1'b1;
      rdi_d     <= rdi_pl_state_sts;
      dp_run_d  <= dp_run;
    end
  end

  a_rdi_sample :
  assert property (@(posedge lclk) disable iff (!rst_n) chk_valid |-> lsm_rdi_sts == rdi_d);

  a_rdi_decode :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_rdi_active == (lsm_rdi_sts == BKD_ST_ACTIVE) &&
      lsm_retrain == (lsm_rdi_sts == BKD_ST_RETRAIN) &&
      lsm_clear == (lsm_rdi_sts == BKD_ST_RESET));

  a_dp_run_active :
  assert property (@(posedge lclk) disable iff (!rst_n) dp_run |-> lsm_rdi_active);

  a_dp_start_edge :
  assert property (@(posedge lclk) disable iff (!rst_n) dp_start == (dp_run && !dp_run_d));

  // ==========================================================================
  // Transmit start
  // ==========================================================================
  // The transmitter runs only inside the datapath run, and starts only after
  // the partner has shown in this Active period that its receiver runs. A
  // LinkMgmt Req or Rsp Active shows it only with the local Active entry count.
  logic dp_tx_run_d;
  logic partner_seen;
  logic lm_active_rx;

  assign lm_active_rx = pex_lm_valid && pex_lm_msg[23:16] == 8'(BKD_ST_ACTIVE) &&
      pex_lm_msg[31:24] inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S0,
                                BKD_SB_LM_RSP_S1} && pex_lm_msg[7:0] == pex_entry_cnt;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      dp_tx_run_d  <= 1'b0;
      partner_seen <= 1'b0;
    end else begin
      dp_tx_run_d <= dp_tx_run;
      partner_seen <= lsm_rdi_active &&
          (partner_seen || pex_rx_run || rxu_beat_valid_u0 || lm_active_rx);
    end
  end

  a_tx_run_inside :
  assert property (@(posedge lclk) disable iff (!rst_n) dp_tx_run |-> dp_run);

  a_tx_start_edge :
  assert property (@(posedge lclk) disable iff (!rst_n) dp_tx_start == (dp_tx_run && !dp_tx_run_d));

  a_tx_start_partner :
  assert property (@(posedge lclk) disable iff (!rst_n) dp_tx_start |-> partner_seen);

  c_tx_wait :
  cover property (@(posedge lclk) disable iff (!rst_n) dp_run && !dp_tx_run ##1 dp_tx_start);

  // ==========================================================================
  // Per-stack invariants
  // ==========================================================================
  logic [STACKS-1:0] sent_linkreset;
  logic [STACKS-1:0] sent_disabled;

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    logic [3:0] state;
    logic [3:0] state_d;

    assign state = lsm_state[s*4+:4];

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) state_d <= BKD_ST_RESET;
      else state_d <= state;
    end

    // No LSM is Active unless the registered RDI status is
    a_active_needs_rdi :
    assert property (@(posedge lclk) disable iff (!rst_n)
        (state == BKD_ST_ACTIVE || state == BKD_ST_PMNAK) |-> lsm_rdi_sts == BKD_ST_ACTIVE);

    a_state_legal :
    assert property (@(posedge lclk) disable iff (!rst_n)
        state inside {BKD_ST_RESET, BKD_ST_ACTIVE, BKD_ST_PMNAK, BKD_ST_L1, BKD_ST_L2,
                      BKD_ST_RETRAIN, BKD_ST_LINKRESET, BKD_ST_LINKERROR, BKD_ST_DISABLED});

    a_active_entry :
    assert property (@(posedge lclk) disable iff (!rst_n)
        state == BKD_ST_ACTIVE && state_d != BKD_ST_ACTIVE |->
        state_d inside {BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_L1, BKD_ST_L2, BKD_ST_PMNAK});

    a_rdi_linkerror :
    assert property (@(posedge lclk) disable iff (!rst_n)
        lsm_rdi_sts == BKD_ST_LINKERROR |-> state == BKD_ST_LINKERROR);

    a_controls :
    assert property (@(posedge lclk) disable iff (!rst_n)
        (!lsm_tx_en[s] || lsm_rx_keep[s]) && !(lsm_rx_keep[s] && lsm_flush[s]));

    // Entry to Active from the handshake needs the partner's Rsp Active of
    // this stack with the local Active entry count, received in this Active
    // period
    logic [7:0] rsp_code;
    logic       rsp_seen;

    assign rsp_code = s == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1;

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) rsp_seen <= 1'b0;
      else
        rsp_seen <= lsm_rdi_active && (rsp_seen || lm_active_rx && pex_lm_msg[31:24] == rsp_code);
    end

    a_active_needs_rsp :
    assert property (@(posedge lclk) disable iff (!rst_n)
        state == BKD_ST_ACTIVE &&
        state_d inside {BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_L1, BKD_ST_L2} |-> rsp_seen);

    // Once its LM Req LinkReset or Disabled is taken, the LSM does not enter
    // Active from the state it sent it in, so a late Rsp Active to its
    // abandoned Req Active never completes the handshake
    logic [7:0] req_code;
    logic       down_taken;
    logic       down_out;

    assign req_code = s == 0 ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1;
    assign down_taken = pex_sb_taken && lsm_sb_valid && lsm_sb_msg[31:24] == req_code &&
        lsm_sb_msg[23:16] inside {8'(BKD_ST_LINKRESET), 8'(BKD_ST_DISABLED)};

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) down_out <= 1'b0;
      else if (!lsm_rdi_active) down_out <= 1'b0;
      else if (down_taken) down_out <= 1'b1;
      else if (state != state_d) down_out <= 1'b0;
    end

    a_down_no_active :
    assert property (@(posedge lclk) disable iff (!rst_n)
        state == BKD_ST_ACTIVE &&
        state_d inside {BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_L1, BKD_ST_L2} |-> !down_out);

    c_down_req :
    cover property (@(posedge lclk) disable iff (!rst_n)
        down_taken && state inside {BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_L1, BKD_ST_L2});

    // Own LinkReset or Disabled Req taken since the LSM last entered Active
    // or the RDI left Reset. The entry shows here a cycle late, so it is
    // taken out of the registered flag at once.
    logic entered;
    logic linkreset_q;
    logic disabled_q;

    assign entered = state == BKD_ST_ACTIVE &&
        state_d inside {BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_L1, BKD_ST_L2};
    assign sent_linkreset[s] = linkreset_q && !entered;
    assign sent_disabled[s] = disabled_q && !entered;

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) begin
        linkreset_q <= 1'b0;
        disabled_q  <= 1'b0;
      end else if (lsm_rdi_sts == BKD_ST_RESET) begin
        linkreset_q <= 1'b0;
        disabled_q  <= 1'b0;
      end else begin
        linkreset_q <= sent_linkreset[s] || (down_taken && lsm_sb_msg[23:16] == 8'(BKD_ST_LINKRESET));
        disabled_q <= sent_disabled[s] || (down_taken && lsm_sb_msg[23:16] == 8'(BKD_ST_DISABLED));
      end
    end

    c_down_twice :
    cover property (@(posedge lclk) disable iff (!rst_n)
        down_taken && state == BKD_ST_RESET && (sent_linkreset[s] || sent_disabled[s]));

    c_active :
    cover property (@(posedge lclk) disable iff (!rst_n)
        state == BKD_ST_ACTIVE && state_d == BKD_ST_RESET);
    c_retrain_back :
    cover property (@(posedge lclk) disable iff (!rst_n)
        state == BKD_ST_ACTIVE && state_d == BKD_ST_RETRAIN);
    c_pmnak :
    cover property (@(posedge lclk) disable iff (!rst_n) state == BKD_ST_PMNAK);
    c_l1 :
    cover property (@(posedge lclk) disable iff (!rst_n) state == BKD_ST_L1);
  end

  // ==========================================================================
  // LinkMgmt send handshake
  // ==========================================================================
  logic        sb_wait_d;
  logic [31:0] sb_msg_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      sb_wait_d <= 1'b0;
      sb_msg_d  <= '0;
    end else begin
      sb_wait_d <= lsm_sb_valid && !pex_sb_taken;
      sb_msg_d  <= lsm_sb_msg;
    end
  end

  // A message that is not a PMNAK is offered only while the registered RDI
  // status is Active, and one still waiting when it leaves is withdrawn
  logic sb_pmnak;
  logic sb_pmnak_d;

  assign sb_pmnak   = lsm_sb_msg[25] && lsm_sb_msg[23:16] == 8'(BKD_ST_PMNAK);
  assign sb_pmnak_d = sb_msg_d[25] && sb_msg_d[23:16] == 8'(BKD_ST_PMNAK);

  a_sb_hold :
  assert property (@(posedge lclk) disable iff (!rst_n)
      sb_wait_d |-> lsm_sb_valid && lsm_sb_msg == sb_msg_d ||
                    !lsm_sb_valid && !lsm_rdi_active && !sb_pmnak_d);

  a_sb_active :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_sb_valid && !sb_pmnak |-> lsm_rdi_active);

  a_sb_taken_valid :
  assert property (@(posedge lclk) disable iff (!rst_n) pex_sb_taken |-> lsm_sb_valid);

  a_sb_code :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_sb_valid |-> lsm_sb_msg[31:24] inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1,
                                                 BKD_SB_LM_RSP_S0, BKD_SB_LM_RSP_S1});

  // Requests name a state, responses a state or the stall
  a_sb_sub :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_sb_valid |->
      lsm_sb_msg[23:16] inside {BKD_ST_ACTIVE, BKD_ST_L1, BKD_ST_L2, BKD_ST_LINKRESET,
                                BKD_ST_DISABLED} ||
      lsm_sb_msg[25] && lsm_sb_msg[23:16] inside {BKD_ST_PMNAK, BKD_SB_SUB_LM_STALL});

  // Req and Rsp Active carry the local Active entry count, every other
  // message 0. A Rsp Active is offered only with the RDI Active, so the
  // count is that of the present period.
  a_sb_data :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_sb_valid |-> lsm_sb_msg[15:0] ==
      (lsm_sb_msg[23:16] == 8'(BKD_ST_ACTIVE) ? {8'h00, pex_entry_cnt} : 16'h0000));

  // ==========================================================================
  // Unexpected LinkMgmt messages
  // ==========================================================================
  // SB_UNEXP follows a LinkMgmt message by one cycle. Requests that every
  // state but LinkError expects, the crossing responses of S1, a PM Rsp
  // overtaken by LinkReset, Disabled or Retrain, a down Rsp after an own Req
  // of that state, and Req or Rsp Active of an earlier Active period never
  // raise it.
  logic       lm_d;
  logic       lm_never_unexp_d;
  logic       lm_stack;
  logic       lm_rsp;
  logic [3:0] lm_state;
  logic [3:0] lm_lsm;
  logic       lm_en;
  logic       lm_cnt_ok;
  logic       lm_now;
  logic       lm_old;
  int         lm_index;

  assign lm_stack  = pex_lm_msg[24];
  assign lm_rsp    = pex_lm_msg[25];
  assign lm_state  = pex_lm_msg[19:16];
  assign lm_lsm    = (STACKS == 2 && lm_stack) ? lsm_state[4*STACKS-1-:4] : lsm_state[3:0];
  assign lm_en     = !pex_done || cfg_stack_en[lm_stack];
  assign lm_index  = (STACKS == 2 && lm_stack) ? 1 : 0;

  // Req and Rsp Active of an earlier Active period
  assign lm_cnt_ok = pex_lm_msg[7:0] == pex_entry_cnt;
  assign lm_now    = lsm_rdi_active && lm_cnt_ok;
  assign lm_old    = lm_state == BKD_ST_ACTIVE && (lm_rsp ? !lm_now : lsm_rdi_active && !lm_cnt_ok);

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lm_d             <= 1'b0;
      lm_never_unexp_d <= 1'b0;
    end else begin
      lm_d <= pex_lm_valid && lsm_rdi_sts != BKD_ST_RESET;
      lm_never_unexp_d <= pex_lm_valid && pex_lm_msg[23:20] == 4'h0 && (lm_old ||
          (!lm_rsp && lm_en && lm_lsm != BKD_ST_LINKERROR &&
           lm_state inside {BKD_ST_ACTIVE, BKD_ST_L1, BKD_ST_L2, BKD_ST_LINKRESET,
                            BKD_ST_DISABLED}) ||
          (lm_rsp && lm_state == BKD_ST_LINKRESET && sent_linkreset[lm_index]) ||
          (lm_rsp && lm_state == BKD_ST_DISABLED && sent_disabled[lm_index]) ||
          (lm_rsp && lm_state == BKD_ST_LINKRESET &&
           lm_lsm inside {BKD_ST_LINKRESET, BKD_ST_DISABLED}) ||
          (lm_rsp && lm_state == BKD_ST_DISABLED && lm_lsm == BKD_ST_DISABLED) ||
          (lm_rsp && lm_state inside {BKD_ST_L1, BKD_ST_L2, BKD_ST_PMNAK} &&
           lm_lsm inside {BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_LINKRESET, BKD_ST_DISABLED}));
    end
  end

  a_unexp_cause :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lsm_ce_sb_unexp |-> lm_d && !lm_never_unexp_d);

  c_unexp :
  cover property (@(posedge lclk) disable iff (!rst_n) lsm_ce_sb_unexp);

  // ==========================================================================
  // LinkMgmt stall responses and Req timeout
  // ==========================================================================
  // A partner Active request that waits for its answer gets a stall response
  // every 4 ms of RDI Active time. The slack covers an older message of the
  // other stack that still holds the send register.
  localparam int STALL_CYCLES = (BKD_STALL_US / 1000) * LCLK_KHZ;
  localparam int STALL_SLACK = 64;

  // The 8 ms timeout is counted as 10 ms nominal, from the cycle in which the
  // Req or the last Rsp stall is on the sideband pins, over RDI Active time.
  // A stall reaches the LSM a cycle after the pins, so the count restarts at
  // 1 there. The count is taken from LCLK_KHZ here rather than from the RTL
  // constant.
  localparam longint TIMEOUT_CYCLES = 10 * longint'(LCLK_KHZ);

  logic sb_valid_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) sb_valid_d <= 1'b0;
    else sb_valid_d <= lsm_sb_valid;
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_stall
    logic [7:0] req_code;
    logic [7:0] rsp_code;
    logic       rx_req_active;
    logic       rx_req_active_d;
    logic       rx_req_down;
    logic       rx_req_down_d;
    logic       load_rsp;
    logic       load_stall;
    logic       held;
    logic [3:0] state;
    logic [3:0] state_d;
    logic       dropped;
    logic       rdi_active_d;
    logic [7:0] held_cnt;
    logic       req_seen;
    int         waited;

    assign req_code = s == 0 ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1;
    assign rsp_code = s == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1;
    assign state = lsm_state[s*4+:4];
    // A Req Active of another count than the local one is kept only out of
    // Active, and is dropped once the RDI is Active
    assign rx_req_active = pex_lm_valid && pex_lm_msg[31:24] == req_code &&
        pex_lm_msg[23:16] == BKD_ST_ACTIVE && lsm_rdi_sts != BKD_ST_RESET &&
        (!lsm_rdi_active || pex_lm_msg[7:0] == pex_entry_cnt);
    // A LinkReset or Disabled Req of the stack takes the place of a kept Req
    // Active
    assign rx_req_down = pex_lm_valid && pex_lm_msg[31:24] == req_code &&
        pex_lm_msg[23:16] inside {8'(BKD_ST_LINKRESET), 8'(BKD_ST_DISABLED)} &&
        lsm_rdi_sts != BKD_ST_RESET;
    assign load_rsp = lsm_sb_valid && !sb_valid_d && lsm_sb_msg[31:24] == rsp_code &&
        lsm_sb_msg[23:16] != BKD_SB_SUB_LM_STALL;
    assign load_stall = lsm_sb_valid && !sb_valid_d && lsm_sb_msg[31:24] == rsp_code &&
        lsm_sb_msg[23:16] == BKD_SB_SUB_LM_STALL;

    // The request is dropped on RDI Reset, on a disabled stack, on any state
    // change but the restart from LinkReset or Disabled into Reset, when the
    // RDI leaves Active, and with the RDI Active when its count differs. A
    // state change or an exit shows here a cycle late, and the LSM keeps a
    // request that arrived in that cycle. A LinkReset or Disabled Req
    // replaces it a cycle after its arrival, when a stall loaded with it can
    // show.
    assign dropped = lsm_rdi_sts == BKD_ST_RESET || (pex_done && !cfg_stack_en[s]) ||
        state inside {BKD_ST_ACTIVE, BKD_ST_PMNAK, BKD_ST_LINKERROR} ||
        (state != state_d && state != BKD_ST_RESET && !rx_req_active_d) ||
        (rdi_active_d && lsm_rdi_sts != BKD_ST_ACTIVE && !rx_req_active_d) ||
        (lsm_rdi_active && held_cnt != pex_entry_cnt);

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) begin
        state_d         <= BKD_ST_RESET;
        rx_req_active_d <= 1'b0;
        rx_req_down_d   <= 1'b0;
        rdi_active_d    <= 1'b0;
        held            <= 1'b0;
        held_cnt        <= 8'h00;
        req_seen        <= 1'b0;
        waited          <= 0;
      end else begin
        if (lsm_rdi_sts == BKD_ST_RESET) req_seen <= 1'b0;
        else if (rx_req_active) req_seen <= 1'b1;
        if (rx_req_active) held_cnt <= pex_lm_msg[7:0];
        state_d         <= state;
        rx_req_active_d <= rx_req_active;
        rx_req_down_d   <= rx_req_down;
        rdi_active_d    <= lsm_rdi_sts == BKD_ST_ACTIVE;
        if (rx_req_active && (!held || rx_req_down_d)) begin
          held   <= 1'b1;
          waited <= 0;
        end else if (!rx_req_active && (dropped || load_rsp || rx_req_down_d)) begin
          held   <= 1'b0;
          waited <= 0;
        end else if (load_stall) begin
          waited <= 0;
        end else if (held && lsm_rdi_sts == BKD_ST_ACTIVE) begin
          waited <= waited + 1;
        end
      end
    end

    a_stall_period :
    assert property (@(posedge lclk) disable iff (!rst_n)
        held |-> waited <= STALL_CYCLES + STALL_SLACK);

    a_stall_cause :
    assert property (@(posedge lclk) disable iff (!rst_n)
        load_stall |-> held && lsm_rdi_sts == BKD_ST_ACTIVE && waited >= STALL_CYCLES);

    c_stall :
    cover property (@(posedge lclk) disable iff (!rst_n) load_stall);

    // A Rsp Active answers the latest Req Active kept, and carries its count
    a_rsp_count :
    assert property (@(posedge lclk) disable iff (!rst_n)
        load_rsp && lsm_sb_msg[23:16] == BKD_ST_ACTIVE |->
        req_seen && lsm_sb_msg[7:0] == held_cnt);

    // A Req Active that arrives in Active or Active.PMNAK just after the Rsp
    // to the own LinkReset or Disabled Req is kept into the state and Reset
    logic from_active;

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) from_active <= 1'b0;
      else if (rx_req_active) from_active <= state inside {BKD_ST_ACTIVE, BKD_ST_PMNAK};
    end

    c_down_keeps_req :
    cover property (@(posedge lclk) disable iff (!rst_n)
        held && from_active && load_rsp && state == BKD_ST_RESET);

    // No Rsp Active is loaded while an own LinkReset or Disabled Req of the
    // stack is queued or on the sideband. The Req ends with a state change
    // or with the RDI leaving Active.
    logic down_load;
    logic down_pending;

    assign down_load = lsm_sb_valid && !sb_valid_d && lsm_sb_msg[31:24] == req_code &&
        lsm_sb_msg[23:16] inside {8'(BKD_ST_LINKRESET), 8'(BKD_ST_DISABLED)};

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) down_pending <= 1'b0;
      else if (!lsm_rdi_active || state != state_d) down_pending <= 1'b0;
      else if (down_load) down_pending <= 1'b1;
    end

    a_down_holds_active :
    assert property (@(posedge lclk) disable iff (!rst_n)
        load_rsp && lsm_sb_msg[23:16] == BKD_ST_ACTIVE |-> !down_pending);

    c_down_holds_active :
    cover property (@(posedge lclk) disable iff (!rst_n) down_pending && held && waited > 0);

    // A responder enters LinkReset or Disabled within 2 lclk of the take of
    // its Rsp, also when the RDI leaves Active or the LSM changes state in
    // between. A Rsp taken in LinkReset or Disabled, or after the LSM left
    // one of them for Reset, moves nothing. RDI LinkError, Reset, LinkReset
    // and Disabled take priority.
    logic       rsp_down_load;
    logic       rsp_down_taken;
    logic       hold_left;
    logic       hold_left_seen;
    logic       enter_start;
    logic [3:0] enter_sub;
    logic       enter_d1;
    logic       enter_d2;
    logic [3:0] enter_sub_d1;
    logic [3:0] enter_sub_d2;
    logic       rdi_other;
    logic       rdi_other_d1;
    logic       rdi_other_d2;
    logic       entered_d1;

    assign enter_sub = lsm_sb_msg[19:16];
    assign rsp_down_load = lsm_sb_valid && !sb_valid_d && lsm_sb_msg[31:24] == rsp_code &&
        lsm_sb_msg[23:16] inside {8'(BKD_ST_LINKRESET), 8'(BKD_ST_DISABLED)};
    assign rsp_down_taken = pex_sb_taken && lsm_sb_valid && lsm_sb_msg[31:24] == rsp_code &&
        lsm_sb_msg[23:16] inside {8'(BKD_ST_LINKRESET), 8'(BKD_ST_DISABLED)};
    assign hold_left = state_d inside {BKD_ST_LINKRESET, BKD_ST_DISABLED} && state != state_d;
    assign enter_start = rsp_down_taken && state != enter_sub &&
        !(state inside {BKD_ST_LINKRESET, BKD_ST_DISABLED}) &&
        !(rsp_down_load ? hold_left : hold_left_seen);
    assign rdi_other = rdi_pl_state_sts inside {BKD_ST_LINKERROR, BKD_ST_RESET, BKD_ST_LINKRESET,
                                                BKD_ST_DISABLED};

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) begin
        hold_left_seen <= 1'b0;
        enter_d1       <= 1'b0;
        enter_d2       <= 1'b0;
        enter_sub_d1   <= BKD_ST_RESET;
        enter_sub_d2   <= BKD_ST_RESET;
        rdi_other_d1   <= 1'b0;
        rdi_other_d2   <= 1'b0;
        entered_d1     <= 1'b0;
      end else begin
        if (rsp_down_load) hold_left_seen <= hold_left;
        else if (hold_left) hold_left_seen <= 1'b1;
        enter_d1     <= enter_start;
        enter_d2     <= enter_d1;
        enter_sub_d1 <= enter_sub;
        enter_sub_d2 <= enter_sub_d1;
        rdi_other_d1 <= rdi_other;
        rdi_other_d2 <= rdi_other_d1 || rdi_other;
        entered_d1   <= state == enter_sub_d1;
      end
    end

    a_rsp_down_enter :
    assert property (@(posedge lclk) disable iff (!rst_n)
        enter_d2 && !rdi_other_d2 |-> entered_d1 || state == enter_sub_d2);

    c_rsp_down_exit :
    cover property (@(posedge lclk) disable iff (!rst_n)
        enter_d2 && lsm_rdi_sts != BKD_ST_ACTIVE && state == enter_sub_d2);

    // Req timeout
    logic   req_taken;
    logic   req_queued;
    logic   rsp_stall;
    logic   expiry_due;
    longint count;

    assign req_taken = pex_sb_taken && lsm_sb_valid && lsm_sb_msg[31:24] == req_code;
    assign rsp_stall = pex_lm_valid && pex_lm_msg[31:24] == rsp_code &&
        pex_lm_msg[23:16] == BKD_SB_SUB_LM_STALL;

    // Req taken by the exchange and not yet on the pins
    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) req_queued <= 1'b0;
      else if (req_taken) req_queued <= 1'b1;
      else if (pex_sb_sent) req_queued <= 1'b0;
    end

    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) count <= 0;
      else if (req_queued) count <= 0;
      else if (rsp_stall) count <= 1;
      else if (lsm_rdi_sts == BKD_ST_ACTIVE) count <= count + 1;
    end

    // The previous cycle is kept in a register of this instance. In this
    // loop $past of Verilator 5 returns the value of g_stall[0].
    always_ff @(posedge lclk or negedge rst_n) begin
      if (!rst_n) expiry_due <= 1'b0;
      else expiry_due <= (count == TIMEOUT_CYCLES) && (lsm_rdi_sts == BKD_ST_ACTIVE);
    end

    a_lsm_expiry_count :
    assert property (@(posedge lclk) disable iff (!rst_n) stack_timeout[s] |-> expiry_due);

    c_lsm_expiry :
    cover property (@(posedge lclk) disable iff (!rst_n) stack_timeout[s]);
  end

  // ==========================================================================
  // RDI requests
  // ==========================================================================
  logic [3:0] sts_d;
  logic       pm_ok_d;
  logic       pm_held_d;
  logic [3:0] req_d;
  logic       retrain_ok_d;
  logic       par_done_d;
  logic       link_cause_d;
  logic       linkerror_d;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      sts_d        <= BKD_ST_RESET;
      pm_ok_d      <= 1'b0;
      pm_held_d    <= 1'b0;
      req_d        <= BKD_REQ_NOP;
      retrain_ok_d <= 1'b0;
      par_done_d   <= 1'b1;
      link_cause_d <= 1'b0;
      linkerror_d  <= 1'b0;
    end else begin
      sts_d <= lsm_rdi_sts;
      pm_ok_d <= rtx_empty && (txp_paused || rxs_nak_only);
      pm_held_d <= rtx_empty && (rdi_lp_state_req inside {BKD_REQ_L1, BKD_REQ_L2});
      req_d <= rdi_lp_state_req;
      retrain_ok_d <= pex_par_done && !any_active;
      par_done_d <= pex_par_done;
      link_cause_d <= (|(ue_event & ~(8'h01 << BKD_UE_TX_HDR))) || (|fdi_linkerror_req) ||
          lsm_first_q;
      linkerror_d <= rdi_lp_linkerror;
    end
  end

  a_pm_request :
  assert property (@(posedge lclk) disable iff (!rst_n)
      sts_d == BKD_ST_ACTIVE && rdi_lp_state_req inside {BKD_REQ_L1, BKD_REQ_L2} |->
      pm_ok_d || (pm_held_d && rdi_lp_state_req == req_d));

  a_retrain_exit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      sts_d == BKD_ST_RETRAIN && rdi_lp_state_req == BKD_REQ_ACTIVE |-> retrain_ok_d);

  // The Active request that leaves L1 or L2 waits for the parity answer
  a_pm_exit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      sts_d inside {BKD_ST_L1, BKD_ST_L2} && rdi_lp_state_req == BKD_REQ_ACTIVE |-> par_done_d);

  a_linkerror_drop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      all_linkerror && !(|fdi_linkerror_req) |=> !rdi_lp_linkerror);

  // A protocol layer holds LinkError for as long as it asks
  a_linkerror_held :
  assert property (@(posedge lclk) disable iff (!rst_n) |fdi_linkerror_req |=> rdi_lp_linkerror);

  a_linkerror_raise :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (|(ue_event & ~(8'h01 << BKD_UE_TX_HDR))) && !all_linkerror |=> rdi_lp_linkerror);

  // A transmit header fault alone never raises LinkError
  a_linkerror_cause :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rdi_lp_linkerror && !linkerror_d |-> link_cause_d);

  c_retrain_req :
  cover property (@(posedge lclk) disable iff (!rst_n) rdi_lp_state_req == BKD_REQ_RETRAIN);
  c_linkerror :
  cover property (@(posedge lclk) disable iff (!rst_n) rdi_lp_linkerror && !linkerror_d);

endmodule
