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
    input logic [                 3:0] txf_nak_sent_cnt,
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

  // At 512 bytes each beat carries a whole flit in each of two slots
  localparam int SLOTS = (S > 4) ? 2 : 1;
  localparam int SL = S / SLOTS;
  localparam int BEATS = (S > 4) ? 1 : 4 / S;

  wire fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire fmt_pass = fmt_flit || (cfg_fmt == 3'd1) || (cfg_fmt == 3'd2);

  function automatic logic [7:0] seq_next(logic [7:0] seq);
    return (seq == 8'd255) ? 8'd1 : seq + 8'd1;
  endfunction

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

  function automatic logic hs_marked(logic [15:0] hdr);
    return hdr[7:6] == 2'b00 && hdr[5] && !hdr[4] && hdr[15:14] == 2'b00;
  endfunction

  // ==========================================================================
  // Flits assembled from f1
  // ==========================================================================
  // f1 is a1 delayed by exactly one cycle, so the a1 fields of a header beat
  // are registered once and read at the f1 header beat.
  logic [2047:0] flit[SLOTS];
  int beat;
  logic [SLOTS-1:0] done;
  logic [2:0] done_fmt;
  logic prev_expl;
  logic [7:0] prev_seq;

  wire hdr_is_f3 = (cfg_fmt == 3'd3);
  wire f1_flit = txf_valid_f1 && fmt_flit;
  wire [1:0] f1_beat = txf_sof_f1 ? 2'd0 : 2'(beat);
  wire f1_hdr_beat = f1_flit && (f1_beat == (hdr_is_f3 ? 2'(BEATS - 1) : 2'd0));

  logic [SLOTS-1:0] f1_slot_used;
  logic [SLOTS-1:0] f1_slot_on;
  logic [15:0] f1_hdr[SLOTS];
  logic [1:0] f1_kind[SLOTS];
  logic [7:0] f1_a1_seq[SLOTS];
  logic f1_a1_forced[SLOTS];
  logic f1_a1_stack[SLOTS];
  logic f1_a1_nak;
  logic [1:0] f1_a1_session;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      f1_slot_used[slot] = (slot == 0) || txf_lanes_f1[slot*SL];
      f1_slot_on[slot] = f1_hdr_beat && f1_slot_used[slot];
      f1_hdr[slot]       = hdr_is_f3 ? txf_data_f1[(slot*SL+SL-1)*544+44*8+:16] :
          txf_data_f1[slot*SL*544+:16];
    end
  end

  always_ff @(posedge lclk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      f1_kind[slot]      <= arb_kind_a1[2*slot*SL+:2];
      f1_a1_seq[slot]    <= arb_seq_a1[8*slot*SL+:8];
      f1_a1_forced[slot] <= arb_explicit_a1[slot*SL];
      f1_a1_stack[slot]  <= arb_stack_a1[slot*SL];
    end
    f1_a1_nak     <= rxs_nak_sched;
    f1_a1_session <= lsm_session;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      beat     <= 0;
      done     <= '0;
      done_fmt <= 3'd0;
      for (int slot = 0; slot < SLOTS; slot++) flit[slot] <= '0;
    end else begin
      done <= '0;
      if (f1_flit) begin
        done_fmt <= cfg_fmt;
        for (int slot = 0; slot < SLOTS; slot++) begin
          for (int lane = 0; lane < SL; lane++) begin
            flit[slot][(int'(f1_beat)*SL+lane)*512+:512] <= txf_data_f1[(slot*SL+lane)*544+:512];
          end
          done[slot] <= txf_eof_f1 && f1_slot_used[slot];
        end
        beat <= txf_eof_f1 ? 0 : int'(f1_beat) + 1;
      end
    end
  end

  // ==========================================================================
  // Header rules over the slots of a beat
  // ==========================================================================
  // Each rule gives one bit per slot. A later slot sees the explicit state
  // and number that the slots ahead of it left, and once a slot has carried
  // the Ack/Nak command a later payload slot carries its number.
  logic [SLOTS-1:0] bad_no_retry;
  logic [SLOTS-1:0] bad_nop;
  logic [SLOTS-1:0] bad_protid;
  logic [SLOTS-1:0] bad_explicit;
  logic [SLOTS-1:0] bad_forced;
  logic [SLOTS-1:0] bad_alternation;
  logic [SLOTS-1:0] bad_follows;
  logic [SLOTS-1:0] slot_implicit;
  logic             slot_expl;
  logic [      7:0] slot_prev;
  logic             slot_carried;
  logic [      3:0] slot_naks;

  always_comb begin
    slot_expl       = prev_expl;
    slot_prev       = prev_seq;
    slot_carried    = 1'b0;
    slot_naks       = 4'd0;
    bad_no_retry    = '0;
    bad_nop         = '0;
    bad_protid      = '0;
    bad_explicit    = '0;
    bad_forced      = '0;
    bad_alternation = '0;
    bad_follows     = '0;
    slot_implicit   = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [1:0] cmd;
      logic [7:0] field;
      logic       payload;
      cmd     = f1_hdr[slot][13:12];
      field   = {f1_hdr[slot][3:0], f1_hdr[slot][11:8]};
      payload = f1_kind[slot] inside {2'b01, 2'b10};
      if (f1_slot_on[slot]) begin
        if (!cfg_retry && (cmd != 2'b01 ||
                           field != {7'd0, payload && f1_a1_session[f1_a1_stack[slot]]}))
          bad_no_retry[slot] = 1'b1;
        if (cfg_retry && !payload &&
            (f1_hdr[slot][7:6] != 2'b00 || cmd != (f1_a1_nak ? 2'b11 : 2'b10) || !txf_ack_sent))
          bad_nop[slot] = 1'b1;
        if (payload && f1_hdr[slot][7:6] == 2'b00) bad_protid[slot] = 1'b1;
        if (cfg_retry && payload && cmd == 2'b01 && field != f1_a1_seq[slot])
          bad_explicit[slot] = 1'b1;
        if (cfg_retry && payload && f1_a1_forced[slot] && cmd != 2'b01) bad_forced[slot] = 1'b1;
        if (cfg_retry && payload && cmd != 2'b01) begin
          slot_implicit[slot] = 1'b1;
          if (!slot_expl || slot_carried || !txf_ack_sent) bad_alternation[slot] = 1'b1;
          if (f1_a1_seq[slot] != seq_next(slot_prev)) bad_follows[slot] = 1'b1;
        end
        if (cfg_retry && cmd != 2'b01) begin
          slot_carried = 1'b1;
          if (cmd == 2'b11) slot_naks++;
        end
        if (cfg_retry && payload) begin
          slot_expl = (cmd == 2'b01);
          slot_prev = f1_a1_seq[slot];
        end
      end
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      prev_expl <= 1'b0;
      prev_seq  <= 8'd0;
    end else begin
      if (f1_hdr_beat) begin
        prev_expl <= slot_expl;
        prev_seq  <= slot_prev;
      end
      if (!cfg_run) prev_expl <= 1'b0;
    end
  end

  // ==========================================================================
  // Handshake NOP tag
  // ==========================================================================
  // The tag marks exactly the f1 lanes that hold a marked NOP header: each
  // Format 2 lane at its bytes 0 and 1, the header block of a 256-byte flit.
  // A payload header never has protocol identifier 00b, so the pattern is
  // exact at f1.
  logic [S-1:0] hs_want;

  always_comb begin
    hs_want = '0;
    if (txf_valid_f1 && cfg_fmt == 3'd2) begin
      for (int lane = 0; lane < S; lane++) begin
        hs_want[lane] = txf_lanes_f1[lane] && hs_marked(txf_data_f1[lane*544+:16]);
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (f1_slot_on[slot] && hs_marked(f1_hdr[slot]))
          hs_want[slot*SL+(hdr_is_f3?SL-1 : 0)] = 1'b1;
      end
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
  // The whole flit is checked a cycle after its last beat, in the format it
  // was built in, because a PHY reset can clear cfg_fmt in that cycle
  wire done_f3 = (done_fmt == 3'd3);
  wire done_f34 = done_fmt inside {3'd3, 3'd4};

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [15:0] hdr = done_f3 ? flit[slot][236*8+:16] : flit[slot][15:0];
    wire [15:0] crc0 = done_f34 ? flit[slot][242*8+:16] : flit[slot][126*8+:16];
    wire [15:0] crc1 = done_f34 ? flit[slot][244*8+:16] : flit[slot][254*8+:16];
    wire [15:0] crc0_ref = crc_of(flit[slot], 0, done_f34 ? 128 : 126);
    wire [15:0] crc1_ref = crc_of(flit[slot], 128, done_f34 ? 114 : 126);

    a_crc0 :
    assert property (@(posedge lclk) disable iff (!rst_n) done[slot] |-> crc0 == crc0_ref);

    a_crc1 :
    assert property (@(posedge lclk) disable iff (!rst_n) done[slot] |-> crc1 == crc1_ref);

    a_tail_zero :
    assert property (@(posedge lclk) disable iff (!rst_n)
        done[slot] && done_f34 |-> flit[slot][2047-:80] == '0);

    a_hdr_not_pds :
    assert property (@(posedge lclk) disable iff (!rst_n)
        done[slot] |-> hdr != 16'h0000 && !hdr[4] && hdr[15:14] == 2'b00);
  end

  a_hdr_no_retry :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_no_retry == '0);

  a_hdr_nop :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_nop == '0);

  a_hdr_payload_protid :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_protid == '0);

  a_hdr_explicit :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_explicit == '0);

  a_hdr_forced :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_forced == '0);

  a_hdr_alternation :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_alternation == '0);

  // An implicit number is the previous payload flit's number plus one
  a_hdr_follows :
  assert property (@(posedge lclk) disable iff (!rst_n) bad_follows == '0);

  a_ack_pulse :
  assert property (@(posedge lclk) disable iff (!rst_n) txf_ack_sent && $past(
      cfg_fmt != 3'd2
  ) |-> slot_carried);

  a_nak_count :
  assert property (@(posedge lclk) disable iff (!rst_n) $past(
      cfg_fmt != 3'd2
  ) |-> txf_nak_sent_cnt == (txf_ack_sent ? slot_naks : 4'd0));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_implicit :
  cover property (@(posedge lclk) disable iff (!rst_n) slot_implicit != '0);

  c_implicit_slot1 :
  cover property (@(posedge lclk) disable iff (!rst_n) slot_implicit[SLOTS-1] && SLOTS > 1);

  c_nak_nop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      f1_slot_on[0] && !(f1_kind[0] inside {2'b01, 2'b10}) && f1_hdr[0][13:12] == 2'b11);

  c_multi_beat :
  cover property (@(posedge lclk) disable iff (!rst_n) txf_valid_f1 && !txf_sof_f1);

  // ==========================================================================
  // Format 2 lanes
  // ==========================================================================
  wire fmt_lane = (cfg_fmt == 3'd2);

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
  logic [3:0] lane_nak_count;

  always_comb begin
    logic carried;
    lane_expl      = lane_expl_q && !l_restart;
    lane_prev      = lane_seq_q;
    lane_rules     = 1'b1;
    lane_crc_ok    = 1'b1;
    lane_body_ok   = 1'b1;
    lane_carry_any = 1'b0;
    lane_nak_count = 4'd0;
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
