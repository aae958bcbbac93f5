// ============================================================================
// bkd_adapter.v : die-to-die adapter top level
// ============================================================================

module bkd_adapter (
    lclk,
    lrst_n,
    fdi_lp_valid,
    fdi_lp_lanes,
    fdi_lp_data,
    fdi_lp_protid,
    fdi_pl_ready,
    fdi_pl_valid,
    fdi_pl_lanes,
    fdi_pl_data,
    fdi_pl_protid,
    fdi_lp_ready,
    fdi_lp_state_req,
    fdi_pl_state_sts,
    fdi_pl_inband_pres,
    fdi_pl_error,
    fdi_lp_linkerror,
    fdi_pl_format,
    rdi_lp_valid,
    rdi_lp_data,
    rdi_pl_trdy,
    rdi_pl_valid,
    rdi_pl_data,
    rdi_lp_state_req,
    rdi_pl_state_sts,
    rdi_lp_linkerror,
    rdi_pl_stallreq,
    rdi_lp_stallack,
    rdi_lp_sb_valid,
    rdi_lp_sb_data,
    rdi_pl_sb_ready,
    rdi_pl_sb_valid,
    rdi_pl_sb_data,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq
);

  parameter integer RDI_BYTES = 256;
  parameter integer MODULES = 1;
  parameter integer RETRY_DEPTH = 128;
  parameter integer STACKS = 2;
  parameter integer LCLK_KHZ = 360000;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;

  // Receive group: four lanes, or eight at S = 8
  localparam integer GROUP_LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire lclk;
  input wire lrst_n;

  // FDI transmit, per stack
  input wire [STACKS-1:0] fdi_lp_valid;
  input wire [STACKS*S-1:0] fdi_lp_lanes;
  input wire [STACKS*W-1:0] fdi_lp_data;
  input wire [STACKS*2*S-1:0] fdi_lp_protid;
  output wire [STACKS-1:0] fdi_pl_ready;

  // FDI receive, per stack
  output wire [STACKS-1:0] fdi_pl_valid;
  output wire [STACKS*S-1:0] fdi_pl_lanes;
  output wire [STACKS*W-1:0] fdi_pl_data;
  output wire [STACKS*2*S-1:0] fdi_pl_protid;
  input wire [STACKS-1:0] fdi_lp_ready;

  // FDI state, per stack
  input wire [STACKS*4-1:0] fdi_lp_state_req;
  output wire [STACKS*4-1:0] fdi_pl_state_sts;
  output wire [STACKS-1:0] fdi_pl_inband_pres;
  output wire [STACKS-1:0] fdi_pl_error;
  input wire [STACKS-1:0] fdi_lp_linkerror;
  output wire [2:0] fdi_pl_format;

  // RDI main band
  output wire rdi_lp_valid;
  output wire [W-1:0] rdi_lp_data;
  input wire rdi_pl_trdy;
  input wire rdi_pl_valid;
  input wire [W-1:0] rdi_pl_data;

  // RDI state and stall
  output wire [3:0] rdi_lp_state_req;
  input wire [3:0] rdi_pl_state_sts;
  output wire rdi_lp_linkerror;
  input wire rdi_pl_stallreq;
  output wire rdi_lp_stallack;

  // RDI sideband
  output wire rdi_lp_sb_valid;
  output wire [BKD_SB_BITS-1:0] rdi_lp_sb_data;
  input wire rdi_pl_sb_ready;
  input wire rdi_pl_sb_valid;
  input wire [BKD_SB_BITS-1:0] rdi_pl_sb_data;

  // APB4
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [11:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [31:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  output wire irq;

  // ==========================================================================
  // Internal nets
  // ==========================================================================
  wire                                  rst_n;

  // Resolved configuration
  wire                                  pex_done;
  wire [                           2:0] cfg_fmt;
  wire                                  cfg_retry;
  wire [                           1:0] cfg_stack_en;
  wire [                           1:0] cfg_throttle;
  wire                                  cfg_par_tx;
  wire                                  cfg_par_rx;
  wire [                           2:0] cfg_par_n;

  // Control registers
  wire [                           5:0] csr_fmt_en;
  wire                                  csr_retry_en;
  wire                                  csr_mux_en;
  wire [                           1:0] csr_stack_half;
  wire                                  csr_holdback;
  wire                                  csr_par_en;
  wire [                           2:0] csr_par_n;
  wire                                  csr_sw_retrain;
  wire [                           3:0] csr_replay_limit;
  wire [                           3:0] csr_retrain_limit;
  wire [                           4:0] csr_flit_time;

  // Link state
  wire [                           3:0] lsm_rdi_sts;
  wire                                  lsm_rdi_active;
  wire                                  lsm_retrain;
  wire                                  dp_run;
  wire                                  dp_start;
  wire                                  dp_tx_run;
  wire                                  dp_tx_start;
  wire                                  lsm_pm_exit;
  wire                                  lsm_ce_sb_unexp;
  wire                                  lsm_clear;
  wire [                  STACKS*4-1:0] lsm_state;
  wire [                    STACKS-1:0] lsm_inband_pres;
  wire [                    STACKS-1:0] lsm_tx_en;
  wire [                    STACKS-1:0] lsm_rx_keep;
  wire [                    STACKS-1:0] lsm_session;
  wire [                    STACKS-1:0] lsm_rx_session;
  wire [                           1:0] txf_session;
  wire [                    STACKS-1:0] lsm_flush;
  wire                                  lsm_ue_timeout;
  wire [                  STACKS*4-1:0] fdi_state_req;
  wire [                    STACKS-1:0] fdi_linkerror_req;

  // Sideband between the LSMs and the exchange
  wire                                  lsm_sb_valid;
  wire [               BKD_SB_BITS-1:0] lsm_sb_msg;
  wire                                  pex_sb_taken;
  wire                                  pex_sb_sent;
  wire                                  pex_lm_valid;
  wire [               BKD_SB_BITS-1:0] pex_lm_msg;
  wire                                  pex_par_done;
  wire                                  pex_par_first;
  wire                                  pex_rx_run;
  wire [                           7:0] pex_entry_cnt;
  wire                                  pex_ue_timeout;
  wire                                  pex_ue_par_timeout;
  wire                                  pex_ue_no_format;
  wire                                  pex_ce_parity_nak;
  wire                                  pex_ce_sb_unexp;

  // Transmit queues
  wire [                  STACKS*5-1:0] txq_count;
  wire [          STACKS*BEAT_BITS-1:0] txq_data;
  wire [                STACKS*2*S-1:0] txq_protid;
  wire [                  STACKS*4-1:0] txq_pop;
  wire [                    STACKS-1:0] fdi_ue_tx_hdr;
  wire [                 STACKS*16-1:0] fdi_ue_hdr;

  // Arbiter stage
  wire                                  arb_valid_a1;
  wire [                         S-1:0] arb_lanes_a1;
  wire [                 BEAT_BITS-1:0] arb_data_a1;
  wire [                       2*S-1:0] arb_kind_a1;
  wire [                         S-1:0] arb_stack_a1;
  wire [                       2*S-1:0] arb_protid_a1;
  wire [                       8*S-1:0] arb_seq_a1;
  wire                                  arb_sof_a1;
  wire                                  arb_eof_a1;
  wire [                         S-1:0] arb_explicit_a1;
  wire [                         S-1:0] arb_hs_a1;
  wire                                  arb_rp_take;
  wire                                  arb_pds_a1;
  wire [                           7:0] arb_pds_seq_a1;
  wire                                  arb_restart_a1;

  // Retry buffer
  wire [                           7:0] rtx_next_seq;
  wire                                  rtx_room;
  wire                                  rtx_replay;
  wire                                  rtx_hs;
  wire                                  rtx_hs_nop;
  wire                                  rtx_rp_valid;
  wire [                         S-1:0] rtx_rp_lanes;
  wire [                 BEAT_BITS-1:0] rtx_rp_data;
  wire [                         S-1:0] rtx_rp_stack;
  wire [                       2*S-1:0] rtx_rp_protid;
  wire [                       8*S-1:0] rtx_rp_seq;
  wire                                  rtx_rp_sof;
  wire                                  rtx_rp_eof;
  wire                                  rtx_rp_first;
  wire                                  rtx_retrain_req;
  wire                                  rtx_empty;
  wire [                    STACKS-1:0] rtx_stack_pend;
  wire                                  rtx_ce_replay;
  wire                                  rtx_ue_retrain_limit;
  wire [                           3:0] rtx_nak_rx_cnt;

  // Formatter stage
  wire                                  txf_valid_f1;
  wire [                         S-1:0] txf_lanes_f1;
  wire [           S*BKD_LANE_BITS-1:0] txf_data_f1;
  wire                                  txf_sof_f1;
  wire                                  txf_eof_f1;
  wire                                  txf_restart_f1;
  wire                                  txf_pds_f1;
  wire [                          15:0] txf_pds_hdr_f1;
  wire [                         S-1:0] txf_hs_f1;
  wire                                  txf_ack_sent;
  wire [                           3:0] txf_nak_sent_cnt;

  // Packer
  wire [           (S > 4 ? 4 : 3)-1:0] txp_credit;
  wire                                  txp_need_fill;
  wire                                  txp_paused;
  wire                                  txp_pause_req;
  wire [           (S > 4 ? 6 : 5)-1:0] txp_level;
  wire                                  txp_load;
  wire [                 BEAT_BITS-1:0] txp_next_data;
  wire [                         S-1:0] txp_hs_p1;

  // Parity
  wire [                         S-1:0] par_tx_mask;
  wire [                         S-1:0] par_tx_mask_step;
  wire [                         S-1:0] par_tx_mask_hold;
  wire                                  par_tx_shift;
  wire [                 BEAT_BITS-1:0] par_tx_data;
  wire [                         S-1:0] par_rx_mask;
  wire [                   MODULES-1:0] par_err_module;

  // Receive path
  wire                                  rxu_beat_valid_u0;
  wire [                         W-1:0] rxu_beat_data_u0;
  wire                                  rxu_valid_u3;
  wire [               GROUP_LANES-1:0] rxu_lanes_u3;
  wire [GROUP_LANES*BKD_BLOCK_BITS-1:0] rxu_data_u3;
  wire [            16*GROUP_LANES-1:0] rxu_hdr_u3;
  wire [               GROUP_LANES-1:0] rxu_crc_ok_u3;
  wire                                  rxu_resync_u3;
  wire [               GROUP_LANES-1:0] rxu_pds_u3;
  wire                                  rxu_ue_realign;
  wire [                          15:0] rxu_ue_hdr_u3;

  wire [                           7:0] rxs_expect_seq;
  wire [                    STACKS-1:0] rxq_wr;
  wire [        STACKS*GROUP_LANES-1:0] rxq_lanes;
  wire [GROUP_LANES*BKD_BLOCK_BITS-1:0] rxq_data;
  wire [             2*GROUP_LANES-1:0] rxq_protid;
  wire [                    STACKS-1:0] rxq_room;
  wire                                  rxs_ack_valid;
  wire                                  rxs_ack_nak;
  wire [                           7:0] rxs_ack_seq;
  wire [                           3:0] rxs_nak_cnt;
  wire                                  rxs_ack_pend;
  wire                                  rxs_nak_sched;
  wire                                  rxs_nak_only;
  wire [                           7:0] rxs_good_seq;
  wire                                  rxs_ce_crc;
  wire                                  rxs_ue_crc;
  wire                                  rxs_ce_overflow;
  wire                                  rxs_ue_overflow;
  wire [                          15:0] rxs_err_hdr;
  wire [                           3:0] rxs_crc_cnt;

  // Error collection
  wire [                  BKD_UE_W-1:0] ue_event;
  wire [                          15:0] ue_hdr;
  wire [                  BKD_CE_W-1:0] ce_event;
  wire [ BKD_CNT_NUM*BKD_CNT_INC_W-1:0] cnt_inc;
  wire [                           3:0] par_err_count;

  // ==========================================================================
  // Reset
  // ==========================================================================
  bkd_rst_sync u_rst_sync (
      .clk   (lclk),
      .arst_n(lrst_n),
      .rst_n (rst_n)
  );

  // ==========================================================================
  // FDI, one per stack
  // ==========================================================================
  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_fdi
      bkd_fdi #(
          .RDI_BYTES(RDI_BYTES),
          .STACK_ID (stack)
      ) u_fdi (
          .lclk              (lclk),
          .rst_n             (rst_n),
          .fdi_lp_valid      (fdi_lp_valid[stack]),
          .fdi_lp_lanes      (fdi_lp_lanes[stack*S+:S]),
          .fdi_lp_data       (fdi_lp_data[stack*W+:W]),
          .fdi_lp_protid     (fdi_lp_protid[stack*2*S+:2*S]),
          .fdi_pl_ready      (fdi_pl_ready[stack]),
          .fdi_pl_valid      (fdi_pl_valid[stack]),
          .fdi_pl_lanes      (fdi_pl_lanes[stack*S+:S]),
          .fdi_pl_data       (fdi_pl_data[stack*W+:W]),
          .fdi_pl_protid     (fdi_pl_protid[stack*2*S+:2*S]),
          .fdi_lp_ready      (fdi_lp_ready[stack]),
          .fdi_lp_state_req  (fdi_lp_state_req[stack*4+:4]),
          .fdi_pl_state_sts  (fdi_pl_state_sts[stack*4+:4]),
          .fdi_pl_inband_pres(fdi_pl_inband_pres[stack]),
          .fdi_pl_error      (fdi_pl_error[stack]),
          .fdi_lp_linkerror  (fdi_lp_linkerror[stack]),
          .cfg_fmt           (cfg_fmt),
          .lsm_state         (lsm_state[stack*4+:4]),
          .lsm_inband_pres   (lsm_inband_pres[stack]),
          .lsm_tx_en         (lsm_tx_en[stack]),
          .lsm_flush         (lsm_flush[stack]),
          .lsm_clear         (lsm_clear),
          .fdi_state_req     (fdi_state_req[stack*4+:4]),
          .fdi_linkerror_req (fdi_linkerror_req[stack]),
          .txq_count         (txq_count[stack*5+:5]),
          .txq_data          (txq_data[stack*BEAT_BITS+:BEAT_BITS]),
          .txq_protid        (txq_protid[stack*2*S+:2*S]),
          .txq_pop           (txq_pop[stack*4+:4]),
          .rxq_wr            (rxq_wr[stack]),
          .rxq_lanes         (rxq_lanes[stack*GROUP_LANES+:GROUP_LANES]),
          .rxq_data          (rxq_data),
          .rxq_protid        (rxq_protid),
          .rxq_room          (rxq_room[stack]),
          .fdi_ue_tx_hdr     (fdi_ue_tx_hdr[stack]),
          .fdi_ue_hdr        (fdi_ue_hdr[stack*16+:16])
      );
    end
  endgenerate

  assign fdi_pl_format = cfg_fmt;

  // ==========================================================================
  // Transmit path
  // ==========================================================================
  bkd_arb #(
      .RDI_BYTES(RDI_BYTES),
      .STACKS   (STACKS)
  ) u_arb (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_run        (dp_tx_run),
      .cfg_stack_en   (cfg_stack_en),
      .cfg_throttle   (cfg_throttle),
      .lsm_tx_en      (lsm_tx_en),
      .txq_count      (txq_count),
      .txq_data       (txq_data),
      .txq_protid     (txq_protid),
      .txq_pop        (txq_pop),
      .rtx_next_seq   (rtx_next_seq),
      .rtx_room       (rtx_room),
      .rtx_replay     (rtx_replay),
      .rtx_hs         (rtx_hs),
      .rtx_hs_nop     (rtx_hs_nop),
      .rtx_rp_valid   (rtx_rp_valid),
      .rtx_rp_lanes   (rtx_rp_lanes),
      .rtx_rp_data    (rtx_rp_data),
      .rtx_rp_stack   (rtx_rp_stack),
      .rtx_rp_protid  (rtx_rp_protid),
      .rtx_rp_seq     (rtx_rp_seq),
      .rtx_rp_sof     (rtx_rp_sof),
      .rtx_rp_eof     (rtx_rp_eof),
      .rtx_rp_first   (rtx_rp_first),
      .arb_rp_take    (arb_rp_take),
      .rxs_ack_pend   (rxs_ack_pend),
      .txp_credit     (txp_credit),
      .txp_need_fill  (txp_need_fill),
      .txp_pause_req  (txp_pause_req),
      .txp_level      (txp_level),
      .arb_valid_a1   (arb_valid_a1),
      .arb_lanes_a1   (arb_lanes_a1),
      .arb_data_a1    (arb_data_a1),
      .arb_kind_a1    (arb_kind_a1),
      .arb_stack_a1   (arb_stack_a1),
      .arb_protid_a1  (arb_protid_a1),
      .arb_seq_a1     (arb_seq_a1),
      .arb_sof_a1     (arb_sof_a1),
      .arb_eof_a1     (arb_eof_a1),
      .arb_explicit_a1(arb_explicit_a1),
      .arb_hs_a1      (arb_hs_a1),
      .arb_pds_a1     (arb_pds_a1),
      .arb_pds_seq_a1 (arb_pds_seq_a1),
      .arb_restart_a1 (arb_restart_a1)
  );

  bkd_retx #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
  ) u_retx (
      .lclk                (lclk),
      .rst_n               (rst_n),
      .cfg_fmt             (cfg_fmt),
      .cfg_retry           (cfg_retry),
      .cfg_run             (dp_tx_run),
      .dp_run              (dp_run),
      .dp_start            (dp_tx_start),
      .lsm_clear           (lsm_clear),
      .csr_replay_limit    (csr_replay_limit),
      .csr_retrain_limit   (csr_retrain_limit),
      .csr_flit_time       (csr_flit_time),
      .arb_valid_a1        (arb_valid_a1),
      .arb_lanes_a1        (arb_lanes_a1),
      .arb_data_a1         (arb_data_a1),
      .arb_kind_a1         (arb_kind_a1),
      .arb_stack_a1        (arb_stack_a1),
      .arb_protid_a1       (arb_protid_a1),
      .arb_seq_a1          (arb_seq_a1),
      .arb_hs_a1           (arb_hs_a1),
      .arb_sof_a1          (arb_sof_a1),
      .arb_eof_a1          (arb_eof_a1),
      .rdi_lp_valid        (rdi_lp_valid),
      .rdi_pl_trdy         (rdi_pl_trdy),
      .txp_hs_p1           (txp_hs_p1),
      .rxs_ack_valid       (rxs_ack_valid),
      .rxs_ack_nak         (rxs_ack_nak),
      .rxs_ack_seq         (rxs_ack_seq),
      .rxs_nak_cnt         (rxs_nak_cnt),
      .rtx_next_seq        (rtx_next_seq),
      .rtx_room            (rtx_room),
      .rtx_replay          (rtx_replay),
      .rtx_hs              (rtx_hs),
      .rtx_hs_nop          (rtx_hs_nop),
      .rtx_rp_valid        (rtx_rp_valid),
      .rtx_rp_lanes        (rtx_rp_lanes),
      .rtx_rp_data         (rtx_rp_data),
      .rtx_rp_stack        (rtx_rp_stack),
      .rtx_rp_protid       (rtx_rp_protid),
      .rtx_rp_seq          (rtx_rp_seq),
      .rtx_rp_sof          (rtx_rp_sof),
      .rtx_rp_eof          (rtx_rp_eof),
      .rtx_rp_first        (rtx_rp_first),
      .arb_rp_take         (arb_rp_take),
      .rtx_retrain_req     (rtx_retrain_req),
      .rtx_empty           (rtx_empty),
      .rtx_stack_pend      (rtx_stack_pend),
      .rtx_ce_replay       (rtx_ce_replay),
      .rtx_ue_retrain_limit(rtx_ue_retrain_limit),
      .rtx_nak_rx_cnt      (rtx_nak_rx_cnt)
  );

  // Session bits by stack, stack 0's in both in a single-stack build
  assign txf_session = {lsm_session[STACKS-1], lsm_session[0]};

  bkd_txfmt #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txfmt (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_retry       (cfg_retry),
      .lsm_session     (txf_session),
      .cfg_run         (dp_tx_run),
      .dp_start        (dp_tx_start),
      .arb_valid_a1    (arb_valid_a1),
      .arb_lanes_a1    (arb_lanes_a1),
      .arb_data_a1     (arb_data_a1),
      .arb_kind_a1     (arb_kind_a1),
      .arb_stack_a1    (arb_stack_a1),
      .arb_protid_a1   (arb_protid_a1),
      .arb_seq_a1      (arb_seq_a1),
      .arb_sof_a1      (arb_sof_a1),
      .arb_eof_a1      (arb_eof_a1),
      .arb_explicit_a1 (arb_explicit_a1),
      .arb_hs_a1       (arb_hs_a1),
      .arb_pds_a1      (arb_pds_a1),
      .arb_pds_seq_a1  (arb_pds_seq_a1),
      .arb_restart_a1  (arb_restart_a1),
      .rxs_ack_pend    (rxs_ack_pend),
      .rxs_nak_sched   (rxs_nak_sched),
      .rxs_good_seq    (rxs_good_seq),
      .txf_ack_sent    (txf_ack_sent),
      .txf_nak_sent_cnt(txf_nak_sent_cnt),
      .txf_valid_f1    (txf_valid_f1),
      .txf_lanes_f1    (txf_lanes_f1),
      .txf_data_f1     (txf_data_f1),
      .txf_sof_f1      (txf_sof_f1),
      .txf_eof_f1      (txf_eof_f1),
      .txf_restart_f1  (txf_restart_f1),
      .txf_pds_f1      (txf_pds_f1),
      .txf_pds_hdr_f1  (txf_pds_hdr_f1),
      .txf_hs_f1       (txf_hs_f1)
  );

  bkd_txpack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txpack (
      .lclk            (lclk),
      .rst_n           (rst_n),
      .cfg_fmt         (cfg_fmt),
      .cfg_run         (dp_tx_run),
      .dp_start        (dp_tx_start),
      .txf_valid_f1    (txf_valid_f1),
      .txf_lanes_f1    (txf_lanes_f1),
      .txf_data_f1     (txf_data_f1),
      .txf_sof_f1      (txf_sof_f1),
      .txf_eof_f1      (txf_eof_f1),
      .txf_restart_f1  (txf_restart_f1),
      .txf_pds_f1      (txf_pds_f1),
      .txf_pds_hdr_f1  (txf_pds_hdr_f1),
      .txf_hs_f1       (txf_hs_f1),
      .txp_credit      (txp_credit),
      .txp_need_fill   (txp_need_fill),
      .txp_paused      (txp_paused),
      .txp_pause_req   (txp_pause_req),
      .txp_level       (txp_level),
      .par_tx_mask     (par_tx_mask),
      .par_tx_mask_step(par_tx_mask_step),
      .par_tx_mask_hold(par_tx_mask_hold),
      .par_tx_shift    (par_tx_shift),
      .txp_load        (txp_load),
      .txp_next_data   (txp_next_data),
      .par_tx_data     (par_tx_data),
      .rdi_lp_valid    (rdi_lp_valid),
      .rdi_lp_data     (rdi_lp_data),
      .txp_hs_p1       (txp_hs_p1),
      .rdi_pl_trdy     (rdi_pl_trdy),
      .rdi_pl_stallreq (rdi_pl_stallreq),
      .rdi_lp_stallack (rdi_lp_stallack)
  );

  bkd_parity #(
      .RDI_BYTES(RDI_BYTES),
      .MODULES  (MODULES)
  ) u_parity (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .cfg_run          (dp_run),
      .cfg_tx_run       (dp_tx_run),
      .cfg_par_tx       (cfg_par_tx),
      .cfg_par_rx       (cfg_par_rx),
      .cfg_par_n        (cfg_par_n),
      .par_tx_mask      (par_tx_mask),
      .par_tx_mask_step (par_tx_mask_step),
      .par_tx_mask_hold (par_tx_mask_hold),
      .par_tx_shift     (par_tx_shift),
      .txp_load         (txp_load),
      .txp_next_data    (txp_next_data),
      .par_tx_data      (par_tx_data),
      .rxu_beat_valid_u0(rxu_beat_valid_u0),
      .rxu_beat_data_u0 (rxu_beat_data_u0),
      .par_rx_mask      (par_rx_mask),
      .par_err_module   (par_err_module)
  );

  // ==========================================================================
  // Receive path
  // ==========================================================================
  bkd_rxunpack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_rxunpack (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .cfg_run          (dp_run),
      .dp_start         (dp_start),
      .rxs_expect_seq   (rxs_expect_seq),
      .rdi_pl_valid     (rdi_pl_valid),
      .rdi_pl_data      (rdi_pl_data),
      .rxu_beat_valid_u0(rxu_beat_valid_u0),
      .rxu_beat_data_u0 (rxu_beat_data_u0),
      .par_rx_mask      (par_rx_mask),
      .rxu_valid_u3     (rxu_valid_u3),
      .rxu_lanes_u3     (rxu_lanes_u3),
      .rxu_data_u3      (rxu_data_u3),
      .rxu_hdr_u3       (rxu_hdr_u3),
      .rxu_crc_ok_u3    (rxu_crc_ok_u3),
      .rxu_resync_u3    (rxu_resync_u3),
      .rxu_pds_u3       (rxu_pds_u3),
      .rxu_ue_realign   (rxu_ue_realign),
      .rxu_ue_hdr_u3    (rxu_ue_hdr_u3)
  );

  bkd_rxseq #(
      .STACKS   (STACKS),
      .RDI_BYTES(RDI_BYTES)
  ) u_rxseq (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .cfg_fmt        (cfg_fmt),
      .cfg_retry      (cfg_retry),
      .lsm_clear      (lsm_clear),
      .lsm_rx_keep    (lsm_rx_keep),
      .lsm_rx_session (lsm_rx_session),
      .rxu_valid_u3   (rxu_valid_u3),
      .rxu_lanes_u3   (rxu_lanes_u3),
      .rxu_data_u3    (rxu_data_u3),
      .rxu_hdr_u3     (rxu_hdr_u3),
      .rxu_crc_ok_u3  (rxu_crc_ok_u3),
      .rxu_resync_u3  (rxu_resync_u3),
      .rxu_pds_u3     (rxu_pds_u3),
      .rxs_expect_seq (rxs_expect_seq),
      .rxq_wr         (rxq_wr),
      .rxq_lanes      (rxq_lanes),
      .rxq_data       (rxq_data),
      .rxq_protid     (rxq_protid),
      .rxq_room       (rxq_room),
      .rxs_ack_valid  (rxs_ack_valid),
      .rxs_ack_nak    (rxs_ack_nak),
      .rxs_ack_seq    (rxs_ack_seq),
      .rxs_nak_cnt    (rxs_nak_cnt),
      .rxs_ack_pend   (rxs_ack_pend),
      .rxs_nak_sched  (rxs_nak_sched),
      .rxs_nak_only   (rxs_nak_only),
      .rxs_good_seq   (rxs_good_seq),
      .txf_ack_sent   (txf_ack_sent),
      .rxs_ce_crc     (rxs_ce_crc),
      .rxs_ue_crc     (rxs_ue_crc),
      .rxs_ce_overflow(rxs_ce_overflow),
      .rxs_ue_overflow(rxs_ue_overflow),
      .rxs_err_hdr    (rxs_err_hdr),
      .rxs_crc_cnt    (rxs_crc_cnt)
  );

  // ==========================================================================
  // Link control
  // ==========================================================================
  bkd_lsm #(
      .STACKS  (STACKS),
      .LCLK_KHZ(LCLK_KHZ)
  ) u_lsm (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .rdi_pl_state_sts (rdi_pl_state_sts),
      .rdi_lp_state_req (rdi_lp_state_req),
      .rdi_lp_linkerror (rdi_lp_linkerror),
      .fdi_state_req    (fdi_state_req),
      .fdi_linkerror_req(fdi_linkerror_req),
      .lsm_state        (lsm_state),
      .lsm_inband_pres  (lsm_inband_pres),
      .lsm_sb_valid     (lsm_sb_valid),
      .lsm_sb_msg       (lsm_sb_msg),
      .pex_sb_taken     (pex_sb_taken),
      .pex_sb_sent      (pex_sb_sent),
      .pex_lm_valid     (pex_lm_valid),
      .pex_lm_msg       (pex_lm_msg),
      .pex_done         (pex_done),
      .cfg_stack_en     (cfg_stack_en),
      .pex_par_done     (pex_par_done),
      .pex_par_first    (pex_par_first),
      .pex_rx_run       (pex_rx_run),
      .pex_entry_cnt    (pex_entry_cnt),
      .rxu_beat_valid_u0(rxu_beat_valid_u0),
      .ue_event         (ue_event),
      .rtx_retrain_req  (rtx_retrain_req),
      .rtx_empty        (rtx_empty),
      .rtx_stack_pend   (rtx_stack_pend),
      .txp_paused       (txp_paused),
      .rxs_nak_only     (rxs_nak_only),
      .csr_sw_retrain   (csr_sw_retrain),
      .lsm_rdi_sts      (lsm_rdi_sts),
      .lsm_rdi_active   (lsm_rdi_active),
      .lsm_retrain      (lsm_retrain),
      .lsm_pm_exit      (lsm_pm_exit),
      .dp_run           (dp_run),
      .dp_start         (dp_start),
      .dp_tx_run        (dp_tx_run),
      .dp_tx_start      (dp_tx_start),
      .lsm_clear        (lsm_clear),
      .lsm_tx_en        (lsm_tx_en),
      .lsm_rx_keep      (lsm_rx_keep),
      .lsm_session      (lsm_session),
      .lsm_rx_session   (lsm_rx_session),
      .lsm_flush        (lsm_flush),
      .lsm_ue_timeout   (lsm_ue_timeout),
      .lsm_ce_sb_unexp  (lsm_ce_sb_unexp)
  );

  bkd_pex #(
      .STACKS  (STACKS),
      .MODULES (MODULES),
      .LCLK_KHZ(LCLK_KHZ)
  ) u_pex (
      .lclk              (lclk),
      .rst_n             (rst_n),
      .rdi_lp_sb_valid   (rdi_lp_sb_valid),
      .rdi_lp_sb_data    (rdi_lp_sb_data),
      .rdi_pl_sb_ready   (rdi_pl_sb_ready),
      .rdi_pl_sb_valid   (rdi_pl_sb_valid),
      .rdi_pl_sb_data    (rdi_pl_sb_data),
      .lsm_sb_valid      (lsm_sb_valid),
      .lsm_sb_msg        (lsm_sb_msg),
      .pex_sb_taken      (pex_sb_taken),
      .pex_sb_sent       (pex_sb_sent),
      .pex_lm_valid      (pex_lm_valid),
      .pex_lm_msg        (pex_lm_msg),
      .lsm_rdi_sts       (lsm_rdi_sts),
      .lsm_rdi_active    (lsm_rdi_active),
      .lsm_retrain       (lsm_retrain),
      .lsm_pm_exit       (lsm_pm_exit),
      .lsm_clear         (lsm_clear),
      .dp_run            (dp_run),
      .dp_start          (dp_start),
      .csr_fmt_en        (csr_fmt_en),
      .csr_retry_en      (csr_retry_en),
      .csr_mux_en        (csr_mux_en),
      .csr_stack_half    (csr_stack_half),
      .csr_holdback      (csr_holdback),
      .csr_par_en        (csr_par_en),
      .csr_par_n         (csr_par_n),
      .pex_done          (pex_done),
      .cfg_fmt           (cfg_fmt),
      .cfg_retry         (cfg_retry),
      .cfg_stack_en      (cfg_stack_en),
      .cfg_throttle      (cfg_throttle),
      .cfg_par_tx        (cfg_par_tx),
      .cfg_par_rx        (cfg_par_rx),
      .cfg_par_n         (cfg_par_n),
      .pex_par_done      (pex_par_done),
      .pex_par_first     (pex_par_first),
      .pex_rx_run        (pex_rx_run),
      .pex_entry_cnt     (pex_entry_cnt),
      .pex_ue_timeout    (pex_ue_timeout),
      .pex_ue_par_timeout(pex_ue_par_timeout),
      .pex_ue_no_format  (pex_ue_no_format),
      .pex_ce_parity_nak (pex_ce_parity_nak),
      .pex_ce_sb_unexp   (pex_ce_sb_unexp)
  );

  // ==========================================================================
  // Error and counter collection
  // ==========================================================================
  assign ue_event[BKD_UE_PEX_TIMEOUT] = pex_ue_timeout;
  assign ue_event[BKD_UE_LSM_TIMEOUT] = lsm_ue_timeout || pex_ue_par_timeout;
  assign ue_event[BKD_UE_NO_FORMAT] = pex_ue_no_format;
  assign ue_event[BKD_UE_CRC] = rxs_ue_crc;
  assign ue_event[BKD_UE_OVERFLOW] = rxs_ue_overflow;
  assign ue_event[BKD_UE_RETRAIN_LIM] = rtx_ue_retrain_limit;
  assign ue_event[BKD_UE_TX_HDR] = |fdi_ue_tx_hdr;
  assign ue_event[BKD_UE_REALIGN] = rxu_ue_realign;

  // The log keeps the lowest event bit, so a receive CRC or overflow header
  // goes ahead of a transmit header fault in the same cycle. A transmit fault
  // takes the header of the lowest stack that reports one.
  assign ue_hdr = (rxs_ue_crc || rxs_ue_overflow) ? rxs_err_hdr :
                  (fdi_ue_tx_hdr[0])              ? fdi_ue_hdr[15:0] :
                  (|fdi_ue_tx_hdr)                ? fdi_ue_hdr[STACKS*16-1 -: 16] :
                  (rxu_ue_realign)                ? rxu_ue_hdr_u3 :
                                                    rxs_err_hdr;

  assign ce_event[BKD_CE_CRC] = rxs_ce_crc;
  assign ce_event[BKD_CE_REPLAY] = rtx_ce_replay;
  assign ce_event[BKD_CE_OVERFLOW] = rxs_ce_overflow;
  assign ce_event[BKD_CE_PARITY] = |par_err_module;
  assign ce_event[BKD_CE_PARITY_NAK] = pex_ce_parity_nak;
  assign ce_event[BKD_CE_SB_UNEXP] = pex_ce_sb_unexp || lsm_ce_sb_unexp;

  // Up to four modules, so the count takes three bits of the four
  bkd_popcount #(
      .WIDTH(MODULES)
  ) u_par_err_count (
      .bits (par_err_module),
      .count(par_err_count[2:0])
  );

  assign par_err_count[3]                                     = 1'b0;

  assign cnt_inc[BKD_CNT_REPLAY*BKD_CNT_INC_W+:BKD_CNT_INC_W] = {3'b000, rtx_ce_replay};
  assign cnt_inc[BKD_CNT_NAK_TX*BKD_CNT_INC_W+:BKD_CNT_INC_W] = txf_nak_sent_cnt;
  assign cnt_inc[BKD_CNT_NAK_RX*BKD_CNT_INC_W+:BKD_CNT_INC_W] = rtx_nak_rx_cnt;
  assign cnt_inc[BKD_CNT_CRC*BKD_CNT_INC_W+:BKD_CNT_INC_W]    = rxs_crc_cnt;
  assign cnt_inc[BKD_CNT_PARITY*BKD_CNT_INC_W+:BKD_CNT_INC_W] = par_err_count;

  // ==========================================================================
  // Registers
  // ==========================================================================
  bkd_csr #(
      .RDI_BYTES  (RDI_BYTES),
      .MODULES    (MODULES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
  ) u_csr (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .irq              (irq),
      .csr_fmt_en       (csr_fmt_en),
      .csr_retry_en     (csr_retry_en),
      .csr_mux_en       (csr_mux_en),
      .csr_stack_half   (csr_stack_half),
      .csr_holdback     (csr_holdback),
      .csr_par_en       (csr_par_en),
      .csr_par_n        (csr_par_n),
      .csr_sw_retrain   (csr_sw_retrain),
      .csr_replay_limit (csr_replay_limit),
      .csr_retrain_limit(csr_retrain_limit),
      .csr_flit_time    (csr_flit_time),
      .lsm_rdi_sts      (lsm_rdi_sts),
      .lsm_state        (lsm_state),
      .pex_done         (pex_done),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .cfg_stack_en     (cfg_stack_en),
      .cfg_throttle     (cfg_throttle),
      .cfg_par_tx       (cfg_par_tx),
      .cfg_par_rx       (cfg_par_rx),
      .ue_event         (ue_event),
      .ue_hdr           (ue_hdr),
      .ce_event         (ce_event),
      .ce_hdr           (rxs_err_hdr),
      .cnt_inc          (cnt_inc),
      .par_err_module   (par_err_module)
  );

endmodule
