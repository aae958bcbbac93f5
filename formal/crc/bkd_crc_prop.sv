// ============================================================================
// bkd_crc_prop.sv : CRC-16 error detection property harness
// ============================================================================

// The CRC starts from 0000h, so it is linear and crc(m ^ e) = crc(m) ^ crc(e).
// An error pattern e goes undetected in a message exactly when crc(e) is 0,
// so crc(e) != 0 for every nonzero e of weight 1 to 3 over the 1024 message
// bits covers every message. The pattern is built from three free positions,
// and equal positions give the patterns of lower weight.

module bkd_crc_prop (
    input  logic          clk,
    input  logic [   9:0] position0,
    input  logic [   9:0] position1,
    input  logic [   9:0] position2,
    input  logic          enable1,
    input  logic          enable2,
    output logic [1023:0] pattern,
    output logic [  15:0] pattern_crc
);

  logic [15:0] crc_low;
  logic [15:0] crc_high;

  // Error pattern
  always_comb begin
    pattern            = '0;
    pattern[position0] = 1'b1;
    if (enable1) pattern[position1] = pattern[position1] ^ 1'b1;
    if (enable2) pattern[position2] = pattern[position2] ^ 1'b1;
  end

  // CRC of the pattern
  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_low (
      .block(pattern[511:0]),
      .crc  (crc_low)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_high (
      .block(pattern[1023:512]),
      .crc  (crc_high)
  );

  assign pattern_crc = crc_low ^ crc_high;

  // Detection
  ap_detect :
  assert property (@(posedge clk) (pattern == '0) || (pattern_crc != 16'h0000));

endmodule
