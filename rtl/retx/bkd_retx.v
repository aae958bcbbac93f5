// ============================================================================
// bkd_retx.v : transmit retry buffer
// ============================================================================

module bkd_retx (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_run,
    dp_start,
    lsm_clear,
    csr_replay_limit,
    csr_retrain_limit,
    csr_flit_time,
    arb_valid_a1,
    arb_lanes_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_hs_a1,
    arb_sof_a1,
    arb_eof_a1,
    rdi_lp_valid,
    rdi_pl_trdy,
    txp_hs_p1,
    rxs_ack_valid,
    rxs_ack_nak,
    rxs_ack_seq,
    rxs_nak_cnt,
    rtx_next_seq,
    rtx_room,
    rtx_replay,
    rtx_hs,
    rtx_hs_nop,
    rtx_rp_valid,
    rtx_rp_lanes,
    rtx_rp_data,
    rtx_rp_stack,
    rtx_rp_protid,
    rtx_rp_seq,
    rtx_rp_sof,
    rtx_rp_eof,
    rtx_rp_first,
    arb_rp_take,
    rtx_retrain_req,
    rtx_empty,
    rtx_stack_pend,
    rtx_ce_replay,
    rtx_ue_retrain_limit,
    rtx_nak_rx_cnt
);

  parameter integer RDI_BYTES = 256;
  parameter integer RETRY_DEPTH = 128;
  parameter integer STACKS = 2;

  `include "bkd_defs.vh"

  // Buffer positions, as bkd_retx.vh counts them
  localparam integer S = RDI_BYTES / 64;
  localparam integer RTX_BLOCKS = (RDI_BYTES >= 512) ? 8 * ((RETRY_DEPTH + 1) / 2) :
                                                       4 * RETRY_DEPTH;
  localparam integer RTX_POS_W = $clog2(RTX_BLOCKS);

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire cfg_run;
  input wire dp_run;
  input wire dp_start;
  input wire lsm_clear;
  input wire [3:0] csr_replay_limit;
  input wire [3:0] csr_retrain_limit;
  input wire [4:0] csr_flit_time;
  input wire arb_valid_a1;
  input wire [S-1:0] arb_lanes_a1;
  input wire [S*BKD_BLOCK_BITS-1:0] arb_data_a1;
  input wire [2*S-1:0] arb_kind_a1;
  input wire [S-1:0] arb_stack_a1;
  input wire [2*S-1:0] arb_protid_a1;
  input wire [8*S-1:0] arb_seq_a1;
  input wire [S-1:0] arb_hs_a1;
  input wire arb_sof_a1;
  input wire arb_eof_a1;
  input wire rdi_lp_valid;
  input wire rdi_pl_trdy;
  input wire [S-1:0] txp_hs_p1;
  input wire rxs_ack_valid;
  input wire rxs_ack_nak;
  input wire [7:0] rxs_ack_seq;
  input wire [3:0] rxs_nak_cnt;
  output wire [7:0] rtx_next_seq;
  output wire rtx_room;
  output wire rtx_replay;
  output wire rtx_hs;
  output wire rtx_hs_nop;
  output wire rtx_rp_valid;
  output wire [S-1:0] rtx_rp_lanes;
  output wire [S*BKD_BLOCK_BITS-1:0] rtx_rp_data;
  output wire [S-1:0] rtx_rp_stack;
  output wire [2*S-1:0] rtx_rp_protid;
  output wire [8*S-1:0] rtx_rp_seq;
  output wire rtx_rp_sof;
  output wire rtx_rp_eof;
  output wire rtx_rp_first;
  input wire arb_rp_take;
  output wire rtx_retrain_req;
  output wire rtx_empty;
  output wire [STACKS-1:0] rtx_stack_pend;
  output wire rtx_ce_replay;
  output wire rtx_ue_retrain_limit;
  output wire [3:0] rtx_nak_rx_cnt;

  // ==========================================================================
  // Window, decisions and handshake
  // ==========================================================================
  wire                 rtx_buf_en;
  wire                 rtx_decide;
  wire                 rtx_decide_now;
  wire [          7:0] rtx_old_seq;
  wire [RTX_POS_W-1:0] rtx_old_pos;
  wire                 rtx_f2;
  wire [          7:0] rtx_new_seq;
  wire                 rtx_wr_open;
  wire [          7:0] rtx_old_left;

  bkd_retx_ctl #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
  ) u_ctl (
      .lclk                (lclk),
      .rst_n               (rst_n),
      .cfg_fmt             (cfg_fmt),
      .cfg_retry           (cfg_retry),
      .cfg_run             (cfg_run),
      .dp_run              (dp_run),
      .dp_start            (dp_start),
      .lsm_clear           (lsm_clear),
      .csr_replay_limit    (csr_replay_limit),
      .csr_retrain_limit   (csr_retrain_limit),
      .csr_flit_time       (csr_flit_time),
      .arb_valid_a1        (arb_valid_a1),
      .arb_lanes_a1        (arb_lanes_a1),
      .arb_kind_a1         (arb_kind_a1),
      .arb_stack_a1        (arb_stack_a1),
      .arb_seq_a1          (arb_seq_a1),
      .arb_hs_a1           (arb_hs_a1),
      .arb_sof_a1          (arb_sof_a1),
      .arb_eof_a1          (arb_eof_a1),
      .rdi_xfer            (rdi_lp_valid && rdi_pl_trdy),
      .txp_hs_p1           (txp_hs_p1),
      .rxs_ack_valid       (rxs_ack_valid),
      .rxs_ack_nak         (rxs_ack_nak),
      .rxs_ack_seq         (rxs_ack_seq),
      .rxs_nak_cnt         (rxs_nak_cnt),
      .rtx_next_seq        (rtx_next_seq),
      .rtx_room            (rtx_room),
      .rtx_hs              (rtx_hs),
      .rtx_hs_nop          (rtx_hs_nop),
      .rtx_retrain_req     (rtx_retrain_req),
      .rtx_empty           (rtx_empty),
      .rtx_stack_pend      (rtx_stack_pend),
      .rtx_ce_replay       (rtx_ce_replay),
      .rtx_ue_retrain_limit(rtx_ue_retrain_limit),
      .rtx_nak_rx_cnt      (rtx_nak_rx_cnt),
      .rtx_buf_en          (rtx_buf_en),
      .rtx_decide          (rtx_decide),
      .rtx_decide_now      (rtx_decide_now),
      .rtx_old_seq         (rtx_old_seq),
      .rtx_old_pos         (rtx_old_pos),
      .rtx_f2              (rtx_f2),
      .rtx_new_seq         (rtx_new_seq),
      .rtx_wr_open         (rtx_wr_open),
      .rtx_old_left        (rtx_old_left)
  );

  // ==========================================================================
  // Banks and replay stream
  // ==========================================================================
  bkd_retx_buf #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH)
  ) u_buf (
      .lclk          (lclk),
      .rst_n         (rst_n),
      .cfg_run       (cfg_run),
      .lsm_clear     (lsm_clear),
      .rtx_buf_en    (rtx_buf_en),
      .rtx_f2        (rtx_f2),
      .arb_valid_a1  (arb_valid_a1),
      .arb_lanes_a1  (arb_lanes_a1),
      .arb_data_a1   (arb_data_a1),
      .arb_kind_a1   (arb_kind_a1),
      .arb_stack_a1  (arb_stack_a1),
      .arb_protid_a1 (arb_protid_a1),
      .arb_seq_a1    (arb_seq_a1),
      .arb_sof_a1    (arb_sof_a1),
      .arb_eof_a1    (arb_eof_a1),
      .rtx_decide    (rtx_decide),
      .rtx_decide_now(rtx_decide_now),
      .rtx_old_seq   (rtx_old_seq),
      .rtx_old_pos   (rtx_old_pos),
      .rtx_new_seq   (rtx_new_seq),
      .rtx_wr_open   (rtx_wr_open),
      .rtx_old_left  (rtx_old_left),
      .rtx_replay    (rtx_replay),
      .rtx_rp_valid  (rtx_rp_valid),
      .rtx_rp_lanes  (rtx_rp_lanes),
      .rtx_rp_data   (rtx_rp_data),
      .rtx_rp_stack  (rtx_rp_stack),
      .rtx_rp_protid (rtx_rp_protid),
      .rtx_rp_seq    (rtx_rp_seq),
      .rtx_rp_sof    (rtx_rp_sof),
      .rtx_rp_eof    (rtx_rp_eof),
      .rtx_rp_first  (rtx_rp_first),
      .arb_rp_take   (arb_rp_take)
  );

endmodule
