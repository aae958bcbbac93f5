// ============================================================================
// equiv_rxseq_split.sv : bkd_rxseq against its reference copy
// ============================================================================

`include "bkd_defs.vh"

module equiv_rxseq_split #(
    parameter int STACKS = 2
) (
    input logic                          lclk,
    input logic                          rst_n,
    input logic [                   2:0] cfg_fmt,
    input logic                          cfg_retry,
    input logic                          lsm_clear,
    input logic [            STACKS-1:0] lsm_rx_keep,
    input logic [            STACKS-1:0] lsm_rx_session,
    input logic                          rxu_valid_u3,
    input logic [   BKD_GROUP_LANES-1:0] rxu_lanes_u3,
    input logic [    BKD_GROUP_BITS-1:0] rxu_data_u3,
    input logic [16*BKD_GROUP_LANES-1:0] rxu_hdr_u3,
    input logic [   BKD_GROUP_LANES-1:0] rxu_crc_ok_u3,
    input logic                          rxu_resync_u3,
    input logic [   BKD_GROUP_LANES-1:0] rxu_pds_u3,
    input logic [            STACKS-1:0] rxq_room,
    input logic                          txf_ack_sent
);

  localparam int LANES = BKD_GROUP_LANES;

  // ==========================================================================
  // Copies, index 0 the reference and 1 the current
  // ==========================================================================
  logic [               7:0] expect_seq[2];
  logic [        STACKS-1:0] wr        [2];
  logic [  STACKS*LANES-1:0] lanes     [2];
  logic [BKD_GROUP_BITS-1:0] data      [2];
  logic [       2*LANES-1:0] protid    [2];
  logic                      ack_valid [2];
  logic                      ack_nak   [2];
  logic [               7:0] ack_seq   [2];
  logic [               2:0] nak_cnt   [2];
  logic                      ack_pend  [2];
  logic                      nak_sched [2];
  logic [               7:0] good_seq  [2];
  logic                      ce_crc    [2];
  logic                      ue_crc    [2];
  logic                      ce_over   [2];
  logic                      ue_over   [2];
  logic [              15:0] err_hdr   [2];
  logic [               2:0] crc_cnt   [2];

  `define RXSEQ_SPLIT_PORTS(copy) \
      .lclk           (lclk), \
      .rst_n          (rst_n), \
      .cfg_fmt        (cfg_fmt), \
      .cfg_retry      (cfg_retry), \
      .lsm_clear      (lsm_clear), \
      .lsm_rx_keep    (lsm_rx_keep), \
      .lsm_rx_session (lsm_rx_session), \
      .rxu_valid_u3   (rxu_valid_u3), \
      .rxu_lanes_u3   (rxu_lanes_u3), \
      .rxu_data_u3    (rxu_data_u3), \
      .rxu_hdr_u3     (rxu_hdr_u3), \
      .rxu_crc_ok_u3  (rxu_crc_ok_u3), \
      .rxu_resync_u3  (rxu_resync_u3), \
      .rxu_pds_u3     (rxu_pds_u3), \
      .rxs_expect_seq (expect_seq[copy]), \
      .rxq_wr         (wr[copy]), \
      .rxq_lanes      (lanes[copy]), \
      .rxq_data       (data[copy]), \
      .rxq_protid     (protid[copy]), \
      .rxq_room       (rxq_room), \
      .rxs_ack_valid  (ack_valid[copy]), \
      .rxs_ack_nak    (ack_nak[copy]), \
      .rxs_ack_seq    (ack_seq[copy]), \
      .rxs_nak_cnt    (nak_cnt[copy]), \
      .rxs_ack_pend   (ack_pend[copy]), \
      .rxs_nak_sched  (nak_sched[copy]), \
      .rxs_good_seq   (good_seq[copy]), \
      .txf_ack_sent   (txf_ack_sent), \
      .rxs_ce_crc     (ce_crc[copy]), \
      .rxs_ue_crc     (ue_crc[copy]), \
      .rxs_ce_overflow(ce_over[copy]), \
      .rxs_ue_overflow(ue_over[copy]), \
      .rxs_err_hdr    (err_hdr[copy]), \
      .rxs_crc_cnt    (crc_cnt[copy])

  bkd_rxseq_reference #(.STACKS(STACKS)) u_reference (`RXSEQ_SPLIT_PORTS(0));
  bkd_rxseq #(.STACKS(STACKS)) u_current (`RXSEQ_SPLIT_PORTS(1));

  `undef RXSEQ_SPLIT_PORTS

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  // rxq_data has no reset, so both copies power up with the same data word
  logic started = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_reference.u_demux.rxq_data_q == u_current.u_demux.rxq_data_q);
    end
  end

  // ==========================================================================
  // Unit ports
  // ==========================================================================
  always_comb begin
    assert (expect_seq[0] == expect_seq[1]);
    assert (wr[0] == wr[1]);
    assert (lanes[0] == lanes[1]);
    assert (data[0] == data[1]);
    assert (protid[0] == protid[1]);
    assert (ack_valid[0] == ack_valid[1]);
    assert (ack_nak[0] == ack_nak[1]);
    assert (ack_seq[0] == ack_seq[1]);
    assert (nak_cnt[0] == nak_cnt[1]);
    assert (ack_pend[0] == ack_pend[1]);
    assert (nak_sched[0] == nak_sched[1]);
    assert (good_seq[0] == good_seq[1]);
    assert (ce_crc[0] == ce_crc[1]);
    assert (ue_crc[0] == ue_crc[1]);
    assert (ce_over[0] == ce_over[1]);
    assert (ue_over[0] == ue_over[1]);
    assert (err_hdr[0] == err_hdr[1]);
    assert (crc_cnt[0] == crc_cnt[1]);
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Every register of the reference is matched with its copy. The window
  // registers of the current decision have no counterpart and are left out.
  // E is never 0 after reset.
  always_comb begin
    assert (u_reference.u_decide.rxs_expect_q != 8'd0);

    assert (u_reference.rxs_fmt_f2_q == u_current.rxs_fmt_f2_q);
    assert (u_reference.rxs_fmt_f3_q == u_current.rxs_fmt_f3_q);
    assert (u_reference.rxs_fmt_f4_q == u_current.rxs_fmt_f4_q);
    assert (u_reference.rxs_fmt_f56_q == u_current.rxs_fmt_f56_q);
    assert (u_reference.rxs_fmt_raw_q == u_current.rxs_fmt_raw_q);
    assert (u_reference.rxs_retry_q == u_current.rxs_retry_q);

    assert (u_reference.u_decide.rxs_expect_q == u_current.u_decide.rxs_expect_q);
    assert (u_reference.u_decide.rxs_good_q == u_current.u_decide.rxs_good_q);
    assert (u_reference.u_decide.rxs_last_q == u_current.u_decide.rxs_last_q);
    assert (u_reference.u_decide.rxs_known_q == u_current.u_decide.rxs_known_q);
    assert (u_reference.u_decide.rxs_nak_sched_q == u_current.u_decide.rxs_nak_sched_q);
    assert (u_reference.u_decide.rxs_ack_pend_q == u_current.u_decide.rxs_ack_pend_q);
    assert (u_reference.u_decide.rxs_good_sent_q == u_current.u_decide.rxs_good_sent_q);

    assert (u_reference.u_ack.rxs_ack_valid_q == u_current.u_ack.rxs_ack_valid_q);
    assert (u_reference.u_ack.rxs_ack_nak_q == u_current.u_ack.rxs_ack_nak_q);
    assert (u_reference.u_ack.rxs_ack_seq_q == u_current.u_ack.rxs_ack_seq_q);
    assert (u_reference.u_ack.rxs_nak_cnt_q == u_current.u_ack.rxs_nak_cnt_q);
    assert (u_reference.u_ack.rxs_ce_crc_q == u_current.u_ack.rxs_ce_crc_q);
    assert (u_reference.u_ack.rxs_ue_crc_q == u_current.u_ack.rxs_ue_crc_q);
    assert (u_reference.u_ack.rxs_ce_overflow_q == u_current.u_ack.rxs_ce_overflow_q);
    assert (u_reference.u_ack.rxs_ue_overflow_q == u_current.u_ack.rxs_ue_overflow_q);
    assert (u_reference.u_ack.rxs_err_hdr_q == u_current.u_ack.rxs_err_hdr_q);
    assert (u_reference.u_ack.rxs_crc_cnt_q == u_current.u_ack.rxs_crc_cnt_q);
    assert (u_reference.u_ack.rxs_ce_crc_s1 == u_current.u_ack.rxs_ce_crc_s1);
    assert (u_reference.u_ack.rxs_ue_crc_s1 == u_current.u_ack.rxs_ue_crc_s1);
    assert (u_reference.u_ack.rxs_ce_overflow_s1 == u_current.u_ack.rxs_ce_overflow_s1);
    assert (u_reference.u_ack.rxs_ue_overflow_s1 == u_current.u_ack.rxs_ue_overflow_s1);
    assert (u_reference.u_ack.rxs_err_hit_s1 == (|u_current.u_ack.rxs_err_lanes_s1));
    assert (!u_reference.u_ack.rxs_err_hit_s1 ||
            u_reference.u_ack.rxs_err_first_s1 == u_current.u_ack.rxs_err_first);

    assert (u_reference.u_demux.rxq_wr_q == u_current.u_demux.rxq_wr_q);
    assert (u_reference.u_demux.rxq_lanes_q == u_current.u_demux.rxq_lanes_q);
    assert (u_reference.u_demux.rxq_data_q == u_current.u_demux.rxq_data_q);
    assert (u_reference.u_demux.rxq_protid_q == u_current.u_demux.rxq_protid_q);
    assert (u_reference.u_demux.rxs_raw_overflow_q == u_current.u_demux.rxs_raw_overflow_q);
  end

endmodule
