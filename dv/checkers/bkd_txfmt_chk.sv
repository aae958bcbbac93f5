// ============================================================================
// bkd_txfmt_chk.sv : flit formatter assertions
// ============================================================================

module bkd_txfmt_chk #(
    parameter int RDI_BYTES = 256
) (
    input logic                        lclk,
    input logic                        rst_n,
    input logic [                 2:0] cfg_fmt,
    input logic                        cfg_retry,
    input logic                        cfg_run,
    input logic                        arb_valid_a1,
    input logic [                 1:0] arb_kind_lane0,
    input logic [                 7:0] arb_seq_lane0,
    input logic                        arb_explicit_lane0,
    input logic                        arb_sof_a1,
    input logic                        arb_eof_a1,
    input logic                        rxs_nak_sched,
    input logic                        txf_ack_sent,
    input logic [                 2:0] txf_nak_sent_cnt,
    input logic                        txf_valid_f1,
    input logic [RDI_BYTES/64*544-1:0] txf_data_f1,
    input logic                        txf_sof_f1,
    input logic                        txf_eof_f1,
    input logic                        txf_restart_f1,
    input logic [                 1:0] txf_next_beat
);

  localparam int S = RDI_BYTES / 64;
  localparam int BEATS = 4 / S;

  wire           fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire           fmt_pass = fmt_flit || (cfg_fmt == 3'd1);

  // ==========================================================================
  // Flit assembled from f1
  // ==========================================================================
  // f1 is a1 delayed by exactly one cycle, so the a1 fields of a header beat
  // are registered once and read at the f1 header beat.
  logic [2047:0] flit;
  int            beat;
  logic          done;
  logic          prev_expl;

  function automatic logic [15:0] crc_of(logic [2047:0] data, int first, int count);
    logic [15:0] crc;
    logic        feedback;
    logic        bit_value;
    crc = '0;
    for (int index = 0; index < 1024; index++) begin
      bit_value = (index / 8 < count) ? data[(first+index/8)*8+index%8] : 1'b0;
      feedback  = crc[15] ^ bit_value;
      crc       = {crc[14:0], 1'b0} ^ (feedback ? 16'h8005 : 16'h0000);
    end
    return crc;
  endfunction

  wire         hdr_is_f3 = (cfg_fmt == 3'd3);
  wire         f34 = cfg_fmt inside {3'd3, 3'd4};
  wire         f1_flit = txf_valid_f1 && fmt_flit;
  wire  [ 1:0] f1_beat = txf_sof_f1 ? 2'd0 : 2'(beat);
  wire         f1_hdr_beat = f1_flit && (f1_beat == (hdr_is_f3 ? 2'(BEATS - 1) : 2'd0));
  wire  [15:0] f1_hdr = hdr_is_f3 ? txf_data_f1[(S-1)*544+44*8+:16] : txf_data_f1[15:0];
  wire  [ 1:0] f1_cmd = f1_hdr[13:12];
  wire  [ 7:0] f1_seq = {f1_hdr[3:0], f1_hdr[11:8]};
  logic [ 1:0] f1_kind;
  logic [ 7:0] f1_a1_seq;
  logic        f1_a1_forced;
  logic        f1_a1_nak;
  wire         f1_payload = f1_kind inside {2'b01, 2'b10};

  always_ff @(posedge lclk) begin
    f1_kind      <= arb_kind_lane0;
    f1_a1_seq    <= arb_seq_lane0;
    f1_a1_forced <= arb_explicit_lane0;
    f1_a1_nak    <= rxs_nak_sched;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      beat      <= 0;
      done      <= 1'b0;
      prev_expl <= 1'b0;
      flit      <= '0;
    end else begin
      done <= 1'b0;
      if (f1_flit) begin
        for (int lane = 0; lane < S; lane++) begin
          flit[(int'(f1_beat)*S+lane)*512+:512] <= txf_data_f1[lane*544+:512];
        end
        beat <= txf_eof_f1 ? 0 : int'(f1_beat) + 1;
        done <= txf_eof_f1;
      end
      if (f1_hdr_beat && cfg_retry && f1_payload) prev_expl <= (f1_cmd == 2'b01);
      if (!cfg_run) prev_expl <= 1'b0;
    end
  end

  wire [15:0] hdr = hdr_is_f3 ? flit[236*8+:16] : flit[15:0];
  wire [15:0] crc0 = f34 ? flit[242*8+:16] : flit[126*8+:16];
  wire [15:0] crc1 = f34 ? flit[244*8+:16] : flit[254*8+:16];
  wire [15:0] crc0_ref = crc_of(flit, 0, f34 ? 128 : 126);
  wire [15:0] crc1_ref = crc_of(flit, 128, f34 ? 114 : 126);

  // ==========================================================================
  // Stage and framing
  // ==========================================================================
  a_f1_follows_a1 :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_valid_f1 == $past(
      arb_valid_a1 && cfg_run && fmt_pass
  ));

  a_f1_marks :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_valid_f1 |-> txf_sof_f1 == $past(
      arb_sof_a1
  ) && txf_eof_f1 == $past(
      arb_eof_a1
  ));

  a_lane_pad :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txf_valid_f1 |-> (txf_data_f1 & {S{32'hffffffff, 512'd0}}) == '0);

  a_no_restart :
  assert property (@(posedge lclk) disable iff (!rst_n) !txf_restart_f1);

  a_beat_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) int'(txf_next_beat) < BEATS);

  // ==========================================================================
  // Header and CRC of every flit
  // ==========================================================================
  a_crc0 :
  assert property (@(posedge lclk) disable iff (!rst_n) done |-> crc0 == crc0_ref);

  a_crc1 :
  assert property (@(posedge lclk) disable iff (!rst_n) done |-> crc1 == crc1_ref);

  a_tail_zero :
  assert property (@(posedge lclk) disable iff (!rst_n) done && f34 |-> flit[2047-:80] == '0);

  a_hdr_not_pds :
  assert property (@(posedge lclk) disable iff (!rst_n)
      done |-> hdr != 16'h0000 && !hdr[4] && hdr[15:14] == 2'b00);

  a_hdr_no_retry :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && !cfg_retry |-> f1_cmd == 2'b01 && f1_seq == 8'd0);

  a_hdr_nop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && cfg_retry && !f1_payload |->
      f1_hdr[7:6] == 2'b00 && f1_cmd == (f1_a1_nak ? 2'b11 : 2'b10) && txf_ack_sent);

  a_hdr_payload_protid :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && f1_payload |-> f1_hdr[7:6] != 2'b00);

  a_hdr_explicit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && cfg_retry && f1_payload && f1_cmd == 2'b01 |-> f1_seq == f1_a1_seq);

  a_hdr_forced :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && cfg_retry && f1_payload && f1_a1_forced |-> f1_cmd == 2'b01);

  a_hdr_alternation :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && cfg_retry && f1_payload && f1_cmd != 2'b01 |-> prev_expl && txf_ack_sent);

  a_ack_pulse :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txf_ack_sent |-> f1_hdr_beat && cfg_retry && f1_cmd != 2'b01);

  a_nak_count :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txf_nak_sent_cnt == {2'b00, txf_ack_sent && (f1_cmd == 2'b11)});

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_implicit :
  cover property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && cfg_retry && f1_payload && f1_cmd != 2'b01);

  c_nak_nop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && !f1_payload && f1_cmd == 2'b11);

  c_multi_beat :
  cover property (@(posedge lclk) disable iff (!rst_n) txf_valid_f1 && !txf_sof_f1);

endmodule
