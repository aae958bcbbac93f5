// ============================================================================
// bkd_rxseq_chk.sv : receive sequence assertions
// ============================================================================

module bkd_rxseq_chk #(
    parameter int STACKS    = 2,
    parameter int RDI_BYTES = 256,
    parameter int LANES     = (RDI_BYTES > 256) ? RDI_BYTES / 64 : 4
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    cfg_retry,
    input logic                    lsm_clear,
    input logic                    rxu_resync_u3,
    input logic [             7:0] rxs_expect_seq,
    input logic [             7:0] rxs_good_seq,
    input logic [      STACKS-1:0] rxq_wr,
    input logic [   LANES*512-1:0] rxq_data,
    input logic [      STACKS-1:0] rxq_room,
    input logic                    rxs_ack_valid,
    input logic                    rxs_ack_pend,
    input logic                    rxs_nak_sched,
    input logic                    txf_ack_sent,
    input logic                    rxs_ce_crc,
    input logic                    rxs_ue_crc,
    input logic                    rxs_ce_overflow,
    input logic                    rxs_ue_overflow,
    input logic                    rxs_accept,
    input logic                    rxs_dup,
    input logic                    rxs_stray,
    input logic                    rxs_explicit,
    input logic                    rxs_crc_good,
    input logic                    rxs_crc_bad,
    input logic                    rxs_marked_nop,
    input logic                    rxs_known_q,
    input logic                    rxs_overflow,
    input logic [       LANES-1:0] rxu_pds_u3,
    input logic [       LANES-1:0] rxu_lanes_u3,
    input logic [       LANES-1:0] rxs_pds_of,
    input logic [       LANES-1:0] rxs_acks_of,
    input logic [       LANES-1:0] rxs_lane_valid,
    input logic [       LANES-1:0] rxs_crc_bad_of,
    input logic [       LANES-1:0] rxs_overflow_of,
    input logic [            15:0] rxs_err_hdr,
    input logic [    16*LANES-1:0] rxu_hdr_u3,
    input logic [STACKS*LANES-1:0] rxq_lanes,
    input logic                    rxs_ack_nak,
    input logic [             7:0] rxs_ack_seq,
    input logic [             3:0] rxs_nak_cnt,
    input logic [             3:0] rxs_crc_cnt
);

  localparam int SLOTS = LANES / 4;

  // First lane of each 256-byte flit slot
  function automatic logic [LANES-1:0] slot_heads();
    logic [LANES-1:0] heads;
    heads = '0;
    for (int slot = 0; slot < SLOTS; slot++) heads[4*slot] = 1'b1;
    return heads;
  endfunction

  function automatic logic [7:0] next_number(logic [7:0] value);
    return (value == 8'd255) ? 8'd1 : value + 8'd1;
  endfunction

  wire retry = cfg_retry && (cfg_fmt inside {3'd2, 3'd3, 3'd4, 3'd5, 3'd6});

  // Lane 0 carries the first 256-byte flit, so the lane 0 rules below hold
  // outside Format 2 only, and at 512 bytes only while slot 1 holds no flit
  wire flit256 = (cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6});
  wire f2 = (cfg_fmt == 3'd2);
  wire alone = flit256 && ((SLOTS == 1) || !rxs_lane_valid[LANES-4]);

  function automatic int dist255(logic [7:0] later, logic [7:0] earlier);
    int d;
    d = int'((later == 8'd255) ? 8'd0 : later) - int'((earlier == 8'd255) ? 8'd0 : earlier);
    return (d < 0) ? d + 255 : d;
  endfunction

  // ==========================================================================
  // Sequence state
  // ==========================================================================
  a_expect_range :
  assert property (@(posedge lclk) disable iff (!rst_n) rxs_expect_seq != 8'd0);

  a_good_behind_expect :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (rxs_good_seq == 8'd0) ? (rxs_expect_seq == 8'd1) :
                               (rxs_expect_seq == next_number(
      rxs_good_seq
  )));

  a_expect_steps :
  assert property (@(posedge lclk) disable iff (!rst_n) $changed(
      rxs_expect_seq
  ) && !f2 && (SLOTS == 1) |-> $past(
      lsm_clear
  ) || rxs_expect_seq == next_number(
      $past(rxs_expect_seq)
  ));

  // A group moves E by at most one per flit
  a_expect_steps_group :
  assert property (@(posedge lclk) disable iff (!rst_n) $changed(
      rxs_expect_seq
  ) && !$past(
      lsm_clear
  ) |-> dist255(
      rxs_expect_seq, $past(rxs_expect_seq)
  ) <= (f2 ? LANES : SLOTS));

  a_accept_clears_nak :
  assert property (@(posedge lclk) disable iff (!rst_n)
      alone &&
      retry && rxs_accept && !lsm_clear |=> !rxs_nak_sched);

  a_loss_schedules_nak :
  assert property (@(posedge lclk) disable iff (!rst_n)
      alone &&
      retry && (rxs_crc_bad || rxs_stray || rxs_overflow) && !lsm_clear |=> rxs_nak_sched);

  a_dup_acks :
  assert property (@(posedge lclk) disable iff (!rst_n)
      alone &&
      retry && rxs_dup && !rxs_overflow && !lsm_clear |=>
      rxs_ack_pend && (rxs_known_q || ((SLOTS > 1) && $past(
      rxu_resync_u3
  ))));

  // With two slots a resync lies between them, after lane 0
  a_resync_unknown :
  assert property (@(posedge lclk) disable iff (!rst_n)
      alone && rxu_resync_u3 && ((SLOTS > 1) || (!rxs_accept && !(rxs_dup && !rxs_overflow)))
      |=> !rxs_known_q);

  a_implicit_needs_known :
  assert property (@(posedge lclk) disable iff (!rst_n)
      alone &&
      rxs_accept && !rxs_explicit |-> rxs_known_q && ((SLOTS > 1) || !rxu_resync_u3));

  a_marked_nop_acks :
  assert property (@(posedge lclk) disable iff (!rst_n)
      alone &&
      retry && rxs_crc_good && rxs_marked_nop && !lsm_clear |=> rxs_ack_pend);

  // ==========================================================================
  // Delivery and events
  // ==========================================================================
  a_write_onehot :
  assert property (@(posedge lclk) disable iff (!rst_n) !f2 && (SLOTS == 1) |-> $onehot0(rxq_wr));

  // ==========================================================================
  // Ack pending
  // ==========================================================================
  // The formatter reads G one cycle before txf_ack_sent. ACK_PENDING may fall
  // only after an Ack of the G that is still the newest.
  a_ack_pend_newest :
  assert property (@(posedge lclk) disable iff (!rst_n) $fell(
      rxs_ack_pend
  ) && !$past(
      lsm_clear
  ) |-> $past(
      txf_ack_sent
  ) && $past(
      rxs_good_seq, 2
  ) == $past(
      rxs_good_seq
  ));

  // ==========================================================================
  // Format 2 lanes
  // ==========================================================================
  // A lane is handled only in Format 2 or as lane 0, a PDS is dropped and
  // clears KNOWN, and only a candidate can be a PDS
  a_lanes_f2 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !f2 |-> (rxs_lane_valid & ~slot_heads()) == '0);

  a_lanes_presented :
  assert property (@(posedge lclk) disable iff (!rst_n) (rxs_lane_valid & ~rxu_lanes_u3) == '0);

  a_pds_only_candidate :
  assert property (@(posedge lclk) disable iff (!rst_n) (rxs_pds_of & ~rxu_pds_u3) == '0);

  a_pds_clears_known :
  assert property (@(posedge lclk) disable iff (!rst_n)
      f2 && (|rxs_pds_of) && !lsm_clear |=> !rxs_known_q);

  // The Ack or Nak passed is that of the last lane that carries one, and the
  // counts take every lane of the group
  function automatic logic [8:0] last_ack(logic [LANES-1:0] acks, logic [16*LANES-1:0] hdr);
    logic [8:0] found;
    found = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (acks[lane]) found = {hdr[16*lane+12], hdr[16*lane+:4], hdr[16*lane+8+:4]};
    end
    return found;
  endfunction

  function automatic logic [3:0] naks(logic [LANES-1:0] acks, logic [16*LANES-1:0] hdr);
    logic [3:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) count += 4'(acks[lane] && hdr[16*lane+12]);
    return count;
  endfunction

  a_ack_last_lane :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (|rxs_acks_of) && !lsm_clear |=>
      rxs_ack_valid && {rxs_ack_nak, rxs_ack_seq} == $past(
      last_ack(rxs_acks_of, rxu_hdr_u3)
  ));

  a_nak_count :
  assert property (@(posedge lclk) disable iff (!rst_n) !lsm_clear |=> rxs_nak_cnt == $past(
      naks(rxs_acks_of, rxu_hdr_u3)
  ));

  a_crc_count :
  assert property (@(posedge lclk) disable iff (!rst_n) 1'b1 |=> rxs_crc_cnt == $past(
      4'($countones(rxs_crc_bad_of))
  ));

  // At 512 bytes a 256-byte flit is written as the four lanes of its slot
  for (genvar s = 0; s < STACKS; s++) begin : g_slot_lanes
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_slot_whole :
      assert property (@(posedge lclk) disable iff (!rst_n)
          flit256 && rxq_wr[s] |-> rxq_lanes[LANES*s+4*slot+:4] inside {4'h0, 4'hF});
    end
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    a_write_with_room :
    assert property (@(posedge lclk) disable iff (!rst_n) rxq_wr[s] |-> $past(rxq_room[s]));
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam int BASE = 2048 * slot;

    a_adapter_bytes_std_end :
    assert property (@(posedge lclk) disable iff (!rst_n)
        (|rxq_wr) && cfg_fmt == 3'd3 |->
        rxq_data[BASE+236*8+:6] == 6'd0 && rxq_data[BASE+237*8+:8] == 8'd0 &&
        rxq_data[BASE+242*8+:14*8] == '0);

    a_adapter_bytes_lat :
    assert property (@(posedge lclk) disable iff (!rst_n)
        (|rxq_wr) && cfg_fmt inside {3'd5, 3'd6} |->
        rxq_data[BASE+:6] == 6'd0 && rxq_data[BASE+8+:8] == 8'd0 &&
        rxq_data[BASE+126*8+:16] == 16'd0 && rxq_data[BASE+254*8+:16] == 16'd0);
  end

  a_ack_only_retry :
  assert property (@(posedge lclk) disable iff (!rst_n) rxs_ack_valid |-> $past(retry));

  a_crc_class :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !(rxs_ce_crc && rxs_ue_crc) && !(rxs_ce_overflow && rxs_ue_overflow));

  a_ce_only_retry :
  assert property (@(posedge lclk) disable iff (!rst_n) rxs_ce_crc || rxs_ce_overflow |-> $past(
      retry, 2
  ));

  // Error events and header, one lclk behind the Ack/Nak register
  function automatic logic [15:0] first_err_hdr(logic [LANES-1:0] errs, logic [16*LANES-1:0] hdr);
    for (int lane = 0; lane < LANES; lane++) if (errs[lane]) return hdr[16*lane+:16];
    return 16'h0000;
  endfunction

  a_crc_event :
  assert property (@(posedge lclk) disable iff (!rst_n)
      1'b1 |=> ##1 (rxs_ce_crc || rxs_ue_crc) == $past(
      |rxs_crc_bad_of, 2
  ));

  a_overflow_event :
  assert property (@(posedge lclk) disable iff (!rst_n) 1'b1 |=> ##1 rxs_ce_overflow == $past(
      retry && (|rxs_overflow_of), 2
  ));

  a_err_hdr :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (|(rxs_crc_bad_of | rxs_overflow_of)) |=> ##1 rxs_err_hdr == $past(
      first_err_hdr(rxs_crc_bad_of | rxs_overflow_of, rxu_hdr_u3), 2
  ));

  a_err_hdr_held :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !(|(rxs_crc_bad_of | rxs_overflow_of)) |=> ##1 $stable(
      rxs_err_hdr
  ));

  // ==========================================================================
  // Compares of L at 512 bytes
  // ==========================================================================
  // The compares of L against E come from compares of each anchor candidate
  // registered in the cycle before. While KNOWN is set they must equal the
  // compares of L itself: D = E - L - 1 is hit at count j and lies in the
  // duplicate span behind E - j.
  if (LANES > 4) begin : g_wide
    logic [LANES-1:0] gap_hits;
    logic [LANES-1:0] gap_nears;
    int               distance;

    always_comb begin
      distance = dist255(rxs_expect_seq, bkd_rxseq.u_decide.rxs_last_q);
      for (int gap = 0; gap < LANES; gap++) begin
        gap_hits[gap]  = (distance == gap + 1);
        gap_nears[gap] = (distance >= gap + 2) && (distance <= gap + 128);
      end
    end

    a_lead_hits :
    assert property (@(posedge lclk) disable iff (!rst_n)
        rxs_known_q |-> bkd_rxseq.u_decide.rxs_gap_hits[LANES-1:0] == gap_hits);

    a_lead_nears :
    assert property (@(posedge lclk) disable iff (!rst_n)
        rxs_known_q |-> bkd_rxseq.u_decide.rxs_gap_nears[LANES-1:0] == gap_nears);
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_accept_implicit :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_accept && !rxs_explicit);
  c_duplicate :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_dup);
  c_stray :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_stray);
  c_overflow :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_ce_overflow);
  c_crc :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_ce_crc);
  c_marked_nop :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_marked_nop);
  c_ack_sent_with_pend :
  cover property (@(posedge lclk) disable iff (!rst_n) txf_ack_sent && rxs_ack_pend);
  c_wrap :
  cover property (@(posedge lclk) disable iff (!rst_n) rxs_accept && rxs_expect_seq == 8'd255);
  c_pds_f2 :
  cover property (@(posedge lclk) disable iff (!rst_n) f2 && (|rxs_pds_of));
  c_pds_candidate_bad :
  cover property (@(posedge lclk) disable iff (!rst_n) f2 && (|(rxu_pds_u3 & ~rxs_pds_of)));
  c_two_acks_f2 :
  cover property (@(posedge lclk) disable iff (!rst_n) f2 && !$onehot0(rxs_acks_of));
  c_two_flits :
  cover property (@(posedge lclk) disable iff (!rst_n) flit256 && (SLOTS > 1) && $countones(
      rxs_lane_valid
  ) == 2);

endmodule
