// ============================================================================
// bkd_rxseq.v : receive sequence check and delivery
// ============================================================================

module bkd_rxseq (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    lsm_clear,
    lsm_rx_keep,
    lsm_rx_session,
    rxu_valid_u3,
    rxu_lanes_u3,
    rxu_data_u3,
    rxu_hdr_u3,
    rxu_crc_ok_u3,
    rxu_resync_u3,
    rxu_pds_u3,
    rxs_expect_seq,
    rxq_wr,
    rxq_lanes,
    rxq_data,
    rxq_protid,
    rxq_room,
    rxs_ack_valid,
    rxs_ack_nak,
    rxs_ack_seq,
    rxs_nak_cnt,
    rxs_ack_pend,
    rxs_nak_sched,
    rxs_nak_only,
    rxs_good_seq,
    txf_ack_sent,
    rxs_ce_crc,
    rxs_ue_crc,
    rxs_ce_overflow,
    rxs_ue_overflow,
    rxs_err_hdr,
    rxs_crc_cnt
);

  parameter integer STACKS = 2;
  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  // A group is one 256-byte flit below 512 bytes and two at 512 bytes
  localparam integer S = RDI_BYTES / BKD_BLOCK_BYTES;
  localparam integer LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;
  localparam integer GROUP_BITS = LANES * BKD_BLOCK_BITS;

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire lsm_clear;
  input wire [STACKS-1:0] lsm_rx_keep;
  input wire [STACKS-1:0] lsm_rx_session;
  input wire rxu_valid_u3;
  input wire [LANES-1:0] rxu_lanes_u3;
  input wire [GROUP_BITS-1:0] rxu_data_u3;
  input wire [16*LANES-1:0] rxu_hdr_u3;
  input wire [LANES-1:0] rxu_crc_ok_u3;
  input wire rxu_resync_u3;
  input wire [LANES-1:0] rxu_pds_u3;
  output wire [7:0] rxs_expect_seq;
  output wire [STACKS-1:0] rxq_wr;
  output wire [STACKS*LANES-1:0] rxq_lanes;
  output wire [GROUP_BITS-1:0] rxq_data;
  output wire [2*LANES-1:0] rxq_protid;
  input wire [STACKS-1:0] rxq_room;
  output wire rxs_ack_valid;
  output wire rxs_ack_nak;
  output wire [7:0] rxs_ack_seq;
  output wire [3:0] rxs_nak_cnt;
  output wire rxs_ack_pend;
  output wire rxs_nak_sched;
  output wire rxs_nak_only;
  output wire [7:0] rxs_good_seq;
  input wire txf_ack_sent;
  output wire rxs_ce_crc;
  output wire rxs_ue_crc;
  output wire rxs_ce_overflow;
  output wire rxs_ue_overflow;
  output wire [15:0] rxs_err_hdr;
  output wire [3:0] rxs_crc_cnt;

  // ==========================================================================
  // Mode
  // ==========================================================================
  // The format is decoded into flops. It changes only while the datapath is
  // stopped, and the decode would otherwise sit in front of the lane logic.
  reg  rxs_fmt_f2_q;
  reg  rxs_fmt_f3_q;
  reg  rxs_fmt_f4_q;
  reg  rxs_fmt_f56_q;
  reg  rxs_fmt_raw_q;
  reg  rxs_retry_q;

  wire rxs_fmt_flit;
  wire rxs_fmt_raw;
  wire rxs_retry;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_fmt_f2_q  <= 1'b0;
      rxs_fmt_f3_q  <= 1'b0;
      rxs_fmt_f4_q  <= 1'b0;
      rxs_fmt_f56_q <= 1'b0;
      rxs_fmt_raw_q <= 1'b0;
      rxs_retry_q   <= 1'b0;
    end else begin
      rxs_fmt_f2_q  <= (cfg_fmt == BKD_FMT_68B);
      rxs_fmt_f3_q  <= (cfg_fmt == BKD_FMT_STD_END);
      rxs_fmt_f4_q  <= (cfg_fmt == BKD_FMT_STD_START);
      rxs_fmt_f56_q <= (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
      rxs_fmt_raw_q <= (cfg_fmt == BKD_FMT_RAW);
      rxs_retry_q   <= cfg_retry && (cfg_fmt != BKD_FMT_NONE) && (cfg_fmt != BKD_FMT_RAW);
    end
  end

  assign rxs_fmt_flit = rxs_fmt_f2_q || rxs_fmt_f3_q || rxs_fmt_f4_q || rxs_fmt_f56_q;
  assign rxs_fmt_raw  = rxs_fmt_raw_q;
  assign rxs_retry    = rxs_retry_q;

  // ==========================================================================
  // Sequence check
  // ==========================================================================
  wire [  LANES-1:0] rxs_lane_valid;
  wire [  LANES-1:0] rxs_stack_of;
  wire [2*LANES-1:0] rxs_protid_of;
  wire [  LANES-1:0] rxs_crc_good_of;
  wire [  LANES-1:0] rxs_crc_bad_of;
  wire [  LANES-1:0] rxs_marked_of;
  wire [  LANES-1:0] rxs_explicit_of;
  wire [  LANES-1:0] rxs_accept_of;
  wire [  LANES-1:0] rxs_dup_of;
  wire [  LANES-1:0] rxs_stray_of;
  wire [  LANES-1:0] rxs_overflow_of;
  wire [  LANES-1:0] rxs_pds_of;
  wire [  LANES-1:0] rxs_acks_of;
  wire [        7:0] rxs_expect_q;
  wire [        7:0] rxs_good_q;
  wire               rxs_known_q;
  wire               rxs_nak_sched_q;
  wire               rxs_ack_pend_q;
  wire               rxs_group;
  wire [  LANES-1:0] rxs_crc_good_live;
  wire [  LANES-1:0] rxs_crc_bad_live;
  wire [  LANES-1:0] rxs_accept_live;
  wire [  LANES-1:0] rxs_dup_live;
  wire [  LANES-1:0] rxs_stray_live;
  wire [  LANES-1:0] rxs_overflow_live;
  wire [  LANES-1:0] rxs_deliver_live;
  wire [  LANES-1:0] rxs_pds_live;
  wire [  LANES-1:0] rxs_acks_live;

  bkd_rxseq_decide #(
      .STACKS   (STACKS),
      .RDI_BYTES(RDI_BYTES)
  ) u_decide (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .lsm_clear      (lsm_clear),
      .lsm_rx_keep    (lsm_rx_keep),
      .lsm_rx_session (lsm_rx_session),
      .rxq_room       (rxq_room),
      .txf_ack_sent   (txf_ack_sent),
      .rxs_fmt_f2_q   (rxs_fmt_f2_q),
      .rxs_fmt_flit   (rxs_fmt_flit),
      .rxs_retry      (rxs_retry),
      .rxu_valid_u3   (rxu_valid_u3),
      .rxu_lanes_u3   (rxu_lanes_u3),
      .rxu_hdr_u3     (rxu_hdr_u3),
      .rxu_crc_ok_u3  (rxu_crc_ok_u3),
      .rxu_resync_u3  (rxu_resync_u3),
      .rxu_pds_u3     (rxu_pds_u3),
      .rxs_group      (rxs_group),
      .rxs_lane_valid (rxs_lane_valid),
      .rxs_stack_of   (rxs_stack_of),
      .rxs_protid_of  (rxs_protid_of),
      .rxs_crc_good_of(rxs_crc_good_live),
      .rxs_crc_bad_of (rxs_crc_bad_live),
      .rxs_marked_of  (rxs_marked_of),
      .rxs_explicit_of(rxs_explicit_of),
      .rxs_accept_of  (rxs_accept_live),
      .rxs_dup_of     (rxs_dup_live),
      .rxs_stray_of   (rxs_stray_live),
      .rxs_overflow_of(rxs_overflow_live),
      .rxs_deliver_of (rxs_deliver_live),
      .rxs_pds_of     (rxs_pds_live),
      .rxs_acks_of    (rxs_acks_live),
      .rxs_expect_q   (rxs_expect_q),
      .rxs_good_q     (rxs_good_q),
      .rxs_known_q    (rxs_known_q),
      .rxs_nak_sched_q(rxs_nak_sched_q),
      .rxs_ack_pend_q (rxs_ack_pend_q)
  );

  // The lane results of a group, as the checker reads them
  assign rxs_crc_good_of = rxs_crc_good_live & {LANES{rxs_group}};
  assign rxs_crc_bad_of  = rxs_crc_bad_live & {LANES{rxs_group}};
  assign rxs_accept_of   = rxs_accept_live & {LANES{rxs_group}};
  assign rxs_dup_of      = rxs_dup_live & {LANES{rxs_group}};
  assign rxs_stray_of    = rxs_stray_live & {LANES{rxs_group}};
  assign rxs_overflow_of = rxs_overflow_live & {LANES{rxs_group}};
  assign rxs_pds_of      = rxs_pds_live & {LANES{rxs_group}};
  assign rxs_acks_of     = rxs_acks_live & {LANES{rxs_group}};

  // Lane 0 under the names the checker reads
  wire rxs_crc_good;
  wire rxs_crc_bad;
  wire rxs_marked_nop;
  wire rxs_explicit;
  wire rxs_accept;
  wire rxs_dup;
  wire rxs_stray;
  wire rxs_overflow;

  assign rxs_crc_good   = rxs_crc_good_of[0];
  assign rxs_crc_bad    = rxs_crc_bad_of[0];
  assign rxs_marked_nop = rxs_marked_of[0];
  assign rxs_explicit   = rxs_explicit_of[0];
  assign rxs_accept     = rxs_accept_of[0];
  assign rxs_dup        = rxs_dup_of[0];
  assign rxs_stray      = rxs_stray_of[0];
  assign rxs_overflow   = rxs_overflow_of[0];

  // ==========================================================================
  // Ack and Nak to the retry buffer, error events
  // ==========================================================================
  wire        rxs_ack_valid_q;
  wire        rxs_ack_nak_q;
  wire [ 7:0] rxs_ack_seq_q;
  wire [ 3:0] rxs_nak_cnt_q;
  wire        rxs_ce_crc_q;
  wire        rxs_ue_crc_q;
  wire        rxs_ce_overflow_q;
  wire        rxs_ue_overflow_q;
  wire [15:0] rxs_err_hdr_q;
  wire [ 3:0] rxs_crc_cnt_q;

  bkd_rxseq_ack #(
      .RDI_BYTES(RDI_BYTES)
  ) u_ack (
      .lclk             (lclk),
      .rst_n            (rst_n),
      .lsm_clear        (lsm_clear),
      .rxs_retry        (rxs_retry),
      .rxs_group        (rxs_group),
      .rxu_hdr_u3       (rxu_hdr_u3),
      .rxs_acks_of      (rxs_acks_live),
      .rxs_crc_bad_of   (rxs_crc_bad_live),
      .rxs_overflow_of  (rxs_overflow_live),
      .rxs_ack_valid_q  (rxs_ack_valid_q),
      .rxs_ack_nak_q    (rxs_ack_nak_q),
      .rxs_ack_seq_q    (rxs_ack_seq_q),
      .rxs_nak_cnt_q    (rxs_nak_cnt_q),
      .rxs_ce_crc_q     (rxs_ce_crc_q),
      .rxs_ue_crc_q     (rxs_ue_crc_q),
      .rxs_ce_overflow_q(rxs_ce_overflow_q),
      .rxs_ue_overflow_q(rxs_ue_overflow_q),
      .rxs_err_hdr_q    (rxs_err_hdr_q),
      .rxs_crc_cnt_q    (rxs_crc_cnt_q)
  );

  // ==========================================================================
  // Delivery
  // ==========================================================================
  wire [      STACKS-1:0] rxq_wr_q;
  wire [STACKS*LANES-1:0] rxq_lanes_q;
  wire [  GROUP_BITS-1:0] rxq_data_q;
  wire [     2*LANES-1:0] rxq_protid_q;
  wire                    rxs_raw_overflow_q;

  // Format 1 is written to stack 0 only, so only its keep and room bits go in
  bkd_rxseq_demux #(
      .STACKS   (STACKS),
      .RDI_BYTES(RDI_BYTES)
  ) u_demux (
      .lclk              (lclk),
      .rst_n             (rst_n),
      .lsm_clear         (lsm_clear),
      .rxs_raw_keep      (lsm_rx_keep[0]),
      .rxs_raw_room      (rxq_room[0]),
      .rxs_fmt_f2_q      (rxs_fmt_f2_q),
      .rxs_fmt_f3_q      (rxs_fmt_f3_q),
      .rxs_fmt_f4_q      (rxs_fmt_f4_q),
      .rxs_fmt_f56_q     (rxs_fmt_f56_q),
      .rxs_fmt_raw       (rxs_fmt_raw),
      .rxu_valid_u3      (rxu_valid_u3),
      .rxs_group         (rxs_group),
      .rxu_lanes_u3      (rxu_lanes_u3),
      .rxu_data_u3       (rxu_data_u3),
      .rxs_stack_of      (rxs_stack_of),
      .rxs_protid_of     (rxs_protid_of),
      .rxs_deliver_of    (rxs_deliver_live),
      .rxq_wr_q          (rxq_wr_q),
      .rxq_lanes_q       (rxq_lanes_q),
      .rxq_data_q        (rxq_data_q),
      .rxq_protid_q      (rxq_protid_q),
      .rxs_raw_overflow_q(rxs_raw_overflow_q)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rxs_expect_seq  = rxs_expect_q;
  assign rxs_good_seq    = rxs_good_q;
  assign rxs_ack_pend    = rxs_ack_pend_q || rxs_nak_sched_q;
  assign rxs_nak_sched   = rxs_nak_sched_q;
  assign rxs_nak_only    = rxs_nak_sched_q && !rxs_ack_pend_q;
  assign rxs_ack_valid   = rxs_ack_valid_q;
  assign rxs_ack_nak     = rxs_ack_nak_q;
  assign rxs_ack_seq     = rxs_ack_seq_q;
  assign rxs_nak_cnt     = rxs_nak_cnt_q;
  assign rxq_wr          = rxq_wr_q;
  assign rxq_lanes       = rxq_lanes_q;
  assign rxq_data        = rxq_data_q;
  assign rxq_protid      = rxq_protid_q;
  assign rxs_ce_crc      = rxs_ce_crc_q;
  assign rxs_ue_crc      = rxs_ue_crc_q;
  assign rxs_ce_overflow = rxs_ce_overflow_q;
  assign rxs_ue_overflow = rxs_ue_overflow_q || rxs_raw_overflow_q;
  assign rxs_err_hdr     = rxs_err_hdr_q;
  assign rxs_crc_cnt     = rxs_crc_cnt_q;

  // The lane classes, the valid lanes and KNOWN are read by the checker only
  wire rxs_unused_lanes;
  assign rxs_unused_lanes = ^{rxs_explicit_of, rxs_marked_of, rxs_dup_of, rxs_accept_of,
                              rxs_stray_of, rxs_crc_good_of, rxs_crc_bad_of, rxs_overflow_of, rxs_pds_of, rxs_acks_of, rxs_crc_good,
                              rxs_crc_bad, rxs_marked_nop, rxs_explicit, rxs_accept, rxs_dup,
                              rxs_stray, rxs_overflow, rxs_lane_valid, rxs_known_q};

endmodule
