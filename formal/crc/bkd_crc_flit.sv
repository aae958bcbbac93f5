// ============================================================================
// bkd_crc_flit.sv : 256-byte flit CRCs of the formatter
// ============================================================================

module bkd_crc_flit #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64
) (
    input logic           lclk,
    input logic           rst_n,
    input logic [    2:0] cfg_fmt,
    input logic           cfg_retry,
    input logic [    1:0] lsm_session,
    input logic           arb_valid_a1,
    input logic [2*S-1:0] arb_kind_a1,
    input logic [2*S-1:0] arb_protid_a1,
    input logic [  S-1:0] arb_stack_a1,
    input logic [   10:0] position,
    input logic           empty
);

  localparam int BEATS = 4 / S;
  localparam int MESSAGE_BITS = 1024;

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
  // Flit source
  // ==========================================================================
  // A flit carries either one payload bit at a free position and a fixed
  // header (explicit NEW flit with retry off, protocol 01b, stack 0), or no
  // payload and a free header. The CRC terms are linear in the payload and the
  // header, so the two cases together reach every flit. The first beat comes
  // once the formatter has registered the format, as the arbiter's would
  // after dp_start.
  logic             first_q = 1'b1;
  logic             ready_q;
  logic [      2:0] fmt_q;
  logic [      1:0] beat_q;
  logic [     10:0] position_q;
  logic             empty_q;
  logic             flit_empty;
  logic [      1:0] beat;
  logic [     10:0] flit_position;
  logic             sof;
  logic             eof;
  logic [   2047:0] flit_data;
  logic [S*512-1:0] beat_data;

  always_ff @(posedge lclk) begin
    first_q <= 1'b0;
    fmt_q   <= cfg_fmt;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      beat_q     <= '0;
      position_q <= '0;
      empty_q    <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end else if (arb_valid_a1) begin
      beat_q     <= eof ? 2'd0 : beat_q + 2'd1;
      position_q <= flit_position;
      empty_q    <= flit_empty;
    end
  end

  assign beat          = beat_q;
  assign sof           = beat == 2'd0;
  assign eof           = int'(beat) == BEATS - 1;
  assign flit_position = sof ? position : position_q;
  assign flit_empty    = sof ? empty : empty_q;

  always_comb begin
    flit_data                = '0;
    flit_data[flit_position] = !flit_empty;
    beat_data                = flit_data[int'(beat)*S*512+:S*512];
  end

  always_comb begin
    if (first_q) assume (!rst_n);
    if (!first_q) assume (cfg_fmt == fmt_q);
    if (!ready_q) assume (!arb_valid_a1);
    if (!flit_empty) begin
      assume (!cfg_retry);
      assume (arb_kind_a1[1:0] == 2'b01);
      assume (arb_protid_a1[1:0] == 2'b01);
      assume (!arb_stack_a1[0]);
    end
    assume (cfg_fmt >= 3'd3 && cfg_fmt <= 3'd6);
  end

  // ==========================================================================
  // Formatter
  // ==========================================================================
  logic             txf_valid_f1;
  logic [    S-1:0] txf_lanes_f1;
  logic [S*544-1:0] txf_data_f1;
  logic             txf_sof_f1;
  logic             txf_eof_f1;

  bkd_txfmt #(
      .RDI_BYTES(RDI_BYTES)
  ) u_txfmt (
      .lclk         (lclk),
      .rst_n        (rst_n),
      .cfg_fmt      (cfg_fmt),
      .cfg_retry    (cfg_retry),
      .lsm_session  (lsm_session),
      .cfg_run      (1'b1),
      .dp_start     (1'b0),
      .arb_valid_a1 (arb_valid_a1),
      .arb_data_a1  (beat_data),
      .arb_kind_a1  (arb_kind_a1),
      .arb_protid_a1(arb_protid_a1),
      .arb_stack_a1 (arb_stack_a1),
      .arb_sof_a1   (sof),
      .arb_eof_a1   (eof),
      .txf_valid_f1 (txf_valid_f1),
      .txf_lanes_f1 (txf_lanes_f1),
      .txf_data_f1  (txf_data_f1),
      .txf_sof_f1   (txf_sof_f1),
      .txf_eof_f1   (txf_eof_f1)
  );

  // ==========================================================================
  // Flit on f1
  // ==========================================================================
  logic [          2047:0] seen_q;
  logic [             1:0] seen_beat_q;
  logic [          2047:0] flit;
  logic                    f34;
  logic [            15:0] crc0;
  logic [            15:0] crc1;
  logic [MESSAGE_BITS-1:0] message0;
  logic [MESSAGE_BITS-1:0] message1;

  always_comb begin
    logic [1:0] at;
    at   = txf_sof_f1 ? 2'd0 : seen_beat_q;
    flit = seen_q;
    for (int lane = 0; lane < S; lane++) begin
      flit[(int'(at)*S+lane)*512+:512] = txf_data_f1[lane*544+:512];
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q      <= '0;
      seen_beat_q <= '0;
    end else if (txf_valid_f1) begin
      seen_q      <= flit;
      seen_beat_q <= txf_sof_f1 ? 2'd1 : seen_beat_q + 2'd1;
    end
  end

  assign f34  = cfg_fmt == 3'd3 || cfg_fmt == 3'd4;
  assign crc0 = f34 ? flit[242*8+:16] : flit[126*8+:16];
  assign crc1 = f34 ? flit[244*8+:16] : flit[254*8+:16];

  always_comb begin
    message0 = '0;
    message1 = '0;
    if (f34) begin
      message0[128*8-1:0] = flit[128*8-1:0];
      message1[114*8-1:0] = flit[128*8+:114*8];
    end else begin
      message0[126*8-1:0] = flit[126*8-1:0];
      message1[126*8-1:0] = flit[128*8+:126*8];
    end
  end

  ap_flit_crc0 :
  assert property (@(posedge lclk) !rst_n || !(txf_valid_f1 && txf_eof_f1) || crc0 == crc_reference(
      message0
  ));

  ap_flit_crc1 :
  assert property (@(posedge lclk) !rst_n || !(txf_valid_f1 && txf_eof_f1) || crc1 == crc_reference(
      message1
  ));

  cp_flit :
  cover property (@(posedge lclk) rst_n && txf_valid_f1 && txf_eof_f1 && flit != '0);

endmodule
