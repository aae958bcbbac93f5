// ============================================================================
// bkd_txfmt_lane.v : Format 2 flit of one lane
// ============================================================================

module bkd_txfmt_lane (
    block,
    hdr_expl,
    hdr_ack,
    carry,
    flit
);

  `include "bkd_defs.vh"

  localparam integer CRC_BITS = 16;
  localparam integer HDR_BITS = 16;
  localparam integer LEAD_BITS = BKD_BLOCK_BITS - HDR_BITS;

  input wire [BKD_BLOCK_BITS-1:0] block;
  input wire [HDR_BITS-1:0] hdr_expl;
  input wire [HDR_BITS-1:0] hdr_ack;
  input wire carry;
  output wire [BKD_LANE_BITS-1:0] flit;

  // --------------------------------------------------------------------------
  // CRC of bytes 0 to 65
  // --------------------------------------------------------------------------
  // The payload sits at message bytes 2 to 65, so its first 62 bytes fall in
  // the first half of the message and its last two in the second. Each header
  // the lane can take has its own term, so only the final select waits for
  // the choice between them.
  wire [CRC_BITS-1:0] crc_lead;
  wire [CRC_BITS-1:0] crc_tail;
  wire [CRC_BITS-1:0] crc_expl;
  wire [CRC_BITS-1:0] crc_ack;

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_lead (
      .block({block[LEAD_BITS-1:0], {HDR_BITS{1'b0}}}),
      .crc  (crc_lead)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_tail (
      .block({{LEAD_BITS{1'b0}}, block[BKD_BLOCK_BITS-1:LEAD_BITS]}),
      .crc  (crc_tail)
  );

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_expl (
      .block({{LEAD_BITS{1'b0}}, hdr_expl}),
      .crc  (crc_expl)
  );

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_ack (
      .block({{LEAD_BITS{1'b0}}, hdr_ack}),
      .crc  (crc_ack)
  );

  // --------------------------------------------------------------------------
  // Flit bytes
  // --------------------------------------------------------------------------
  wire [CRC_BITS-1:0] crc_data = crc_lead ^ crc_tail;

  assign flit = carry ? {crc_data ^ crc_ack, block, hdr_ack} : {crc_data ^ crc_expl, block, hdr_expl};

endmodule
