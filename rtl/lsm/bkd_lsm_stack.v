// ============================================================================
// bkd_lsm_stack.v : Adapter LSM of one stack
// ============================================================================

module bkd_lsm_stack (
    lclk,
    rst_n,
    rdi_sample,
    rdi_sts,
    pl_req,
    stack_en,
    pex_done,
    stack_pend,
    rx_valid,
    rx_rsp,
    rx_sub,
    rx_cnt,
    entry_cnt,
    sb_load_req,
    sb_load_rsp,
    sb_take_req,
    sb_take_rsp,
    sb_drop_req,
    sb_drop_rsp,
    sb_sent,
    want_req,
    req_state,
    want_rsp,
    rsp_state,
    sb_load_stall,
    want_stall,
    state,
    tx_en,
    rx_open,
    session,
    rx_session,
    unexp,
    timeout
);

  parameter integer LCLK_KHZ = 360000;

  `include "bkd_defs.vh"

  // 8 ms timeout, counted as 10 ms of lclk and exact at the sideband pins.
  // The count ends one cycle later than the send because a received stall
  // reaches the LSM through the exchange's input register.
  localparam integer TIMEOUT_CYCLES = (BKD_TIMEOUT_US / 1000) * LCLK_KHZ;
  localparam integer TIMER_W = $clog2(TIMEOUT_CYCLES + 1);
  localparam [31:0] TIMER_LAST_WORD = TIMEOUT_CYCLES;
  localparam [TIMER_W-1:0] TIMER_LAST = TIMER_LAST_WORD[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TIMER_ONE = 1;

  // 4 ms of lclk between LinkMgmt stall responses
  localparam integer STALL_CYCLES = (BKD_STALL_US / 1000) * LCLK_KHZ;
  localparam integer STALL_W = $clog2(STALL_CYCLES + 1);
  localparam [31:0] STALL_LAST_WORD = STALL_CYCLES - 1;
  localparam [STALL_W-1:0] STALL_LAST = STALL_LAST_WORD[STALL_W-1:0];
  localparam [STALL_W-1:0] STALL_ONE = 1;

  input wire lclk;
  input wire rst_n;
  input wire [3:0] rdi_sample;
  input wire [3:0] rdi_sts;
  input wire [3:0] pl_req;
  input wire stack_en;
  input wire pex_done;
  input wire stack_pend;
  input wire rx_valid;
  input wire rx_rsp;
  input wire [7:0] rx_sub;
  input wire [7:0] rx_cnt;
  input wire [7:0] entry_cnt;
  input wire sb_load_req;
  input wire sb_load_rsp;
  input wire sb_take_req;
  input wire sb_take_rsp;
  input wire sb_drop_req;
  input wire sb_drop_rsp;
  input wire sb_sent;
  output reg want_req;
  output reg [3:0] req_state;
  output reg want_rsp;
  output reg [3:0] rsp_state;
  input wire sb_load_stall;
  output wire want_stall;
  output wire [3:0] state;
  output wire tx_en;
  output wire rx_open;
  output wire session;
  output wire rx_session;
  output wire unexp;
  output wire timeout;

  // ==========================================================================
  // State and handshake registers
  // ==========================================================================
  reg  [        3:0] lsm_state_q;
  reg  [        3:0] lsm_state_n;

  // Own request: in the send register (busy), then sent
  reg                lsm_req_busy_q;
  reg                lsm_req_sent_q;
  reg  [        3:0] lsm_req_tgt_q;
  reg                lsm_req_stale_q;
  reg                lsm_req_open_q;
  reg                lsm_req_pex_q;
  reg                lsm_req_moot_q;

  // Own LinkReset or Disabled Req taken since the LSM was last Active
  reg                lsm_sent_linkreset_q;
  reg                lsm_sent_disabled_q;

  // Own response
  reg                lsm_rsp_busy_q;
  reg                lsm_rsp_sent_q;
  reg  [        3:0] lsm_rsp_st_q;
  reg                lsm_rsp_stale_q;

  // Partner's latest request and response
  reg                lsm_rx_req_q;
  reg  [        3:0] lsm_rx_req_st_q;
  reg  [        7:0] lsm_rx_req_cnt_q;
  reg                lsm_rx_rsp_q;
  reg  [        3:0] lsm_rx_rsp_st_q;

  reg  [TIMER_W-1:0] lsm_timer_q;
  reg                lsm_expired_q;
  reg                lsm_timeout_q;

  reg  [STALL_W-1:0] lsm_stall_timer_q;
  reg                lsm_stall_due_q;

  wire               rdi_now_active;
  wire               rdi_was_active;
  wire               rdi_moved;
  wire               hold_state;
  wire               wants_active;
  wire               trig_active;
  wire               own_pm_tgt_l1;
  wire               own_pm_tgt_l2;
  wire               rx_req_pm;
  wire               rx_req_down;
  wire               kept_down;
  wire               pl_down;
  wire               req_down;
  wire               rsp_down;
  wire               own_down;
  wire               rsp_st_down;
  wire               rsp_down_done;
  wire               req_down_done;
  wire               active_done;
  wire               rsp_down_take;
  wire               rsp_down_live;
  wire               rsp_down_carry;
  wire               rdi_state_change;
  wire               rx_stall;
  wire               state_change;
  wire               hs_clear;
  wire               keep_rx_req;
  wire               down_unanswered;
  wire               rx_req_wait;
  wire               timer_run;
  wire [        3:0] own_tgt;
  wire               own_busy_or_sent;
  wire               rx_take;
  wire               rx_expected;
  wire               rx_rsp_match;
  wire               rx_req_exp;
  wire               rx_rsp_exp;
  wire [        3:0] rx_state;
  wire               rx_sub_state;
  wire               en_ok;
  wire               rx_rsp_now;
  wire               rdi_leave;
  wire               req_on_pins;
  wire               rx_rsp_use;
  wire               rsp_reopen;
  wire               rsp_closes_req;
  wire               rx_active;
  wire               rx_cnt_match;
  wire               rx_stale;
  wire               kept_active;
  wire               kept_cnt_match;
  wire               kept_stale;
  wire               kept_drop;
  wire               lsm_enter_active;

  assign rdi_now_active = (rdi_sample == BKD_ST_ACTIVE);
  assign rdi_was_active = (rdi_sts == BKD_ST_ACTIVE);
  assign rdi_moved = (rdi_sample != rdi_sts);

  // The RDI leaving Active abandons the handshake on both sides. The sent
  // flags and the partner's Rsp are cleared while the RDI is out of Active,
  // and a partner Req held at the exit is dropped because the partner sends
  // it again. A Req that arrives later is kept, since the partner's RDI can
  // return to Active first.
  assign rdi_leave = rdi_was_active && !rdi_now_active;
  assign hold_state = (lsm_state_q == BKD_ST_LINKRESET) || (lsm_state_q == BKD_ST_DISABLED);

  // A NOP request counts as Active where the LSM did not choose its state.
  assign wants_active = (pl_req == BKD_REQ_ACTIVE) ||
                        ((pl_req == BKD_REQ_NOP) &&
                         ((lsm_state_q == BKD_ST_RETRAIN) || (lsm_state_q == BKD_ST_L1) ||
                          (lsm_state_q == BKD_ST_L2)));

  // Bring-up from Reset waits for this stack's flits to leave the retry buffer.
  assign trig_active = pex_done && stack_en && wants_active &&
                       ((lsm_state_q != BKD_ST_RESET) || !stack_pend);

  assign own_busy_or_sent = lsm_req_busy_q || lsm_req_sent_q;
  assign own_tgt = lsm_req_tgt_q;
  assign own_pm_tgt_l1 = own_busy_or_sent ? (own_tgt == BKD_ST_L1) : (pl_req == BKD_REQ_L1);
  assign own_pm_tgt_l2 = own_busy_or_sent ? (own_tgt == BKD_ST_L2) : (pl_req == BKD_REQ_L2);

  assign rx_req_pm = (lsm_rx_req_st_q == BKD_ST_L1) || (lsm_rx_req_st_q == BKD_ST_L2);
  assign rx_req_down = (lsm_rx_req_st_q == BKD_ST_LINKRESET) ||
                       (lsm_rx_req_st_q == BKD_ST_DISABLED);
  assign kept_down = lsm_rx_req_q && rx_req_down;
  assign rx_stall = rx_valid && rx_rsp && (rx_sub == BKD_SB_SUB_LM_STALL) && lsm_req_open_q;

  assign pl_down = (pl_req == BKD_REQ_LINKRESET) || (pl_req == BKD_REQ_DISABLED);
  assign req_down = (req_state == BKD_ST_LINKRESET) || (req_state == BKD_ST_DISABLED);
  assign rsp_down = (rsp_state == BKD_ST_LINKRESET) || (rsp_state == BKD_ST_DISABLED);
  assign own_down = own_busy_or_sent &&
                    ((own_tgt == BKD_ST_LINKRESET) || (own_tgt == BKD_ST_DISABLED));
  assign rsp_st_down = (lsm_rsp_st_q == BKD_ST_LINKRESET) || (lsm_rsp_st_q == BKD_ST_DISABLED);

  // ==========================================================================
  // Active period of Req and Rsp Active
  // ==========================================================================
  // Messages of an abandoned handshake can arrive after the next Active entry.
  // A Rsp Active counts only in the Active period its count names, and so
  // does a Req Active received in Active. A Req Active received out of Active
  // is kept whatever its count, because the partner's RDI can return to
  // Active first, and it is dropped at Active entry when the count differs.
  // Both drops are silent.
  assign rx_active = (rx_sub == {4'h0, BKD_ST_ACTIVE});
  assign rx_cnt_match = (rx_cnt == entry_cnt);
  assign rx_stale = rx_valid && rx_active &&
                    (rx_rsp ? (!rdi_was_active || !rx_cnt_match) :
                              (rdi_was_active && !rx_cnt_match));

  assign kept_active = lsm_rx_req_q && (lsm_rx_req_st_q == BKD_ST_ACTIVE);
  assign kept_cnt_match = (lsm_rx_req_cnt_q == entry_cnt);
  assign kept_stale = kept_active && rdi_was_active && !kept_cnt_match;

  // ==========================================================================
  // Expected messages
  // ==========================================================================
  assign rx_state = rx_sub[3:0];
  assign rx_sub_state = (rx_sub[7:4] == 4'h0);
  assign en_ok = stack_en || !pex_done;

  // Every Req takes the place of a kept one. A partner that answered a
  // LinkReset or Disabled Req can restart at once with a Req Active of the
  // count it sent before, which can reach this LSM in Active.PMNAK in the
  // cycle that the partner's Rsp moves it to the state.
  assign rx_req_exp = rx_sub_state && en_ok && (lsm_state_q != BKD_ST_LINKERROR) &&
                      ((rx_state == BKD_ST_ACTIVE) ||
                       (rx_state == BKD_ST_L1) || (rx_state == BKD_ST_L2) ||
                       (rx_state == BKD_ST_LINKRESET) || (rx_state == BKD_ST_DISABLED));

  // A request stays open until its response arrives, through state changes,
  // so a response overtaken by a crossing LinkReset or Disabled still matches.
  assign rx_rsp_match = lsm_req_open_q && rx_sub_state &&
                        ((rx_state == lsm_req_tgt_q) ||
                         ((rx_state == BKD_ST_PMNAK) &&
                          ((lsm_req_tgt_q == BKD_ST_L1) || (lsm_req_tgt_q == BKD_ST_L2))));

  // Responses to requests that a crossing message or an own LinkReset or
  // Disabled Req made moot. A LinkReset or Disabled Req cut short by a
  // Retrain can be answered twice, and the second Rsp can reach this LSM
  // after it has left the state. A PM Rsp overtaken by a LinkReset or
  // Disabled can arrive once the LSM is back in Reset.
  assign rx_rsp_exp = rx_rsp_match || (rx_sub == BKD_SB_SUB_LM_STALL && lsm_req_open_q) ||
                      (rx_active && lsm_req_moot_q) ||
                      (rx_sub_state &&
                       (((rx_state == BKD_ST_LINKRESET) && lsm_sent_linkreset_q) ||
                        ((rx_state == BKD_ST_DISABLED) && lsm_sent_disabled_q))) ||
                      (rx_sub_state &&
                       (((rx_state == BKD_ST_LINKRESET) && hold_state) ||
                        ((rx_state == BKD_ST_DISABLED) && (lsm_state_q == BKD_ST_DISABLED)) ||
                        (((rx_state == BKD_ST_L1) || (rx_state == BKD_ST_L2) ||
                          (rx_state == BKD_ST_PMNAK)) &&
                         (hold_state || (lsm_state_q == BKD_ST_RETRAIN) ||
                          (lsm_state_q == BKD_ST_RESET)))));

  assign rx_rsp_now = rx_valid && rx_rsp && rx_rsp_match && (rx_sub != BKD_SB_SUB_LM_STALL) &&
                      !rx_stale;
  assign rx_expected = rx_rsp ? rx_rsp_exp : rx_req_exp;
  assign rx_take = rx_valid && !rx_stale && rx_expected && (rdi_sts != BKD_ST_RESET);

  // A Rsp counts only with the RDI Active and the own Req of this Active
  // period out on the sideband pins, and only when it answers that Req. The
  // Rsp Active to an abandoned Req Active must not complete the Active
  // handshake.
  assign req_on_pins = lsm_req_sent_q && !lsm_req_pex_q;
  assign rx_rsp_use = rx_take && rx_rsp && rx_rsp_match && (rx_sub != BKD_SB_SUB_LM_STALL) &&
                      rdi_was_active && req_on_pins;
  assign unexp = rx_valid && !rx_stale && !rx_expected && (rdi_sts != BKD_ST_RESET);

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @(*) begin
    lsm_state_n = lsm_state_q;

    // RDI driven, LinkError first
    if (rdi_sample == BKD_ST_LINKERROR) begin
      lsm_state_n = BKD_ST_LINKERROR;
    end else if (rdi_sample == BKD_ST_RESET) begin
      if (!hold_state || (pl_req == BKD_REQ_ACTIVE)) begin
        lsm_state_n = BKD_ST_RESET;
      end
    end else if (rdi_moved && stack_en && (rdi_sample == BKD_ST_DISABLED)) begin
      lsm_state_n = BKD_ST_DISABLED;
    end else if (rdi_moved && stack_en && (rdi_sample == BKD_ST_LINKRESET)) begin
      if (lsm_state_q != BKD_ST_DISABLED) begin
        lsm_state_n = BKD_ST_LINKRESET;
      end
    end else if (!rdi_now_active &&
                 ((lsm_state_q == BKD_ST_ACTIVE) || (lsm_state_q == BKD_ST_PMNAK))) begin
      // The partner enters LinkReset or Disabled on a Rsp that is taken
      // here, so a responder enters it also when the RDI leaves Active
      if (rsp_down_done || rsp_down_take) begin
        lsm_state_n = lsm_rsp_st_q;
      end else begin
        lsm_state_n = BKD_ST_RETRAIN;
      end
    end else if (hold_state && (pl_req == BKD_REQ_ACTIVE)) begin
      lsm_state_n = BKD_ST_RESET;
    end else if (rsp_down_done) begin
      lsm_state_n = lsm_rsp_st_q;
    end else if (rdi_now_active) begin
      // Handshake outcomes: requester of LinkReset or Disabled, then Active,
      // then a PM request answered by PM or PMNAK
      if (req_down_done) begin
        lsm_state_n = lsm_req_tgt_q;
      end else if (active_done) begin
        lsm_state_n = BKD_ST_ACTIVE;
      end else if ((lsm_state_q == BKD_ST_ACTIVE) && lsm_req_sent_q && lsm_rx_rsp_q &&
                   ((lsm_req_tgt_q == BKD_ST_L1) || (lsm_req_tgt_q == BKD_ST_L2))) begin
        if (lsm_rx_rsp_st_q == BKD_ST_PMNAK) begin
          lsm_state_n = BKD_ST_PMNAK;
        end else if ((lsm_rx_rsp_st_q == lsm_req_tgt_q) && lsm_rsp_sent_q &&
                     (lsm_rsp_st_q == lsm_req_tgt_q)) begin
          lsm_state_n = lsm_req_tgt_q;
        end
      end else if ((lsm_state_q == BKD_ST_PMNAK) && (pl_req == BKD_REQ_ACTIVE) && !own_down) begin
        // An own LinkReset or Disabled Req on its way keeps the LSM here, so
        // that the state change does not abandon it
        lsm_state_n = BKD_ST_ACTIVE;
      end
    end
  end

  // Handshake outcomes. The responder's move does not wait for the RDI.
  assign rsp_down_done = lsm_rsp_sent_q && rsp_st_down;
  assign rsp_down_take = sb_take_rsp && !lsm_rsp_stale_q && rsp_st_down;
  assign req_down_done = lsm_req_sent_q && lsm_rx_rsp_q &&
                         ((lsm_req_tgt_q == BKD_ST_LINKRESET) ||
                          (lsm_req_tgt_q == BKD_ST_DISABLED)) &&
                         (lsm_rx_rsp_st_q == lsm_req_tgt_q);

  // A kept LinkReset or Disabled Req is answered first, because the state
  // change would drop it
  assign active_done = ((lsm_state_q == BKD_ST_RESET) || (lsm_state_q == BKD_ST_RETRAIN) ||
                        (lsm_state_q == BKD_ST_L1) || (lsm_state_q == BKD_ST_L2)) &&
                       lsm_rsp_sent_q && (lsm_rsp_st_q == BKD_ST_ACTIVE) &&
                       lsm_rx_rsp_q && (lsm_rx_rsp_st_q == BKD_ST_ACTIVE) && !kept_down;

  assign state_change = (lsm_state_n != lsm_state_q);

  // Handshake flags restart on every state change and while the RDI is in Reset
  assign hs_clear = state_change || (rdi_sts == BKD_ST_RESET);

  // The partner restarts a stack as soon as its own protocol layer asks, so
  // its Active request can reach this LSM while it still holds LinkReset or
  // Disabled. The request is kept into Reset and answered from there. So is
  // a LinkReset or Disabled request whose Rsp has not been loaded, because
  // the partner waits for it with its timer running.
  assign down_unanswered = rx_req_down && !sb_load_rsp &&
                           !(lsm_rsp_busy_q && (lsm_rsp_st_q == lsm_rx_req_st_q));
  assign keep_rx_req = hold_state && (lsm_state_n == BKD_ST_RESET) &&
                       ((lsm_rx_req_st_q == BKD_ST_ACTIVE) || down_unanswered) &&
                       (rdi_sample != BKD_ST_RESET) && (rdi_sts != BKD_ST_RESET);

  // Kept partner Req dropped at the end of this cycle
  assign kept_drop = (hs_clear && !keep_rx_req) || rdi_leave;

  // ==========================================================================
  // Messages to send
  // ==========================================================================
  // State changes that the RDI sample causes in the states that send Reqs
  assign rdi_state_change = !rdi_now_active &&
                            ((lsm_state_q == BKD_ST_ACTIVE) || (lsm_state_q == BKD_ST_PMNAK) ||
                             (rdi_sample == BKD_ST_LINKERROR) ||
                             ((rdi_sample == BKD_ST_RESET) && (lsm_state_q != BKD_ST_RESET)) ||
                             (stack_en &&
                              ((rdi_sample == BKD_ST_DISABLED) || (rdi_sample == BKD_ST_LINKRESET))));

  // In Reset, Retrain, L1 and L2 a LinkReset or Disabled request takes the
  // place of the Active request, and its Req follows an own Req Active that
  // is already out without waiting for the Rsp. No Req is chosen in a cycle
  // with a state change. Such a Req would still go out but count as stale,
  // and the LSM would send a second Req Active of the same count. The change
  // is decoded here from the handshake outcomes and the RDI sample rather
  // than from the next state, to keep the RDI input off the long path. In
  // the states that send Reqs the two give the same decision.
  always @(*) begin
    want_req  = 1'b0;
    req_state = BKD_ST_ACTIVE;
    if (rdi_was_active && !rdi_state_change && !rsp_down_done &&
        !(rdi_now_active && (req_down_done || active_done))) begin
      case (lsm_state_q)
        BKD_ST_RESET, BKD_ST_RETRAIN, BKD_ST_L1, BKD_ST_L2: begin
          if (pl_down && stack_en) begin
            want_req  = !lsm_req_busy_q && (!lsm_req_sent_q || (lsm_req_tgt_q == BKD_ST_ACTIVE));
            req_state = pl_req;
          end else begin
            want_req  = trig_active && !own_busy_or_sent;
            req_state = BKD_ST_ACTIVE;
          end
        end
        BKD_ST_ACTIVE: begin
          if (((pl_req == BKD_REQ_L1) || (pl_req == BKD_REQ_L2) || pl_down) && !own_busy_or_sent) begin
            want_req  = 1'b1;
            req_state = pl_req;
          end
        end
        BKD_ST_PMNAK: begin
          if (pl_down && !own_busy_or_sent) begin
            want_req  = 1'b1;
            req_state = pl_req;
          end
        end
        default: begin
          want_req = 1'b0;
        end
      endcase
    end
  end

  // A PM request is answered PMNAK unless this side asks for the same PM state.
  // The PMNAK goes out at once in any state but LinkError, also while the RDI
  // is out of Active, so a PM handshake overtaken by a Retrain is still closed.
  // Every Active request gets its own Rsp, also one that arrives after an
  // earlier Rsp Active has gone out. The partner sends a second Req only after
  // abandoning the first, and it ignores a Rsp that reaches it before its new
  // Req is out, so a merged Req would never be answered. It waits while an
  // own LinkReset or Disabled Req is queued or sent.
  always @(*) begin
    want_rsp  = 1'b0;
    rsp_state = lsm_rx_req_st_q;
    if (lsm_rx_req_q && !lsm_rsp_busy_q) begin
      if (lsm_rx_req_st_q == BKD_ST_ACTIVE) begin
        want_rsp = rdi_was_active && kept_cnt_match && trig_active && !own_down &&
                   ((lsm_state_q == BKD_ST_RESET) || (lsm_state_q == BKD_ST_RETRAIN) ||
                    (lsm_state_q == BKD_ST_L1) || (lsm_state_q == BKD_ST_L2) ||
                    (lsm_state_q == BKD_ST_ACTIVE));
      end else if (rx_req_pm && !lsm_rsp_sent_q) begin
        if (rdi_was_active && (lsm_state_q == BKD_ST_ACTIVE)) begin
          want_rsp = 1'b1;
          if (((lsm_rx_req_st_q == BKD_ST_L1) && own_pm_tgt_l1) ||
              ((lsm_rx_req_st_q == BKD_ST_L2) && own_pm_tgt_l2)) begin
            rsp_state = lsm_rx_req_st_q;
          end else begin
            rsp_state = BKD_ST_PMNAK;
          end
        end else if ((lsm_state_q != BKD_ST_LINKERROR) && (lsm_state_q != BKD_ST_ACTIVE) &&
                     (rdi_sts != BKD_ST_RESET)) begin
          want_rsp  = 1'b1;
          rsp_state = BKD_ST_PMNAK;
        end
      end else if (rx_req_down && !(lsm_rsp_sent_q && (lsm_rsp_st_q != BKD_ST_ACTIVE))) begin
        // Answered also after a Rsp Active of this Active period, and in the
        // state itself. Disabled wins over a crossing LinkReset request.
        want_rsp = rdi_was_active && (lsm_state_q != BKD_ST_LINKERROR) &&
                   !(own_busy_or_sent && (own_tgt == BKD_ST_DISABLED) &&
                     (lsm_rx_req_st_q == BKD_ST_LINKRESET));
      end
    end
  end

  // A PMNAK, an Active Rsp sent by an Active LSM, and a LinkReset or
  // Disabled Rsp sent in that state leave the handshake where it was
  assign rsp_reopen = (lsm_rsp_st_q == BKD_ST_PMNAK) ||
                      ((lsm_rsp_st_q == BKD_ST_ACTIVE) && (lsm_state_q == BKD_ST_ACTIVE)) ||
                      (rsp_st_down && (lsm_rsp_st_q == lsm_state_q));

  // The partner enters LinkReset or Disabled on the Rsp, so a state change
  // does not make a pending Rsp of that kind stale, and one taken in the
  // cycle of the change still moves the LSM. Leaving LinkReset or Disabled
  // for Reset does, because the protocol layer then asks for Active.
  assign rsp_down_live = (sb_load_rsp ? rsp_down : rsp_st_down) && !hold_state &&
                         (rdi_sts != BKD_ST_RESET);
  assign rsp_down_carry = sb_take_rsp && !lsm_rsp_stale_q && rsp_st_down && !hold_state &&
                          (lsm_state_n != lsm_rsp_st_q);

  // A sent Rsp uses up the partner Req it answered, unless another Req has
  // taken its place since
  assign rsp_closes_req = ((lsm_rsp_st_q == BKD_ST_PMNAK) && rx_req_pm) ||
                          ((lsm_rsp_st_q == BKD_ST_ACTIVE) && (lsm_rx_req_st_q == BKD_ST_ACTIVE)) ||
                          (rsp_st_down && (lsm_rsp_st_q == lsm_rx_req_st_q));

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Active is kept in a register of its own, because it gates the stack's
  // flits in the arbiter and the FDI queue on their latest paths
  reg lsm_tx_en_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_tx_en_q <= 1'b0;
    end else begin
      lsm_tx_en_q <= (lsm_state_n == BKD_ST_ACTIVE);
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_state_q      <= BKD_ST_RESET;
      lsm_req_busy_q   <= 1'b0;
      lsm_req_sent_q   <= 1'b0;
      lsm_req_tgt_q    <= BKD_ST_RESET;
      lsm_req_stale_q  <= 1'b0;
      lsm_req_open_q   <= 1'b0;
      lsm_req_pex_q    <= 1'b0;
      lsm_req_moot_q   <= 1'b0;
      lsm_rsp_busy_q   <= 1'b0;
      lsm_rsp_sent_q   <= 1'b0;
      lsm_rsp_st_q     <= BKD_ST_RESET;
      lsm_rsp_stale_q  <= 1'b0;
      lsm_rx_req_q     <= 1'b0;
      lsm_rx_req_st_q  <= BKD_ST_RESET;
      lsm_rx_req_cnt_q <= 8'h00;
      lsm_rx_rsp_q     <= 1'b0;
      lsm_rx_rsp_st_q  <= BKD_ST_RESET;
    end else begin
      lsm_state_q <= lsm_state_n;

      // Own request
      if (sb_load_req) begin
        lsm_req_busy_q <= 1'b1;
        lsm_req_tgt_q  <= req_state;
      end else if (sb_take_req || sb_drop_req) begin
        lsm_req_busy_q <= 1'b0;
      end
      if (hs_clear) begin
        lsm_req_sent_q  <= 1'b0;
        lsm_req_stale_q <= (lsm_req_busy_q || sb_load_req) && !sb_take_req && !sb_drop_req;
      end else if (sb_take_req) begin
        lsm_req_sent_q  <= !lsm_req_stale_q;
        lsm_req_stale_q <= 1'b0;
      end else begin
        if (!rdi_was_active || sb_load_req) begin
          lsm_req_sent_q <= 1'b0;
        end
        if (sb_drop_req) begin
          lsm_req_stale_q <= 1'b0;
        end
      end

      // Own request taken by the exchange and not yet on the sideband pins
      if (sb_take_req) begin
        lsm_req_pex_q <= 1'b1;
      end else if (sb_sent) begin
        lsm_req_pex_q <= 1'b0;
      end

      if (sb_load_req) begin
        lsm_req_open_q <= 1'b1;
      end else if ((rdi_sts == BKD_ST_RESET) ||
                   (rx_take && rx_rsp && rx_rsp_match && !lsm_req_busy_q && !lsm_req_pex_q)) begin
        lsm_req_open_q <= 1'b0;
      end

      // Own Req Active abandoned with its Rsp due, for an own LinkReset or
      // Disabled Req or on the way into the state as responder. A later Req
      // Active of the same count takes the first Rsp that arrives, so only a
      // Rsp that is not used clears the flag.
      if (!rdi_was_active || (rx_take && rx_rsp && rx_active && !rx_rsp_use)) begin
        lsm_req_moot_q <= 1'b0;
      end else if (((sb_load_req && req_down) || rsp_down_done) && lsm_req_sent_q &&
                   lsm_req_open_q && (lsm_req_tgt_q == BKD_ST_ACTIVE)) begin
        lsm_req_moot_q <= 1'b1;
      end

      // Own response
      if (sb_load_rsp) begin
        lsm_rsp_busy_q <= 1'b1;
        lsm_rsp_st_q   <= rsp_state;
      end else if (sb_take_rsp || sb_drop_rsp) begin
        lsm_rsp_busy_q <= 1'b0;
      end
      if (hs_clear) begin
        lsm_rsp_sent_q <= rsp_down_carry;
        lsm_rsp_stale_q <= (lsm_rsp_busy_q || sb_load_rsp) && !sb_take_rsp && !sb_drop_rsp &&
                           !rsp_down_live;
      end else if (sb_take_rsp) begin
        lsm_rsp_sent_q  <= !lsm_rsp_stale_q && !rsp_reopen;
        lsm_rsp_stale_q <= 1'b0;
      end else begin
        // A LinkReset or Disabled Rsp counts as sent only once it is taken
        if (!rdi_was_active || (sb_load_rsp && rsp_down)) begin
          lsm_rsp_sent_q <= 1'b0;
        end
        if (sb_drop_rsp) begin
          lsm_rsp_stale_q <= 1'b0;
        end
      end

      // Partner's messages; a message arriving with a state change is kept
      if (rx_take && !rx_rsp) begin
        lsm_rx_req_q     <= 1'b1;
        lsm_rx_req_st_q  <= rx_sub[3:0];
        lsm_rx_req_cnt_q <= rx_cnt;
      end else if (kept_drop || kept_stale ||
                   (sb_take_rsp && !lsm_rsp_stale_q && rsp_closes_req)) begin
        lsm_rx_req_q <= 1'b0;
      end
      if (sb_load_req) begin
        lsm_rx_rsp_q <= 1'b0;
      end else if (rx_rsp_use) begin
        lsm_rx_rsp_q    <= 1'b1;
        lsm_rx_rsp_st_q <= rx_sub[3:0];
      end else if (hs_clear || !rdi_was_active) begin
        lsm_rx_rsp_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Handshake timer
  // ==========================================================================
  // Runs from the send of an own request on the sideband pins until its
  // response, only while the RDI is Active. A LinkMgmt stall response
  // restarts it. The stall and the response are seen a cycle after the pins,
  // so the count restarts at 1 and a response in the last cycle still wins.
  assign timer_run = rdi_was_active && lsm_req_sent_q && lsm_req_open_q && !lsm_req_pex_q &&
                     !lsm_expired_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_timer_q   <= {TIMER_W{1'b0}};
      lsm_expired_q <= 1'b0;
      lsm_timeout_q <= 1'b0;
    end else begin
      lsm_timeout_q <= 1'b0;
      if (hs_clear || lsm_req_pex_q) begin
        lsm_timer_q   <= {TIMER_W{1'b0}};
        lsm_expired_q <= 1'b0;
      end else if (rx_stall) begin
        lsm_timer_q   <= TIMER_ONE;
        lsm_expired_q <= 1'b0;
      end else if (timer_run) begin
        if (lsm_timer_q == TIMER_LAST) begin
          lsm_expired_q <= !rx_rsp_now;
          lsm_timeout_q <= !rx_rsp_now;
        end else begin
          lsm_timer_q <= lsm_timer_q + TIMER_ONE;
        end
      end
    end
  end

  // ==========================================================================
  // Stall responses
  // ==========================================================================
  // A partner Active request that this LSM will answer later gets a stall
  // response after 4 ms of RDI Active and every 4 ms after that.
  assign rx_req_wait = kept_active && !kept_stale && !lsm_rsp_busy_q && (stack_en || !pex_done) &&
                       ((lsm_state_q == BKD_ST_RESET) || (lsm_state_q == BKD_ST_RETRAIN) ||
                        (lsm_state_q == BKD_ST_L1) || (lsm_state_q == BKD_ST_L2) || hold_state);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_stall_timer_q <= {STALL_W{1'b0}};
      lsm_stall_due_q   <= 1'b0;
    end else if (!rx_req_wait || sb_load_stall) begin
      lsm_stall_timer_q <= {STALL_W{1'b0}};
      lsm_stall_due_q   <= 1'b0;
    end else if (rdi_was_active) begin
      if (lsm_stall_timer_q == STALL_LAST) begin
        lsm_stall_due_q <= 1'b1;
      end else begin
        lsm_stall_timer_q <= lsm_stall_timer_q + STALL_ONE;
      end
    end
  end

  assign want_stall = lsm_stall_due_q && rx_req_wait && rdi_was_active && !want_rsp;

  // The partner may send as soon as it holds our Active response, which can be
  // a sideband latency before this LSM sees the partner's response. Receive is
  // therefore opened when the response has been sent.
  assign rx_open    = lsm_rsp_sent_q && (lsm_rsp_st_q == BKD_ST_ACTIVE);

  // ==========================================================================
  // Session bit
  // ==========================================================================
  // The bit toggles on the first entry to Active after LinkReset or Disabled.
  // Receive takes the new value in the cycle it opens, because the partner can
  // send in the new session a sideband latency before this LSM is Active, and
  // old flits may still arrive then.
  reg  lsm_down_q;
  reg  lsm_session_q;
  wire lsm_enter_down;

  assign lsm_enter_down = ((lsm_state_n == BKD_ST_LINKRESET) || (lsm_state_n == BKD_ST_DISABLED)) &&
                          !hold_state;
  assign lsm_enter_active = (lsm_state_n == BKD_ST_ACTIVE) && (lsm_state_q != BKD_ST_ACTIVE) &&
                            (lsm_state_q != BKD_ST_PMNAK);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_down_q    <= 1'b0;
      lsm_session_q <= 1'b0;
    end else if (rdi_sts == BKD_ST_RESET) begin
      lsm_down_q    <= 1'b0;
      lsm_session_q <= 1'b0;
    end else begin
      if (lsm_enter_down) begin
        lsm_down_q <= 1'b1;
      end else if (lsm_enter_active) begin
        lsm_down_q <= 1'b0;
      end
      if (lsm_enter_active && lsm_down_q) begin
        lsm_session_q <= !lsm_session_q;
      end
    end
  end

  // ==========================================================================
  // Own LinkReset and Disabled Reqs since Active
  // ==========================================================================
  // A Rsp of such a Req is dropped without an error until the next entry to
  // Active, which no Rsp of an earlier copy can follow
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lsm_sent_linkreset_q <= 1'b0;
      lsm_sent_disabled_q  <= 1'b0;
    end else if ((rdi_sts == BKD_ST_RESET) || lsm_enter_active) begin
      lsm_sent_linkreset_q <= 1'b0;
      lsm_sent_disabled_q  <= 1'b0;
    end else if (sb_take_req) begin
      if (lsm_req_tgt_q == BKD_ST_LINKRESET) begin
        lsm_sent_linkreset_q <= 1'b1;
      end
      if (lsm_req_tgt_q == BKD_ST_DISABLED) begin
        lsm_sent_disabled_q <= 1'b1;
      end
    end
  end

  assign session    = lsm_session_q;
  assign rx_session = lsm_session_q ^ (lsm_down_q && rx_open);

  assign state      = lsm_state_q;
  assign tx_en      = lsm_tx_en_q;
  assign timeout    = lsm_timeout_q;

endmodule
