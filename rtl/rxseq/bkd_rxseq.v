// ============================================================================
// bkd_rxseq.v : placeholder ports, body to be written
// ============================================================================

module bkd_rxseq (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_start,
    lsm_clear,
    lsm_rx_keep,
    rxu_valid_u3,
    rxu_lanes_u3,
    rxu_data_u3,
    rxu_hdr_u3,
    rxu_crc_ok_u3,
    rxu_resync_u3,
    rxs_expect_seq,
    rxq_wr,
    rxq_lanes,
    rxq_data,
    rxq_protid,
    rxq_room,
    rxs_ack_valid,
    rxs_ack_nak,
    rxs_ack_seq,
    rxs_ack_pend,
    rxs_nak_sched,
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

`include "bkd_defs.vh"

  input  wire lclk;
  input  wire rst_n;
  input  wire [2:0] cfg_fmt;
  input  wire cfg_retry;
  input  wire cfg_run;
  input  wire dp_start;
  input  wire lsm_clear;
  input  wire [STACKS-1:0] lsm_rx_keep;
  input  wire rxu_valid_u3;
  input  wire [BKD_GROUP_LANES-1:0] rxu_lanes_u3;
  input  wire [BKD_GROUP_BITS-1:0] rxu_data_u3;
  input  wire [16*BKD_GROUP_LANES-1:0] rxu_hdr_u3;
  input  wire [BKD_GROUP_LANES-1:0] rxu_crc_ok_u3;
  input  wire rxu_resync_u3;
  output wire [7:0] rxs_expect_seq;
  output wire [STACKS-1:0] rxq_wr;
  output wire [BKD_GROUP_LANES-1:0] rxq_lanes;
  output wire [BKD_GROUP_BITS-1:0] rxq_data;
  output wire [2*BKD_GROUP_LANES-1:0] rxq_protid;
  input  wire [STACKS-1:0] rxq_room;
  output wire rxs_ack_valid;
  output wire rxs_ack_nak;
  output wire [7:0] rxs_ack_seq;
  output wire rxs_ack_pend;
  output wire rxs_nak_sched;
  output wire [7:0] rxs_good_seq;
  input  wire txf_ack_sent;
  output wire rxs_ce_crc;
  output wire rxs_ue_crc;
  output wire rxs_ce_overflow;
  output wire rxs_ue_overflow;
  output wire [15:0] rxs_err_hdr;
  output wire [2:0] rxs_crc_cnt;

  assign rxs_expect_seq = {8{1'b0}};
  assign rxq_wr = {STACKS{1'b0}};
  assign rxq_lanes = {BKD_GROUP_LANES{1'b0}};
  assign rxq_data = {BKD_GROUP_BITS{1'b0}};
  assign rxq_protid = {2*BKD_GROUP_LANES{1'b0}};
  assign rxs_ack_valid = {1{1'b0}};
  assign rxs_ack_nak = {1{1'b0}};
  assign rxs_ack_seq = {8{1'b0}};
  assign rxs_ack_pend = {1{1'b0}};
  assign rxs_nak_sched = {1{1'b0}};
  assign rxs_good_seq = {8{1'b0}};
  assign rxs_ce_crc = {1{1'b0}};
  assign rxs_ue_crc = {1{1'b0}};
  assign rxs_ce_overflow = {1{1'b0}};
  assign rxs_ue_overflow = {1{1'b0}};
  assign rxs_err_hdr = {16{1'b0}};
  assign rxs_crc_cnt = {3{1'b0}};

endmodule
