// ============================================================================
// bkd_crc16_blk.v : CRC-16 contribution of one 64-byte block
// ============================================================================

module bkd_crc16_blk (
    block,
    crc
);

  parameter integer HALF = 0;

  `include "bkd_defs.vh"
  `include "bkd_crc_table.vh"

  localparam integer CRC_BITS = 16;
  localparam [CRC_BITS*BKD_BLOCK_BITS-1:0] MASK = (HALF == 0) ? BKD_CRC_MASK_LO : BKD_CRC_MASK_HI;

  input wire [BKD_BLOCK_BITS-1:0] block;
  output wire [CRC_BITS-1:0] crc;

  // Each CRC bit is the parity of the block bits its mask selects
  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < CRC_BITS; crc_bit = crc_bit + 1) begin : g_bit
      assign crc[crc_bit] = ^(block & MASK[crc_bit*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]);
    end
  endgenerate

endmodule
