// ============================================================================
// bkd_lsm.v : RDI state control and per-stack Adapter LSMs
// ============================================================================

module bkd_lsm (
    lclk,
    rst_n,
    rdi_pl_state_sts,
    rdi_lp_state_req,
    rdi_lp_linkerror,
    fdi_state_req,
    fdi_linkerror_req,
    lsm_state,
    lsm_inband_pres,
    lsm_sb_valid,
    lsm_sb_msg,
    pex_sb_taken,
    pex_sb_sent,
    pex_lm_valid,
    pex_lm_msg,
    pex_done,
    cfg_stack_en,
    pex_par_done,
    pex_par_first,
    pex_rx_run,
    pex_entry_cnt,
    rxu_beat_valid_u0,
    ue_event,
    rtx_retrain_req,
    rtx_empty,
    rtx_stack_pend,
    txp_paused,
    rxs_nak_only,
    csr_sw_retrain,
    lsm_rdi_sts,
    lsm_rdi_active,
    lsm_retrain,
    lsm_pm_exit,
    dp_run,
    dp_start,
    dp_tx_run,
    dp_tx_start,
    lsm_clear,
    lsm_tx_en,
    lsm_rx_keep,
    lsm_session,
    lsm_rx_session,
    lsm_flush,
    lsm_ue_timeout,
    lsm_ce_sb_unexp
);

  parameter integer STACKS = 2;
  parameter integer LCLK_KHZ = 360000;

  `include "bkd_defs.vh"

  // Errors that take the link to LinkError
  localparam [BKD_UE_W-1:0] UE_LINK_MASK = ~({{(BKD_UE_W - 1) {1'b0}}, 1'b1} << BKD_UE_TX_HDR);

  input wire lclk;
  input wire rst_n;
  input wire [3:0] rdi_pl_state_sts;
  output wire [3:0] rdi_lp_state_req;
  output wire rdi_lp_linkerror;
  input wire [4*STACKS-1:0] fdi_state_req;
  input wire [STACKS-1:0] fdi_linkerror_req;
  output wire [4*STACKS-1:0] lsm_state;
  output wire [STACKS-1:0] lsm_inband_pres;
  output wire lsm_sb_valid;
  output wire [BKD_SB_BITS-1:0] lsm_sb_msg;
  input wire pex_sb_taken;
  input wire pex_sb_sent;
  input wire pex_lm_valid;
  input wire [BKD_SB_BITS-1:0] pex_lm_msg;
  input wire pex_done;
  input wire [1:0] cfg_stack_en;
  input wire pex_par_done;
  input wire pex_par_first;
  input wire pex_rx_run;
  input wire [7:0] pex_entry_cnt;
  input wire rxu_beat_valid_u0;
  input wire [BKD_UE_W-1:0] ue_event;
  input wire rtx_retrain_req;
  input wire rtx_empty;
  input wire [STACKS-1:0] rtx_stack_pend;
  input wire txp_paused;
  input wire rxs_nak_only;
  input wire csr_sw_retrain;
  output wire [3:0] lsm_rdi_sts;
  output wire lsm_rdi_active;
  output wire lsm_retrain;
  output wire lsm_pm_exit;
  output wire dp_run;
  output wire dp_start;
  output wire dp_tx_run;
  output wire dp_tx_start;
  output wire lsm_clear;
  output wire [STACKS-1:0] lsm_tx_en;
  output wire [STACKS-1:0] lsm_rx_keep;
  output wire [STACKS-1:0] lsm_session;
  output wire [STACKS-1:0] lsm_rx_session;
  output wire [STACKS-1:0] lsm_flush;
  output wire lsm_ue_timeout;
  output wire lsm_ce_sb_unexp;

  // ==========================================================================
  // Registered RDI status
  // ==========================================================================
  reg  [3:0] lsm_rdi_sts_q;
  reg        lsm_rdi_active_q;
  reg        lsm_retrain_q;
  reg        lsm_clear_q;
  reg        lsm_first_q;
  reg        dp_run_q;
  reg        dp_start_q;
  wire       dp_run_n;

  assign dp_run_n = (rdi_pl_state_sts == BKD_ST_ACTIVE) && pex_done;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_rdi_sts_q    <= BKD_ST_RESET;
      lsm_rdi_active_q <= 1'b0;
      lsm_retrain_q    <= 1'b0;
      lsm_clear_q      <= 1'b1;
      lsm_first_q      <= 1'b1;
      dp_run_q         <= 1'b0;
      dp_start_q       <= 1'b0;
    end else begin
      lsm_rdi_sts_q    <= rdi_pl_state_sts;
      lsm_rdi_active_q <= (rdi_pl_state_sts == BKD_ST_ACTIVE);
      lsm_retrain_q    <= (rdi_pl_state_sts == BKD_ST_RETRAIN);
      lsm_clear_q      <= (rdi_pl_state_sts == BKD_ST_RESET);
      lsm_first_q      <= 1'b0;
      dp_run_q         <= dp_run_n;
      dp_start_q       <= dp_run_n && !dp_run_q;
    end
  end

  // ==========================================================================
  // Received LinkMgmt messages
  // ==========================================================================
  wire [7:0] rx_code;
  wire [7:0] rx_sub;
  wire [7:0] rx_cnt;
  wire       rx_lm;
  wire       rx_stack;
  wire       rx_rsp;

  assign rx_code = pex_lm_msg[31:24];
  assign rx_sub = pex_lm_msg[23:16];
  assign rx_cnt = pex_lm_msg[7:0];
  assign rx_lm = pex_lm_valid && ((rx_code == BKD_SB_LM_REQ_S0) || (rx_code == BKD_SB_LM_REQ_S1) ||
                                  (rx_code == BKD_SB_LM_RSP_S0) || (rx_code == BKD_SB_LM_RSP_S1));
  assign rx_stack = rx_code[0];
  assign rx_rsp = rx_code[1];

  // ==========================================================================
  // Transmit start
  // ==========================================================================
  // The partner sends RxRun, LinkMgmt Req or Rsp Active, and main-band beats
  // only once its own datapath runs. The transmitter waits for one of them in
  // each Active period, so the first beats never reach a receiver that would
  // drop them. A beat from the partner is the quickest sign when the sideband
  // is slow in one direction. A LinkMgmt message counts only with the local
  // Active entry count, because one sent before a Retrain can arrive while
  // the partner is still out of Active.
  reg  lsm_partner_run_q;
  reg  dp_tx_run_q;
  reg  dp_tx_start_q;
  wire rx_partner_run;
  wire partner_run_n;

  assign rx_partner_run = pex_rx_run || rxu_beat_valid_u0 ||
                          (rx_lm && (rx_sub == {4'h0, BKD_ST_ACTIVE}) && (rx_cnt == pex_entry_cnt));
  assign partner_run_n = (rdi_pl_state_sts == BKD_ST_ACTIVE) &&
                         (lsm_partner_run_q || (lsm_rdi_active_q && rx_partner_run));

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_partner_run_q <= 1'b0;
      dp_tx_run_q       <= 1'b0;
      dp_tx_start_q     <= 1'b0;
    end else begin
      lsm_partner_run_q <= partner_run_n;
      dp_tx_run_q       <= dp_run_n && partner_run_n;
      dp_tx_start_q     <= dp_run_n && partner_run_n && !dp_tx_run_q;
    end
  end

  // ==========================================================================
  // Adapter LSM per stack
  // ==========================================================================
  wire [  STACKS-1:0] want_req;
  wire [4*STACKS-1:0] req_state;
  wire [  STACKS-1:0] want_rsp;
  wire [4*STACKS-1:0] rsp_state;
  wire [  STACKS-1:0] want_stall;
  wire [  STACKS-1:0] sb_load_stall;
  wire [  STACKS-1:0] stack_timeout;
  wire [  STACKS-1:0] sb_load_req;
  wire [  STACKS-1:0] sb_load_rsp;
  wire [  STACKS-1:0] sb_take_req;
  wire [  STACKS-1:0] sb_take_rsp;
  wire [  STACKS-1:0] sb_drop_req;
  wire [  STACKS-1:0] sb_drop_rsp;
  wire [  STACKS-1:0] stack_en;
  wire [  STACKS-1:0] rx_open;
  wire [  STACKS-1:0] stack_unexp;

  reg                 sb_valid_q;
  reg  [         7:0] sb_code_q;
  reg  [         7:0] sb_sub_q;
  reg                 sb_stack_q;
  reg                 sb_rsp_q;
  reg                 sb_stall_q;
  reg  [         7:0] sb_cnt_q;
  wire                sb_drop;

  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_stack
      assign stack_en[stack] = pex_done && cfg_stack_en[stack];

      localparam [0:0] STACK_BIT = (stack != 0);

      assign sb_take_req[stack] = pex_sb_taken && sb_valid_q && !sb_rsp_q &&
                                  (sb_stack_q == STACK_BIT);
      assign sb_take_rsp[stack] = pex_sb_taken && sb_valid_q && sb_rsp_q && !sb_stall_q &&
                                  (sb_stack_q == STACK_BIT);
      assign sb_drop_req[stack] = sb_drop && !sb_rsp_q && (sb_stack_q == STACK_BIT);
      assign sb_drop_rsp[stack] = sb_drop && sb_rsp_q && !sb_stall_q && (sb_stack_q == STACK_BIT);

      bkd_lsm_stack #(
          .LCLK_KHZ(LCLK_KHZ)
      ) u_stack (
          .lclk         (lclk),
          .rst_n        (rst_n),
          .rdi_sample   (rdi_pl_state_sts),
          .rdi_sts      (lsm_rdi_sts_q),
          .pl_req       (fdi_state_req[stack*4+:4]),
          .stack_en     (stack_en[stack]),
          .pex_done     (pex_done),
          .stack_pend   (rtx_stack_pend[stack]),
          .rx_valid     (rx_lm && (rx_stack == STACK_BIT)),
          .rx_rsp       (rx_rsp),
          .rx_sub       (rx_sub),
          .rx_cnt       (rx_cnt),
          .entry_cnt    (pex_entry_cnt),
          .sb_load_req  (sb_load_req[stack]),
          .sb_load_rsp  (sb_load_rsp[stack]),
          .sb_take_req  (sb_take_req[stack]),
          .sb_take_rsp  (sb_take_rsp[stack]),
          .sb_drop_req  (sb_drop_req[stack]),
          .sb_drop_rsp  (sb_drop_rsp[stack]),
          .sb_sent      (pex_sb_sent),
          .want_req     (want_req[stack]),
          .req_state    (req_state[stack*4+:4]),
          .want_rsp     (want_rsp[stack]),
          .rsp_state    (rsp_state[stack*4+:4]),
          .sb_load_stall(sb_load_stall[stack]),
          .want_stall   (want_stall[stack]),
          .state        (lsm_state[stack*4+:4]),
          .tx_en        (lsm_tx_en[stack]),
          .rx_open      (rx_open[stack]),
          .session      (lsm_session[stack]),
          .rx_session   (lsm_rx_session[stack]),
          .unexp        (stack_unexp[stack]),
          .timeout      (stack_timeout[stack])
      );
    end
  endgenerate

  // ==========================================================================
  // LinkMgmt send register
  // ==========================================================================
  // Responses go ahead of stall responses and stall responses ahead of
  // requests, stack 0 ahead of stack 1 within each. The register is loaded
  // only when empty, so a message is never replaced before pex takes it.
  // A message still here when the RDI leaves Active belongs to an abandoned
  // handshake and is dropped, except a PMNAK, which goes out in any state.
  // Req and Rsp Active carry the Active entry count of the present period.
  // An LSM answers only a Req of that count, so the Rsp names its Req.
  reg           sel_valid;
  reg           sel_stack;
  reg           sel_rsp;
  reg           sel_stall;
  reg     [7:0] sel_sub;
  reg     [7:0] sel_cnt;
  integer       index;

  always @(*) begin
    sel_valid = 1'b0;
    sel_stack = 1'b0;
    sel_rsp   = 1'b0;
    sel_stall = 1'b0;
    sel_sub   = {4'h0, BKD_ST_RESET};
    sel_cnt   = 8'h00;
    for (index = STACKS - 1; index >= 0; index = index - 1) begin
      if (want_req[index]) begin
        sel_valid = 1'b1;
        sel_stack = (index != 0);
        sel_rsp   = 1'b0;
        sel_stall = 1'b0;
        sel_sub   = {4'h0, req_state[index*4+:4]};
        sel_cnt   = (req_state[index*4+:4] == BKD_ST_ACTIVE) ? pex_entry_cnt : 8'h00;
      end
    end
    for (index = STACKS - 1; index >= 0; index = index - 1) begin
      if (want_stall[index]) begin
        sel_valid = 1'b1;
        sel_stack = (index != 0);
        sel_rsp   = 1'b1;
        sel_stall = 1'b1;
        sel_sub   = BKD_SB_SUB_LM_STALL;
        sel_cnt   = 8'h00;
      end
    end
    for (index = STACKS - 1; index >= 0; index = index - 1) begin
      if (want_rsp[index]) begin
        sel_valid = 1'b1;
        sel_stack = (index != 0);
        sel_rsp   = 1'b1;
        sel_stall = 1'b0;
        sel_sub   = {4'h0, rsp_state[index*4+:4]};
        sel_cnt   = (rsp_state[index*4+:4] == BKD_ST_ACTIVE) ? pex_entry_cnt : 8'h00;
      end
    end
  end

  wire sb_load;
  wire sb_keep;

  assign sb_load = !sb_valid_q && sel_valid;
  assign sb_keep = lsm_rdi_active_q || (sb_rsp_q && (sb_sub_q == {4'h0, BKD_ST_PMNAK}));
  assign sb_drop = sb_valid_q && !sb_keep;

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_load
      localparam [0:0] STACK_BIT = (stack != 0);

      assign sb_load_req[stack]   = sb_load && !sel_rsp && (sel_stack == STACK_BIT);
      assign sb_load_rsp[stack]   = sb_load && sel_rsp && !sel_stall && (sel_stack == STACK_BIT);
      assign sb_load_stall[stack] = sb_load && sel_stall && (sel_stack == STACK_BIT);
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      sb_valid_q <= 1'b0;
      sb_code_q  <= 8'h00;
      sb_sub_q   <= {4'h0, BKD_ST_RESET};
      sb_stack_q <= 1'b0;
      sb_rsp_q   <= 1'b0;
      sb_stall_q <= 1'b0;
      sb_cnt_q   <= 8'h00;
    end else begin
      if (sb_load) begin
        sb_valid_q <= 1'b1;
        sb_stack_q <= sel_stack;
        sb_rsp_q   <= sel_rsp;
        sb_stall_q <= sel_stall;
        sb_sub_q   <= sel_sub;
        sb_cnt_q   <= sel_cnt;
        if (sel_rsp) begin
          sb_code_q <= sel_stack ? BKD_SB_LM_RSP_S1 : BKD_SB_LM_RSP_S0;
        end else begin
          sb_code_q <= sel_stack ? BKD_SB_LM_REQ_S1 : BKD_SB_LM_REQ_S0;
        end
      end else if (pex_sb_taken || sb_drop) begin
        sb_valid_q <= 1'b0;
      end
    end
  end

  assign lsm_sb_valid = sb_valid_q && sb_keep;
  assign lsm_sb_msg   = {sb_code_q, sb_sub_q, 8'h00, sb_cnt_q};

  // ==========================================================================
  // Summary of the LSMs
  // ==========================================================================
  reg  all_en_l1;
  reg  all_en_l2;
  reg  all_en_pm;
  reg  all_en_down;
  reg  any_en_disabled;
  reg  any_hold;
  reg  any_hold_disabled;
  reg  any_active;
  reg  any_pm_wake;
  reg  all_linkerror;
  wire any_en;

  assign any_en = |stack_en;

  always @(*) begin
    all_en_l1         = any_en;
    all_en_l2         = any_en;
    all_en_pm         = any_en;
    all_en_down       = any_en;
    any_en_disabled   = 1'b0;
    any_hold          = 1'b0;
    any_hold_disabled = 1'b0;
    any_active        = 1'b0;
    any_pm_wake       = 1'b0;
    all_linkerror     = 1'b1;
    for (index = 0; index < STACKS; index = index + 1) begin
      if (stack_en[index]) begin
        if (lsm_state[index*4+:4] != BKD_ST_L1) begin
          all_en_l1 = 1'b0;
        end
        if (lsm_state[index*4+:4] != BKD_ST_L2) begin
          all_en_l2 = 1'b0;
        end
        if ((lsm_state[index*4+:4] != BKD_ST_L1) && (lsm_state[index*4+:4] != BKD_ST_L2)) begin
          all_en_pm = 1'b0;
        end
        if ((lsm_state[index*4+:4] != BKD_ST_LINKRESET) &&
            (lsm_state[index*4+:4] != BKD_ST_DISABLED)) begin
          all_en_down = 1'b0;
        end
        if (lsm_state[index*4+:4] == BKD_ST_DISABLED) begin
          any_en_disabled = 1'b1;
        end
        // LinkReset and Disabled wake the link as Active does
        if (((lsm_state[index*4+:4] == BKD_ST_L1) || (lsm_state[index*4+:4] == BKD_ST_L2)) &&
            ((fdi_state_req[index*4+:4] == BKD_REQ_ACTIVE) ||
             (fdi_state_req[index*4+:4] == BKD_REQ_LINKRESET) ||
             (fdi_state_req[index*4+:4] == BKD_REQ_DISABLED))) begin
          any_pm_wake = 1'b1;
        end
      end
      if ((lsm_state[index*4+:4] == BKD_ST_LINKRESET) ||
          (lsm_state[index*4+:4] == BKD_ST_DISABLED)) begin
        any_hold = 1'b1;
      end
      if (lsm_state[index*4+:4] == BKD_ST_DISABLED) begin
        any_hold_disabled = 1'b1;
      end
      if ((lsm_state[index*4+:4] == BKD_ST_ACTIVE) || (lsm_state[index*4+:4] == BKD_ST_PMNAK)) begin
        any_active = 1'b1;
      end
      if (lsm_state[index*4+:4] != BKD_ST_LINKERROR) begin
        all_linkerror = 1'b0;
      end
    end
  end

  // ==========================================================================
  // RDI requests
  // ==========================================================================
  reg        retrain_pend_q;
  reg        unexp_q;
  reg  [3:0] rdi_req_n;
  wire       pm_exit;
  wire       pm_quiet;
  reg  [3:0] rdi_req_q;
  reg        linkerror_q;
  wire       ue_link;
  reg        pl_retrain;

  // A protocol layer's Retrain counts only while its LSM is Active, so a
  // request still held after the Retrain does not start another one.
  always @(*) begin
    pl_retrain = 1'b0;
    for (index = 0; index < STACKS; index = index + 1) begin
      if (stack_en[index] && (fdi_state_req[index*4+:4] == BKD_REQ_RETRAIN) &&
          ((lsm_state[index*4+:4] == BKD_ST_ACTIVE) || (lsm_state[index*4+:4] == BKD_ST_PMNAK))) begin
        pl_retrain = 1'b1;
      end
    end
  end

  // Retrain is asked for only from Active and forgotten once the RDI leaves it
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_pend_q <= 1'b0;
    end else if (!lsm_rdi_active_q) begin
      retrain_pend_q <= 1'b0;
    end else if (rtx_retrain_req || csr_sw_retrain || pex_par_first || pl_retrain) begin
      retrain_pend_q <= 1'b1;
    end
  end

  // L1 or L2 is left once a stack wakes, after the parity handshake on the way out
  assign pm_exit = ((lsm_rdi_sts_q == BKD_ST_L1) || (lsm_rdi_sts_q == BKD_ST_L2)) &&
                   (any_pm_wake || !all_en_pm);

  // A Nak that is scheduled on an idle link goes out in NOP flits until a
  // flit is accepted, which never happens once the partner has nothing left
  // to send, and in Format 2 these NOPs come too close for the stream to
  // pause. The L1 or L2 request is therefore also made while the receiver
  // owes nothing but that Nak, and once made it is held when the stream
  // starts again, so that the two sides cannot take turns.
  assign pm_quiet = txp_paused || rxs_nak_only;

  always @(*) begin
    case (lsm_rdi_sts_q)
      BKD_ST_RESET: begin
        rdi_req_n = any_hold ? BKD_REQ_NOP : BKD_REQ_ACTIVE;
      end
      BKD_ST_ACTIVE: begin
        if (all_en_down) begin
          rdi_req_n = any_en_disabled ? BKD_REQ_DISABLED : BKD_REQ_LINKRESET;
        end else if (retrain_pend_q) begin
          rdi_req_n = BKD_REQ_RETRAIN;
        end else if (all_en_l2 && !any_pm_wake && rtx_empty &&
                     (pm_quiet || (rdi_req_q == BKD_REQ_L2))) begin
          rdi_req_n = BKD_REQ_L2;
        end else if (all_en_l1 && !any_pm_wake && rtx_empty &&
                     (pm_quiet || (rdi_req_q == BKD_REQ_L1))) begin
          rdi_req_n = BKD_REQ_L1;
        end else begin
          rdi_req_n = BKD_REQ_ACTIVE;
        end
      end
      BKD_ST_RETRAIN: begin
        rdi_req_n = (!any_active && pex_par_done) ? BKD_REQ_ACTIVE : BKD_REQ_NOP;
      end
      BKD_ST_L1: begin
        rdi_req_n = (pm_exit && pex_par_done) ? BKD_REQ_ACTIVE : BKD_REQ_L1;
      end
      BKD_ST_L2: begin
        rdi_req_n = (pm_exit && pex_par_done) ? BKD_REQ_ACTIVE : BKD_REQ_L2;
      end
      BKD_ST_LINKRESET, BKD_ST_DISABLED: begin
        if (any_hold) begin
          rdi_req_n = any_hold_disabled ? BKD_REQ_DISABLED : BKD_REQ_LINKRESET;
        end else begin
          rdi_req_n = BKD_REQ_ACTIVE;
        end
      end
      default: begin
        rdi_req_n = BKD_REQ_NOP;
      end
    endcase
  end

  // LinkError on any error but a transmit header fault, a protocol layer
  // request, or leaving reset with the RDI out of Reset. Dropped once every
  // LSM has reached LinkError and no protocol layer holds its request.
  assign ue_link = (|(ue_event & UE_LINK_MASK)) || (|fdi_linkerror_req) ||
                   (lsm_first_q && (rdi_pl_state_sts != BKD_ST_RESET));

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rdi_req_q   <= BKD_REQ_NOP;
      linkerror_q <= 1'b0;
      unexp_q     <= 1'b0;
    end else begin
      rdi_req_q <= rdi_req_n;
      unexp_q   <= |stack_unexp;
      if (all_linkerror && !(|fdi_linkerror_req)) begin
        linkerror_q <= 1'b0;
      end else if (ue_link) begin
        linkerror_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stack controls
  // ==========================================================================
  reg [STACKS-1:0] inband_pres_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      inband_pres_q <= {STACKS{1'b0}};
    end else begin
      inband_pres_q <= stack_en;
    end
  end

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_ctrl
      assign lsm_rx_keep[stack] = (lsm_state[stack*4+:4] == BKD_ST_ACTIVE) ||
                                  (lsm_state[stack*4+:4] == BKD_ST_PMNAK) ||
                                  (lsm_state[stack*4+:4] == BKD_ST_RETRAIN) ||
                                  (lsm_state[stack*4+:4] == BKD_ST_L1) || rx_open[stack];
      assign lsm_flush[stack] = !rx_open[stack] &&
                                ((lsm_state[stack*4+:4] == BKD_ST_RESET) ||
                                 (lsm_state[stack*4+:4] == BKD_ST_LINKRESET) ||
                                 (lsm_state[stack*4+:4] == BKD_ST_DISABLED) ||
                                 (lsm_state[stack*4+:4] == BKD_ST_LINKERROR));
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rdi_lp_state_req = rdi_req_q;
  assign rdi_lp_linkerror = linkerror_q;
  assign lsm_inband_pres  = inband_pres_q;
  assign lsm_rdi_sts      = lsm_rdi_sts_q;
  assign lsm_rdi_active   = lsm_rdi_active_q;
  assign lsm_retrain      = lsm_retrain_q;
  assign lsm_pm_exit      = pm_exit;
  assign dp_run           = dp_run_q;
  assign dp_start         = dp_start_q;
  assign dp_tx_run        = dp_tx_run_q;
  assign dp_tx_start      = dp_tx_start_q;
  assign lsm_clear        = lsm_clear_q;
  assign lsm_ue_timeout   = |stack_timeout;
  assign lsm_ce_sb_unexp  = unexp_q;

  // LinkMgmt data bits 15:8 carry nothing, and stack 1's enable has no LSM
  // in a single-stack build.
  wire lsm_unused;

  assign lsm_unused = &{1'b0, pex_lm_msg[15:8], cfg_stack_en};

endmodule
