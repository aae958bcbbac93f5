// ============================================================================
// bkd_partner_model.sv : behavioral link partner with the adapter's ports
// ============================================================================

// Formats 2 to 6 with retry, both stacks, the 50% throttle and parity.
// Format 2 also runs with retry off. The LSMs take L1, L2, LinkReset and
// Disabled, and the exchange can be held back. The rules are the reference
// model's, so a testbench run with two of these checks the testbench rather
// than the design.
module bkd_partner_model #(
    parameter integer RDI_BYTES   = 256,
    parameter integer MODULES     = 1,
    parameter integer RETRY_DEPTH = 128,
    parameter integer STACKS      = 2,
    parameter integer LCLK_KHZ    = 360000
) (
    input  logic                           lclk,
    input  logic                           lrst_n,
    input  logic [             STACKS-1:0] fdi_lp_valid,
    input  logic [STACKS*RDI_BYTES/64-1:0] fdi_lp_lanes,
    input  logic [ STACKS*RDI_BYTES*8-1:0] fdi_lp_data,
    input  logic [STACKS*RDI_BYTES/32-1:0] fdi_lp_protid,
    output logic [             STACKS-1:0] fdi_pl_ready,
    output logic [             STACKS-1:0] fdi_pl_valid,
    output logic [STACKS*RDI_BYTES/64-1:0] fdi_pl_lanes,
    output logic [ STACKS*RDI_BYTES*8-1:0] fdi_pl_data,
    output logic [STACKS*RDI_BYTES/32-1:0] fdi_pl_protid,
    input  logic [             STACKS-1:0] fdi_lp_ready,
    input  logic [           STACKS*4-1:0] fdi_lp_state_req,
    output logic [           STACKS*4-1:0] fdi_pl_state_sts,
    output logic [             STACKS-1:0] fdi_pl_inband_pres,
    output logic [             STACKS-1:0] fdi_pl_error,
    input  logic [             STACKS-1:0] fdi_lp_linkerror,
    output logic [                    2:0] fdi_pl_format,
    output logic                           rdi_lp_valid,
    output logic [        RDI_BYTES*8-1:0] rdi_lp_data,
    input  logic                           rdi_pl_trdy,
    input  logic                           rdi_pl_valid,
    input  logic [        RDI_BYTES*8-1:0] rdi_pl_data,
    output logic [                    3:0] rdi_lp_state_req,
    input  logic [                    3:0] rdi_pl_state_sts,
    output logic                           rdi_lp_linkerror,
    input  logic                           rdi_pl_stallreq,
    output logic                           rdi_lp_stallack,
    output logic                           rdi_lp_sb_valid,
    output logic [                   31:0] rdi_lp_sb_data,
    input  logic                           rdi_pl_sb_ready,
    input  logic                           rdi_pl_sb_valid,
    input  logic [                   31:0] rdi_pl_sb_data,
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic [                   11:0] apb_paddr,
    input  logic [                   31:0] apb_pwdata,
    input  logic [                    3:0] apb_pstrb,
    input  logic [                    2:0] apb_pprot,
    output logic [                   31:0] apb_prdata,
    output logic                           apb_pready,
    output logic                           apb_pslverr,
    output logic                           irq
);

  import bkd_ref_pkg::*;

  `include "bkd_defs.vh"
  `include "bkd_regs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  // At S = 8 a transfer holds one or two flits, in slots 0 and 1, and a
  // flit time is half an lclk (FLIT_HALF counts half-lclk)
  localparam integer TRANSFERS = (S >= 4) ? 1 : 4 / S;
  localparam integer SLOTS = (S == 8) ? 2 : 1;
  localparam integer FLIT_HALF = 512 / RDI_BYTES;
  localparam integer WINDOW = (RETRY_DEPTH < MAX_UNACKED) ? RETRY_DEPTH : MAX_UNACKED;
  localparam integer WINDOW_F2 = (4 * RETRY_DEPTH < MAX_UNACKED) ? 4 * RETRY_DEPTH : MAX_UNACKED;
  localparam longint PEX_EXPIRY = 10 * longint'(LCLK_KHZ);
  localparam longint STALL_PERIOD = 4 * longint'(LCLK_KHZ);

  // ==========================================================================
  // State
  // ==========================================================================
  logic         [  3:0] rdi_sts;
  logic         [ 31:0] ctrl;
  logic         [ 31:0] count_replay;
  logic         [ 31:0] count_nak_tx;
  logic         [ 31:0] count_nak_rx;
  logic         [ 31:0] count_crc;
  logic         [ 31:0] count_parity;
  logic         [ 31:0] count_module     [4];
  logic         [  7:0] ue_status;

  // Exchange
  bit                   cap_sent;
  bit                   cap_got;
  logic         [ 15:0] partner_caps;
  bit                   pex_done;
  int                   fmt;
  logic         [  1:0] stack_en;
  bit                   dp_run;
  bit                   linkerror_hold;
  logic         [ 31:0] sb_queue         [$];
  bit                   retry_on;
  bit                   throttle         [2];
  int                   last_stack;
  bit                   sw_retrain;
  bit                   pm_held;
  bit                   leaving_pm;

  // Exchange timer and hold-back; nothing is advertised after an adapter
  // reset until the RDI has shown Reset
  bit                   rdi_reset_seen;
  longint               pex_timer;
  bit                   pex_stopped;
  bit                   stall_sent;
  longint               stall_timer;

  // Transmit start: Active entries since RDI Reset, the last RxRun, and
  // evidence that the partner's receiver runs
  logic         [  7:0] active_count;
  longint               active_total;
  logic         [  7:0] rxrun_count;
  bit                   rxrun_valid;
  bit                   tx_evidence;
  bit                   tx_run;

  // Parity in effect for this Active period, the answers since the last
  // Active entry, and the local Req waiting for its answer
  int                   par_tx_n;
  int                   par_rx_n;
  int                   par_tx_next;
  int                   par_rx_next;
  bit                   par_req_wait;
  longint               tx_slot;
  longint               rx_slot;
  logic         [ 63:0] tx_par_acc       [4];
  logic         [ 63:0] rx_par_acc       [4];

  // Link state per stack
  logic         [  3:0] lsm              [2];
  bit                   req_sent         [2];
  bit                   req_got          [2];
  bit                   req_again        [2];
  logic         [  7:0] req_count        [2];
  logic         [  7:0] again_count      [2];
  bit                   rsp_sent         [2];
  bit                   rsp_got          [2];
  bit                   pm_req_sent      [2];
  logic         [  3:0] pm_req_state     [2];
  bit                   dis_req_sent     [2];
  bit                   pm_rsp_sent      [2];
  bit                   pm_rsp_got       [2];
  bit                   lr_req_sent      [2];
  bit                   lr_leaving       [2];
  bit                   session          [2];
  bit                   session_down     [2];

  // Partner's LinkReset or Disabled Req kept while the RDI is out of
  // Active, the state entered once the Rsp to such a Req is on the pins,
  // and the RDI Active time that a kept Req Active has waited
  logic         [  3:0] down_kept        [2];
  logic         [  3:0] down_due         [2];
  longint               kept_wait        [2];

  // Counts carried by the own Reqs Active since RDI Reset, against which
  // the adapter's Rsps Active are checked
  bit                   req_counts_sent  [2]         [bit [7:0]];

  // First breach of the sideband rules by the adapter, or of the replay
  // bookkeeping by the model itself, read by the testbench
  string                fault = "";

  // FDI queues
  flit_t                tx_queue         [2]         [$];
  flit_t                tx_partial       [2];
  int                   tx_parts         [2];
  flit_t                rx_queue         [2]         [$];
  int                   rx_parts         [2];
  bit                   rx_flushed       [2];

  // Retry
  flit_t                buffer_data      [bit [7:0]];
  int                   buffer_stack     [bit [7:0]];
  bit           [  7:0] newest;
  int                   unacked;
  bit                   replaying;
  bit           [  7:0] replay_seq;
  int                   replay_left;
  bit                   replay_first;
  bit           [  7:0] stored_nak;
  bit                   stored_nak_valid;
  int                   replay_timer;
  int                   flit_time_count;
  bit                   handshake;
  bit                   ack_seen;
  longint               lclk_count;
  longint               hs_taken;
  longint               hs_position;
  bit                   hs_in_output;
  bit                   force_explicit;
  bit                   have_prev;
  bit                   prev_explicit;
  bit           [  7:0] prev_number;
  bit                   nak_to_send;
  rx_seq_model          receiver;
  int                   next_stack;

  // Transmit and receive framing
  flit_t                current;
  logic         [511:0] tx_blocks        [$];
  flit_t                rx_flit;
  int                   rx_blocks;

  // Format 2 byte stream: bytes queued for the RDI, data bytes since the
  // stream started, and whether a flit has been placed since the last fill
  byte unsigned         tx_bytes         [$];
  longint               tx_stream_bytes;
  bit                   grid_open;
  f2_rx_stream          rx_stream;

  initial begin
    receiver  = new();
    rx_stream = new();
  end

  // ==========================================================================
  // APB registers
  // ==========================================================================
  function automatic logic [31:0] status_value();
    logic [31:0] value;
    value                             = '0;
    value[BKD_STATUS_RDI_STS_LSB+:4]  = rdi_sts;
    value[BKD_STATUS_LSM0_LSB+:4]     = lsm[0];
    value[BKD_STATUS_LSM1_LSB+:4]     = lsm[1];
    value[BKD_STATUS_PEX_DONE_BIT]    = pex_done;
    value[BKD_STATUS_FMT_LSB+:3]      = pex_done ? 3'(fmt) : 3'd0;
    value[BKD_STATUS_RETRY_BIT]       = pex_done && retry_on;
    value[BKD_STATUS_STACK_EN_LSB+:2] = pex_done ? stack_en : 2'b00;
    value[BKD_STATUS_THROTTLE_LSB]    = pex_done && throttle[0];
    value[BKD_STATUS_THROTTLE_LSB+1]  = pex_done && throttle[1];
    value[BKD_STATUS_PAR_TX_BIT]      = par_tx_n > 0;
    value[BKD_STATUS_PAR_RX_BIT]      = par_rx_n > 0;
    return value;
  endfunction

  always_comb begin
    apb_pready  = lrst_n && apb_psel && apb_penable;
    apb_pslverr = 1'b0;
    case (apb_paddr)
      BKD_REG_CAP0:
      apb_prdata = (32'(RDI_BYTES) << BKD_CAP0_RDI_BYTES_LSB) |
          (32'(MODULES) << BKD_CAP0_MODULES_LSB) | (32'(STACKS) << BKD_CAP0_STACKS_LSB);
      BKD_REG_CAP1: apb_prdata = (32'(RETRY_DEPTH) & 32'hFF) | (32'h3E << BKD_CAP1_FMT_SUP_LSB);
      BKD_REG_CTRL: apb_prdata = ctrl;
      BKD_REG_STATUS: apb_prdata = status_value();
      BKD_REG_CNT_REPLAY: apb_prdata = count_replay;
      BKD_REG_CNT_NAK_TX: apb_prdata = count_nak_tx;
      BKD_REG_CNT_NAK_RX: apb_prdata = count_nak_rx;
      BKD_REG_CNT_CRC: apb_prdata = count_crc;
      BKD_REG_CNT_PARITY: apb_prdata = count_parity;
      BKD_REG_UE_STATUS: apb_prdata = 32'(ue_status);
      default: apb_prdata = '0;
    endcase
    for (int m = 0; m < BKD_CNT_MODULES; m++)
    if (apb_paddr == BKD_REG_CNT_MOD_BASE + 12'(4 * m)) apb_prdata = count_module[m];
  end

  assign irq          = 1'b0;
  assign fdi_pl_error = '0;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void send_message(logic [7:0] code, logic [7:0] sub, logic [15:0] data);
    sb_queue.push_back({code, sub, data});
  endfunction

  function automatic logic [15:0] own_caps();
    logic [15:0] caps;
    caps                  = '0;
    caps[5:0]             = ctrl[BKD_CTRL_FMT_EN_LSB+:6] & 6'b111110;
    caps[BKD_CAP_RETRY]   = ctrl[BKD_CTRL_RETRY_EN_BIT];
    caps[BKD_CAP_ENH_MUX] = (STACKS == 2) && ctrl[BKD_CTRL_MUX_EN_BIT];
    caps[BKD_CAP_S0_HALF] = ctrl[BKD_CTRL_STACK_HALF_LSB];
    caps[BKD_CAP_S1_HALF] = (STACKS == 2) && ctrl[BKD_CTRL_STACK_HALF_LSB+1];
    return caps;
  endfunction

  // PAR_N reduced to the largest legal N that the build allows
  function automatic int parity_n_legal();
    int n;
    n = int'(ctrl[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W]);
    if ((n == 1 || n == 2 || n == 4) && n <= MODULES) return n;
    return (MODULES >= 4) ? 4 : (MODULES >= 2) ? 2 : 1;
  endfunction

  function automatic void send_parity_req();
    if (!ctrl[BKD_CTRL_PAR_EN_BIT] || fmt < FMT_68B) return;
    send_message(BKD_SB_PARITY, BKD_SB_SUB_PAR_REQ, 16'(parity_n_legal()));
    par_req_wait = 1'b1;
  endfunction

  // Slot j of the stream: parity block p, or data of group p
  function automatic bit parity_slot(longint j, int n, output int p);
    longint m;
    p = 0;
    if (n == 0) return 1'b0;
    m = j % (1025 * n);
    if (m >= 1024 * n) begin
      p = int'(m - 1024 * n);
      return 1'b1;
    end
    p = int'(m % n);
    return 1'b0;
  endfunction

  function automatic int data_slots(longint j);
    int p;
    int count;
    count = 0;
    for (int lane = 0; lane < S; lane++) if (!parity_slot(j + lane, par_tx_n, p)) count++;
    return count;
  endfunction

  function automatic logic [63:0] parity_bits(logic [511:0] data);
    logic [63:0] bits;
    for (int b = 0; b < 64; b++) bits[b] = data[b*8];
    return bits;
  endfunction

  // Modules that carry a mismatching byte of a parity block in this lane
  function automatic logic [3:0] parity_mismatch(int lane, logic [511:0] block,
                                                 logic [63:0] expected);
    logic [63:0] wrong;
    logic [ 3:0] modules;
    wrong   = parity_bits(block) ^ expected;
    modules = '0;
    for (int c = 0; c < 64; c++) if (wrong[c]) modules[(64*lane+c)/(RDI_BYTES/MODULES)] = 1'b1;
    return modules;
  endfunction

  function automatic void count_mismatch(logic [3:0] modules);
    for (int m = 0; m < 4; m++) begin
      if (!modules[m]) continue;
      if (count_parity != '1) count_parity++;
      if (count_module[m] != '1) count_module[m]++;
    end
  endfunction

  function automatic bit unacked_of_stack(int stack);
    bit [7:0] number;
    number = newest;
    for (int i = 0; i < unacked; i++) begin
      if (buffer_stack[number] == stack) return 1'b1;
      number = (number == 8'd1) ? 8'd255 : number - 8'd1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_handshakes(int s);
    req_sent[s]     = 1'b0;
    req_got[s]      = 1'b0;
    req_again[s]    = 1'b0;
    rsp_sent[s]     = 1'b0;
    rsp_got[s]      = 1'b0;
    pm_req_sent[s]  = 1'b0;
    pm_rsp_sent[s]  = 1'b0;
    pm_rsp_got[s]   = 1'b0;
    lr_req_sent[s]  = 1'b0;
    dis_req_sent[s] = 1'b0;
  endfunction

  // Session bit of a stack as the receiver checks it, already the new one
  // once the Active Rsp is out after LinkReset
  function automatic bit rx_session(int s);
    return session[s] ^ (session_down[s] && rsp_sent[s]);
  endfunction

  // Partner's Req Active kept and not yet answered
  function automatic bit kept_req(int s);
    return (req_got[s] && !rsp_sent[s]) || req_again[s];
  endfunction

  // Own LinkReset or Disabled Req queued or on the sideband, without Rsp
  function automatic bit down_req_out(int s);
    return lr_req_sent[s] || dis_req_sent[s];
  endfunction

  // Own L1 or L2 Req sent and waiting for its Rsp
  function automatic bit pm_req_out(int s);
    return pm_req_sent[s] && !pm_rsp_got[s];
  endfunction

  // In Retrain, L1 and L2 a NOP of the protocol layer counts as Active
  function automatic bit asks_active(int s);
    logic [3:0] request;
    request = fdi_lp_state_req[s*4+:4];
    return request == BKD_REQ_ACTIVE || (request == BKD_REQ_NOP &&
                                         (lsm[s] == BKD_ST_RETRAIN || lsm[s] == BKD_ST_L1 ||
                                          lsm[s] == BKD_ST_L2));
  endfunction

  // LinkReset or Disabled, entered with the stack's queues flushed. The
  // part flit of the FDI transmit side is kept until RDI Reset, because the
  // protocol layer goes on with its next transfer.
  function automatic void enter_held(int s, logic [3:0] state);
    bit         kept;
    logic [7:0] count;
    kept            = kept_req(s);
    count           = req_again[s] ? again_count[s] : req_count[s];
    lsm[s]          = state;
    session_down[s] = 1'b1;
    clear_handshakes(s);
    req_got[s]   = kept;
    req_count[s] = count;
    tx_queue[s].delete();
    rx_queue[s].delete();
    rx_parts[s]   = 0;
    rx_flushed[s] = 1'b1;
  endfunction

  function automatic void note_fault(string text);
    if (fault == "") fault = text;
  endfunction

  // A count names an Active period since RDI Reset that is not ahead of the
  // local one, or the next one while the local RDI is out of Active
  function automatic bit count_known(logic [7:0] count);
    logic [7:0] behind;
    behind = active_count - count;
    if (rdi_sts != BKD_ST_ACTIVE && count == active_count + 8'd1) return 1'b1;
    return active_total >= 256 || longint'(behind) < active_total;
  endfunction

  // Data of the adapter's LinkMgmt words (interface specification, section 9.2).
  // The counts are not checked in RDI Reset, where the words are dropped and
  // the record of own Reqs is already cleared.
  function automatic void check_lm_word(logic [31:0] word);
    logic [ 7:0] code;
    logic [ 7:0] sub;
    logic [15:0] data;
    int          stack;
    code  = word[31:24];
    sub   = word[23:16];
    data  = word[15:0];
    stack = (code == BKD_SB_LM_REQ_S1 || code == BKD_SB_LM_RSP_S1) ? 1 : 0;
    if (sub != 8'(BKD_ST_ACTIVE) && data != 16'h0000) begin
      note_fault($sformatf("LinkMgmt word %08h: data not 0", word));
    end else if (sub == 8'(BKD_ST_ACTIVE) && data[15:8] != 8'h00) begin
      note_fault($sformatf("LinkMgmt word %08h: bits 15:8 not 0", word));
    end else if (sub == 8'(BKD_ST_ACTIVE) && rdi_sts != BKD_ST_RESET &&
                 (code == BKD_SB_LM_REQ_S0 || code == BKD_SB_LM_REQ_S1)) begin
      if (!count_known(data[7:0]))
        note_fault($sformatf(
                   "LM Req Active %08h names no Active period, local count %0d after %0d entries",
                   word,
                   active_count,
                   active_total
                   ));
    end else if (sub == 8'(BKD_ST_ACTIVE) && rdi_sts != BKD_ST_RESET &&
                 !req_counts_sent[stack].exists(
            data[7:0]
        )) begin
      note_fault($sformatf("LM Rsp Active %08h answers no Req Active of stack %0d", word, stack));
    end
  endfunction

  function automatic bit lm_word(logic [31:0] word);
    return word[31:24] inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S0,
                               BKD_SB_LM_RSP_S1};
  endfunction

  function automatic bit down_rsp(logic [31:0] word, int s);
    return word[31:24] == ((s == 0) ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1) &&
        (word[23:16] == 8'(BKD_ST_LINKRESET) || word[23:16] == 8'(BKD_ST_DISABLED));
  endfunction

  // LinkMgmt words not yet on the pins are dropped with the handshake when
  // the RDI leaves Active, except a PMNAK, which still closes the partner's
  // PM handshake. A responder whose Rsp of LinkReset or Disabled is dropped
  // does not enter the state.
  function automatic void drop_handshakes();
    logic [31:0] kept[$];
    foreach (sb_queue[i])
    if ((i == 0 && rdi_lp_sb_valid) || !lm_word(
            sb_queue[i]
        ) || (sb_queue[i][31:24] inside {BKD_SB_LM_RSP_S0, BKD_SB_LM_RSP_S1} &&
              sb_queue[i][23:16] == 8'(BKD_ST_PMNAK)))
      kept.push_back(sb_queue[i]);
    sb_queue = kept;
    for (int s = 0; s < 2; s++) begin
      bit queued;
      queued = 1'b0;
      foreach (sb_queue[i]) if (down_rsp(sb_queue[i], s)) queued = 1'b1;
      if (!queued) down_due[s] = BKD_ST_RESET;
    end
  endfunction

  // A LinkReset or Disabled Req takes the place of an own Req Active still
  // in the queue. One already on the pins is abandoned and its Rsp dropped.
  function automatic void withdraw_req_active(int s);
    logic [31:0] kept[$];
    foreach (sb_queue[i])
    if ((i == 0 && rdi_lp_sb_valid) || sb_queue[i][31:16] !=
        {(s == 0) ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1, 8'(BKD_ST_ACTIVE)})
      kept.push_back(sb_queue[i]);
    sb_queue    = kept;
    req_sent[s] = 1'b0;
    rsp_got[s]  = 1'b0;
  endfunction

  // Rsp to a partner's LinkReset or Disabled Req, which replaces a kept Req
  // Active and abandons the own one. The LSM enters the state once the Rsp
  // is on the pins, unless it is there already or its own Disabled Req wins.
  function automatic void answer_down(int s, logic [3:0] state);
    send_message(s == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, 8'(state), '0);
    req_got[s]   = 1'b0;
    req_again[s] = 1'b0;
    withdraw_req_active(s);
    if (state == BKD_ST_DISABLED && lsm[s] != BKD_ST_DISABLED) down_due[s] = state;
    else if (state == BKD_ST_LINKRESET && !held_state(
            lsm[s]
        ) && !dis_req_sent[s] && down_due[s] != BKD_ST_DISABLED)
      down_due[s] = state;
  endfunction

  function automatic bit held_state(logic [3:0] state);
    return state == BKD_ST_LINKRESET || state == BKD_ST_DISABLED;
  endfunction

  // An LSM held in LinkReset or Disabled by its protocol layer stays there
  // through RDI Reset
  function automatic bit kept_through_reset(int s);
    return held_state(lsm[s]) && fdi_lp_state_req[s*4+:4] != BKD_REQ_ACTIVE;
  endfunction

  function automatic void clear_link(bit keep_held);
    cap_sent = 1'b0;
    cap_got  = 1'b0;
    pex_done = 1'b0;
    fmt      = 0;
    stack_en = 2'b00;
    buffer_data.delete();
    buffer_stack.delete();
    newest           = 8'd0;
    unacked          = 0;
    replaying        = 1'b0;
    stored_nak_valid = 1'b0;
    have_prev        = 1'b0;
    nak_to_send      = 1'b0;
    retry_on         = 1'b0;
    last_stack       = -1;
    sw_retrain       = 1'b0;
    pm_held          = 1'b0;
    leaving_pm       = 1'b0;
    pex_timer        = 0;
    pex_stopped      = 1'b0;
    active_count     = 8'd0;
    active_total     = 0;
    rxrun_valid      = 1'b0;
    stall_sent       = 1'b0;
    stall_timer      = 0;
    par_tx_n         = 0;
    par_rx_n         = 0;
    par_tx_next      = 0;
    par_rx_next      = 0;
    par_req_wait     = 1'b0;
    receiver.clear();
    for (int s = 0; s < 2; s++) begin
      if (!(keep_held && s < STACKS && kept_through_reset(s))) lsm[s] = BKD_ST_RESET;
      clear_handshakes(s);
      down_kept[s]    = BKD_ST_RESET;
      down_due[s]     = BKD_ST_RESET;
      kept_wait[s]    = 0;
      throttle[s]     = 1'b0;
      lr_leaving[s]   = 1'b0;
      session[s]      = 1'b0;
      session_down[s] = 1'b0;
      req_counts_sent[s].delete();
      tx_queue[s].delete();
      rx_queue[s].delete();
      tx_parts[s]   = 0;
      rx_parts[s]   = 0;
      rx_flushed[s] = 1'b1;
    end
  endfunction

  function automatic void start_replay(bit counted);
    if (unacked == 0) return;
    replaying   = 1'b1;
    replay_left = unacked;
    replay_seq  = newest;
    repeat (unacked - 1) replay_seq = (replay_seq == 8'd1) ? 8'd255 : replay_seq - 8'd1;
    replay_first = 1'b1;
    replay_timer = 0;
    if (counted) count_replay++;
  endfunction

  function automatic void take_ack(bit nak, bit [7:0] number);
    int distance;
    if (number == 0) return;
    distance = seq_behind(number, newest);
    if (distance > unacked) return;
    if (distance < unacked) begin
      unacked          = distance;
      replay_timer     = 0;
      stored_nak_valid = 1'b0;
      // The replay skips the purged flits and still ends at the newest one.
      // It goes on as a new replay, explicit and in Format 2 behind an
      // implicit PDS, because its next number no longer follows the last.
      if (replaying && replay_left > unacked) begin
        replay_left  = unacked;
        replay_seq   = seq_next(number);
        replay_first = 1'b1;
      end
      if (unacked == 0) replaying = 1'b0;
    end
    if (nak) begin
      count_nak_rx++;
      if (!(stored_nak_valid && stored_nak == number)) begin
        stored_nak       = number;
        stored_nak_valid = 1'b1;
        start_replay(1'b1);
      end
    end
  endfunction

  function automatic void receive_flit();
    bit                crc_ok;
    logic       [15:0] raw;
    hdr_t              h;
    rx_action_e        action;
    bit                nak_before;
    crc_ok = flit_crc_ok(fmt, rx_flit);
    raw    = flit_hdr(fmt, rx_flit);
    h      = hdr_decode(raw);
    if (!crc_ok) count_crc++;
    if (!crc_ok && !retry_on) begin
      ue_status[BKD_UE_CRC] = 1'b1;
      linkerror_hold        = 1'b1;
      return;
    end
    nak_before = receiver.nak_scheduled;
    action     = receiver.take(crc_ok, raw);
    if (receiver.nak_scheduled && !nak_before) nak_to_send = 1'b1;
    if (retry_on && crc_ok && raw != 0 && (h.cmd == CMD_ACK || h.cmd == CMD_NAK)) begin
      ack_seen = 1'b1;
      take_ack(h.cmd == CMD_NAK, h.seq);
    end
    // A stack keeps flits from the moment it has sent its Active Rsp,
    // because the partner may enter Active up to one sideband latency first.
    // With retry off a flit of a closed session is dropped.
    if (action == RX_ACCEPT && h.stack_id < STACKS && (retry_on || h.seq[0] == rx_session(
            h.stack_id
        ))) begin
      if (lsm[h.stack_id] == BKD_ST_ACTIVE || lsm[h.stack_id] == BKD_ST_PMNAK ||
          lsm[h.stack_id] == BKD_ST_RETRAIN || lsm[h.stack_id] == BKD_ST_L1 || rsp_sent[h.stack_id])
        rx_queue[h.stack_id].push_back(fdi_view(fmt, rx_flit));
    end
  endfunction

  // Header of the next flit and its Ack/Nak bookkeeping
  function automatic flit_t seal(flit_t payload, bit is_payload, bit [7:0] number, bit marked,
                                 bit stack);
    bit          pending;
    bit          implicit;
    bit          follows;
    bit   [ 1:0] command;
    bit   [ 1:0] protid;
    logic [15:0] hdr;
    if (!retry_on) begin
      protid = (fmt == FMT_68B) ? payload[F2_PAYLOAD_BITS+:2] : payload[hdr_offset(fmt)*8+6+:2];
      hdr = hdr_make(
          is_payload ? protid : 2'b00,
          is_payload ? stack : marked,
          CMD_EXPLICIT,
          {
            7'd0, is_payload && session[stack]
          }
      );
      return flit_seal(fmt, payload, hdr);
    end
    pending  = receiver.ack_pending || nak_to_send;
    command  = receiver.nak_scheduled ? CMD_NAK : CMD_ACK;
    protid   = (fmt == FMT_68B) ? payload[F2_PAYLOAD_BITS+:2] : payload[hdr_offset(fmt)*8+6+:2];
    follows  = have_prev && prev_explicit && number == seq_next(prev_number);
    implicit = is_payload && follows && pending && !force_explicit;
    if (!is_payload) hdr = hdr_make(2'b00, marked, command, receiver.good_seq);
    else if (implicit) hdr = hdr_make(protid, stack, command, receiver.good_seq);
    else hdr = hdr_make(protid, stack, CMD_EXPLICIT, number);
    if (!is_payload || implicit) begin
      receiver.ack_pending = 1'b0;
      nak_to_send          = 1'b0;
      if (command == CMD_NAK) count_nak_tx++;
    end
    if (is_payload) begin
      have_prev      = 1'b1;
      prev_explicit  = !implicit;
      prev_number    = number;
      force_explicit = 1'b0;
    end
    return flit_seal(fmt, payload, hdr);
  endfunction

  // Replay pointer against the retry buffer
  function automatic void check_replay_position();
    int behind;
    behind = seq_behind(replay_seq, newest);
    if (behind >= unacked)
      note_fault($sformatf(
                 "replay resends flit %0d, already purged (newest %0d, %0d unacknowledged)",
                 replay_seq,
                 newest,
                 unacked
                 ));
    else if (behind != replay_left - 1)
      note_fault($sformatf(
                 "replay of %0d flits from flit %0d does not end at newest flit %0d",
                 replay_left,
                 replay_seq,
                 newest
                 ));
  endfunction

  // Choose the next flit; returns 0 when there is nothing to send
  function automatic bit throttle_gap(int stack);
    return throttle[stack] && last_stack == stack;
  endfunction

  function automatic bit next_flit();
    int stack;
    bit held;
    held = 1'b0;
    if (!retry_on) begin
      for (int k = 0; k < STACKS; k++) begin
        stack = (next_stack + k) % STACKS;
        if (tx_queue[stack].size() > 0 && lsm[stack] == BKD_ST_ACTIVE) begin
          if (throttle_gap(stack)) begin
            held = 1'b1;
            continue;
          end
          next_stack = (stack + 1) % STACKS;
          last_stack = stack;
          current    = seal(tx_queue[stack].pop_front(), 1'b1, 8'd0, 1'b0, 1'(stack));
          return 1'b1;
        end
      end
      if (!held) return 1'b0;
      last_stack = -1;
      current    = seal('0, 1'b0, 8'd0, 1'b0, 1'b0);
      return 1'b1;
    end
    if (replaying && replay_left > 0 && throttle_gap(buffer_stack[replay_seq])) begin
      last_stack = -1;
      current    = seal('0, 1'b0, 8'd0, 1'b0, 1'b0);
      return 1'b1;
    end
    if (replaying && replay_left > 0) begin
      check_replay_position();
      if (replay_first) force_explicit = 1'b1;
      last_stack = buffer_stack[replay_seq];
      replay_first = 1'b0;
      current = seal(buffer_data[replay_seq], 1'b1, replay_seq, 1'b0, 1'(buffer_stack[replay_seq]));
      replay_seq = seq_next(replay_seq);
      replay_left--;
      if (replay_left == 0) replaying = 1'b0;
      return 1'b1;
    end
    // Handshake NOPs are spaced from the lclk in which the RDI took the last
    // one, because a Format 2 NOP can wait in the byte queue and behind trdy
    if (handshake) begin
      if (hs_position >= 0 || hs_in_output || 2 * (lclk_count - hs_taken) <= 4 * FLIT_HALF)
        return 1'b0;
      hs_position  = (fmt == FMT_68B) ? tx_stream_bytes : -1;
      hs_in_output = (fmt != FMT_68B);
      last_stack   = -1;
      current      = seal('0, 1'b0, 8'd0, 1'b1, 1'b0);
      return 1'b1;
    end
    if (unacked < ((fmt == FMT_68B) ? WINDOW_F2 : WINDOW)) begin
      for (int k = 0; k < STACKS; k++) begin
        stack = (next_stack + k) % STACKS;
        if (tx_queue[stack].size() > 0 && lsm[stack] == BKD_ST_ACTIVE) begin
          if (throttle_gap(stack)) begin
            held = 1'b1;
            continue;
          end
          last_stack           = stack;
          newest               = seq_next(newest);
          buffer_data[newest]  = tx_queue[stack].pop_front();
          buffer_stack[newest] = stack;
          unacked++;
          next_stack = (stack + 1) % STACKS;
          current    = seal(buffer_data[newest], 1'b1, newest, 1'b0, 1'(stack));
          return 1'b1;
        end
      end
    end
    if (receiver.ack_pending || nak_to_send || held) begin
      last_stack = -1;
      current    = seal('0, 1'b0, 8'd0, 1'b0, 1'b0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Format 2: zeros from the next flit position as for a PDS, with or
  // without its header, to the multiple of 256 data bytes and on to the end
  // of that beat, which parity slots can move off the multiple
  function automatic void append_fill(bit with_header);
    logic   [15:0] hdr;
    longint        fill_end;
    longint        beat_end;
    longint        slot;
    hdr      = with_header ? pds_make(retry_on ? seq_next(newest) : 8'd0) : 16'h0000;
    fill_end = f2_fill_end(tx_stream_bytes, !with_header);
    beat_end = tx_stream_bytes - tx_bytes.size();
    slot     = tx_slot;
    while (beat_end < fill_end) begin
      beat_end += 64 * data_slots(slot);
      slot += S;
    end
    fill_end = beat_end;
    tx_bytes.push_back(hdr[7:0]);
    tx_bytes.push_back(hdr[15:8]);
    tx_stream_bytes += 2;
    while (tx_stream_bytes < fill_end) begin
      tx_bytes.push_back(8'h00);
      tx_stream_bytes++;
    end
    grid_open      = 1'b0;
    force_explicit = 1'b1;
  endfunction

  // Format 2: flits until the data slots of a beat are full, a fill where
  // the stream must pause
  function automatic void fill_beat(int need);
    while (tx_bytes.size() < need) begin
      if (retry_on && replaying && replay_left > 0 && replay_first && grid_open) append_fill(1'b0);
      if (!next_flit()) begin
        if (grid_open) append_fill(1'b1);
        return;
      end
      for (int i = 0; i < F2_BYTES; i++) tx_bytes.push_back(current[i*8+:8]);
      tx_stream_bytes += F2_BYTES;
      grid_open = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Clocked behavior
  // ==========================================================================
  always @(posedge lclk or negedge lrst_n) begin
    if (!lrst_n) begin
      rdi_sts        <= BKD_ST_RESET;
      ctrl           <= BKD_CTRL_RESET;
      count_replay   <= 0;
      count_nak_tx   <= 0;
      count_nak_rx   <= 0;
      count_crc      <= 0;
      count_parity   <= 0;
      count_module   <= '{0, 0, 0, 0};
      ue_status      <= 0;
      rdi_reset_seen <= 1'b0;
      dp_run         <= 1'b0;
      linkerror_hold <= 1'b0;
      rx_blocks      <= 0;
      next_stack     <= 0;
      sb_queue.delete();
      fdi_pl_ready  <= '0;
      fdi_pl_valid  <= '0;
      fdi_pl_data   <= '0;
      fdi_pl_lanes  <= '1;
      fdi_pl_protid <= '0;
      tx_bytes.delete();
      tx_blocks.delete();
      tx_stream_bytes = 0;
      grid_open       = 1'b0;
      fdi_pl_state_sts   <= '0;
      fdi_pl_inband_pres <= '0;
      fdi_pl_format      <= '0;
      rdi_lp_valid       <= 1'b0;
      rdi_lp_data        <= '0;
      rdi_lp_state_req   <= BKD_REQ_NOP;
      rdi_lp_linkerror   <= 1'b0;
      rdi_lp_stallack    <= 1'b0;
      rdi_lp_sb_valid    <= 1'b0;
      rdi_lp_sb_data     <= '0;
      if (receiver != null) clear_link(1'b0);
    end else begin
      logic [3:0] sts_before;
      bit         run_before;
      bit         output_free;
      bit         valid_next;
      bit         stall_in;
      stall_in   = 1'b0;

      // Registered RDI state
      sts_before = rdi_sts;
      rdi_sts    = rdi_pl_state_sts;
      if (rdi_lp_state_req == BKD_REQ_NOP && rdi_sts != BKD_ST_RESET) linkerror_hold = 1'b1;
      if (rdi_sts == BKD_ST_RESET && sts_before != BKD_ST_RESET) clear_link(1'b1);
      if (rdi_sts == BKD_ST_RESET) rdi_reset_seen = 1'b1;
      if (rdi_sts == BKD_ST_ACTIVE && sts_before != BKD_ST_ACTIVE) begin
        active_count++;
        active_total++;
        tx_evidence = 1'b0;

        // A Req kept from out of Active is of this period or abandoned
        for (int s = 0; s < 2; s++)
        if (req_got[s] && req_count[s] != active_count) req_got[s] = 1'b0;
      end
      if (rdi_sts == BKD_ST_LINKERROR) begin
        linkerror_hold = 1'b0;
        for (int s = 0; s < 2; s++) begin
          if (lsm[s] != BKD_ST_LINKERROR) begin
            tx_queue[s].delete();
            rx_queue[s].delete();
            rx_parts[s]   = 0;
            rx_flushed[s] = 1'b1;
          end
          lsm[s] = BKD_ST_LINKERROR;
        end
      end
      if (rdi_sts != BKD_ST_ACTIVE && sts_before == BKD_ST_ACTIVE) begin
        for (int s = 0; s < 2; s++) begin
          if (rdi_sts == BKD_ST_DISABLED && s < STACKS && stack_en[s] && lsm[s] != BKD_ST_DISABLED)
            enter_held(s, BKD_ST_DISABLED);
          else if (rdi_sts == BKD_ST_LINKRESET && s < STACKS && stack_en[s] && !held_state(lsm[s]))
            enter_held(s, BKD_ST_LINKRESET);
          else if (lsm[s] == BKD_ST_ACTIVE || lsm[s] == BKD_ST_PMNAK) lsm[s] = BKD_ST_RETRAIN;
          clear_handshakes(s);
          down_kept[s] = BKD_ST_RESET;
        end
        drop_handshakes();
        sw_retrain = 1'b0;
        pm_held    = 1'b0;
        leaving_pm = 1'b0;
        if (rdi_sts == BKD_ST_RETRAIN) send_parity_req();
      end
      rdi_lp_linkerror <= linkerror_hold || fdi_lp_linkerror != 0;

      // APB writes
      if (apb_psel && apb_penable && apb_pwrite) begin
        case (apb_paddr)
          BKD_REG_CTRL: begin
            ctrl = apb_pwdata & BKD_CTRL_RW_MASK;
            if (apb_pwdata[BKD_CTRL_SW_RETRAIN_BIT] && rdi_sts == BKD_ST_ACTIVE) sw_retrain = 1'b1;
          end
          BKD_REG_CNT_REPLAY: count_replay = 0;
          BKD_REG_CNT_NAK_TX: count_nak_tx = 0;
          BKD_REG_CNT_NAK_RX: count_nak_rx = 0;
          BKD_REG_CNT_CRC:    count_crc = 0;
          BKD_REG_CNT_PARITY: count_parity = 0;
          BKD_REG_UE_STATUS:  ue_status = ue_status & ~apb_pwdata[7:0];
          default:            ;
        endcase
        for (int m = 0; m < BKD_CNT_MODULES; m++)
        if (apb_paddr == BKD_REG_CNT_MOD_BASE + 12'(4 * m)) count_module[m] = 0;
      end

      // Sideband receive
      if (rdi_pl_sb_valid) begin
        logic [7:0] code;
        logic [7:0] sub;
        int         stack;
        code  = rdi_pl_sb_data[31:24];
        sub   = rdi_pl_sb_data[23:16];
        stack = (code == BKD_SB_LM_REQ_S1 || code == BKD_SB_LM_RSP_S1) ? 1 : 0;
        if (code inside {BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1, BKD_SB_LM_RSP_S0, BKD_SB_LM_RSP_S1})
          check_lm_word(rdi_pl_sb_data);
        case (code)
          BKD_SB_ADVCAP: begin
            if (sub == BKD_SB_SUB_CAP) begin
              partner_caps = rdi_pl_sb_data[15:0];
              cap_got      = 1'b1;
            end
            if (sub == BKD_SB_SUB_STALL) stall_in = 1'b1;
          end

          // Requests: Active is kept until it can be answered, a PM request
          // is answered at once, LinkReset and Disabled are answered and
          // entered in place of a kept Req Active, and Disabled wins over a
          // crossing LinkReset
          BKD_SB_LM_REQ_S0, BKD_SB_LM_REQ_S1: begin
            if (rdi_sts != BKD_ST_RESET && lsm[stack] != BKD_ST_LINKERROR) begin
              // In Active only a Req of this period counts. Out of Active
              // the newest Req is kept, because the partner abandoned the
              // one before it.
              if (sub == 8'(BKD_ST_ACTIVE)) begin
                logic [7:0] count;
                count = rdi_pl_sb_data[7:0];
                if (rdi_sts != BKD_ST_ACTIVE) begin
                  req_got[stack]   = 1'b1;
                  req_count[stack] = count;
                end else if (count == active_count) begin
                  if (lsm[stack] == BKD_ST_ACTIVE || rsp_sent[stack]) begin
                    req_again[stack]   = 1'b1;
                    again_count[stack] = count;
                  end else begin
                    req_got[stack]   = 1'b1;
                    req_count[stack] = count;
                  end
                  tx_evidence = 1'b1;
                end
              end else if (sub == 8'(BKD_ST_L1) || sub == 8'(BKD_ST_L2)) begin
                if ((lsm[stack] == BKD_ST_ACTIVE && fdi_lp_state_req[stack*4+:4] == sub[3:0]) ||
                    (pm_req_sent[stack] && pm_req_state[stack] == sub[3:0])) begin
                  send_message(stack == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, sub, '0);
                  pm_rsp_sent[stack] = 1'b1;
                end else begin
                  send_message(stack == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, 8'(BKD_ST_PMNAK),
                               '0);
                end
              end else if (sub == 8'(BKD_ST_LINKRESET) || sub == 8'(BKD_ST_DISABLED)) begin
                // Out of Active the Req waits for the RDI, and a second copy
                // replaces the first
                if (rdi_sts == BKD_ST_ACTIVE) begin
                  answer_down(stack, sub[3:0]);
                end else begin
                  down_kept[stack] = sub[3:0];
                  req_got[stack]   = 1'b0;
                  req_again[stack] = 1'b0;
                end
              end
            end
          end
          BKD_SB_LM_RSP_S0, BKD_SB_LM_RSP_S1: begin
            // A Rsp Active out of Active or of another period answers an
            // abandoned Req
            if (sub == 8'(BKD_ST_ACTIVE) && rdi_sts == BKD_ST_ACTIVE &&
                rdi_pl_sb_data[7:0] == active_count) begin
              if (req_sent[stack]) rsp_got[stack] = 1'b1;
              tx_evidence = 1'b1;
            end
            if (pm_req_sent[stack] && sub == 8'(pm_req_state[stack])) pm_rsp_got[stack] = 1'b1;
            if (sub == 8'(BKD_ST_PMNAK) && pm_req_sent[stack] && lsm[stack] == BKD_ST_ACTIVE) begin
              bit linkreset_out;
              bit disabled_out;
              linkreset_out = lr_req_sent[stack];
              disabled_out  = dis_req_sent[stack];
              lsm[stack]    = BKD_ST_PMNAK;
              clear_handshakes(stack);
              lr_req_sent[stack]  = linkreset_out;
              dis_req_sent[stack] = disabled_out;
            end
            // A Req Active kept behind the own Req of the state was abandoned
            // when the partner answered, so only a later one is kept into it
            if (sub == 8'(BKD_ST_LINKRESET) && lr_req_sent[stack] && !held_state(lsm[stack])) begin
              req_got[stack]   = 1'b0;
              req_again[stack] = 1'b0;
              enter_held(stack, BKD_ST_LINKRESET);
            end
            if (sub == 8'(BKD_ST_DISABLED) && dis_req_sent[stack] &&
                lsm[stack] != BKD_ST_DISABLED) begin
              req_got[stack]   = 1'b0;
              req_again[stack] = 1'b0;
              enter_held(stack, BKD_ST_DISABLED);
            end
          end

          // Parity: the answer takes effect at the next Active entry
          BKD_SB_PARITY: begin
            if (sub == BKD_SB_SUB_PAR_REQ) begin
              if (ctrl[BKD_CTRL_PAR_EN_BIT] && int'(rdi_pl_sb_data[2:0]) == parity_n_legal() && rdi_sts != BKD_ST_RESET &&
                  rdi_sts != BKD_ST_LINKERROR) begin
                send_message(BKD_SB_PARITY, BKD_SB_SUB_PAR_ACK, 16'(rdi_pl_sb_data[2:0]));
                par_rx_next = int'(rdi_pl_sb_data[2:0]);
              end else begin
                send_message(BKD_SB_PARITY, BKD_SB_SUB_PAR_NAK, 16'(rdi_pl_sb_data[2:0]));
              end
            end else if (par_req_wait && sub == BKD_SB_SUB_PAR_ACK) begin
              par_tx_next  = int'(rdi_pl_sb_data[2:0]);
              par_req_wait = 1'b0;
            end else if (par_req_wait && sub == BKD_SB_SUB_PAR_NAK) begin
              par_tx_next  = 0;
              par_req_wait = 1'b0;
            end
          end
          BKD_SB_RX_RUN: begin
            rxrun_count = rdi_pl_sb_data[7:0];
            rxrun_valid = 1'b1;
          end
          default: ;
        endcase
      end

      // Capability exchange, or stalls every 4 ms while it is held back
      if (rdi_sts == BKD_ST_ACTIVE && rdi_reset_seen && !pex_done && !pex_stopped) begin
        if (ctrl[BKD_CTRL_HOLDBACK_BIT] && !cap_sent) begin
          if (stall_sent) stall_timer++;
          if (!stall_sent || stall_timer >= STALL_PERIOD) begin
            send_message(BKD_SB_ADVCAP, BKD_SB_SUB_STALL, '0);
            stall_sent  = 1'b1;
            stall_timer = 0;
          end
        end else if (!cap_sent) begin
          send_message(BKD_SB_ADVCAP, BKD_SB_SUB_CAP, own_caps());
          cap_sent = 1'b1;
        end
      end

      // Exchange timer over RDI Active time, paused by the local hold-back;
      // a stall in the cycle of expiry wins
      if (rdi_sts == BKD_ST_ACTIVE && rdi_reset_seen && !pex_done && !pex_stopped) begin
        if (stall_in) pex_timer = 0;
        else if (!ctrl[BKD_CTRL_HOLDBACK_BIT] && sts_before == BKD_ST_ACTIVE) pex_timer++;
        if (pex_timer >= PEX_EXPIRY && !(cap_sent && cap_got)) begin
          ue_status[BKD_UE_PEX_TIMEOUT] = 1'b1;
          pex_stopped                   = 1'b1;
          linkerror_hold                = 1'b1;
        end
      end

      // Format resolution, and the Retrain that sets up parity
      if (cap_sent && cap_got && !pex_done && !pex_stopped) begin
        logic [5:0] common;
        common = own_caps() & partner_caps[5:0];
        fmt    = 0;
        for (int f = 2; f <= 6; f++) if (common[f-1]) fmt = f;
        if (fmt == 0) begin
          linkerror_hold = 1'b1;
        end else begin
          pex_done        = 1'b1;
          stack_en        = (own_caps() & partner_caps & 16'h0080) != 0 ? 2'b11 : 2'b01;
          retry_on        = partner_caps[BKD_CAP_RETRY] && own_caps() [BKD_CAP_RETRY];
          receiver.retry  = retry_on;
          rx_stream.retry = retry_on;
          throttle[0]     = partner_caps[BKD_CAP_S0_HALF];
          throttle[1]     = stack_en[1] && partner_caps[BKD_CAP_S1_HALF];
          if (ctrl[BKD_CTRL_PAR_EN_BIT] && parity_n_legal() == int'(ctrl[BKD_CTRL_PAR_N_LSB+:BKD_CTRL_PAR_N_W]))
            sw_retrain = 1'b1;
        end
      end

      // LinkReset, Disabled, PMNAK, L1 and L2 requests of the protocol layer
      for (int s = 0; s < STACKS; s++) begin
        logic [3:0] request;
        request = fdi_lp_state_req[s*4+:4];
        if (rdi_sts == BKD_ST_LINKERROR) continue;

        // A partner's Req Active kept in LinkReset or Disabled is answered
        // from Reset, also when the LSM was kept there through RDI Reset.
        // The state is shown on the FDI for at least one lclk first.
        if (held_state(
                lsm[s]
            ) && lsm[s] == fdi_pl_state_sts[s*4+:4] && request == BKD_REQ_ACTIVE) begin
          lsm[s]        = BKD_ST_RESET;
          lr_leaving[s] = pex_done;
        end
        if (!pex_done || !stack_en[s]) continue;
        if (lsm[s] == BKD_ST_PMNAK && request == BKD_REQ_ACTIVE && !down_req_out(s)) begin
          lsm[s] = BKD_ST_ACTIVE;
          clear_handshakes(s);
        end
        // LinkReset and Disabled from any state but the held ones, where
        // the protocol layer must ask for Active first. With the own L1 or
        // L2 Req out the request waits for its Rsp, which the partner sends
        // at once, and is served from the state that the Rsp leaves.
        if (rdi_sts == BKD_ST_ACTIVE && request == BKD_REQ_LINKRESET && !lr_req_sent[s] &&
            !held_state(
                lsm[s]
            ) && down_due[s] == BKD_ST_RESET && !pm_req_out(
                s
            )) begin
          withdraw_req_active(s);
          send_message(s == 0 ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1, 8'(BKD_ST_LINKRESET), '0);
          lr_req_sent[s] = 1'b1;
        end
        if (rdi_sts == BKD_ST_ACTIVE && request == BKD_REQ_DISABLED && !dis_req_sent[s] &&
            !held_state(
                lsm[s]
            ) && down_due[s] == BKD_ST_RESET && !pm_req_out(
                s
            )) begin
          withdraw_req_active(s);
          send_message(s == 0 ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1, 8'(BKD_ST_DISABLED), '0);
          dis_req_sent[s] = 1'b1;
        end
        if (rdi_sts == BKD_ST_ACTIVE && lsm[s] == BKD_ST_ACTIVE &&
            (request == BKD_REQ_L1 || request == BKD_REQ_L2) && !pm_req_sent[s]) begin
          send_message(s == 0 ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1, 8'(request), '0);
          pm_req_sent[s]  = 1'b1;
          pm_req_state[s] = request;
        end
        if (lsm[s] == BKD_ST_ACTIVE && pm_req_sent[s] && pm_rsp_got[s] && pm_rsp_sent[s]) begin
          lsm[s] = pm_req_state[s];
          clear_handshakes(s);
        end
      end

      // Stack bring-up through LinkMgmt Req and Rsp; a stack leaving
      // LinkReset waits until none of its flits is unacknowledged
      for (int s = 0; s < STACKS; s++) begin
        if (lr_leaving[s] && !unacked_of_stack(s)) lr_leaving[s] = 1'b0;

        // A partner's LinkReset or Disabled Req kept out of Active
        if (down_kept[s] != BKD_ST_RESET && rdi_sts == BKD_ST_ACTIVE &&
            lsm[s] != BKD_ST_LINKERROR) begin
          answer_down(s, down_kept[s]);
          down_kept[s] = BKD_ST_RESET;
        end

        // Nothing Active is sent or answered while the own LinkReset or
        // Disabled Req is out, and the LSM enters that state on its Rsp
        if (pex_done && stack_en[s] && rdi_sts == BKD_ST_ACTIVE && lsm[s] != BKD_ST_ACTIVE &&
            lsm[s] != BKD_ST_PMNAK && !held_state(
                lsm[s]
            ) && lsm[s] != BKD_ST_LINKERROR && !lr_leaving[s] && !down_req_out(
                s
            ) && down_due[s] == BKD_ST_RESET && asks_active(
                s
            )) begin
          if (!req_sent[s]) begin
            send_message(s == 0 ? BKD_SB_LM_REQ_S0 : BKD_SB_LM_REQ_S1, 8'(BKD_ST_ACTIVE),
                         16'(active_count));
            req_counts_sent[s][active_count] = 1'b1;
            req_sent[s]                      = 1'b1;
          end
          if (req_got[s] && !rsp_sent[s]) begin
            send_message(s == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, 8'(BKD_ST_ACTIVE),
                         16'(req_count[s]));
            rsp_sent[s] = 1'b1;
          end
          if (rsp_sent[s] && rsp_got[s]) begin
            bit         again;
            logic [7:0] count;
            again  = req_again[s];
            count  = again_count[s];
            lsm[s] = BKD_ST_ACTIVE;
            if (session_down[s]) session[s] = !session[s];
            session_down[s] = 1'b0;
            clear_handshakes(s);
            req_again[s]   = again;
            again_count[s] = count;
          end
        end

        // A second Req Active, which arrives once the first is answered, is
        // answered too, also before the LSM is Active
        if (pex_done && stack_en[s] && rdi_sts == BKD_ST_ACTIVE &&
            (lsm[s] == BKD_ST_ACTIVE || rsp_sent[s]) && req_again[s] && !down_req_out(
                s
            ) && asks_active(
                s
            )) begin
          send_message(s == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, 8'(BKD_ST_ACTIVE),
                       16'(again_count[s]));
          req_again[s] = 1'b0;
        end

        // Rsp stall for a kept Req Active every 4 ms of RDI Active time, so
        // that the partner's handshake timer does not expire
        if (!kept_req(s)) begin
          kept_wait[s] = 0;
        end else if (pex_done && stack_en[s] && rdi_sts == BKD_ST_ACTIVE) begin
          kept_wait[s]++;
          if (kept_wait[s] >= STALL_PERIOD) begin
            send_message(s == 0 ? BKD_SB_LM_RSP_S0 : BKD_SB_LM_RSP_S1, BKD_SB_SUB_LM_STALL, '0);
            kept_wait[s] = 0;
          end
        end
      end

      // RDI request: Retrain for software, L1 or L2 once every enabled LSM
      // is in it with nothing unacknowledged and the stream paused,
      // LinkReset or Disabled once every enabled LSM is held in one of them,
      // and Retrain exit or the way out of L1 or L2, which a LinkReset or
      // Disabled request also takes, only after the parity answer
      begin
        logic [3:0] pm_state;
        bit         all_pm;
        bit         all_held;
        bit         any_disabled;
        bit         wake;
        logic [3:0] request;
        pm_state     = lsm[0];
        all_pm       = pex_done && (pm_state == BKD_ST_L1 || pm_state == BKD_ST_L2);
        all_held     = pex_done;
        any_disabled = 1'b0;
        wake         = 1'b0;
        for (int s = 0; s < STACKS; s++) begin
          if (!(pex_done ? stack_en[s] : 1'b1)) continue;
          if (lsm[s] != pm_state) all_pm = 1'b0;
          if (!held_state(lsm[s])) all_held = 1'b0;
          if (lsm[s] == BKD_ST_DISABLED) any_disabled = 1'b1;
          if ((lsm[s] == BKD_ST_L1 || lsm[s] == BKD_ST_L2) &&
              fdi_lp_state_req[s*4+:4] inside {BKD_REQ_ACTIVE, BKD_REQ_LINKRESET, BKD_REQ_DISABLED})
            wake = 1'b1;
        end
        request = BKD_REQ_ACTIVE;
        if (rdi_sts == BKD_ST_ACTIVE) begin
          if (all_held) begin
            request = any_disabled ? BKD_REQ_DISABLED : BKD_REQ_LINKRESET;
          end else if (sw_retrain) begin
            request = BKD_REQ_RETRAIN;
          end else if (all_pm && !wake && unacked == 0 &&
                       (pm_held || (tx_bytes.size() == 0 && !grid_open && tx_blocks.size() == 0)))
          begin
            request = pm_state;
            pm_held = 1'b1;
          end else begin
            pm_held = 1'b0;
          end
        end else if (rdi_sts == BKD_ST_RETRAIN) begin
          if (par_req_wait) request = BKD_REQ_RETRAIN;
        end else if (rdi_sts == BKD_ST_L1 || rdi_sts == BKD_ST_L2) begin
          if (!leaving_pm && (wake || !all_pm || lsm[0] != rdi_sts)) begin
            leaving_pm = 1'b1;
            send_parity_req();
          end
          if (!leaving_pm || par_req_wait) request = rdi_sts;
        end else if (rdi_sts == BKD_ST_LINKRESET || rdi_sts == BKD_ST_DISABLED) begin
          if (all_held) request = any_disabled ? BKD_REQ_DISABLED : BKD_REQ_LINKRESET;
        end else if (rdi_sts == BKD_ST_RESET) begin
          all_held = STACKS > 0;
          for (int s = 0; s < STACKS; s++) if (!kept_through_reset(s)) all_held = 1'b0;
          if (all_held) request = BKD_REQ_NOP;
        end
        rdi_lp_state_req <= request;
      end

      // Sideband transmit. A responder enters LinkReset or Disabled once its
      // Rsp is on the pins, taken or not, also when the RDI has left Active
      // since it was loaded.
      if (rdi_lp_sb_valid) begin
        for (int s = 0; s < STACKS; s++) begin
          if (down_rsp(
                  sb_queue[0], s
              ) && down_due[s] != BKD_ST_RESET && lsm[s] != BKD_ST_LINKERROR &&
                  lsm[s] != BKD_ST_DISABLED && lsm[s] != down_due[s])
            enter_held(s, down_due[s]);
          if (down_rsp(sb_queue[0], s)) down_due[s] = BKD_ST_RESET;
        end
      end
      if (rdi_lp_sb_valid && rdi_pl_sb_ready) void'(sb_queue.pop_front());
      rdi_lp_sb_valid <= sb_queue.size() > 0;
      rdi_lp_sb_data  <= (sb_queue.size() > 0) ? sb_queue[0] : '0;

      // Datapath run and Active entry
      run_before = dp_run;
      dp_run     = rdi_sts == BKD_ST_ACTIVE && pex_done;
      if (dp_run && !run_before) begin
        ack_seen  = 1'b0;
        handshake = 1'b0;
        tx_run    = 1'b0;
        receiver.resync();
        par_tx_n    = par_tx_next;
        par_rx_n    = par_rx_next;
        par_tx_next = 0;
        par_rx_next = 0;
        rx_slot     = 0;
        for (int p = 0; p < 4; p++) rx_par_acc[p] = '0;
        send_message(BKD_SB_RX_RUN, BKD_SB_SUB_RX_RUN, 16'(active_count));
      end
      if (!dp_run) begin
        tx_run = 1'b0;
        tx_blocks.delete();
        rx_blocks  = 0;
        last_stack = -1;
      end

      // Receive framing restarts whenever the datapath stops
      if (!dp_run) rx_stream.restart();
      if (dp_run && rdi_pl_valid && fmt == FMT_68B) begin
        f2_rx_event_t       event_in;
        logic         [3:0] mismatch;
        int                 p;
        mismatch = '0;
        for (int lane = 0; lane < S; lane++) begin
          if (parity_slot(rx_slot, par_rx_n, p)) begin
            mismatch |= parity_mismatch(lane, rdi_pl_data[lane*512+:512], rx_par_acc[p]);
            rx_par_acc[p] = '0;
          end else begin
            rx_par_acc[p] ^= parity_bits(rdi_pl_data[lane*512+:512]);
            rx_stream.block(rdi_pl_data[lane*512+:512], 1'b0);
          end
          rx_slot++;
        end
        count_mismatch(mismatch);
        rx_stream.end_beat();
        while (rx_stream.next(
            receiver.expect_seq, event_in
        )) begin
          if (event_in.kind == RXE_FLIT) begin
            rx_flit = event_in.flit;
            receive_flit();
          end else if (event_in.kind == RXE_PDS || event_in.kind == RXE_ZERO) begin
            receiver.resync();
          end else if (event_in.kind == RXE_FILL_ERROR || event_in.kind == RXE_REALIGN_ERROR) begin
            ue_status[BKD_UE_REALIGN] = 1'b1;
            linkerror_hold            = 1'b1;
          end
        end
      end else if (dp_run && rdi_pl_valid) begin
        logic [3:0] mismatch;
        int         p;
        mismatch = '0;
        for (int lane = 0; lane < S; lane++) begin
          if (parity_slot(rx_slot, par_rx_n, p)) begin
            mismatch |= parity_mismatch(lane, rdi_pl_data[lane*512+:512], rx_par_acc[p]);
            rx_par_acc[p] = '0;
          end else begin
            rx_par_acc[p] ^= parity_bits(rdi_pl_data[lane*512+:512]);
            rx_flit[rx_blocks*512+:512] = rdi_pl_data[lane*512+:512];
            rx_blocks++;
            if (rx_blocks == 4) begin
              receive_flit();
              rx_blocks = 0;
            end
          end
          rx_slot++;
        end
        count_mismatch(mismatch);
      end

      // The transmit side, its handshake and its parity count start once
      // the partner's receiver is known to run
      if (dp_run && rdi_pl_valid) tx_evidence = 1'b1;
      if (rxrun_valid && rxrun_count == active_count) tx_evidence = 1'b1;
      if (dp_run && !tx_run && tx_evidence) begin
        tx_run           = 1'b1;
        handshake        = retry_on;
        hs_taken         = lclk_count - 2 * FLIT_HALF - 1;
        hs_position      = -1;
        hs_in_output     = 1'b0;
        force_explicit   = 1'b1;
        replaying        = 1'b0;
        replay_timer     = 0;
        stored_nak_valid = 1'b0;
        tx_slot          = 0;
        for (int p = 0; p < 4; p++) tx_par_acc[p] = '0;
      end

      // Handshake exit, then a replay of everything unacknowledged
      if (handshake && ack_seen) begin
        handshake = 1'b0;
        start_replay(1'b0);
      end

      // Replay timer in flit times
      if (tx_run && unacked > 0 && !handshake) begin
        flit_time_count += 2;
        while (flit_time_count >= FLIT_HALF) begin
          flit_time_count -= FLIT_HALF;
          if (replay_timer < 511) replay_timer++;
          if (replay_timer >= 375 && !replaying) start_replay(1'b1);
        end
      end

      // RDI output register; a stall is acknowledged once the output is empty
      // at a flit boundary
      lclk_count++;
      if (rdi_lp_valid && rdi_pl_trdy && hs_in_output) begin
        hs_taken     = lclk_count;
        hs_in_output = 1'b0;
      end
      output_free = !rdi_lp_valid || rdi_pl_trdy;
      valid_next  = rdi_lp_valid && !rdi_pl_trdy;
      if (!tx_run) begin
        valid_next = 1'b0;
        tx_bytes.delete();
        tx_stream_bytes = 0;
        grid_open       = 1'b0;
      end else if (output_free && fmt == FMT_68B) begin
        int need;
        need = 64 * data_slots(tx_slot);

        // A beat of parity slots only goes out ahead of data
        if (!rdi_pl_stallreq || grid_open || tx_bytes.size() > 0) fill_beat((need > 0) ? need : 1);
        if (tx_bytes.size() >= need && (need > 0 || tx_bytes.size() > 0)) begin
          logic [W-1:0] beat;
          logic [511:0] block;
          int           p;
          if (hs_position >= 0 && hs_position < tx_stream_bytes - tx_bytes.size() + need) begin
            hs_position  = -1;
            hs_in_output = 1'b1;
          end
          for (int lane = 0; lane < S; lane++) begin
            if (parity_slot(tx_slot, par_tx_n, p)) begin
              block = '0;
              for (int b = 0; b < 64; b++) block[b*8] = tx_par_acc[p][b];
              tx_par_acc[p] = '0;
            end else begin
              for (int i = 0; i < 64; i++) block[i*8+:8] = tx_bytes.pop_front();
              tx_par_acc[p] ^= parity_bits(block);
            end
            beat[lane*512+:512] = block;
            tx_slot++;
          end
          valid_next = 1'b1;
          rdi_lp_data <= beat;
        end
      end else if (output_free) begin
        int need;
        need = data_slots(tx_slot);

        // A flit starts a beat only where the flit grid meets the beat grid.
        // Off the grid the beat is topped up with NOP flits, and during a
        // stall request with nothing else, to reach the next pause point.
        if (tx_blocks.size() == 0 && !rdi_pl_stallreq && next_flit())
          for (int b = 0; b < 4; b++) tx_blocks.push_back(current[b*512+:512]);
        if (tx_blocks.size() > 0) begin
          logic [W-1:0] beat;
          logic [511:0] block;
          int           p;
          while (tx_blocks.size() < need) begin
            if (rdi_pl_stallreq || !next_flit()) begin
              last_stack = -1;
              current    = seal('0, 1'b0, 8'd0, 1'b0, 1'b0);
            end
            for (int b = 0; b < 4; b++) tx_blocks.push_back(current[b*512+:512]);
          end
          for (int lane = 0; lane < S; lane++) begin
            if (parity_slot(tx_slot, par_tx_n, p)) begin
              block = '0;
              for (int b = 0; b < 64; b++) block[b*8] = tx_par_acc[p][b];
              tx_par_acc[p] = '0;
            end else begin
              block = tx_blocks.pop_front();
              tx_par_acc[p] ^= parity_bits(block);
            end
            beat[lane*512+:512] = block;
            tx_slot++;
          end
          valid_next = 1'b1;
          rdi_lp_data <= beat;
        end
      end
      rdi_lp_valid <= valid_next;
      rdi_lp_stallack <= rdi_pl_stallreq && !valid_next && tx_blocks.size() == 0 &&
          tx_bytes.size() == 0 && !grid_open;

      // FDI transmit. A part flit stays across every LSM state and is
      // dropped only at RDI Reset. A flit completed in the cycle in which the
      // stack's queue is flushed belongs to the closed session and is dropped
      // with it.
      for (int s = 0; s < STACKS; s++) begin
        bit flushed;
        flushed = held_state(lsm[s]) || lsm[s] == BKD_ST_LINKERROR || lsm[s] == BKD_ST_RESET;
        if (!pex_done) begin
          tx_parts[s] = 0;
        end else if (fdi_lp_valid[s] && fdi_pl_ready[s] && fmt == FMT_68B) begin
          for (int i = 0; i < S && fdi_lp_lanes[s*S+i] && !flushed; i++) begin
            flit_t view;
            view                     = '0;
            view[0+:F2_PAYLOAD_BITS] = fdi_lp_data[s*W+i*512+:512];
            view[F2_PAYLOAD_BITS+:2] = fdi_lp_protid[s*2*S+2*i+:2];
            if (view[F2_PAYLOAD_BITS+:2] != 2'b00) tx_queue[s].push_back(view);
          end
        end else if (fdi_lp_valid[s] && fdi_pl_ready[s] && SLOTS == 2) begin
          logic [2*FLIT_BITS-1:0] wide;
          wide          = '0;
          wide[0+:W]    = fdi_lp_data[s*W+:W];
          tx_partial[s] = wide[FLIT_BITS+:FLIT_BITS];
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (slot == 0 || fdi_lp_lanes[s*S+4]) begin
              tx_partial[s] = wide[slot*FLIT_BITS+:FLIT_BITS];
              if (!flushed && tx_partial[s][hdr_offset(fmt)*8+6+:2] != 2'b00)
                tx_queue[s].push_back(tx_partial[s]);
            end
          end
        end else if (fdi_lp_valid[s] && fdi_pl_ready[s]) begin
          tx_partial[s][tx_parts[s]*W+:W] = fdi_lp_data[s*W+:W];
          tx_parts[s]++;
          if (tx_parts[s] == TRANSFERS) begin
            if (!flushed && tx_partial[s][hdr_offset(fmt)*8+6+:2] != 2'b00)
              tx_queue[s].push_back(tx_partial[s]);
            tx_parts[s] = 0;
          end
        end
        fdi_pl_ready[s] <= lsm[s] == BKD_ST_ACTIVE && dp_run && tx_queue[s].size() < 2 * S;
      end

      // FDI receive. A transfer taken in the cycle in which the stack's FIFO
      // is flushed was one of the flushed flits, so it moves nothing.
      for (int s = 0; s < STACKS; s++) begin
        bit taken;
        taken         = fdi_pl_valid[s] && fdi_lp_ready[s] && !rx_flushed[s];
        rx_flushed[s] = 1'b0;
        if (fmt == FMT_68B) begin
          if (taken) begin
            for (int i = 0; i < S && fdi_pl_lanes[s*S+i]; i++) void'(rx_queue[s].pop_front());
          end
          fdi_pl_valid[s] <= rx_queue[s].size() > 0;
          for (int i = 0; i < S; i++) begin
            fdi_pl_lanes[s*S+i] <= i < rx_queue[s].size();
            if (i < rx_queue[s].size()) begin
              fdi_pl_data[s*W+i*512+:512] <= rx_queue[s][i][0+:512];
              fdi_pl_protid[s*2*S+2*i+:2] <= rx_queue[s][i][F2_PAYLOAD_BITS+:2];
            end
          end
          continue;
        end
        if (SLOTS == 2) begin
          logic [2*FLIT_BITS-1:0] wide;
          if (taken) begin
            if (rx_queue[s].size() > 0) void'(rx_queue[s].pop_front());
            if (fdi_pl_lanes[s*S+4] && rx_queue[s].size() > 0) void'(rx_queue[s].pop_front());
          end
          wide = '0;
          if (rx_queue[s].size() > 0) wide[0+:FLIT_BITS] = rx_queue[s][0];
          if (rx_queue[s].size() > 1) wide[FLIT_BITS+:FLIT_BITS] = rx_queue[s][1];
          for (int i = 0; i < S; i++) fdi_pl_lanes[s*S+i] <= (i < 4) || rx_queue[s].size() > 1;
          fdi_pl_valid[s]     <= rx_queue[s].size() > 0;
          fdi_pl_data[s*W+:W] <= wide[0+:W];
          continue;
        end
        fdi_pl_lanes[s*S+:S] <= '1;
        if (taken) begin
          rx_parts[s]++;
          if (rx_parts[s] == TRANSFERS) begin
            if (rx_queue[s].size() > 0) void'(rx_queue[s].pop_front());
            rx_parts[s] = 0;
          end
        end
        fdi_pl_valid[s] <= rx_queue[s].size() > 0;
        if (rx_queue[s].size() > 0) fdi_pl_data[s*W+:W] <= rx_queue[s][0][rx_parts[s]*W+:W];
      end

      // FDI state
      for (int s = 0; s < STACKS; s++) begin
        fdi_pl_state_sts[s*4+:4] <= lsm[s];
        fdi_pl_inband_pres[s]    <= pex_done;
      end
      fdi_pl_format <= pex_done ? 3'(fmt) : 3'd0;
    end
  end

endmodule
