// ============================================================================
// bkd_crc_column.sv : CRC engine and lane against the bitwise LFSR
// ============================================================================

module bkd_crc_column (
    input logic       clk,
    input logic [9:0] first,
    input logic [9:0] second
);

  localparam int MESSAGE_BITS = 1024;
  localparam int LANE_MESSAGE_BITS = 528;

  // Reference CRC, as the interface specification states it
  function automatic logic [15:0] crc_reference(input logic [MESSAGE_BITS-1:0] message);
    logic [15:0] crc;
    logic        feedback;
    crc = '0;
    for (int index = 0; index < MESSAGE_BITS; index++) begin
      feedback = crc[15] ^ message[index];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? 16'h8005 : 16'h0000);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Engine: two 64-byte terms of a 128-byte message
  // ==========================================================================
`ifndef BKD_CRC_LANE
  logic [MESSAGE_BITS-1:0] pattern;
  logic [            15:0] pattern_crc;

  bkd_crc_prop u_pattern (
      .clk        (clk),
      .position0  (first),
      .position1  (second),
      .position2  (10'd0),
`ifdef BKD_CRC_DOUBLE
      .enable1    (1'b1),
`else
      .enable1    (1'b0),
`endif
      .enable2    (1'b0),
      .pattern    (pattern),
      .pattern_crc(pattern_crc)
  );

`ifdef BKD_CRC_DOUBLE
  // Each pair of positions once
  always_comb assume (second > first);
`else
  ap_reference :
  assert property (@(posedge clk) pattern_crc == crc_reference(pattern));

  ap_odd_weight :
  assert property (@(posedge clk) ^pattern_crc);
`endif
`endif

  // ==========================================================================
  // Format 2 lane: CRC of flit bytes 0 to 65
  // ==========================================================================
`ifdef BKD_CRC_LANE
  logic [LANE_MESSAGE_BITS-1:0] lane_message;
  logic [                543:0] lane_flit;
  logic [                543:0] lane_flit_ack;

  always_comb begin
    lane_message        = '0;
    lane_message[first] = 1'b1;
    assume (int'(first) < LANE_MESSAGE_BITS);
  end

  // The lane takes the explicit header, or with carry set the Ack/Nak header,
  // and each copy puts the message header on the path it selects
  bkd_txfmt_lane u_lane (
      .block   (lane_message[527:16]),
      .hdr_expl(lane_message[15:0]),
      .hdr_ack (16'h0000),
      .carry   (1'b0),
      .flit    (lane_flit)
  );

  bkd_txfmt_lane u_lane_ack (
      .block   (lane_message[527:16]),
      .hdr_expl(16'h0000),
      .hdr_ack (lane_message[15:0]),
      .carry   (1'b1),
      .flit    (lane_flit_ack)
  );

  ap_lane_bytes :
  assert property (@(posedge clk) lane_flit[527:0] == lane_message);

  ap_lane_crc :
  assert property (@(posedge clk) lane_flit[543:528] == crc_reference(
      {{(MESSAGE_BITS - LANE_MESSAGE_BITS) {1'b0}}, lane_message}
  ));

  ap_lane_ack_bytes :
  assert property (@(posedge clk) lane_flit_ack[527:0] == lane_message);

  ap_lane_ack_crc :
  assert property (@(posedge clk) lane_flit_ack[543:528] == crc_reference(
      {{(MESSAGE_BITS - LANE_MESSAGE_BITS) {1'b0}}, lane_message}
  ));
`endif

endmodule
