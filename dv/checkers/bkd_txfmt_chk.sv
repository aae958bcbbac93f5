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
    input logic [                 1:0] lsm_session,
    input logic                        cfg_run,
    input logic                        dp_start,
    input logic                        arb_valid_a1,
    input logic [                 1:0] arb_kind_lane0,
    input logic [                 7:0] arb_seq_lane0,
    input logic                        arb_stack_lane0,
    input logic                        arb_explicit_lane0,
    input logic [    RDI_BYTES/64-1:0] arb_lanes_a1,
    input logic [     RDI_BYTES*8-1:0] arb_data_a1,
    input logic [    RDI_BYTES/32-1:0] arb_kind_a1,
    input logic [    RDI_BYTES/64-1:0] arb_stack_a1,
    input logic [    RDI_BYTES/32-1:0] arb_protid_a1,
    input logic [     RDI_BYTES/8-1:0] arb_seq_a1,
    input logic [    RDI_BYTES/64-1:0] arb_explicit_a1,
    input logic [    RDI_BYTES/64-1:0] arb_hs_a1,
    input logic                        arb_pds_a1,
    input logic [                 7:0] arb_pds_seq_a1,
    input logic                        arb_restart_a1,
    input logic [                 7:0] rxs_good_seq,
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
    input logic                        txf_pds_f1,
    input logic [                15:0] txf_pds_hdr_f1,
    input logic [    RDI_BYTES/64-1:0] txf_lanes_f1,
    input logic [    RDI_BYTES/64-1:0] txf_hs_f1,
    input logic [                 1:0] txf_next_beat
);

  localparam int S = RDI_BYTES / 64;
  localparam int BEATS = 4 / S;

  wire           fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire           fmt_pass = fmt_flit || (cfg_fmt == 3'd1) || (cfg_fmt == 3'd2);

  // ==========================================================================
  // Flit assembled from f1
  // ==========================================================================
  // f1 is a1 delayed by exactly one cycle, so the a1 fields of a header beat
  // are registered once and read at the f1 header beat.
  logic [2047:0] flit;
  int            beat;
  logic          done;
  logic [   2:0] done_fmt;
  logic          prev_expl;
  logic [   7:0] prev_seq;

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
  logic        f1_a1_stack;
  logic [ 1:0] f1_a1_session;
  wire         f1_payload = f1_kind inside {2'b01, 2'b10};

  always_ff @(posedge lclk) begin
    f1_kind       <= arb_kind_lane0;
    f1_a1_seq     <= arb_seq_lane0;
    f1_a1_forced  <= arb_explicit_lane0;
    f1_a1_nak     <= rxs_nak_sched;
    f1_a1_stack   <= arb_stack_lane0;
    f1_a1_session <= lsm_session;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      beat      <= 0;
      done      <= 1'b0;
      prev_expl <= 1'b0;
      flit      <= '0;
      done_fmt  <= 3'd0;
    end else begin
      done <= 1'b0;
      if (f1_flit) begin
        done_fmt <= cfg_fmt;
        for (int lane = 0; lane < S; lane++) begin
          flit[(int'(f1_beat)*S+lane)*512+:512] <= txf_data_f1[lane*544+:512];
        end
        beat <= txf_eof_f1 ? 0 : int'(f1_beat) + 1;
        done <= txf_eof_f1;
      end
      if (f1_hdr_beat && cfg_retry && f1_payload) begin
        prev_expl <= (f1_cmd == 2'b01);
        prev_seq  <= f1_a1_seq;
      end
      if (!cfg_run) prev_expl <= 1'b0;
    end
  end

  // The whole flit is checked a cycle after its last beat, in the format it
  // was built in, because a PHY reset can clear cfg_fmt in that cycle
  wire        done_f3 = (done_fmt == 3'd3);
  wire        done_f34 = done_fmt inside {3'd3, 3'd4};
  wire [15:0] hdr = done_f3 ? flit[236*8+:16] : flit[15:0];
  wire [15:0] crc0 = done_f34 ? flit[242*8+:16] : flit[126*8+:16];
  wire [15:0] crc1 = done_f34 ? flit[244*8+:16] : flit[254*8+:16];
  wire [15:0] crc0_ref = crc_of(flit, 0, done_f34 ? 128 : 126);
  wire [15:0] crc1_ref = crc_of(flit, 128, done_f34 ? 114 : 126);

  // ==========================================================================
  // Handshake NOP tag
  // ==========================================================================
  // The tag marks exactly the f1 lanes that hold a marked NOP header: each
  // Format 2 lane at its bytes 0 and 1, the header block of a 256-byte flit.
  // A payload header never has protocol identifier 00b, so the pattern is
  // exact at f1.
  function automatic logic hs_marked(logic [15:0] hdr);
    return hdr[7:6] == 2'b00 && hdr[5] && !hdr[4] && hdr[15:14] == 2'b00;
  endfunction

  logic [S-1:0] hs_want;

  always_comb begin
    hs_want = '0;
    if (txf_valid_f1 && cfg_fmt == 3'd2) begin
      for (int lane = 0; lane < S; lane++) begin
        hs_want[lane] = txf_lanes_f1[lane] && hs_marked(txf_data_f1[lane*544+:16]);
      end
    end else if (f1_hdr_beat && hs_marked(f1_hdr)) begin
      hs_want[hdr_is_f3?S-1 : 0] = 1'b1;
    end
  end

  a_hs_tag_f1 :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_hs_f1 == hs_want)
  else
    $error(
        "txf_hs_f1 %b, handshake NOP headers in lanes %b", $sampled(txf_hs_f1), $sampled(hs_want)
    );

  c_hs_tag_f1 :
  cover property (@(posedge lclk) disable iff (!rst_n) txf_hs_f1 != '0);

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
  assert property (@(posedge lclk) disable iff (!rst_n) txf_valid_f1 && $past(
      cfg_fmt != 3'd2
  ) |-> (txf_data_f1 & {S{32'hffffffff, 512'd0}}) == '0);

  a_restart_follows :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_restart_f1 == $past(
      arb_valid_a1 && cfg_run && (cfg_fmt == 3'd2) && arb_restart_a1
  ));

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
  assert property (@(posedge lclk) disable iff (!rst_n) done && done_f34 |-> flit[2047-:80] == '0);

  a_hdr_not_pds :
  assert property (@(posedge lclk) disable iff (!rst_n)
      done |-> hdr != 16'h0000 && !hdr[4] && hdr[15:14] == 2'b00);

  a_hdr_no_retry :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && !cfg_retry |->
      f1_cmd == 2'b01 && f1_seq == {7'd0, f1_payload && f1_a1_session[f1_a1_stack]});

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

  // An implicit number is the previous payload flit's number plus one
  a_hdr_follows :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f1_hdr_beat && cfg_retry && f1_payload && f1_cmd != 2'b01 |->
      f1_a1_seq == ((prev_seq == 8'd255) ? 8'd1 : prev_seq + 8'd1));

  a_ack_pulse :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_ack_sent && $past(
      cfg_fmt != 3'd2
  ) |-> f1_hdr_beat && cfg_retry && f1_cmd != 2'b01);

  a_nak_count :
  assert property (@(posedge lclk) disable iff (!rst_n) $past(
      cfg_fmt != 3'd2
  ) |-> txf_nak_sent_cnt == {2'b00, txf_ack_sent && (f1_cmd == 2'b11)});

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

  // ==========================================================================
  // Format 2 lanes
  // ==========================================================================
  wire fmt_lane = (cfg_fmt == 3'd2);

  function automatic logic [7:0] seq_next(logic [7:0] seq);
    return (seq == 8'd255) ? 8'd1 : seq + 8'd1;
  endfunction

  function automatic logic [15:0] lane_crc(logic [543:0] flit);
    logic [2047:0] message;
    message        = '0;
    message[543:0] = flit;
    return crc_of(message, 0, 66);
  endfunction

  // a1 fields of the beat now on f1
  logic [    S-1:0] l_lanes;
  logic [S*512-1:0] l_data;
  logic [  2*S-1:0] l_kind;
  logic [    S-1:0] l_stack;
  logic [  2*S-1:0] l_protid;
  logic [  8*S-1:0] l_seq;
  logic [      1:0] l_session;
  logic [    S-1:0] l_explicit;
  logic [    S-1:0] l_hs;
  logic             l_restart;
  logic             l_pds;
  logic [      7:0] l_pds_seq;
  logic             l_nak;
  logic             l_valid;

  always_ff @(posedge lclk) begin
    l_valid    <= arb_valid_a1 && cfg_run && fmt_lane;
    l_lanes    <= arb_lanes_a1;
    l_data     <= arb_data_a1;
    l_kind     <= arb_kind_a1;
    l_stack    <= arb_stack_a1;
    l_protid   <= arb_protid_a1;
    l_seq      <= arb_seq_a1;
    l_session  <= lsm_session;
    l_explicit <= arb_explicit_a1;
    l_hs       <= arb_hs_a1;
    l_restart  <= arb_restart_a1;
    l_pds      <= arb_pds_a1;
    l_pds_seq  <= arb_pds_seq_a1;
    l_nak      <= rxs_nak_sched;
  end

  logic [7:0] rxs_good_seq_q;

  always_ff @(posedge lclk) begin
    rxs_good_seq_q <= rxs_good_seq;
  end

  // Header state over the lanes in stream order
  logic       lane_expl_q;
  logic [7:0] lane_seq_q;
  logic       lane_expl;
  logic [7:0] lane_prev;
  logic       lane_rules;
  logic       lane_crc_ok;
  logic       lane_body_ok;
  logic       lane_carry_any;
  logic [2:0] lane_nak_count;

  always_comb begin
    logic carried;
    lane_expl      = lane_expl_q && !l_restart;
    lane_prev      = lane_seq_q;
    lane_rules     = 1'b1;
    lane_crc_ok    = 1'b1;
    lane_body_ok   = 1'b1;
    lane_carry_any = 1'b0;
    lane_nak_count = 3'd0;
    carried        = 1'b0;
    for (int lane = 0; lane < S; lane++) begin
      logic [543:0] flit;
      logic [ 15:0] hdr;
      logic [  1:0] cmd;
      logic [  7:0] field;
      logic [  1:0] kind;
      logic         payload;
      flit    = txf_data_f1[lane*544+:544];
      hdr     = flit[15:0];
      cmd     = hdr[13:12];
      field   = {hdr[3:0], hdr[11:8]};
      kind    = l_kind[2*lane+:2];
      payload = kind inside {2'b01, 2'b10};
      if (l_lanes[lane]) begin
        if (flit[543:528] != lane_crc(flit)) lane_crc_ok = 1'b0;
        if (flit[527:16] != l_data[lane*512+:512]) lane_body_ok = 1'b0;
        if (hdr[4] || hdr[15:14] != 2'b00) lane_rules = 1'b0;
        if (payload) begin
          if (hdr[7:6] != l_protid[2*lane+:2] || hdr[7:6] == 2'b00 || hdr[5] != l_stack[lane])
            lane_rules = 1'b0;
          if (!cfg_retry) begin
            if (cmd != 2'b01 || field != {7'd0, l_session[l_stack[lane]]}) lane_rules = 1'b0;
          end else if (cmd == 2'b01) begin
            if (field != l_seq[8*lane+:8]) lane_rules = 1'b0;
          end else begin
            // Implicit: previous payload explicit, number follows, not forced,
            // and no earlier header of the beat carried the command
            if (!lane_expl || l_seq[8*lane+:8] != seq_next(
                    lane_prev
                ) || l_explicit[lane] || carried || field != rxs_good_seq_q)
              lane_rules = 1'b0;
          end
          lane_expl = (cmd == 2'b01);
          lane_prev = l_seq[8*lane+:8];
        end else begin
          if (hdr[7:6] != 2'b00 || hdr[5] != l_hs[lane]) lane_rules = 1'b0;
          if (cfg_retry && (cmd != (l_nak ? 2'b11 : 2'b10) || field != rxs_good_seq_q))
            lane_rules = 1'b0;
          if (!cfg_retry && (cmd != 2'b01 || field != 8'd0)) lane_rules = 1'b0;
        end
        if (cfg_retry && cmd != 2'b01) begin
          carried        = 1'b1;
          lane_carry_any = 1'b1;
          if (cmd == 2'b11) lane_nak_count++;
        end
      end
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lane_expl_q <= 1'b0;
      lane_seq_q  <= 8'd0;
    end else if (!cfg_run || dp_start) begin
      lane_expl_q <= 1'b0;
      lane_seq_q  <= 8'd0;
    end else if (l_valid && txf_valid_f1) begin
      lane_expl_q <= lane_expl && !l_pds;
      lane_seq_q  <= lane_prev;
    end
  end

  wire lane_f1 = txf_valid_f1 && l_valid;

  a_lane_crc :
  assert property (@(posedge lclk) disable iff (!rst_n) lane_f1 |-> lane_crc_ok);

  a_lane_body :
  assert property (@(posedge lclk) disable iff (!rst_n) lane_f1 |-> lane_body_ok);

  a_lane_header :
  assert property (@(posedge lclk) disable iff (!rst_n) lane_f1 |-> lane_rules);

  a_lane_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n) lane_f1 |-> txf_lanes_f1 == l_lanes);

  a_lane_ack_sent :
  assert property (@(posedge lclk) disable iff (!rst_n)
      lane_f1 |-> txf_ack_sent == lane_carry_any && txf_nak_sent_cnt == lane_nak_count);

  a_lane_pds :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_pds_f1 == (lane_f1 && l_pds));

  a_lane_pds_hdr :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txf_pds_f1 |-> txf_pds_hdr_f1 == {
        2'b11, 2'b00, cfg_retry ? l_pds_seq[3:0] : 4'd0, 3'b000, 1'b1,
        cfg_retry ? l_pds_seq[7:4] : 4'd0
      });

  c_lane_implicit :
  cover property (@(posedge lclk) disable iff (!rst_n)
      lane_f1 && cfg_retry && l_kind[1:0] == 2'b01 && txf_data_f1[13:12] != 2'b01);

  c_lane_break :
  cover property (@(posedge lclk) disable iff (!rst_n)
      lane_f1 && cfg_retry && l_kind[1:0] == 2'b10 && lane_expl_q && !l_restart &&
      l_seq[7:0] != seq_next(
      lane_seq_q
  ));

endmodule
