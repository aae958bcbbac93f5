// ============================================================================
// bkd_prop_crc.sv : CRC engine, lane CRC and error detection
// ============================================================================

module bkd_prop_crc #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64
) (
    input logic             lclk,
    input logic             rst_n,
    input logic [      2:0] cfg_fmt,
    input logic             txf_valid_f1,
    input logic [    S-1:0] txf_lanes_f1,
    input logic [S*544-1:0] txf_data_f1
);

  localparam int MESSAGE_BITS = 1024;
  localparam int LANE_MESSAGE_BITS = 528;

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
  // Engine on the data of the f1 bus
  // ==========================================================================
  // Any traffic will do as a message, so the f1 bus is repeated to 128 bytes
  logic [MESSAGE_BITS-1:0] live_message;
  logic [            15:0] live_low;
  logic [            15:0] live_high;

  always_comb begin
    for (int index = 0; index < MESSAGE_BITS; index++) begin
      live_message[index] = txf_data_f1[index%(S*544)];
    end
  end

  bkd_crc16_blk #(
      .HALF(0)
  ) u_live_low (
      .block(live_message[511:0]),
      .crc  (live_low)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_live_high (
      .block(live_message[1023:512]),
      .crc  (live_high)
  );

  a_prop_crc_engine :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txf_valid_f1 |-> (live_low ^ live_high) == crc_reference(
      live_message
  ));

  // ==========================================================================
  // Error patterns of one to three bits
  // ==========================================================================
  // The positions come from a register of the checker, which starts from a
  // seed of its own so that the test's draws are not moved
  logic [            31:0] draw_seed = bkd_rand_pkg::bkd_seed($sformatf("%m.pattern"));
  logic [            31:0] draw_q;
  logic [MESSAGE_BITS-1:0] pattern;
  logic [            15:0] pattern_low;
  logic [            15:0] pattern_high;
  logic [             1:0] weight;

  function automatic logic [31:0] draw_next(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) draw_q <= draw_seed;
    else draw_q <= draw_next(draw_q);
  end

  always_comb begin
    pattern              = '0;
    pattern[draw_q[9:0]] = 1'b1;
    if (draw_q[30]) pattern[draw_q[19:10]] = pattern[draw_q[19:10]] ^ 1'b1;
    if (draw_q[31]) pattern[draw_q[29:20]] = pattern[draw_q[29:20]] ^ 1'b1;
    weight = 2'(1 + draw_q[30] + draw_q[31]);
  end

  bkd_crc16_blk #(
      .HALF(0)
  ) u_pattern_low (
      .block(pattern[511:0]),
      .crc  (pattern_low)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_pattern_high (
      .block(pattern[1023:512]),
      .crc  (pattern_high)
  );

  a_prop_crc_detect :
  assert property (@(posedge lclk) disable iff (!rst_n)
      pattern != '0 |-> (pattern_low ^ pattern_high) != 16'h0000);

  c_prop_crc_weight3 :
  cover property (@(posedge lclk) disable iff (!rst_n)
      weight == 2'd3 && draw_q[9:0] != draw_q[19:10] && draw_q[9:0] != draw_q[29:20] &&
      draw_q[19:10] != draw_q[29:20]);

  // ==========================================================================
  // Format 2 lanes: CRC of flit bytes 0 to 65
  // ==========================================================================
  logic lane_bad;
  logic lane_seen;

  always_comb begin
    lane_bad  = 1'b0;
    lane_seen = 1'b0;
    for (int lane = 0; lane < S; lane++) begin
      if (txf_valid_f1 && cfg_fmt == 3'd2 && txf_lanes_f1[lane]) begin
        lane_seen = 1'b1;
        if (txf_data_f1[lane*544+528+:16] != crc_reference(
                {{(MESSAGE_BITS - LANE_MESSAGE_BITS) {1'b0}}, txf_data_f1[lane*544+:LANE_MESSAGE_BITS]}
            ))
          lane_bad = 1'b1;
      end
    end
  end

  a_prop_crc_lane :
  assert property (@(posedge lclk) disable iff (!rst_n) !lane_bad);

  c_prop_crc_lane :
  cover property (@(posedge lclk) disable iff (!rst_n) lane_seen);

endmodule
