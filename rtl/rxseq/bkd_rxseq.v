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
    rxs_nak_cnt,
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

  localparam integer LANES = BKD_GROUP_LANES;

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire cfg_run;
  input wire dp_start;
  input wire lsm_clear;
  input wire [STACKS-1:0] lsm_rx_keep;
  input wire rxu_valid_u3;
  input wire [LANES-1:0] rxu_lanes_u3;
  input wire [BKD_GROUP_BITS-1:0] rxu_data_u3;
  input wire [16*LANES-1:0] rxu_hdr_u3;
  input wire [LANES-1:0] rxu_crc_ok_u3;
  input wire rxu_resync_u3;
  input wire [LANES-1:0] rxu_pds_u3;
  output wire [7:0] rxs_expect_seq;
  output wire [STACKS-1:0] rxq_wr;
  output wire [STACKS*LANES-1:0] rxq_lanes;
  output wire [BKD_GROUP_BITS-1:0] rxq_data;
  output wire [2*LANES-1:0] rxq_protid;
  input wire [STACKS-1:0] rxq_room;
  output wire rxs_ack_valid;
  output wire rxs_ack_nak;
  output wire [7:0] rxs_ack_seq;
  output wire [2:0] rxs_nak_cnt;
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

  genvar lane;
  integer pick;

  // ==========================================================================
  // Mode
  // ==========================================================================
  // The format is decoded into flops. It changes only while the datapath is
  // stopped, and the decode would otherwise sit in front of the lane logic.
  reg     rxs_fmt_f2_q;
  reg     rxs_fmt_f3_q;
  reg     rxs_fmt_f4_q;
  reg     rxs_fmt_f56_q;
  reg     rxs_fmt_raw_q;
  reg     rxs_retry_q;

  wire    rxs_fmt_flit;
  wire    rxs_fmt_raw;
  wire    rxs_retry;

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
  // Sequence state
  // ==========================================================================
  reg  [        7:0] rxs_expect_q;
  reg  [        7:0] rxs_good_q;
  reg  [        7:0] rxs_last_q;
  reg                rxs_known_q;
  reg                rxs_nak_sched_q;
  reg                rxs_ack_pend_q;
  reg  [        7:0] rxs_good_sent_q;

  // ==========================================================================
  // Lanes in stream order
  // ==========================================================================
  // A 256-byte flit is handled in lane 0, and a resync is taken ahead of it.
  // In Format 2 each lane is a flit, each lane starts from the state the
  // lanes ahead of it left, and a resync takes effect after the last lane.
  wire [  LANES-1:0] rxs_lane_valid;
  wire [8*LANES+7:0] rxs_expect_chain;
  wire [8*LANES+7:0] rxs_good_chain;
  wire [8*LANES+7:0] rxs_last_chain;
  wire [    LANES:0] rxs_known_chain;
  wire [    LANES:0] rxs_nak_chain;
  wire [  LANES-1:0] rxs_ack_set;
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
  wire [  LANES-1:0] rxs_deliver_of;
  wire [  LANES-1:0] rxs_pds_of;
  wire [  LANES-1:0] rxs_acks_of;
  wire [        1:0] rxs_keep_pair;
  wire [        1:0] rxs_room_pair;
  wire               rxs_group;

  assign rxs_group             = rxu_valid_u3 && cfg_run && rxs_fmt_flit;
  assign rxs_keep_pair         = {lsm_rx_keep[STACKS-1], lsm_rx_keep[0]};
  assign rxs_room_pair         = {rxq_room[STACKS-1], rxq_room[0]};

  assign rxs_expect_chain[7:0] = rxs_expect_q;
  assign rxs_good_chain[7:0]   = rxs_good_q;
  assign rxs_last_chain[7:0]   = rxs_last_q;
  assign rxs_known_chain[0]    = rxs_known_q && !dp_start && (rxs_fmt_f2_q || !rxu_resync_u3);
  assign rxs_nak_chain[0]      = rxs_nak_sched_q;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign rxs_lane_valid[lane] = rxs_group && rxu_lanes_u3[lane] &&
                                    (rxs_fmt_f2_q || (lane == 0));

      bkd_rxseq_lane #(
          .STACKS(STACKS)
      ) u_lane (
          .rxs_valid      (rxs_lane_valid[lane]),
          .rxs_retry      (rxs_retry),
          .rxs_hdr        (rxu_hdr_u3[16*lane+:16]),
          .rxs_crc_ok     (rxu_crc_ok_u3[lane]),
          .rxs_cand       (rxs_fmt_f2_q && rxu_pds_u3[lane]),
          .rxs_keep_pair  (rxs_keep_pair),
          .rxs_room_pair  (rxs_room_pair),
          .rxs_expect_in  (rxs_expect_chain[8*lane+:8]),
          .rxs_good_in    (rxs_good_chain[8*lane+:8]),
          .rxs_last_in    (rxs_last_chain[8*lane+:8]),
          .rxs_known_in   (rxs_known_chain[lane]),
          .rxs_nak_in     (rxs_nak_chain[lane]),
          .rxs_expect_out (rxs_expect_chain[8*lane+8+:8]),
          .rxs_good_out   (rxs_good_chain[8*lane+8+:8]),
          .rxs_last_out   (rxs_last_chain[8*lane+8+:8]),
          .rxs_known_out  (rxs_known_chain[lane+1]),
          .rxs_nak_out    (rxs_nak_chain[lane+1]),
          .rxs_ack_set    (rxs_ack_set[lane]),
          .rxs_stack      (rxs_stack_of[lane]),
          .rxs_protid     (rxs_protid_of[2*lane+:2]),
          .rxs_crc_good   (rxs_crc_good_of[lane]),
          .rxs_crc_bad    (rxs_crc_bad_of[lane]),
          .rxs_marked_nop (rxs_marked_of[lane]),
          .rxs_explicit   (rxs_explicit_of[lane]),
          .rxs_accept     (rxs_accept_of[lane]),
          .rxs_dup        (rxs_dup_of[lane]),
          .rxs_stray      (rxs_stray_of[lane]),
          .rxs_overflow   (rxs_overflow_of[lane]),
          .rxs_deliver    (rxs_deliver_of[lane]),
          .rxs_pds_drop   (rxs_pds_of[lane]),
          .rxs_carries_ack(rxs_acks_of[lane])
      );
    end
  endgenerate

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
  // State update
  // ==========================================================================
  wire rxs_ack_any;
  wire rxs_ack_done;

  assign rxs_ack_any  = |rxs_ack_set;

  // The formatter takes G one cycle before txf_ack_sent. An Ack sent with an
  // older G leaves ACK_PENDING set, so a flit accepted in between is still
  // acknowledged.
  assign rxs_ack_done = txf_ack_sent && (rxs_good_sent_q == rxs_good_q);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxs_expect_q    <= BKD_SEQ_FIRST;
      rxs_good_q      <= 8'd0;
      rxs_last_q      <= 8'd0;
      rxs_known_q     <= 1'b0;
      rxs_nak_sched_q <= 1'b0;
      rxs_ack_pend_q  <= 1'b0;
      rxs_good_sent_q <= 8'd0;
    end else if (lsm_clear) begin
      rxs_expect_q    <= BKD_SEQ_FIRST;
      rxs_good_q      <= 8'd0;
      rxs_last_q      <= 8'd0;
      rxs_known_q     <= 1'b0;
      rxs_nak_sched_q <= 1'b0;
      rxs_ack_pend_q  <= 1'b0;
      rxs_good_sent_q <= 8'd0;
    end else begin
      rxs_good_sent_q <= rxs_good_q;
      rxs_expect_q    <= rxs_expect_chain[8*LANES+:8];
      rxs_good_q      <= rxs_good_chain[8*LANES+:8];
      rxs_last_q      <= rxs_last_chain[8*LANES+:8];
      rxs_known_q     <= rxs_known_chain[LANES] && !(rxs_fmt_f2_q && rxu_resync_u3);
      rxs_nak_sched_q <= rxs_nak_chain[LANES];

      if (rxs_ack_any) begin
        rxs_ack_pend_q <= 1'b1;
      end else if (rxs_ack_done) begin
        rxs_ack_pend_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ack and Nak to the retry buffer, error events
  // ==========================================================================
  // Only the last Ack or Nak of a group is passed. A receiver sends Nak until
  // it accepts a flit, so an Ack that follows a Nak names a newer number and
  // shows the loss recovered, and a Nak is never hidden by an older Ack.
  reg        rxs_ack_hit;
  reg        rxs_ack_is_nak;
  reg [ 7:0] rxs_ack_field;
  reg        rxs_err_hit;
  reg [15:0] rxs_err_first;
  reg [ 2:0] rxs_crc_lanes;
  reg [ 2:0] rxs_nak_lanes;

  always @(*) begin
    rxs_ack_hit    = 1'b0;
    rxs_ack_is_nak = 1'b0;
    rxs_ack_field  = 8'd0;
    rxs_err_hit    = 1'b0;
    rxs_err_first  = rxu_hdr_u3[15:0];
    rxs_crc_lanes  = 3'd0;
    rxs_nak_lanes  = 3'd0;
    for (pick = 0; pick < LANES; pick = pick + 1) begin
      rxs_nak_lanes = rxs_nak_lanes +
                      {2'b00, rxs_acks_of[pick] && rxu_hdr_u3[16*pick+8+BKD_HB1_CMD_LO]};
      if (rxs_acks_of[pick]) begin
        rxs_ack_hit = 1'b1;
        rxs_ack_is_nak = rxu_hdr_u3[16*pick+8+BKD_HB1_CMD_LO];
        rxs_ack_field = {
          rxu_hdr_u3[16*pick+BKD_HB0_SEQHI_LO+:4], rxu_hdr_u3[16*pick+8+BKD_HB1_SEQLO_LO+:4]
        };
      end
      if ((rxs_crc_bad_of[pick] || rxs_overflow_of[pick]) && !rxs_err_hit) begin
        rxs_err_hit   = 1'b1;
        rxs_err_first = rxu_hdr_u3[16*pick+:16];
      end
      rxs_crc_lanes = rxs_crc_lanes + {2'b00, rxs_crc_bad_of[pick]};
    end
  end

  reg        rxs_ack_valid_q;
  reg        rxs_ack_nak_q;
  reg [ 7:0] rxs_ack_seq_q;
  reg        rxs_ce_crc_q;
  reg        rxs_ue_crc_q;
  reg        rxs_ce_overflow_q;
  reg        rxs_ue_overflow_q;
  reg [15:0] rxs_err_hdr_q;
  reg [ 2:0] rxs_crc_cnt_q;
  reg [ 2:0] rxs_nak_cnt_q;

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
      rxs_crc_cnt_q     <= 3'd0;
      rxs_nak_cnt_q     <= 3'd0;
    end else begin
      rxs_ack_valid_q   <= rxs_ack_hit && !lsm_clear;
      rxs_ack_nak_q     <= rxs_ack_is_nak;
      rxs_ack_seq_q     <= rxs_ack_field;
      rxs_ce_crc_q      <= (|rxs_crc_bad_of) && rxs_retry;
      rxs_ue_crc_q      <= (|rxs_crc_bad_of) && !rxs_retry;
      rxs_ce_overflow_q <= (|rxs_overflow_of) && rxs_retry;
      rxs_ue_overflow_q <= (|rxs_overflow_of) && !rxs_retry;
      rxs_crc_cnt_q     <= rxs_crc_lanes;
      rxs_nak_cnt_q     <= lsm_clear ? 3'd0 : rxs_nak_lanes;
      if (rxs_err_hit) begin
        rxs_err_hdr_q <= rxs_err_first;
      end
    end
  end

  // ==========================================================================
  // Delivery
  // ==========================================================================
  // Adapter bytes are cleared for the protocol layer: header, CRC and the
  // reserved tail of Formats 3 and 4. Header byte 0 keeps its protocol
  // identifier bits. Format 2 lanes hold the payload only.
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

  assign rxs_byte_mask = rxs_fmt_f3_q ? rxs_mask_std_end :
                         rxs_fmt_f4_q ? rxs_mask_std_start :
                         rxs_fmt_f56_q ? rxs_mask_lat : {BKD_GROUP_BITS{1'b1}};

  wire                      rxs_raw;
  wire                      rxs_raw_overflow;
  wire                      rxs_raw_write;
  wire [BKD_GROUP_BITS-1:0] rxs_data_out;
  reg  [  STACKS*LANES-1:0] rxs_lanes_out;
  reg  [       2*LANES-1:0] rxs_protid_out;

  assign rxs_raw          = rxu_valid_u3 && cfg_run && rxs_fmt_raw && lsm_rx_keep[0];
  assign rxs_raw_overflow = rxs_raw && !rxq_room[0];
  assign rxs_raw_write    = rxs_raw && rxq_room[0] && !lsm_clear;
  assign rxs_data_out     = rxu_data_u3 & rxs_byte_mask;

  // One lane mask per stack. A 256-byte flit fills all four lanes, and a
  // Format 2 lane goes to the stack its header names.
  wire [STACKS*LANES-1:0] rxs_lanes_f2;
  wire [STACKS*LANES-1:0] rxs_lanes_flit;
  wire [STACKS*LANES-1:0] rxs_lanes_raw;

  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_stack
      localparam STACK_ID = stack;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_of
        assign rxs_lanes_f2[LANES*stack+lane] = rxs_deliver_of[lane] &&
            ((STACKS == 1) || (rxs_stack_of[lane] == STACK_ID[0]));
        assign rxs_lanes_flit[LANES*stack+lane] = rxs_deliver_of[0] &&
            ((STACKS == 1) || (rxs_stack_of[0] == STACK_ID[0]));
        assign rxs_lanes_raw[LANES*stack+lane] = (stack == 0) && rxs_raw_write &&
            rxu_lanes_u3[lane];
      end
    end
  endgenerate

  always @(*) begin
    rxs_lanes_out  = rxs_lanes_raw;
    rxs_protid_out = {LANES{rxs_protid_of[1:0]}};
    if (!lsm_clear && rxs_fmt_f2_q) begin
      rxs_lanes_out  = rxs_lanes_f2;
      rxs_protid_out = rxs_protid_of;
    end else if (!lsm_clear && !rxs_fmt_raw) begin
      rxs_lanes_out = rxs_lanes_flit;
    end
  end

  reg  [        STACKS-1:0] rxq_wr_q;
  reg  [  STACKS*LANES-1:0] rxq_lanes_q;
  reg  [BKD_GROUP_BITS-1:0] rxq_data_q;
  reg  [       2*LANES-1:0] rxq_protid_q;
  reg                       rxs_raw_overflow_q;
  wire [        STACKS-1:0] rxs_write_stack;

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_write
      assign rxs_write_stack[stack] = |rxs_lanes_out[LANES*stack+:LANES];
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_wr_q           <= {STACKS{1'b0}};
      rxq_lanes_q        <= {STACKS * LANES{1'b0}};
      rxq_protid_q       <= {2 * LANES{1'b0}};
      rxs_raw_overflow_q <= 1'b0;
    end else begin
      rxq_wr_q           <= rxs_write_stack;
      rxs_raw_overflow_q <= rxs_raw_overflow;
      if (|rxs_write_stack) begin
        rxq_lanes_q  <= rxs_lanes_out;
        rxq_protid_q <= rxs_protid_out;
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

  // The lane classes are read by the checker only
  wire rxs_unused_lanes;
  assign rxs_unused_lanes = ^{rxs_explicit_of, rxs_marked_of, rxs_dup_of, rxs_accept_of,
                              rxs_stray_of, rxs_crc_good_of, rxs_pds_of, rxs_crc_good,
                              rxs_crc_bad, rxs_marked_nop, rxs_explicit, rxs_accept, rxs_dup,
                              rxs_stray, rxs_overflow};

  // ==========================================================================
  // Byte masks of a delivered 256-byte flit
  // ==========================================================================
  localparam [7:0] RXS_KEEP_ALL = 8'hFF;
  localparam [7:0] RXS_KEEP_PROTID = 8'hC0;
  localparam [7:0] RXS_KEEP_NONE = 8'h00;

  // Format 3: header at 236, CRCs at 242..245, zero tail to 255
  function automatic [7:0] mask_std_end;
    input integer offset;
    begin
      if (offset == BKD_HDR_OFS_F3) mask_std_end = RXS_KEEP_PROTID;
      else if (offset == BKD_HDR_OFS_F3 + 1) mask_std_end = RXS_KEEP_NONE;
      else if (offset >= BKD_F34_CRC0_OFS) mask_std_end = RXS_KEEP_NONE;
      else mask_std_end = RXS_KEEP_ALL;
    end
  endfunction

  // Format 4: header at 0, CRCs at 242..245, zero tail to 255
  function automatic [7:0] mask_std_start;
    input integer offset;
    begin
      if (offset == BKD_HDR_OFS_OTHER) mask_std_start = RXS_KEEP_PROTID;
      else if (offset == BKD_HDR_OFS_OTHER + 1) mask_std_start = RXS_KEEP_NONE;
      else if (offset >= BKD_F34_CRC0_OFS) mask_std_start = RXS_KEEP_NONE;
      else mask_std_start = RXS_KEEP_ALL;
    end
  endfunction

  // Formats 5 and 6: header at 0, CRCs at 126..127 and 254..255
  function automatic [7:0] mask_lat;
    input integer offset;
    begin
      if (offset == BKD_HDR_OFS_OTHER) mask_lat = RXS_KEEP_PROTID;
      else if (offset == BKD_HDR_OFS_OTHER + 1) mask_lat = RXS_KEEP_NONE;
      else if ((offset == BKD_F56_CRC0_OFS) || (offset == BKD_F56_CRC0_OFS + 1))
        mask_lat = RXS_KEEP_NONE;
      else if (offset >= BKD_F56_CRC1_OFS) mask_lat = RXS_KEEP_NONE;
      else mask_lat = RXS_KEEP_ALL;
    end
  endfunction

endmodule
