// ============================================================================
// bkd_pex.v : sideband owner and parameter exchange
// ============================================================================

module bkd_pex (
    lclk,
    rst_n,
    rdi_lp_sb_valid,
    rdi_lp_sb_data,
    rdi_pl_sb_ready,
    rdi_pl_sb_valid,
    rdi_pl_sb_data,
    lsm_sb_valid,
    lsm_sb_msg,
    pex_sb_taken,
    pex_sb_sent,
    pex_lm_valid,
    pex_lm_msg,
    lsm_rdi_sts,
    lsm_rdi_active,
    lsm_retrain,
    lsm_pm_exit,
    lsm_clear,
    dp_run,
    dp_start,
    csr_fmt_en,
    csr_retry_en,
    csr_mux_en,
    csr_stack_half,
    csr_holdback,
    csr_par_en,
    csr_par_n,
    pex_done,
    cfg_fmt,
    cfg_retry,
    cfg_stack_en,
    cfg_throttle,
    cfg_par_tx,
    cfg_par_rx,
    cfg_par_n,
    pex_par_done,
    pex_par_first,
    pex_rx_run,
    pex_entry_cnt,
    pex_ue_timeout,
    pex_ue_par_timeout,
    pex_ue_no_format,
    pex_ce_parity_nak,
    pex_ce_sb_unexp
);

  parameter integer STACKS = 2;
  parameter integer MODULES = 1;
  parameter integer LCLK_KHZ = 360000;

  `include "bkd_defs.vh"
  `include "bkd_pex.vh"

  // Timers in lclk cycles
  localparam integer TIMEOUT_CYCLES = (BKD_TIMEOUT_US / 1000) * LCLK_KHZ;
  localparam integer STALL_CYCLES = (BKD_STALL_US / 1000) * LCLK_KHZ;
  localparam integer TIMER_W = $clog2(TIMEOUT_CYCLES + 1);
  localparam [31:0] TIMEOUT_LAST_WORD = TIMEOUT_CYCLES - 1;
  localparam [31:0] STALL_LAST_WORD = STALL_CYCLES - 1;
  localparam [TIMER_W-1:0] TIMEOUT_LAST = TIMEOUT_LAST_WORD[TIMER_W-1:0];
  localparam [TIMER_W-1:0] STALL_LAST = STALL_LAST_WORD[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TIMER_ONE = 1;

  localparam [0:0] MUX_BUILD = (STACKS == 2);
  localparam [31:0] MODULES_WORD = MODULES;
  localparam [2:0] MODULES_CODE = MODULES_WORD[2:0];

  input wire lclk;
  input wire rst_n;
  output wire rdi_lp_sb_valid;
  output wire [BKD_SB_BITS-1:0] rdi_lp_sb_data;
  input wire rdi_pl_sb_ready;
  input wire rdi_pl_sb_valid;
  input wire [BKD_SB_BITS-1:0] rdi_pl_sb_data;
  input wire lsm_sb_valid;
  input wire [BKD_SB_BITS-1:0] lsm_sb_msg;
  output wire pex_sb_taken;
  output wire pex_sb_sent;
  output wire pex_lm_valid;
  output wire [BKD_SB_BITS-1:0] pex_lm_msg;
  input wire [3:0] lsm_rdi_sts;
  input wire lsm_rdi_active;
  input wire lsm_retrain;
  input wire lsm_pm_exit;
  input wire lsm_clear;
  input wire dp_run;
  input wire dp_start;
  input wire [5:0] csr_fmt_en;
  input wire csr_retry_en;
  input wire csr_mux_en;
  input wire [1:0] csr_stack_half;
  input wire csr_holdback;
  input wire csr_par_en;
  input wire [2:0] csr_par_n;
  output wire pex_done;
  output wire [2:0] cfg_fmt;
  output wire cfg_retry;
  output wire [1:0] cfg_stack_en;
  output wire [1:0] cfg_throttle;
  output wire cfg_par_tx;
  output wire cfg_par_rx;
  output wire [2:0] cfg_par_n;
  output wire pex_par_done;
  output wire pex_par_first;
  output wire pex_rx_run;
  output wire [7:0] pex_entry_cnt;
  output wire pex_ue_timeout;
  output wire pex_ue_par_timeout;
  output wire pex_ue_no_format;
  output wire pex_ce_parity_nak;
  output wire pex_ce_sb_unexp;

  // ==========================================================================
  // Edges of the link state
  // ==========================================================================
  reg        pex_clear_d_q;
  reg        pex_active_d_q;
  reg        pex_par_open_d_q;
  reg  [7:0] entry_cnt_q;
  wire       clear_rise;
  wire       active_rise;
  wire       par_open;
  wire       par_open_rise;
  wire [7:0] entry_now;

  // Parity is negotiated in Retrain and on the way out of L1 or L2
  assign par_open = lsm_retrain || lsm_pm_exit;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pex_clear_d_q    <= 1'b0;
      pex_active_d_q   <= 1'b0;
      pex_par_open_d_q <= 1'b0;
    end else begin
      pex_clear_d_q    <= lsm_clear;
      pex_active_d_q   <= lsm_rdi_active;
      pex_par_open_d_q <= par_open;
    end
  end

  assign clear_rise    = lsm_clear && !pex_clear_d_q;
  assign active_rise   = lsm_rdi_active && !pex_active_d_q;
  assign par_open_rise = par_open && !pex_par_open_d_q;

  // Active entries since Reset, the same count on both sides of the link
  assign entry_now     = active_rise ? entry_cnt_q + 8'd1 : entry_cnt_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      entry_cnt_q <= 8'd0;
    end else if (lsm_clear) begin
      entry_cnt_q <= 8'd0;
    end else begin
      entry_cnt_q <= entry_now;
    end
  end

  // An adapter reset with the RDI out of Reset leaves the partner's exchange
  // done, so the exchange waits for a real RDI Reset sample. lsm_clear holds
  // its reset value in the first cycle, which is not a sample.
  reg pex_first_q;
  reg rdi_reset_seen_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pex_first_q      <= 1'b1;
      rdi_reset_seen_q <= 1'b0;
    end else begin
      pex_first_q <= 1'b0;
      if (lsm_clear && !pex_first_q) begin
        rdi_reset_seen_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Received message decode
  // ==========================================================================
  wire [ 7:0] rx_code;
  wire [ 7:0] rx_sub;
  wire [15:0] rx_data;
  wire        rx_cap;
  wire        rx_stall;
  wire        rx_lm;
  wire        rx_par_req;
  wire        rx_par_ans;
  wire        rx_run;
  wire        rx_unexp;
  reg         pex_done_q;
  reg         pex_fail_q;
  reg         par_wait_q;
  reg         cap_rx_valid_q;

  assign rx_code = rdi_pl_sb_data[31:24];
  assign rx_sub = rdi_pl_sb_data[23:16];
  assign rx_data = rdi_pl_sb_data[15:0];

  assign rx_cap = rdi_pl_sb_valid && (rx_code == BKD_SB_ADVCAP) && (rx_sub == BKD_SB_SUB_CAP) &&
                  !pex_done_q && !pex_fail_q && !cap_rx_valid_q;
  assign rx_stall = rdi_pl_sb_valid && (rx_code == BKD_SB_ADVCAP) &&
                    (rx_sub == BKD_SB_SUB_STALL) && !pex_done_q && !pex_fail_q;
  assign rx_lm = rdi_pl_sb_valid &&
                 ((rx_code == BKD_SB_LM_REQ_S0) || (rx_code == BKD_SB_LM_RSP_S0) ||
                  (MUX_BUILD && ((rx_code == BKD_SB_LM_REQ_S1) || (rx_code == BKD_SB_LM_RSP_S1))));
  assign rx_par_req = rdi_pl_sb_valid && (rx_code == BKD_SB_PARITY) &&
                      (rx_sub == BKD_SB_SUB_PAR_REQ);
  assign rx_par_ans = rdi_pl_sb_valid && (rx_code == BKD_SB_PARITY) && par_wait_q &&
                      ((rx_sub == BKD_SB_SUB_PAR_ACK) || (rx_sub == BKD_SB_SUB_PAR_NAK));
  assign rx_run = rdi_pl_sb_valid && (rx_code == BKD_SB_RX_RUN) && (rx_sub == BKD_SB_SUB_RX_RUN);

  // Anything else is dropped and reported as a correctable error. LinkMgmt
  // messages are judged by the LSMs.
  assign rx_unexp = rdi_pl_sb_valid && !rx_cap && !rx_stall && !rx_lm && !rx_par_req &&
                    !rx_par_ans && !rx_run;

  // ==========================================================================
  // Partner's receiver running
  // ==========================================================================
  // RxRun carries the sender's Active entry count, so a copy left over from an
  // earlier Active period never matches. One that arrives while the local RDI
  // is still on its way to Active is kept for the entry it names.
  reg       run_rx_valid_q;
  reg [7:0] run_rx_cnt_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_rx_valid_q <= 1'b0;
      run_rx_cnt_q   <= 8'd0;
    end else if (lsm_clear) begin
      run_rx_valid_q <= 1'b0;
    end else if (rx_run) begin
      run_rx_valid_q <= 1'b1;
      run_rx_cnt_q   <= rx_data[7:0];
    end
  end

  assign pex_rx_run = lsm_rdi_active && run_rx_valid_q && (run_rx_cnt_q == entry_now);

  // ==========================================================================
  // LinkMgmt to the LSMs
  // ==========================================================================
  reg                   lm_valid_q;
  reg [BKD_SB_BITS-1:0] lm_msg_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lm_valid_q <= 1'b0;
      lm_msg_q   <= {BKD_SB_BITS{1'b0}};
    end else begin
      lm_valid_q <= rx_lm;
      if (rx_lm) begin
        lm_msg_q <= rdi_pl_sb_data;
      end
    end
  end

  assign pex_lm_valid = lm_valid_q;
  assign pex_lm_msg   = lm_msg_q;

  // ==========================================================================
  // Capabilities
  // ==========================================================================
  // The partner's advertisement is kept through RDI Reset, because the
  // partner's RDI may reach Active a few cycles before ours. It is dropped only
  // on entry to Reset.
  reg  [15:0] cap_rx_q;
  reg  [15:0] cap_tx_q;
  reg         cap_sent_q;
  wire [15:0] cap_local;
  wire        cap_load;

  assign cap_local[BKD_CAP_FMT6:BKD_CAP_FMT1] = csr_fmt_en & PEX_FMT_BUILT;
  assign cap_local[BKD_CAP_RETRY]             = csr_retry_en;
  assign cap_local[BKD_CAP_ENH_MUX]           = MUX_BUILD && csr_mux_en;
  assign cap_local[BKD_CAP_S0_HALF]           = csr_stack_half[0];
  assign cap_local[BKD_CAP_S1_HALF]           = MUX_BUILD && csr_stack_half[1];
  assign cap_local[15:BKD_CAP_S1_HALF+1]      = {(15 - BKD_CAP_S1_HALF) {1'b0}};

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cap_rx_q       <= 16'h0000;
      cap_rx_valid_q <= 1'b0;
    end else if (rx_cap) begin
      cap_rx_q       <= rx_data;
      cap_rx_valid_q <= 1'b1;
    end else if (clear_rise) begin
      cap_rx_valid_q <= 1'b0;
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cap_tx_q   <= 16'h0000;
      cap_sent_q <= 1'b0;
    end else if (lsm_clear) begin
      cap_sent_q <= 1'b0;
    end else if (cap_load) begin
      cap_tx_q   <= cap_local;
      cap_sent_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Format resolution
  // ==========================================================================
  wire [15:0] cap_common;
  wire [ 5:0] fmt_common;
  wire        enh_common;
  reg  [ 2:0] fmt_pick;
  wire        resolve;

  assign cap_common = cap_tx_q & cap_rx_q;
  assign enh_common = cap_common[BKD_CAP_ENH_MUX];

  // Raw format is not allowed with two stacks
  assign fmt_common = cap_common[BKD_CAP_FMT6:BKD_CAP_FMT1] & {5'b11111, !enh_common};

  always @(*) begin
    if (fmt_common[5]) begin
      fmt_pick = BKD_FMT_LAT_FULL;
    end else if (fmt_common[4]) begin
      fmt_pick = BKD_FMT_LAT_OPT;
    end else if (fmt_common[3]) begin
      fmt_pick = BKD_FMT_STD_START;
    end else if (fmt_common[2]) begin
      fmt_pick = BKD_FMT_STD_END;
    end else if (fmt_common[1]) begin
      fmt_pick = BKD_FMT_68B;
    end else if (fmt_common[0]) begin
      fmt_pick = BKD_FMT_RAW;
    end else begin
      fmt_pick = BKD_FMT_NONE;
    end
  end

  assign resolve = cap_sent_q && cap_rx_valid_q && !pex_done_q && !pex_fail_q && !lsm_clear;

  reg  [2:0] cfg_fmt_q;
  reg        cfg_retry_q;
  reg  [1:0] cfg_stack_en_q;
  reg  [1:0] cfg_throttle_q;
  reg        ue_no_format_q;
  wire [1:0] throttle_pick;

  // Format 1 has neither flit slots nor NOPs, so it is never throttled
  assign throttle_pick = {enh_common && cap_rx_q[BKD_CAP_S1_HALF], cap_rx_q[BKD_CAP_S0_HALF]} &
                         {2{fmt_pick != BKD_FMT_RAW}};

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pex_done_q     <= 1'b0;
      cfg_fmt_q      <= BKD_FMT_NONE;
      cfg_retry_q    <= 1'b0;
      cfg_stack_en_q <= 2'b00;
      cfg_throttle_q <= 2'b00;
      ue_no_format_q <= 1'b0;
    end else begin
      ue_no_format_q <= 1'b0;
      if (lsm_clear) begin
        pex_done_q     <= 1'b0;
        cfg_fmt_q      <= BKD_FMT_NONE;
        cfg_retry_q    <= 1'b0;
        cfg_stack_en_q <= 2'b00;
        cfg_throttle_q <= 2'b00;
      end else if (resolve) begin
        if (fmt_pick == BKD_FMT_NONE) begin
          ue_no_format_q <= 1'b1;
        end else begin
          pex_done_q     <= 1'b1;
          cfg_fmt_q      <= fmt_pick;
          cfg_retry_q    <= cap_common[BKD_CAP_RETRY] && (fmt_pick != BKD_FMT_RAW);
          cfg_stack_en_q <= {enh_common, 1'b1};
          cfg_throttle_q <= throttle_pick;
        end
      end
    end
  end

  // ==========================================================================
  // Exchange timeout and stall messages
  // ==========================================================================
  reg  [TIMER_W-1:0] xchg_timer_q;
  reg  [TIMER_W-1:0] stall_timer_q;
  reg                stall_pend_q;
  reg                ue_timeout_q;
  wire               xchg_run;
  wire               stall_run;
  wire               stall_load;

  assign xchg_run = lsm_rdi_active && rdi_reset_seen_q && !pex_done_q && !pex_fail_q &&
                    !csr_holdback;
  assign stall_run = lsm_rdi_active && rdi_reset_seen_q && !pex_done_q && !pex_fail_q &&
                     csr_holdback && !cap_sent_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      xchg_timer_q <= {TIMER_W{1'b0}};
      ue_timeout_q <= 1'b0;
    end else begin
      ue_timeout_q <= 1'b0;
      if (lsm_clear || rx_stall) begin
        xchg_timer_q <= {TIMER_W{1'b0}};
      end else if (xchg_run) begin
        if (xchg_timer_q == TIMEOUT_LAST) begin
          ue_timeout_q <= 1'b1;
        end else begin
          xchg_timer_q <= xchg_timer_q + TIMER_ONE;
        end
      end
    end
  end

  // A stall goes out on the first cycle of hold-back and then every 4 ms
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      stall_timer_q <= {TIMER_W{1'b0}};
      stall_pend_q  <= 1'b0;
    end else begin
      if (!stall_run) begin
        stall_timer_q <= {TIMER_W{1'b0}};
      end else if (stall_timer_q == STALL_LAST) begin
        stall_timer_q <= {TIMER_W{1'b0}};
      end else begin
        stall_timer_q <= stall_timer_q + TIMER_ONE;
      end
      if (lsm_clear || !stall_run) begin
        stall_pend_q <= 1'b0;
      end else if (stall_timer_q == {TIMER_W{1'b0}}) begin
        stall_pend_q <= 1'b1;
      end else if (stall_load) begin
        stall_pend_q <= 1'b0;
      end
    end
  end

  // Expiry and a missing format both stop the exchange until the next Reset
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pex_fail_q <= 1'b0;
    end else if (lsm_clear) begin
      pex_fail_q <= 1'b0;
    end else if ((xchg_run && !rx_stall && (xchg_timer_q == TIMEOUT_LAST)) ||
                 (resolve && (fmt_pick == BKD_FMT_NONE))) begin
      pex_fail_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Parity feature handshake
  // ==========================================================================
  reg                par_req_pend_q;
  reg  [        2:0] par_n_req_q;
  reg                par_ans_pend_q;
  reg                par_ans_ack_q;
  reg  [        2:0] par_n_ans_q;
  reg                par_tx_next_q;
  reg                par_rx_next_q;
  reg                cfg_par_tx_q;
  reg                cfg_par_rx_q;
  reg  [        2:0] cfg_par_n_q;
  reg                ce_parity_nak_q;
  reg                par_first_q;
  reg                ue_par_timeout_q;
  reg  [TIMER_W-1:0] par_timer_q;
  reg                par_req_wire_q;
  reg                out_par_req_q;
  wire               out_sent;
  wire               par_req_sent;
  wire               par_n_legal;
  wire               par_want;
  wire               par_start;
  wire               par_expire;
  wire               par_req_load;
  wire               par_ans_load;
  wire               par_ack_local;

  // Format 1 carries no parity slots, so it never asks for parity
  assign par_n_legal = ((csr_par_n == PEX_PAR_N1) || (csr_par_n == PEX_PAR_N2) ||
                        (csr_par_n == PEX_PAR_N4)) && (csr_par_n <= MODULES_CODE);
  assign par_want = csr_par_en && par_n_legal && pex_done_q && (cfg_fmt_q != BKD_FMT_RAW);
  assign par_start = par_open_rise && par_want;
  assign par_expire = par_wait_q && par_req_wire_q && !rx_par_ans && (par_timer_q == TIMEOUT_LAST);

  // The partner's N must match ours for an Ack. A request met in Reset or
  // LinkError belongs to a link that is gone, so it gets a Nak.
  assign par_ack_local = csr_par_en && par_n_legal && (rx_data[2:0] == csr_par_n) &&
                         (lsm_rdi_sts != BKD_ST_RESET) && (lsm_rdi_sts != BKD_ST_LINKERROR);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      par_req_pend_q  <= 1'b0;
      par_wait_q      <= 1'b0;
      par_n_req_q     <= PEX_PAR_N1;
      par_ans_pend_q  <= 1'b0;
      par_ans_ack_q   <= 1'b0;
      par_n_ans_q     <= PEX_PAR_N1;
      par_tx_next_q   <= 1'b0;
      par_rx_next_q   <= 1'b0;
      ce_parity_nak_q <= 1'b0;
    end else begin
      ce_parity_nak_q <= 1'b0;

      // Own request, once per Retrain or PM exit
      if (par_start) begin
        par_req_pend_q <= 1'b1;
        par_wait_q     <= 1'b1;
        par_n_req_q    <= csr_par_n;
      end else begin
        if (par_req_load || !par_open) begin
          par_req_pend_q <= 1'b0;
        end
        if (rx_par_ans || par_expire || !par_open) begin
          par_wait_q <= 1'b0;
        end
      end

      // Answer from the partner
      if (rx_par_ans) begin
        par_tx_next_q <= (rx_sub == BKD_SB_SUB_PAR_ACK);
        if (rx_sub == BKD_SB_SUB_PAR_NAK) begin
          ce_parity_nak_q <= 1'b1;
        end
      end else if (active_rise || lsm_clear) begin
        par_tx_next_q <= 1'b0;
      end

      // Request from the partner, answered in any state
      if (rx_par_req) begin
        par_ans_pend_q <= 1'b1;
        par_ans_ack_q  <= par_ack_local;
        par_rx_next_q  <= par_ack_local;
        par_n_ans_q    <= rx_data[2:0];
      end else begin
        if (par_ans_load) begin
          par_ans_pend_q <= 1'b0;
        end
        if (active_rise || lsm_clear) begin
          par_rx_next_q <= 1'b0;
        end
      end
    end
  end

  // The settings move to the datapath only while the RDI is out of Active.
  // In L1 and L2 they keep the last Active period's values until the wake
  // starts a new handshake. Raw format carries no parity slots, so a
  // negotiated parity stays off there.
  wire par_pm_hold;

  assign par_pm_hold = ((lsm_rdi_sts == BKD_ST_L1) || (lsm_rdi_sts == BKD_ST_L2)) && !lsm_pm_exit;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_par_tx_q <= 1'b0;
      cfg_par_rx_q <= 1'b0;
      cfg_par_n_q  <= PEX_PAR_N1;
    end else if (!lsm_rdi_active && !par_pm_hold) begin
      cfg_par_tx_q <= par_tx_next_q && (cfg_fmt_q != BKD_FMT_RAW);
      cfg_par_rx_q <= par_rx_next_q && (cfg_fmt_q != BKD_FMT_RAW);
      if (par_tx_next_q) begin
        cfg_par_n_q <= par_n_req_q;
      end else if (par_rx_next_q) begin
        cfg_par_n_q <= par_n_ans_q;
      end else begin
        cfg_par_n_q <= PEX_PAR_N1;
      end
    end
  end

  // Retrain and PM exit wait for the answer to an own request
  assign pex_par_done = !(par_open && (par_open_rise ? par_want : par_wait_q));

  // An unanswered request reaches the 8 ms timeout 10 ms after it left on the
  // sideband pins. The timer runs while the RDI is out of Active, because that
  // is where the handshake takes place.
  assign par_req_sent = out_sent && out_par_req_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      par_timer_q      <= {TIMER_W{1'b0}};
      par_req_wire_q   <= 1'b0;
      ue_par_timeout_q <= 1'b0;
    end else begin
      ue_par_timeout_q <= par_expire;
      if (!par_wait_q || par_start) begin
        par_req_wire_q <= 1'b0;
      end else if (par_req_sent) begin
        par_req_wire_q <= 1'b1;
      end
      if (!par_wait_q || par_start || !par_req_wire_q) begin
        par_timer_q <= {TIMER_W{1'b0}};
      end else if (!par_expire) begin
        par_timer_q <= par_timer_q + TIMER_ONE;
      end
    end
  end

  // The first bring-up enters Active before any handshake, so parity asked
  // for in CTRL then needs one Retrain of its own.
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      par_first_q <= 1'b0;
    end else if (lsm_clear || par_start || !csr_par_en) begin
      par_first_q <= 1'b0;
    end else if (resolve && (fmt_pick != BKD_FMT_NONE) && (fmt_pick != BKD_FMT_RAW) &&
                 par_n_legal) begin
      par_first_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Sideband transmit register
  // ==========================================================================
  reg                    out_valid_q;
  reg  [BKD_SB_BITS-1:0] out_data_q;
  reg                    ce_sb_unexp_q;
  reg                    run_pend_q;
  reg                    out_lm_q;
  wire                   run_want;
  wire                   out_free;
  wire                   cap_want;
  wire                   run_load;
  wire                   lsm_load;

  assign out_free = !out_valid_q || rdi_pl_sb_ready;
  assign out_sent = out_valid_q && rdi_pl_sb_ready;
  assign cap_want = lsm_rdi_active && rdi_reset_seen_q && !lsm_clear && !cap_sent_q &&
                    !pex_fail_q && !csr_holdback;

  // One RxRun per datapath start
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_pend_q <= 1'b0;
    end else if (!dp_run) begin
      run_pend_q <= 1'b0;
    end else begin
      run_pend_q <= run_want && !run_load;
    end
  end

  assign run_want = dp_run && (dp_start || run_pend_q);

  // Parity answer, parity request, exchange, RxRun, then LinkMgmt
  assign par_ans_load = out_free && par_ans_pend_q;
  assign par_req_load = out_free && !par_ans_pend_q && par_req_pend_q;
  assign cap_load = out_free && !par_ans_pend_q && !par_req_pend_q && cap_want;
  assign run_load = out_free && !par_ans_pend_q && !par_req_pend_q && !cap_want && run_want;
  assign stall_load = out_free && !par_ans_pend_q && !par_req_pend_q && !cap_want && !run_want &&
                      stall_pend_q;
  assign lsm_load = out_free && !par_ans_pend_q && !par_req_pend_q && !cap_want && !run_want &&
                    !stall_pend_q && lsm_sb_valid;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_data_q    <= {BKD_SB_BITS{1'b0}};
      out_lm_q      <= 1'b0;
      out_par_req_q <= 1'b0;
    end else if (out_free) begin
      out_lm_q <= lsm_load;
      out_par_req_q <= par_req_load;
      out_valid_q <= par_ans_load || par_req_load || cap_load || run_load || stall_load || lsm_load;
      if (par_ans_load) begin
        out_data_q <= {
          BKD_SB_PARITY, par_ans_ack_q ? BKD_SB_SUB_PAR_ACK : BKD_SB_SUB_PAR_NAK, 13'd0, par_n_ans_q
        };
      end else if (par_req_load) begin
        out_data_q <= {BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ, 13'd0, par_n_req_q};
      end else if (cap_load) begin
        out_data_q <= {BKD_SB_ADVCAP, BKD_SB_SUB_CAP, cap_local};
      end else if (run_load) begin
        out_data_q <= {BKD_SB_RX_RUN, BKD_SB_SUB_RX_RUN, 8'h00, entry_now};
      end else if (stall_load) begin
        out_data_q <= {BKD_SB_ADVCAP, BKD_SB_SUB_STALL, 16'h0000};
      end else if (lsm_load) begin
        out_data_q <= lsm_sb_msg;
      end
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      ce_sb_unexp_q <= 1'b0;
    end else begin
      ce_sb_unexp_q <= rx_unexp;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rdi_lp_sb_valid    = out_valid_q;
  assign rdi_lp_sb_data     = out_data_q;
  assign pex_sb_taken       = lsm_load;
  assign pex_sb_sent        = out_sent && out_lm_q;
  assign pex_done           = pex_done_q;
  assign cfg_fmt            = cfg_fmt_q;
  assign cfg_retry          = cfg_retry_q;
  assign cfg_stack_en       = cfg_stack_en_q;
  assign cfg_throttle       = cfg_throttle_q;
  assign cfg_par_tx         = cfg_par_tx_q;
  assign cfg_par_rx         = cfg_par_rx_q;
  assign cfg_par_n          = cfg_par_n_q;
  assign pex_par_first      = par_first_q;
  assign pex_entry_cnt      = entry_now;
  assign pex_ue_timeout     = ue_timeout_q;
  assign pex_ue_par_timeout = ue_par_timeout_q;
  assign pex_ue_no_format   = ue_no_format_q;
  assign pex_ce_parity_nak  = ce_parity_nak_q;
  assign pex_ce_sb_unexp    = ce_sb_unexp_q;

endmodule
