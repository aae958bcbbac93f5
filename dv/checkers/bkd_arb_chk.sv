// ============================================================================
// bkd_arb_chk.sv : transmit arbiter assertions
// ============================================================================

module bkd_arb_chk #(
    parameter int RDI_BYTES = 256,
    parameter int STACKS    = 2,
    parameter int CREDIT_W  = (RDI_BYTES == 512) ? 4 : 3,
    parameter int LEVEL_W   = (RDI_BYTES == 512) ? 6 : 5
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    cfg_run,
    input logic [             1:0] cfg_stack_en,
    input logic [             1:0] cfg_throttle,
    input logic [      STACKS-1:0] lsm_tx_en,
    input logic [    5*STACKS-1:0] txq_count,
    input logic [    4*STACKS-1:0] txq_pop,
    input logic                    rtx_room,
    input logic                    rtx_replay,
    input logic                    rtx_hs,
    input logic                    rtx_rp_valid,
    input logic                    rtx_rp_first,
    input logic                    arb_rp_take,
    input logic [    CREDIT_W-1:0] txp_credit,
    input logic [     LEVEL_W-1:0] txp_level,
    input logic                    txp_need_fill,
    input logic                    txp_pause_req,
    input logic [             7:0] rtx_next_seq,
    input logic [RDI_BYTES/64-1:0] arb_lanes_a1,
    input logic [RDI_BYTES/32-1:0] arb_kind_a1,
    input logic [RDI_BYTES/64-1:0] arb_stack_a1,
    input logic [ RDI_BYTES/8-1:0] arb_seq_a1,
    input logic [RDI_BYTES/64-1:0] arb_explicit_a1,
    input logic [RDI_BYTES/64-1:0] arb_hs_a1,
    input logic                    arb_pds_a1,
    input logic [             7:0] arb_pds_seq_a1,
    input logic                    arb_restart_a1,
    input logic                    arb_valid_a1,
    input logic [ RDI_BYTES*8-1:0] arb_data_a1,
    input logic [             1:0] arb_kind_lane0,
    input logic                    arb_stack_lane0,
    input logic [             7:0] arb_seq_lane0,
    input logic                    arb_sof_a1,
    input logic                    arb_eof_a1,
    input logic                    arb_explicit_lane0,
    input logic                    arb_hs_lane0,
    input logic                    arb_busy,
    input logic                    arb_cut
);

  localparam int S = RDI_BYTES / 64;
  localparam int BEATS = (S >= 4) ? 1 : 4 / S;
  // Credit for one 256-byte flit
  localparam int FLIT_CREDIT = (S == 8) ? 4 : S;
  localparam int SLOT1 = (S == 8) ? 4 : 0;

  wire               fmt_flit = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire               fmt_lane = (cfg_fmt == 3'd2);
  // At 512 bytes the 256-byte formats send one or two flit slots a beat, and
  // the slot checks below replace the flit checks that read lane 0 only
  wire               fmt_slot = fmt_flit && (S == 8);
  wire               fmt_walk = fmt_lane || fmt_slot;
  wire               lane_beat = arb_valid_a1 && fmt_lane;
  wire               walk_beat = arb_valid_a1 && fmt_walk;
  wire               payload = arb_kind_lane0 inside {2'b01, 2'b10};
  wire               flit_sof = arb_valid_a1 && arb_sof_a1 && fmt_flit && !fmt_slot;

  // ==========================================================================
  // Shadow of the flit stream on a1
  // ==========================================================================
  int                beat;
  logic              last_vld;
  logic              last_stack;
  logic              expl_due;
  logic [       1:0] flit_kind;
  logic [       7:0] flit_seq;
  logic              flit_stack;

  // Stacks from which a new flit could have started in the previous cycle
  logic [STACKS-1:0] new_ok;

  always_ff @(posedge lclk) begin
    for (int stack = 0; stack < STACKS; stack++) begin
      new_ok[stack] <= !rtx_replay && !rtx_hs && rtx_room && lsm_tx_en[stack] &&
          cfg_stack_en[stack] && (txq_count[5*stack+:5] >= 5'd4);
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      beat       <= 0;
      last_vld   <= 1'b0;
      last_stack <= 1'b0;
      expl_due   <= 1'b1;
      flit_kind  <= 2'b00;
      flit_seq   <= 8'd0;
      flit_stack <= 1'b0;
    end else begin
      if (arb_valid_a1 && fmt_flit) beat <= arb_eof_a1 ? 0 : (arb_sof_a1 ? 1 : beat + 1);
      if (!cfg_run) beat <= 0;
      if (!cfg_run) begin
        last_vld <= 1'b0;
        expl_due <= 1'b1;
      end else if (flit_sof) begin
        last_vld   <= payload;
        last_stack <= arb_stack_lane0;
        if (payload) expl_due <= 1'b0;
      end
      if (flit_sof) begin
        flit_kind  <= arb_kind_lane0;
        flit_seq   <= arb_seq_lane0;
        flit_stack <= arb_stack_lane0;
      end
    end
  end

  // ==========================================================================
  // Flow control and framing
  // ==========================================================================
  a_credit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && arb_sof_a1 && !fmt_walk |-> $past(
      txp_credit
  ) == CREDIT_W'(S));

  a_kind :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && !fmt_lane |-> arb_kind_lane0 != 2'b00);

  a_sof_first :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && fmt_flit |-> arb_sof_a1 == (beat == 0));

  a_eof_last :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && fmt_flit |-> arb_eof_a1 == ((arb_sof_a1 ? 0 : beat) == BEATS - 1));

  a_beats_back_to_back :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && !arb_eof_a1 && cfg_run |=> !cfg_run || (arb_valid_a1 && !arb_sof_a1));

  a_fields_held :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && !arb_sof_a1 && fmt_flit |->
      arb_kind_lane0 == flit_kind && arb_seq_lane0 == flit_seq && arb_stack_lane0 == flit_stack);

  a_pop_visible :
  assert property (@(posedge lclk) disable iff (!rst_n)
      5'(txq_pop[3:0]) <= txq_count[4:0] &&
          5'(txq_pop[4*STACKS-1-:4]) <= txq_count[5*STACKS-1-:5]);

  // Flit slots take whole flits
  a_pop_slot :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fmt_slot |-> txq_pop[1:0] == 2'b00 && txq_pop[4*STACKS-3-:2] == 2'b00);

  // A fill request with credit always gets a beat, so the packer never
  // runs dry inside a flit
  a_fill_served :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && fmt_flit && txp_need_fill && txp_credit >= CREDIT_W'(FLIT_CREDIT) |=>
          !cfg_run || arb_valid_a1);

  a_take_valid :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_rp_take |-> rtx_rp_valid && rtx_replay);

  a_cut_busy :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_cut |-> arb_busy);

  // ==========================================================================
  // Selection rules
  // ==========================================================================
  a_new_allowed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b01 |->
      (arb_stack_lane0 ? new_ok[STACKS-1] : new_ok[0]));

  // Only marked NOPs during the handshake, and unmarked fill NOPs where the
  // stream cannot pause
  a_hs_nop_only :
  assert property (@(posedge lclk) disable iff (!rst_n) flit_sof && $past(
      rtx_hs && !rtx_replay
  ) |-> arb_kind_lane0 == 2'b11 && (arb_hs_lane0 || $past(
      txp_need_fill
  )));

  a_hs_bit_nop :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_hs_lane0 |-> arb_kind_lane0 == 2'b11);

  a_nop_zero :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_valid_a1 && !fmt_walk && arb_kind_lane0 == 2'b11 |->
      arb_data_a1 == '0 && arb_seq_lane0 == 8'd0);

  // A throttled stack never has two payload flits in a row, replays included
  a_throttle :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && payload && (arb_stack_lane0 ? cfg_throttle[1] : cfg_throttle[0]) |->
      !(last_vld && last_stack == arb_stack_lane0));

  a_explicit_first :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && payload && expl_due |-> arb_explicit_lane0);

  a_replay_first :
  assert property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b10 |-> arb_explicit_lane0 == $past(
      rtx_rp_first
  ));

  a_single_stack :
  assert property (@(posedge lclk) disable iff (!rst_n)
      STACKS == 1 && arb_valid_a1 |-> arb_stack_a1 == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_replay :
  cover property (@(posedge lclk) disable iff (!rst_n) flit_sof && arb_kind_lane0 == 2'b10);

  c_hs_nop :
  cover property (@(posedge lclk) disable iff (!rst_n) flit_sof && arb_hs_lane0);

  c_throttle_gap :
  cover property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && !payload && last_vld && cfg_throttle[last_stack]);

  c_both_stacks :
  cover property (@(posedge lclk) disable iff (!rst_n)
      STACKS == 2 && flit_sof && payload && last_vld && last_stack != arb_stack_lane0);

  c_fill_nop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b11 && !arb_hs_lane0 && $past(
      txp_need_fill
  ));

  c_hs_fill_nop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      flit_sof && arb_kind_lane0 == 2'b11 && !arb_hs_lane0 && $past(
      rtx_hs && txp_need_fill
  ));

  c_drain :
  cover property (@(posedge lclk) disable iff (!rst_n) arb_cut);

  // ==========================================================================
  // Format 2 lanes and flit slots
  // ==========================================================================
  // Each Format 2 lane is a flit position, and so is each flit slot of a
  // 512-byte beat in the 256-byte formats, read in lane 0 or 4. The position
  // checks below run over both.
  function automatic logic [7:0] seq_next(logic [7:0] seq);
    return (seq == 8'd255) ? 8'd1 : seq + 8'd1;
  endfunction

  function automatic logic contiguous(logic [S-1:0] lanes);
    logic [S:0] plus_one;
    plus_one = {1'b0, lanes} + 1'b1;
    return (plus_one & {1'b0, lanes}) == '0;
  endfunction

  // Shadow of the flit positions sent: the last one, and whether the stream
  // runs. Both are kept across beats and pauses and cleared when dp_run falls.
  logic       pos_payload_q;
  logic       pos_stack_q;
  logic       stream_q;
  logic       lane_expl_due_q;
  logic [7:0] next_seq_q;
  logic       lane_any_new;
  logic       lane_any_payload;
  logic       stream_at;

  logic       lane_ok_kinds;
  logic       lane_no_mix;
  logic       lane_new_seq;
  logic       lane_replay_seq;
  logic       lane_throttle;
  logic       lane_nop_zero;
  logic       lane_new_expl;
  logic       lane_hs_nop;
  logic       lane_new_ok;
  logic       slot_fields;
  logic       pos_payload;
  logic       pos_stack;
  logic [3:0] lane_count;

  always_comb begin
    logic       any_new;
    logic       any_replay;
    logic       have_new;
    logic       have_replay;
    logic [7:0] last_new;
    logic [7:0] last_replay;
    lane_ok_kinds   = 1'b1;
    lane_new_seq    = 1'b1;
    lane_replay_seq = 1'b1;
    lane_throttle   = 1'b1;
    lane_nop_zero   = 1'b1;
    lane_new_expl   = 1'b1;
    any_new         = 1'b0;
    any_replay      = 1'b0;
    have_new        = 1'b0;
    have_replay     = 1'b0;
    last_new        = 8'd0;
    last_replay     = 8'd0;
    lane_count      = 4'd0;
    lane_hs_nop     = 1'b1;
    lane_new_ok     = 1'b1;
    slot_fields     = 1'b1;
    pos_payload     = pos_payload_q;
    pos_stack       = pos_stack_q;
    for (int lane = 0; lane < S; lane++) begin
      logic [1:0] kind;
      logic [7:0] seq;
      logic       stack;
      logic       data_zero;
      kind      = arb_kind_a1[2*lane+:2];
      seq       = arb_seq_a1[8*lane+:8];
      stack     = arb_stack_a1[lane];
      data_zero = (arb_data_a1[lane*512+:512] == '0);
      if (fmt_slot) begin
        // The four lanes of a slot carry the same fields
        if (lane % 4 != 0) begin
          if (arb_lanes_a1[lane] != arb_lanes_a1[lane-lane%4] ||
              arb_kind_a1[2*lane+:2] != arb_kind_a1[2*(lane-lane%4)+:2] ||
              arb_seq_a1[8*lane+:8] != arb_seq_a1[8*(lane-lane%4)+:8] ||
              arb_stack_a1[lane] != arb_stack_a1[lane-lane%4] ||
              arb_explicit_a1[lane] != arb_explicit_a1[lane-lane%4] ||
              arb_hs_a1[lane] != arb_hs_a1[lane-lane%4])
            slot_fields = 1'b0;
          continue;
        end
        for (int block = 1; block < 4; block++) begin
          if (arb_data_a1[(lane+block)*512+:512] != '0) data_zero = 1'b0;
        end
      end
      if (arb_hs_a1[lane] && kind != 2'b11) lane_hs_nop = 1'b0;
      if (fmt_slot && kind == 2'b01 && !(stack ? new_ok[STACKS-1] : new_ok[0])) lane_new_ok = 1'b0;
      if (arb_lanes_a1[lane]) begin
        lane_count++;
        if (kind == 2'b00) lane_ok_kinds = 1'b0;
        if (kind == 2'b01) begin
          any_new = 1'b1;
          if (have_new ? (seq != ((last_new == 8'd0) ? 8'd0 : seq_next(
                  last_new
              ))) : (seq != next_seq_q))
            lane_new_seq = 1'b0;
          if (lane_expl_due_q && !have_new && !arb_explicit_a1[lane]) lane_new_expl = 1'b0;
          have_new = 1'b1;
          last_new = seq;
        end
        if (kind == 2'b10) begin
          any_replay = 1'b1;
          if (have_replay && seq != seq_next(last_replay)) lane_replay_seq = 1'b0;
          have_replay = 1'b1;
          last_replay = seq;
        end
        if (kind inside {2'b01, 2'b10}) begin
          if (cfg_throttle[stack] && pos_payload && pos_stack == stack) lane_throttle = 1'b0;
          pos_payload = 1'b1;
          pos_stack   = stack;
        end else begin
          pos_payload = 1'b0;
          if (!data_zero || seq != 8'd0) lane_nop_zero = 1'b0;
        end
      end else if (kind != 2'b00) begin
        lane_ok_kinds = 1'b0;
      end
    end
    lane_no_mix = !(any_new && any_replay);
    lane_any_new = any_new;
    lane_any_payload = any_new || any_replay;
    stream_at = !lane_beat ? stream_q : (arb_lanes_a1 != '0) ? 1'b1 : arb_pds_a1 ? 1'b0 : stream_q;
    if (!fmt_lane) stream_at = 1'b0;
  end

  always_ff @(posedge lclk) begin
    next_seq_q <= rtx_next_seq;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pos_payload_q   <= 1'b0;
      pos_stack_q     <= 1'b0;
      stream_q        <= 1'b0;
      lane_expl_due_q <= 1'b1;
    end else if (!cfg_run || !fmt_walk) begin
      pos_payload_q   <= 1'b0;
      stream_q        <= 1'b0;
      lane_expl_due_q <= 1'b1;
    end else begin
      if (walk_beat && lane_any_payload) lane_expl_due_q <= 1'b0;
      if (walk_beat) begin
        pos_payload_q <= pos_payload;
        pos_stack_q   <= pos_stack;
      end
      stream_q <= stream_at;
    end
  end

  a_lane_marks :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> arb_sof_a1 && arb_eof_a1);

  a_lane_contiguous :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> contiguous(
      arb_lanes_a1
  ) && lane_ok_kinds);

  // Never more lanes than the credit of the decision cycle
  a_lane_credit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      walk_beat |-> int'(lane_count) * (fmt_slot ? 4 : 1) <= int'($past(
      txp_credit
  )) && int'(lane_count) <= S);

  // A slot beat holds slot 0 alone or both slots, each slot one flit
  a_slot_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      fmt_slot && arb_valid_a1 |-> arb_lanes_a1 inside {8'h0f, 8'hff} && slot_fields &&
          !arb_pds_a1 && !arb_restart_a1);

  a_slot_new_allowed :
  assert property (@(posedge lclk) disable iff (!rst_n) fmt_slot && arb_valid_a1 |-> lane_new_ok);

  a_lane_hs_nop :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_hs_nop);

  a_lane_no_mix :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_no_mix);

  a_lane_new_seq :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_new_seq);

  a_lane_replay_seq :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_replay_seq);

  // A throttled stack never holds two consecutive flit positions, across
  // beats, replays and pauses
  a_lane_throttle :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_throttle);

  a_lane_nop_zero :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_nop_zero);

  a_lane_new_explicit :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat |-> lane_new_expl);

  a_lane_pause :
  assert property (@(posedge lclk) disable iff (!rst_n) lane_beat && $past(
      txp_pause_req
  ) |-> arb_lanes_a1 == '0);

  a_lane_pds_running :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_pds_a1 |-> lane_beat && stream_q);

  a_lane_pds_alone :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_pds_a1 |-> arb_lanes_a1 == '0);

  a_lane_pds_seq :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_pds_a1 |-> arb_pds_seq_a1 == $past(
      rtx_next_seq
  ));

  // Blocks held ahead of the arbiter's next beat, flits counted as one block
  logic [3:0] lanes_f1_q;
  logic [6:0] held_now;
  logic       dry_now;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) lanes_f1_q <= '0;
    else lanes_f1_q <= 4'($countones(arb_lanes_a1));
  end

  assign held_now = 7'(txp_level) + 7'($countones(arb_lanes_a1)) + 7'(lanes_f1_q);
  assign dry_now  = held_now < 7'(3 * S);

  // A running stream with nothing sent is closed by a PDS on a pause request,
  // in a credit cycle outside a replay, and when it runs dry
  a_lane_pds_due :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && fmt_lane && stream_at &&
          (txp_pause_req || (txp_credit != '0 && !rtx_replay) || dry_now) |=>
      !cfg_run || arb_pds_a1 || (arb_valid_a1 && arb_lanes_a1 != '0));

  // While a replay is pending or read, the restart closes a stream that is
  // not dry
  a_lane_pds_held :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_run && fmt_lane && rtx_replay && !txp_pause_req && !dry_now |=> !arb_pds_a1);

  a_lane_pds_other :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_pds_a1 || arb_restart_a1 |-> fmt_lane);

  a_lane_restart :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_restart_a1 == $past(
      fmt_lane && arb_rp_take && rtx_rp_first && cfg_run
  ));

  a_lane_restart_replay :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_restart_a1 |-> lane_beat && arb_lanes_a1 != '0 &&
      ((arb_kind_a1[1:0] == 2'b10 && arb_explicit_a1[0]) ||
       (arb_kind_a1[1:0] == 2'b11 && arb_kind_a1[3:2] == 2'b10 && arb_explicit_a1[1])));

  a_lane_hs_only :
  assert property (@(posedge lclk) disable iff (!rst_n) walk_beat && $past(
      rtx_hs && !rtx_replay
  ) |-> !lane_any_new);

  a_lane_hs_mark :
  assert property (@(posedge lclk) disable iff (!rst_n)
      walk_beat |-> (arb_hs_a1 & ~arb_lanes_a1) == '0);

  c_lane_full :
  cover property (@(posedge lclk) disable iff (!rst_n) lane_beat && arb_lanes_a1 == '1);

  c_slot_pair :
  cover property (@(posedge lclk) disable iff (!rst_n)
      fmt_slot && arb_valid_a1 && arb_lanes_a1 == '1 && arb_kind_a1[1:0] == 2'b01 &&
      arb_kind_a1[2*SLOT1+:2] == 2'b01);

  // A replayed pair split by the throttle: a NOP in slot 1 behind a replayed
  // flit, or a replayed flit in slot 1 behind a NOP
  c_slot_split :
  cover property (@(posedge lclk) disable iff (!rst_n)
      fmt_slot && arb_valid_a1 && arb_lanes_a1 == '1 &&
      ((arb_kind_a1[1:0] == 2'b10 && arb_kind_a1[2*SLOT1+:2] == 2'b11) ||
       (arb_kind_a1[1:0] == 2'b11 && arb_kind_a1[2*SLOT1+:2] == 2'b10)));

  c_lane_pds :
  cover property (@(posedge lclk) disable iff (!rst_n) arb_pds_a1);

  c_lane_restart :
  cover property (@(posedge lclk) disable iff (!rst_n) arb_restart_a1);

  c_lane_gap :
  cover property (@(posedge lclk) disable iff (!rst_n)
      lane_beat && arb_lanes_a1[1] && arb_kind_a1[1:0] == 2'b01 && arb_kind_a1[3:2] == 2'b11);

endmodule
