// ============================================================================
// bkd_rxseq_lane.v : receive sequence rules for one flit
// ============================================================================

module bkd_rxseq_lane (
    rxs_valid,
    rxs_retry,
    rxs_hdr,
    rxs_crc_ok,
    rxs_cand,
    rxs_keep_pair,
    rxs_room_pair,
    rxs_expect_in,
    rxs_good_in,
    rxs_last_in,
    rxs_known_in,
    rxs_nak_in,
    rxs_expect_out,
    rxs_good_out,
    rxs_last_out,
    rxs_known_out,
    rxs_nak_out,
    rxs_ack_set,
    rxs_stack,
    rxs_protid,
    rxs_crc_good,
    rxs_crc_bad,
    rxs_marked_nop,
    rxs_explicit,
    rxs_accept,
    rxs_dup,
    rxs_stray,
    rxs_overflow,
    rxs_deliver,
    rxs_pds_drop,
    rxs_carries_ack
);

  parameter integer STACKS = 2;

  `include "bkd_defs.vh"
  `include "bkd_rxseq.vh"

  input wire rxs_valid;
  input wire rxs_retry;
  input wire [15:0] rxs_hdr;
  input wire rxs_crc_ok;
  input wire rxs_cand;
  input wire [1:0] rxs_keep_pair;
  input wire [1:0] rxs_room_pair;
  input wire [7:0] rxs_expect_in;
  input wire [7:0] rxs_good_in;
  input wire [7:0] rxs_last_in;
  input wire rxs_known_in;
  input wire rxs_nak_in;
  output wire [7:0] rxs_expect_out;
  output wire [7:0] rxs_good_out;
  output wire [7:0] rxs_last_out;
  output wire rxs_known_out;
  output wire rxs_nak_out;
  output wire rxs_ack_set;
  output wire rxs_stack;
  output wire [1:0] rxs_protid;
  output wire rxs_crc_good;
  output wire rxs_crc_bad;
  output wire rxs_marked_nop;
  output wire rxs_explicit;
  output wire rxs_accept;
  output wire rxs_dup;
  output wire rxs_stray;
  output wire rxs_overflow;
  output wire rxs_deliver;
  output wire rxs_pds_drop;
  output wire rxs_carries_ack;

  // ==========================================================================
  // Header fields
  // ==========================================================================
  wire [7:0] rxs_b0;
  wire [7:0] rxs_b1;
  wire [1:0] rxs_cmd;
  wire [7:0] rxs_seq_field;
  wire       rxs_nop;

  assign rxs_b0 = rxs_hdr[7:0];
  assign rxs_b1 = rxs_hdr[15:8];
  assign rxs_protid = rxs_b0[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO];
  assign rxs_stack = rxs_b0[BKD_HB0_STACK];
  assign rxs_cmd = rxs_b1[BKD_HB1_CMD_HI:BKD_HB1_CMD_LO];
  assign rxs_seq_field = {
    rxs_b0[BKD_HB0_SEQHI_HI:BKD_HB0_SEQHI_LO], rxs_b1[BKD_HB1_SEQLO_HI:BKD_HB1_SEQLO_LO]
  };
  assign rxs_nop = (rxs_protid == BKD_PROTID_ADAPTER);
  assign rxs_marked_nop = rxs_nop && rxs_stack;

  // ==========================================================================
  // PDS candidate
  // ==========================================================================
  // With retry on, two of the four PDS conditions make a PDS, the fourth
  // taken against E after the flits ahead of this one. With retry off every
  // candidate is a PDS.
  wire [2:0] rxs_pds_hits;
  wire       rxs_pds_seq;
  wire       rxs_pds;
  wire       rxs_cand_bad;

  assign rxs_pds_seq = (rxs_cmd == BKD_CMD_PDS) && (rxs_seq_field == rxs_expect_in);
  assign rxs_pds_hits = {2'b00, rxs_b0[BKD_HB0_PDS]} + {2'b00, rxs_b1[BKD_HB1_PDSMK_HI]} +
                        {2'b00, rxs_b1[BKD_HB1_PDSMK_LO]} + {2'b00, rxs_pds_seq};
  assign rxs_pds = rxs_valid && rxs_cand && (!rxs_retry || (rxs_pds_hits >= 3'd2));
  assign rxs_cand_bad = rxs_valid && rxs_cand && !rxs_pds;
  assign rxs_pds_drop = rxs_pds;

  // ==========================================================================
  // Flit classes
  // ==========================================================================
  wire       rxs_payload;
  wire       rxs_numbered;
  wire [7:0] rxs_number;
  wire [7:0] rxs_behind;
  wire       rxs_in_seq;
  wire       rxs_stack_ok;
  wire       rxs_keep;
  wire       rxs_room;
  wire       rxs_repeat;
  wire       rxs_lose;

  assign rxs_crc_good = rxs_valid && !rxs_cand && rxs_crc_ok;
  assign rxs_crc_bad = (rxs_valid && !rxs_cand && !rxs_crc_ok) || rxs_cand_bad;
  assign rxs_payload = rxs_crc_good && !rxs_nop;
  assign rxs_carries_ack = rxs_crc_good && rxs_retry &&
                           ((rxs_cmd == BKD_CMD_ACK) || (rxs_cmd == BKD_CMD_NAK));

  assign rxs_explicit = (rxs_cmd == BKD_CMD_EXPLICIT);
  assign rxs_numbered = rxs_explicit || (rxs_carries_ack && rxs_known_in);
  assign rxs_number = rxs_explicit ? rxs_seq_field : seq_inc(rxs_last_in);
  assign rxs_behind = seq_dist(rxs_expect_in, rxs_number);

  assign rxs_in_seq = rxs_payload && rxs_numbered && (rxs_number == rxs_expect_in);
  assign rxs_dup = rxs_payload && rxs_numbered && (rxs_behind != 8'd0) &&
                   (rxs_behind <= RXS_DUP_SPAN);
  assign rxs_stray = rxs_payload && !rxs_in_seq && !rxs_dup;

  // Flits of a stack that is not kept, or not built, are acknowledged and
  // dropped. Any payload flit for a kept stack without room counts as lost,
  // whatever its number.
  assign rxs_stack_ok = !rxs_stack || (STACKS > 1);
  assign rxs_keep = rxs_stack_ok && rxs_keep_pair[rxs_stack];
  assign rxs_room = rxs_room_pair[rxs_stack];

  assign rxs_overflow = rxs_payload && rxs_keep && !rxs_room;
  assign rxs_accept = rxs_in_seq && !rxs_overflow;
  assign rxs_repeat = rxs_dup && !rxs_overflow;
  assign rxs_deliver = rxs_keep && !rxs_overflow && (rxs_retry ? rxs_in_seq : rxs_payload);
  assign rxs_lose = rxs_retry && (rxs_crc_bad || rxs_overflow || rxs_stray);

  // ==========================================================================
  // State after this flit
  // ==========================================================================
  assign rxs_expect_out = (rxs_accept && rxs_retry) ? seq_inc(rxs_expect_in) : rxs_expect_in;
  assign rxs_good_out = (rxs_accept && rxs_retry) ? rxs_number : rxs_good_in;
  assign rxs_last_out = ((rxs_accept || rxs_repeat) && rxs_retry) ? rxs_number : rxs_last_in;
  assign rxs_known_out = ((rxs_accept || rxs_repeat) && rxs_retry) ? 1'b1 :
                         (rxs_lose || rxs_pds) ? 1'b0 : rxs_known_in;
  assign rxs_nak_out = (rxs_accept && rxs_retry) ? 1'b0 : rxs_lose ? 1'b1 : rxs_nak_in;
  assign rxs_ack_set = rxs_retry && (rxs_accept || rxs_repeat || (rxs_crc_good && rxs_marked_nop));

endmodule
