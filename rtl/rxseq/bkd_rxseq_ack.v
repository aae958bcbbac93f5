// ============================================================================
// bkd_rxseq_ack.v : received Ack and Nak, receive error events
// ============================================================================

module bkd_rxseq_ack (
    lclk,
    rst_n,
    lsm_clear,
    rxs_retry,
    rxs_group,
    rxu_hdr_u3,
    rxs_acks_of,
    rxs_crc_bad_of,
    rxs_overflow_of,
    rxs_ack_valid_q,
    rxs_ack_nak_q,
    rxs_ack_seq_q,
    rxs_nak_cnt_q,
    rxs_ce_crc_q,
    rxs_ue_crc_q,
    rxs_ce_overflow_q,
    rxs_ue_overflow_q,
    rxs_err_hdr_q,
    rxs_crc_cnt_q
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / BKD_BLOCK_BYTES;
  localparam integer LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;

  input wire lclk;
  input wire rst_n;
  input wire lsm_clear;
  input wire rxs_retry;
  input wire rxs_group;
  input wire [16*LANES-1:0] rxu_hdr_u3;
  input wire [LANES-1:0] rxs_acks_of;
  input wire [LANES-1:0] rxs_crc_bad_of;
  input wire [LANES-1:0] rxs_overflow_of;
  output reg rxs_ack_valid_q;
  output reg rxs_ack_nak_q;
  output reg [7:0] rxs_ack_seq_q;
  output reg [3:0] rxs_nak_cnt_q;
  output reg rxs_ce_crc_q;
  output reg rxs_ue_crc_q;
  output reg rxs_ce_overflow_q;
  output reg rxs_ue_overflow_q;
  output reg [15:0] rxs_err_hdr_q;
  output reg [3:0] rxs_crc_cnt_q;

  // ==========================================================================
  // Ack and Nak to the retry buffer, counts
  // ==========================================================================
  // Only the last Ack or Nak of a group is passed. A receiver sends Nak until
  // it accepts a flit, so an Ack that follows a Nak names a newer number and
  // shows the loss recovered, and a Nak is never hidden by an older Ack.
  // The lane vectors come as if a group ran, and rxs_group gates the
  // registers.
  reg           rxs_ack_hit;
  reg           rxs_ack_is_nak;
  reg     [7:0] rxs_ack_field;
  reg     [3:0] rxs_crc_lanes;
  reg     [3:0] rxs_nak_lanes;
  integer       pick;

  always @(*) begin
    rxs_ack_hit    = 1'b0;
    rxs_ack_is_nak = 1'b0;
    rxs_ack_field  = 8'd0;
    rxs_crc_lanes  = 4'd0;
    rxs_nak_lanes  = 4'd0;
    for (pick = 0; pick < LANES; pick = pick + 1) begin
      rxs_nak_lanes = rxs_nak_lanes +
                      {3'b000, rxs_acks_of[pick] && rxu_hdr_u3[16*pick+8+BKD_HB1_CMD_LO]};
      if (rxs_acks_of[pick]) begin
        rxs_ack_hit = 1'b1;
        rxs_ack_is_nak = rxu_hdr_u3[16*pick+8+BKD_HB1_CMD_LO];
        rxs_ack_field = {
          rxu_hdr_u3[16*pick+BKD_HB0_SEQHI_LO+:4], rxu_hdr_u3[16*pick+8+BKD_HB1_SEQLO_LO+:4]
        };
      end
      rxs_crc_lanes = rxs_crc_lanes + {3'b000, rxs_crc_bad_of[pick]};
    end
  end

  // ==========================================================================
  // Error lanes and headers
  // ==========================================================================
  // The failing lanes and the headers are registered, and the header of the
  // first failing lane is selected one lclk later to keep the select off the
  // end of the lane chain. The CRC and overflow events are delayed by the same
  // lclk so that each meets its header at the error registers.
  reg [   LANES-1:0] rxs_err_lanes_s1;
  reg [16*LANES-1:0] rxs_err_hdrs_s1;
  reg                rxs_ce_crc_s1;
  reg                rxs_ue_crc_s1;
  reg                rxs_ce_overflow_s1;
  reg                rxs_ue_overflow_s1;

  generate
    if (LANES > BKD_GROUP_LANES) begin : g_wide_stage
      // At eight lanes the CRC and overflow lanes are registered as they
      // are, and the events and the CRC count are formed behind the
      // registers, off the end of the lane chain
      reg     [LANES-1:0] rxs_crc_lanes_s1;
      reg     [LANES-1:0] rxs_over_lanes_s1;
      reg                 rxs_retry_s1;
      wire                rxs_unused_count;
      integer             place;

      assign rxs_unused_count = ^rxs_crc_lanes;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_crc_lanes_s1  <= {LANES{1'b0}};
          rxs_over_lanes_s1 <= {LANES{1'b0}};
          rxs_retry_s1      <= 1'b0;
        end else begin
          rxs_crc_lanes_s1  <= rxs_crc_bad_of & {LANES{rxs_group}};
          rxs_over_lanes_s1 <= rxs_overflow_of & {LANES{rxs_group}};
          rxs_retry_s1      <= rxs_retry;
        end
      end

      always @(*) begin
        rxs_err_lanes_s1   = rxs_crc_lanes_s1 | rxs_over_lanes_s1;
        rxs_ce_crc_s1      = (|rxs_crc_lanes_s1) && rxs_retry_s1;
        rxs_ue_crc_s1      = (|rxs_crc_lanes_s1) && !rxs_retry_s1;
        rxs_ce_overflow_s1 = (|rxs_over_lanes_s1) && rxs_retry_s1;
        rxs_ue_overflow_s1 = (|rxs_over_lanes_s1) && !rxs_retry_s1;
        rxs_crc_cnt_q      = 4'd0;
        for (place = 0; place < LANES; place = place + 1) begin
          rxs_crc_cnt_q = rxs_crc_cnt_q + {3'b000, rxs_crc_lanes_s1[place]};
        end
      end
    end else begin : g_quad_stage
      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_err_lanes_s1   <= {LANES{1'b0}};
          rxs_ce_crc_s1      <= 1'b0;
          rxs_ue_crc_s1      <= 1'b0;
          rxs_ce_overflow_s1 <= 1'b0;
          rxs_ue_overflow_s1 <= 1'b0;
        end else begin
          rxs_err_lanes_s1   <= (rxs_crc_bad_of | rxs_overflow_of) & {LANES{rxs_group}};
          rxs_ce_crc_s1      <= rxs_group && (|rxs_crc_bad_of) && rxs_retry;
          rxs_ue_crc_s1      <= rxs_group && (|rxs_crc_bad_of) && !rxs_retry;
          rxs_ce_overflow_s1 <= rxs_group && (|rxs_overflow_of) && rxs_retry;
          rxs_ue_overflow_s1 <= rxs_group && (|rxs_overflow_of) && !rxs_retry;
        end
      end

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxs_crc_cnt_q <= 4'd0;
        end else begin
          rxs_crc_cnt_q <= rxs_group ? rxs_crc_lanes : 4'd0;
        end
      end
    end
  endgenerate

  always @(posedge lclk) begin
    if (rxs_group) begin
      rxs_err_hdrs_s1 <= rxu_hdr_u3;
    end
  end

  // First failing lane, one-hot
  wire    [LANES-1:0] rxs_err_ahead;
  wire    [LANES-1:0] rxs_err_one;
  wire                rxs_err_hit = |rxs_err_lanes_s1;
  reg     [     15:0] rxs_err_first;
  integer             slot;

  assign rxs_err_ahead[0] = 1'b0;

  genvar lane;
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_ahead
      assign rxs_err_ahead[lane] = rxs_err_ahead[lane-1] || rxs_err_lanes_s1[lane-1];
    end
  endgenerate

  assign rxs_err_one = rxs_err_lanes_s1 & ~rxs_err_ahead;

  always @(*) begin
    rxs_err_first = 16'd0;
    for (slot = 0; slot < LANES; slot = slot + 1) begin
      rxs_err_first = rxs_err_first | ({16{rxs_err_one[slot]}} & rxs_err_hdrs_s1[16*slot+:16]);
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================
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
      rxs_nak_cnt_q     <= 4'd0;
    end else begin
      rxs_ack_valid_q   <= rxs_group && rxs_ack_hit && !lsm_clear;
      rxs_ack_nak_q     <= rxs_group && rxs_ack_is_nak;
      rxs_ack_seq_q     <= rxs_group ? rxs_ack_field : 8'd0;
      rxs_ce_crc_q      <= rxs_ce_crc_s1;
      rxs_ue_crc_q      <= rxs_ue_crc_s1;
      rxs_ce_overflow_q <= rxs_ce_overflow_s1;
      rxs_ue_overflow_q <= rxs_ue_overflow_s1;
      rxs_nak_cnt_q     <= (lsm_clear || !rxs_group) ? 4'd0 : rxs_nak_lanes;
      if (rxs_err_hit) begin
        rxs_err_hdr_q <= rxs_err_first;
      end
    end
  end

endmodule
