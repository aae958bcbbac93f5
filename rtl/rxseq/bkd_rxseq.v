// ============================================================================
// bkd_rxseq.v : receive sequence check and delivery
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
  `include "bkd_rxseq.vh"

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire cfg_run;
  input wire dp_start;
  input wire lsm_clear;
  input wire [STACKS-1:0] lsm_rx_keep;
  input wire rxu_valid_u3;
  input wire [BKD_GROUP_LANES-1:0] rxu_lanes_u3;
  input wire [BKD_GROUP_BITS-1:0] rxu_data_u3;
  input wire [16*BKD_GROUP_LANES-1:0] rxu_hdr_u3;
  input wire [BKD_GROUP_LANES-1:0] rxu_crc_ok_u3;
  input wire rxu_resync_u3;
  input wire [BKD_GROUP_LANES-1:0] rxu_pds_u3;
  output wire [7:0] rxs_expect_seq;
  output wire [STACKS-1:0] rxq_wr;
  output wire [STACKS*BKD_GROUP_LANES-1:0] rxq_lanes;
  output wire [BKD_GROUP_BITS-1:0] rxq_data;
  output wire [2*BKD_GROUP_LANES-1:0] rxq_protid;
  input wire [STACKS-1:0] rxq_room;
  output wire rxs_ack_valid;
  output wire rxs_ack_nak;
  output wire [7:0] rxs_ack_seq;
  output wire rxs_ack_pend;
  output wire rxs_nak_sched;
  output wire [7:0] rxs_good_seq;
  input wire txf_ack_sent;
  output wire rxs_ce_crc;
  output wire rxs_ue_crc;
  output wire rxs_ce_overflow;
  output wire rxs_ue_overflow;
  output wire [15:0] rxs_err_hdr;
  output wire [2:0] rxs_crc_cnt;

  // ==========================================================================
  // Mode
  // ==========================================================================
  wire rxs_fmt_256;
  wire rxs_fmt_raw;
  wire rxs_retry;

  assign rxs_fmt_256 = (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
                       (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
  assign rxs_fmt_raw = (cfg_fmt == BKD_FMT_RAW);
  assign rxs_retry = cfg_retry && rxs_fmt_256;

  // ==========================================================================
  // Header of the flit in lane 0
  // ==========================================================================
  wire [7:0] rxs_hdr_b0;
  wire [7:0] rxs_hdr_b1;
  wire [1:0] rxs_protid;
  wire       rxs_stack_bit;
  wire [1:0] rxs_cmd;
  wire [7:0] rxs_seq_field;
  wire       rxs_nop;
  wire       rxs_marked_nop;

  assign rxs_hdr_b0 = rxu_hdr_u3[7:0];
  assign rxs_hdr_b1 = rxu_hdr_u3[15:8];
  assign rxs_protid = rxs_hdr_b0[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO];
  assign rxs_stack_bit = rxs_hdr_b0[BKD_HB0_STACK];
  assign rxs_cmd = rxs_hdr_b1[BKD_HB1_CMD_HI:BKD_HB1_CMD_LO];
  assign rxs_seq_field = {
    rxs_hdr_b0[BKD_HB0_SEQHI_HI:BKD_HB0_SEQHI_LO], rxs_hdr_b1[BKD_HB1_SEQLO_HI:BKD_HB1_SEQLO_LO]
  };
  assign rxs_nop = (rxs_protid == BKD_PROTID_ADAPTER);
  assign rxs_marked_nop = rxs_nop && rxs_stack_bit;

  // The other lanes carry 68-byte flits, and PDS headers were dropped before
  // this stage.
  wire rxs_unused_fields;
  assign rxs_unused_fields = ^{
    rxu_hdr_u3[16*BKD_GROUP_LANES-1:16],
    rxu_crc_ok_u3[BKD_GROUP_LANES-1:1],
    rxs_hdr_b1[BKD_HB1_PDSMK_HI:BKD_HB1_PDSMK_LO]
  };

  // ==========================================================================
  // Flit classes
  // ==========================================================================
  reg  [7:0] rxs_expect_q;
  reg  [7:0] rxs_good_q;
  reg  [7:0] rxs_last_q;
  reg        rxs_known_q;
  reg        rxs_nak_sched_q;
  reg        rxs_ack_pend_q;

  wire       rxs_flit;
  wire       rxs_crc_bad;
  wire       rxs_crc_good;
  wire       rxs_payload;
  wire       rxs_carries_ack;
  wire       rxs_known;
  wire       rxs_explicit;
  wire       rxs_numbered;
  wire [7:0] rxs_number;
  wire [7:0] rxs_behind;
  wire       rxs_in_seq;
  wire       rxs_dup;
  wire       rxs_stray;
  wire       rxs_stack_ok;
  wire [1:0] rxs_keep_pair;
  wire [1:0] rxs_room_pair;
  wire       rxs_keep;
  wire       rxs_room;
  wire       rxs_overflow;
  wire       rxs_accept;
  wire       rxs_repeat;
  wire       rxs_deliver;

  assign rxs_flit = rxu_valid_u3 && rxu_lanes_u3[0] && cfg_run && rxs_fmt_256;
  assign rxs_crc_bad = rxs_flit && !rxu_crc_ok_u3[0];
  assign rxs_crc_good = rxs_flit && rxu_crc_ok_u3[0];
  assign rxs_payload = rxs_crc_good && !rxs_nop;
  assign rxs_carries_ack = rxs_crc_good && rxs_retry &&
                           ((rxs_cmd == BKD_CMD_ACK) || (rxs_cmd == BKD_CMD_NAK));

  // A resync in the same cycle is taken ahead of the flit, so an implicit
  // number is never inferred across it.
  assign rxs_known = rxs_known_q && !rxu_resync_u3 && !dp_start;
  assign rxs_explicit = (rxs_cmd == BKD_CMD_EXPLICIT);
  assign rxs_numbered = rxs_explicit || (rxs_carries_ack && rxs_known);
  assign rxs_number = rxs_explicit ? rxs_seq_field : seq_inc(rxs_last_q);
  assign rxs_behind = seq_dist(rxs_expect_q, rxs_number);

  assign rxs_in_seq = rxs_payload && rxs_numbered && (rxs_number == rxs_expect_q);
  assign rxs_dup = rxs_payload && rxs_numbered && (rxs_behind != 8'd0) &&
                   (rxs_behind <= RXS_DUP_SPAN);
  assign rxs_stray = rxs_payload && !rxs_in_seq && !rxs_dup;

  // Flits of a stack that is not kept, or not built, are acknowledged and
  // dropped.
  assign rxs_stack_ok = (rxs_stack_bit == 1'b0) || (STACKS > 1);
  assign rxs_keep_pair = {lsm_rx_keep[STACKS-1], lsm_rx_keep[0]};
  assign rxs_room_pair = {rxq_room[STACKS-1], rxq_room[0]};
  assign rxs_keep = rxs_stack_ok && rxs_keep_pair[rxs_stack_bit];
  assign rxs_room = rxs_room_pair[rxs_stack_bit];

  // Any payload flit for a kept stack without room counts as lost, whatever
  // its number.
  assign rxs_overflow = rxs_payload && rxs_keep && !rxs_room;
  assign rxs_accept = rxs_in_seq && !rxs_overflow;
  assign rxs_repeat = rxs_dup && !rxs_overflow;
  assign rxs_deliver = rxs_keep && !rxs_overflow && (rxs_retry ? rxs_in_seq : rxs_payload);

  // ==========================================================================
  // Sequence state
  // ==========================================================================
  wire rxs_lose;

  assign rxs_lose = rxs_retry && (rxs_crc_bad || rxs_overflow || rxs_stray);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_expect_q    <= BKD_SEQ_FIRST;
      rxs_good_q      <= 8'd0;
      rxs_last_q      <= 8'd0;
      rxs_known_q     <= 1'b0;
      rxs_nak_sched_q <= 1'b0;
      rxs_ack_pend_q  <= 1'b0;
    end else if (lsm_clear) begin
      rxs_expect_q    <= BKD_SEQ_FIRST;
      rxs_good_q      <= 8'd0;
      rxs_last_q      <= 8'd0;
      rxs_known_q     <= 1'b0;
      rxs_nak_sched_q <= 1'b0;
      rxs_ack_pend_q  <= 1'b0;
    end else begin
      if (rxs_accept && rxs_retry) begin
        rxs_expect_q <= seq_inc(rxs_expect_q);
        rxs_good_q   <= rxs_number;
      end

      if ((rxs_accept || rxs_repeat) && rxs_retry) begin
        rxs_last_q  <= rxs_number;
        rxs_known_q <= 1'b1;
      end else if (rxs_lose) begin
        rxs_known_q <= 1'b0;
      end else begin
        rxs_known_q <= rxs_known;
      end

      if (rxs_accept && rxs_retry) begin
        rxs_nak_sched_q <= 1'b0;
      end else if (rxs_lose) begin
        rxs_nak_sched_q <= 1'b1;
      end

      if (rxs_retry && (rxs_accept || rxs_repeat || (rxs_crc_good && rxs_marked_nop))) begin
        rxs_ack_pend_q <= 1'b1;
      end else if (txf_ack_sent) begin
        rxs_ack_pend_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ack and Nak to the retry buffer, error events
  // ==========================================================================
  reg        rxs_ack_valid_q;
  reg        rxs_ack_nak_q;
  reg [ 7:0] rxs_ack_seq_q;
  reg        rxs_ce_crc_q;
  reg        rxs_ue_crc_q;
  reg        rxs_ce_overflow_q;
  reg        rxs_ue_overflow_q;
  reg [15:0] rxs_err_hdr_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_ack_valid_q   <= 1'b0;
      rxs_ack_nak_q     <= 1'b0;
      rxs_ack_seq_q     <= 8'd0;
      rxs_ce_crc_q      <= 1'b0;
      rxs_ue_crc_q      <= 1'b0;
      rxs_ce_overflow_q <= 1'b0;
      rxs_ue_overflow_q <= 1'b0;
      rxs_err_hdr_q     <= 16'd0;
    end else begin
      rxs_ack_valid_q   <= rxs_carries_ack && !lsm_clear;
      rxs_ack_nak_q     <= rxs_cmd[0];
      rxs_ack_seq_q     <= rxs_seq_field;
      rxs_ce_crc_q      <= rxs_crc_bad && rxs_retry;
      rxs_ue_crc_q      <= rxs_crc_bad && !rxs_retry;
      rxs_ce_overflow_q <= rxs_overflow && rxs_retry;
      rxs_ue_overflow_q <= rxs_overflow && !rxs_retry;
      if (rxs_crc_bad || rxs_overflow) begin
        rxs_err_hdr_q <= rxu_hdr_u3[15:0];
      end
    end
  end

  // ==========================================================================
  // Delivery
  // ==========================================================================
  // Adapter bytes are cleared for the protocol layer: header, CRC and the
  // reserved tail of Formats 3 and 4. Header byte 0 keeps its protocol
  // identifier bits.
  wire [BKD_GROUP_BITS-1:0] rxs_mask_std_end;
  wire [BKD_GROUP_BITS-1:0] rxs_mask_std_start;
  wire [BKD_GROUP_BITS-1:0] rxs_mask_lat;
  wire [BKD_GROUP_BITS-1:0] rxs_byte_mask;

  genvar byte_index;
  generate
    for (
        byte_index = 0; byte_index < BKD_GROUP_BITS / 8; byte_index = byte_index + 1
    ) begin : g_mask
      assign rxs_mask_std_end[byte_index*8+:8]   = mask_std_end(byte_index);
      assign rxs_mask_std_start[byte_index*8+:8] = mask_std_start(byte_index);
      assign rxs_mask_lat[byte_index*8+:8]       = mask_lat(byte_index);
    end
  endgenerate

  assign rxs_byte_mask = (cfg_fmt == BKD_FMT_STD_END) ? rxs_mask_std_end :
                         (cfg_fmt == BKD_FMT_STD_START) ? rxs_mask_std_start :
                         ((cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL)) ?
                         rxs_mask_lat : {BKD_GROUP_BITS{1'b1}};

  wire                      rxs_raw;
  wire                      rxs_raw_overflow;
  wire                      rxs_write;
  wire [        STACKS-1:0] rxs_write_stack;
  wire [BKD_GROUP_BITS-1:0] rxs_data_out;

  assign rxs_raw            = rxu_valid_u3 && cfg_run && rxs_fmt_raw && lsm_rx_keep[0];
  assign rxs_raw_overflow   = rxs_raw && !rxq_room[0];
  assign rxs_write          = (rxs_deliver || (rxs_raw && rxq_room[0])) && !lsm_clear;
  assign rxs_data_out       = rxu_data_u3 & rxs_byte_mask;

  assign rxs_write_stack[0] = rxs_write && (rxs_fmt_raw || !rxs_stack_bit);
  generate
    if (STACKS > 1) begin : g_write
      assign rxs_write_stack[1] = rxs_write && !rxs_fmt_raw && rxs_stack_bit;
    end
  endgenerate

  reg [           STACKS-1:0] rxq_wr_q;
  reg [  BKD_GROUP_LANES-1:0] rxq_lanes_q;
  reg [   BKD_GROUP_BITS-1:0] rxq_data_q;
  reg [2*BKD_GROUP_LANES-1:0] rxq_protid_q;
  reg                         rxs_raw_overflow_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_wr_q           <= {STACKS{1'b0}};
      rxq_lanes_q        <= {BKD_GROUP_LANES{1'b0}};
      rxq_protid_q       <= {2 * BKD_GROUP_LANES{1'b0}};
      rxs_raw_overflow_q <= 1'b0;
    end else begin
      rxq_wr_q           <= rxs_write_stack;
      rxs_raw_overflow_q <= rxs_raw_overflow;
      if (rxs_write) begin
        rxq_lanes_q  <= rxs_fmt_raw ? rxu_lanes_u3 : {BKD_GROUP_LANES{1'b1}};
        rxq_protid_q <= {BKD_GROUP_LANES{rxs_protid}};
      end
    end
  end

  // The data register loads with every group, to keep the sequence decision
  // off its 2048 enables. It is read only with rxq_wr.
  always @(posedge lclk) begin
    if (rxu_valid_u3) begin
      rxq_data_q <= rxs_data_out;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rxs_expect_seq  = rxs_expect_q;
  assign rxs_good_seq    = rxs_good_q;
  assign rxs_ack_pend    = rxs_ack_pend_q || rxs_nak_sched_q;
  assign rxs_nak_sched   = rxs_nak_sched_q;
  assign rxs_ack_valid   = rxs_ack_valid_q;
  assign rxs_ack_nak     = rxs_ack_nak_q;
  assign rxs_ack_seq     = rxs_ack_seq_q;
  assign rxq_wr          = rxq_wr_q;
  assign rxq_lanes       = {STACKS{rxq_lanes_q}};
  assign rxq_data        = rxq_data_q;
  assign rxq_protid      = rxq_protid_q;
  assign rxs_ce_crc      = rxs_ce_crc_q;
  assign rxs_ue_crc      = rxs_ue_crc_q;
  assign rxs_ce_overflow = rxs_ce_overflow_q;
  assign rxs_ue_overflow = rxs_ue_overflow_q || rxs_raw_overflow_q;
  assign rxs_err_hdr     = rxs_err_hdr_q;
  assign rxs_crc_cnt     = {2'b00, rxs_ce_crc_q || rxs_ue_crc_q};

  (* unused *) wire rxs_unused_pds = ^rxu_pds_u3;

endmodule
