// ============================================================================
// bkd_txpack_chk.sv : packer assertions
// ============================================================================

module bkd_txpack_chk #(
    parameter int RDI_BYTES = 256
) (
    input logic                                 lclk,
    input logic                                 rst_n,
    input logic [                          2:0] cfg_fmt,
    input logic                                 cfg_run,
    input logic                                 txf_valid_f1,
    input logic [             RDI_BYTES/64-1:0] txf_lanes_f1,
    input logic                                 txf_sof_f1,
    input logic                                 txf_restart_f1,
    input logic                                 txf_pds_f1,
    input logic [             RDI_BYTES/64-1:0] txf_hs_f1,
    input logic [(RDI_BYTES > 256 ? 4 : 3)-1:0] txp_credit,
    input logic                                 txp_need_fill,
    input logic                                 txp_paused,
    input logic                                 txp_pause_req,
    input logic [             RDI_BYTES/64-1:0] par_tx_mask,
    input logic [             RDI_BYTES/64-1:0] txp_mask,
    input logic                                 par_tx_shift,
    input logic                                 txp_load,
    input logic [              RDI_BYTES*8-1:0] txp_next_data,
    input logic                                 rdi_lp_valid,
    input logic [              RDI_BYTES*8-1:0] rdi_lp_data,
    input logic [             RDI_BYTES/64-1:0] txp_hs_p1,
    input logic                                 rdi_pl_trdy,
    input logic                                 rdi_pl_stallreq,
    input logic                                 rdi_lp_stallack,
    input logic                                 txp_run,
    input logic                                 txp_framed,
    input logic                                 txp_f2,
    input logic                                 txp_f2_run,
    input logic                                 txp_in,
    input logic                                 txp_out_free,
    input logic                                 txp_load_now,
    input logic [(RDI_BYTES > 256 ? 4 : 3)-1:0] txp_need,
    input logic [(RDI_BYTES > 256 ? 6 : 5)-1:0] txp_head_q,
    input logic [(RDI_BYTES > 256 ? 6 : 5)-1:0] txp_tail_q,
    input logic [(RDI_BYTES > 256 ? 6 : 5)-1:0] txp_count_q,
    input logic [(RDI_BYTES > 256 ? 6 : 5)-1:0] txp_in_count,
    input logic [                          1:0] txp_got_q,
    input logic                                 txp_mid_next,
    input logic [  (RDI_BYTES > 256 ? 6 : 5):0] txp_avail,
    input logic                                 txp_rescue_grant,
    input logic                                 txp_half_grant,
    input logic                                 txp_stall_hold_q,
    input logic                                 txp_safe_next
);

  `include "bkd_defs.vh"
  `include "bkd_txpack.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int DEPTH = TXP_DEPTH_BEATS * S + BKD_FLIT_BLOCKS;

  // At 512 bytes a beat holds one flit or two, and a beat reaches the output
  // register only from the residue
  localparam bit WIDE = S > BKD_FLIT_BLOCKS;
  localparam int LANE_W = WIDE ? 4 : 3;

  // Credit as the arbiter saw it when it chose the beat now at the packer
  logic [LANE_W-1:0] credit_d1;
  logic [LANE_W-1:0] credit_d2;
  logic              rescue_d1;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      credit_d1 <= '0;
      credit_d2 <= '0;
      rescue_d1 <= 1'b0;
    end else begin
      credit_d1 <= txp_credit;
      credit_d2 <= credit_d1;
      rescue_d1 <= txp_rescue_grant || txp_half_grant;
    end
  end

  // ==========================================================================
  // Credit handshake with the arbiter
  // ==========================================================================
  a_credit_value :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !txp_f2 |-> txp_credit == 0 || txp_credit == S || (WIDE && txp_credit == BKD_FLIT_BLOCKS));

  a_credit_needs_run :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_credit != 0 |-> $past(
      txp_run || txp_f2_run
  ));

  // A flit starts only on credit given two cycles earlier
  a_start_on_credit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_run && txf_valid_f1 && (txf_sof_f1 || !txp_framed) |->
          (WIDE && txp_framed) ? credit_d2 >= txp_in_count && txp_in_count != 0 : credit_d2 == S);

  // A flit stops between its beats only where credit was withheld
  a_gap_on_withheld :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_run && txp_framed && (txp_got_q != 0) && !txf_valid_f1 |-> credit_d2 == 0);

  a_no_credit_in_stall :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_stall_hold_q |-> txp_credit == 0 || rescue_d1);

  // Below 512 bytes, with no parity slot that moves the grid, a stall request
  // stops credit at once, inside a flit as well
  a_stall_stops_credit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !WIDE && txp_run && txp_framed && !par_tx_shift && rdi_pl_stallreq |=>
          txp_credit == 0 || rescue_d1);

  // Below 512 bytes, with no parity slot that moves the grid, credit leaves
  // at most one beat in the residue
  a_credit_one_beat :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !WIDE && txp_framed && txp_credit != 0 && !rescue_d1 && !$past(
      par_tx_shift
  ) |-> txp_count_q <= S);

  // ==========================================================================
  // Residue buffer
  // ==========================================================================
  a_count_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_count_q <= DEPTH);

  a_pointer_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_head_q < DEPTH && txp_tail_q < DEPTH);

  a_pointer_distance :
  assert property (@(posedge lclk) disable iff (!rst_n)
      ((txp_tail_q + DEPTH - txp_head_q) % DEPTH) == (txp_count_q % DEPTH));

  a_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_in |-> txp_count_q + txp_in_count <= DEPTH);

  a_no_underflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_load && !txp_f2 |-> txp_avail >= txp_need);

  // Blocks leave at the next free beat, so the RDI never idles with the flit
  // grid off the beat grid
  a_no_bubble :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !WIDE && txp_run && txp_out_free && (txp_avail != 0) |-> txp_load_now);

  // The stream stops only between flits
  a_pause_on_boundary :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !WIDE && txp_run && txp_framed && txp_out_free && !txp_load_now |->
          txp_avail == 0 && !txp_mid_next);

  // At 512 bytes a residue of whole beats leaves at the next free beat, and
  // only a part beat (one flit, or blocks moved by a parity slot) waits
  a_wide_no_bubble :
  assert property (@(posedge lclk) disable iff (!rst_n)
      WIDE && txp_run && txp_out_free && !txp_load_now |-> txp_avail % S != 0 || txp_avail == 0);

  // Without parity that moves the grid the residue is always whole beats, so
  // an idle link never asks for fill. At 512 bytes a lone flit asks as well.
  // At 512 bytes a parity slot can leave the residue off the flit grid, and
  // the output must then keep sending until the grid is back
  a_wide_no_idle_in_flit :
  assert property (@(posedge lclk) disable iff (!rst_n)
      WIDE && txp_run && txp_framed && txp_out_free && !txp_load_now |->
          txp_avail % BKD_FLIT_BLOCKS == 0);

  a_fill_needs_shift :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_need_fill |-> $past(
      par_tx_shift
  ) || (WIDE && txp_count_q % S == BKD_FLIT_BLOCKS));

  a_fill_off_grid :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_run && txp_framed && (txp_count_q % S != 0) |-> txp_need_fill);

  // ==========================================================================
  // RDI output
  // ==========================================================================
  a_hold_on_trdy :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rdi_lp_valid && !rdi_pl_trdy ##1 cfg_run |-> rdi_lp_valid && $stable(
      rdi_lp_data
  ));

  a_quiet_without_run :
  assert property (@(posedge lclk) disable iff (!rst_n) !$past(cfg_run) |-> !rdi_lp_valid);

  a_paused_quiet :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_paused |-> !rdi_lp_valid);

  a_raw_no_parity :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_fmt == BKD_FMT_RAW && txp_load |-> txp_need == S);

  // ==========================================================================
  // Stall handshake
  // ==========================================================================
  a_stallack_quiet :
  assert property (@(posedge lclk) disable iff (!rst_n) rdi_lp_stallack |-> !rdi_lp_valid);

  a_stallack_on_request :
  assert property (@(posedge lclk) disable iff (!rst_n) rdi_lp_stallack |-> $past(rdi_pl_stallreq));

  a_stallack_drops :
  assert property (@(posedge lclk) disable iff (!rst_n) !rdi_pl_stallreq |=> !rdi_lp_stallack);

  // Once given, the acknowledge stays while the request does, also across a
  // start of the transmitter
  a_stallack_holds :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rdi_pl_stallreq && rdi_lp_stallack |=> rdi_lp_stallack);

  a_stallack_stopped :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rdi_pl_stallreq && !(txp_run || txp_f2_run) |=> rdi_lp_stallack);

  // Where a stall request finds no pause point between flits, the stream
  // must keep moving, with NOP flits if nothing else comes
  a_stall_refusal_fills :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_run && txp_framed && rdi_pl_stallreq && !txp_stall_hold_q && !txp_safe_next &&
          !txp_mid_next |=> txp_need_fill);

  // For every N below S the flit grid returns to the beat grid within 1024
  // beats, so a request still open after twice that many lclk with
  // rdi_pl_trdy high has hung
  localparam int STALL_LIVE = 2048;
  int stall_open_q;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      stall_open_q <= 0;
    end else if (!rdi_pl_stallreq || rdi_lp_stallack || !(txp_run || txp_f2_run)) begin
      stall_open_q <= 0;
    end else if (rdi_pl_trdy) begin
      stall_open_q <= stall_open_q + 1;
    end
  end

  a_stall_ends :
  assert property (@(posedge lclk) disable iff (!rst_n) stall_open_q < STALL_LIVE)
  else $error("stall request open for %0d lclk with rdi_pl_trdy high", STALL_LIVE);

  // ==========================================================================
  // Format 2
  // ==========================================================================
  // Residue state lives in the Format 2 submodule
  logic [S-1:0] f2_fill_lanes;

  always_comb begin
    for (int l = 0; l < S; l++) begin
      f2_fill_lanes[l] = !par_tx_mask[l] &&
          (u_f2.f2_fill_beat || !u_f2.f2_take[u_f2.f2_rank[l*LANE_W+:LANE_W]]);
    end
  end

  a_f2_credit_range :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_f2 |-> txp_credit <= S);

  // Whole beats while owed fill holds credit back
  a_f2_whole_credit_held :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_f2 && $past(
      u_f2.f2_fill_held
  ) |-> txp_credit == 0 || txp_credit == S);

  a_f2_lanes_contiguous :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2_run && txf_valid_f1 |-> ((txf_lanes_f1 + 1'b1) & txf_lanes_f1) == 0);

  a_f2_lanes_on_credit :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_f2_run && txf_valid_f1 |-> $countones(
      txf_lanes_f1
  ) <= credit_d2);

  a_f2_no_credit_paused :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_pause_req |-> txp_credit == 0);

  a_f2_no_lanes_paused :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_f2_run && $past(
      txp_pause_req, 2
  ) && $past(
      txp_pause_req
  ) |-> !(txf_valid_f1 && (txf_lanes_f1 != 0)));

  a_f2_pause_on_request :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_pause_req |-> $past(
      rdi_pl_stallreq && txp_f2_run
  ));

  a_f2_count_bound :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2_run |-> u_f2.f2_count_q + u_f2.f2_new_count <= DEPTH);

  a_f2_pointer_distance :
  assert property (@(posedge lclk) disable iff (!rst_n)
      ((u_f2.f2_tail_q + DEPTH - u_f2.f2_head_q) % DEPTH) == (u_f2.f2_count_q % DEPTH));

  a_f2_no_underflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2 && txp_load |-> u_f2.f2_taken <= u_f2.f2_avail);

  a_f2_beat_full :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2 && txp_load && !u_f2.f2_fill_beat && !u_f2.f2_has_close |->
          u_f2.f2_taken == u_f2.f2_data_lanes);

  a_f2_fill_zero :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_f2 && txp_load |-> (f2_fill_mask(
      f2_fill_lanes
  ) & txp_next_data) == 0);

  a_f2_close_ends_beat :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2 && txp_load && !u_f2.f2_fill_beat && u_f2.f2_has_close |->
          u_f2.f2_taken == u_f2.f2_close_rank + 1);

  // A new stream starts at rank 0 of a beat after the fill
  a_f2_fill_takes_nothing :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2 && txp_load && u_f2.f2_fill_beat |-> u_f2.f2_taken == 0);

  a_f2_carry_only_running :
  assert property (@(posedge lclk) disable iff (!rst_n)
      u_f2.f2_carry_count_q != 0 |-> u_f2.f2_running_q);

  a_f2_stallack_closed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2_run && rdi_lp_stallack |->
          !u_f2.f2_running_q && u_f2.f2_count_q == 0 && u_f2.f2_fill_q == 0);

  // Once a running stream has data or fill in the packer, the RDI register
  // takes a beat whenever it is free, up to the end of the closing fill. The
  // arbiter's fill NOPs and its PDS without credit are what keep this true.
  //
  // At 512 bytes no f1 beat passes the residue, so the first beat of a
  // stream that starts on a part credit waits for the next f1 beat. That wait
  // lies ahead of the stream's first beat on the RDI and is allowed.
  logic f2_sent_q;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      f2_sent_q <= 1'b0;
    end else if (!txp_f2_run) begin
      f2_sent_q <= 1'b0;
    end else if (txp_load && !u_f2.f2_fill_beat && u_f2.f2_taken != 0) begin
      f2_sent_q <= !u_f2.f2_has_close;
    end
  end

  a_f2_no_idle_in_stream :
  assert property (@(posedge lclk) disable iff (!rst_n)
      txp_f2_run && txp_out_free && (!WIDE || f2_sent_q || u_f2.f2_fill_q != 0) &&
          (u_f2.f2_running_q || u_f2.f2_count_q != 0 || u_f2.f2_fill_q != 0) |-> txp_load);

  a_f2_no_fill_request :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_f2 |-> !txp_need_fill);

  function automatic logic [S*512-1:0] f2_fill_mask(logic [S-1:0] lanes);
    logic [S*512-1:0] mask;
    for (int l = 0; l < S; l++) mask[l*512+:512] = {512{lanes[l]}};
    return mask;
  endfunction

  c_f2_close :
  cover property (@(posedge lclk) disable iff (!rst_n)
      txp_f2 && txp_load && !u_f2.f2_fill_beat && u_f2.f2_has_close);

  c_f2_fill_beat :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_f2 && txp_load && u_f2.f2_fill_beat);

  c_f2_restart_close :
  cover property (@(posedge lclk) disable iff (!rst_n) u_f2.f2_restart_close);

  c_f2_partial_credit :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_f2 && txp_credit != 0 && txp_credit < S);

  c_f2_part_credit_held :
  cover property (@(posedge lclk) disable iff (!rst_n)
      txp_f2 && u_f2.f2_fill_held && u_f2.f2_room != 0 && u_f2.f2_room < S);

  c_f2_parity_lane :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_f2 && txp_load && (par_tx_mask != 0));

  c_f2_stallack :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_f2 && $rose(rdi_lp_stallack));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_residue :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_count_q != 0 && txp_load);

  // ==========================================================================
  // Handshake NOP tag
  // ==========================================================================
  // A tagged RDI lane holds a marked NOP header where a flit header can lie:
  // byte 0 of the block, byte 44 in Format 3, any 4-byte word in Format 2.
  // Every tag taken from f1 leaves exactly once, unless the run drops first.
  function automatic logic hs_marked(logic [15:0] hdr);
    return hdr[7:6] == 2'b00 && hdr[5] && !hdr[4] && hdr[15:14] == 2'b00;
  endfunction

  function automatic logic hs_in_block(logic [511:0] block);
    logic hit;
    hit = 1'b0;
    if (txp_f2) begin
      for (int word = 0; word < 16; word++) hit |= hs_marked(block[word*32+:16]);
    end else if (cfg_fmt == 3'd3) begin
      hit = hs_marked(block[44*8+:16]);
    end else begin
      hit = hs_marked(block[15:0]);
    end
    return hit;
  endfunction

  logic [S-1:0] hs_bad_lanes;

  always_comb begin
    for (int l = 0; l < S; l++) begin
      hs_bad_lanes[l] = txp_hs_p1[l] && !hs_in_block(rdi_lp_data[l*512+:512]);
    end
  end

  int hs_held_q;
  int hs_held_next;

  always_comb begin
    hs_held_next = hs_held_q;
    if ((txp_run || txp_f2_run) && txf_valid_f1) hs_held_next += $countones(txf_hs_f1);
    if (rdi_lp_valid && rdi_pl_trdy) hs_held_next -= $countones(txp_hs_p1);
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      hs_held_q <= 0;
    end else if (!cfg_run) begin
      hs_held_q <= 0;
    end else begin
      hs_held_q <= hs_held_next;
    end
  end

  a_hs_tag_valid :
  assert property (@(posedge lclk) disable iff (!rst_n) !rdi_lp_valid |-> txp_hs_p1 == 0);

  a_hs_tag_header :
  assert property (@(posedge lclk) disable iff (!rst_n) rdi_lp_valid |-> hs_bad_lanes == 0)
  else
    $error(
        "txp_hs_p1 %b on lanes %b without a handshake NOP header",
        $sampled(
            txp_hs_p1
        ),
        $sampled(
            hs_bad_lanes
        )
    );

  a_hs_tag_not_parity :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_load |=> (txp_hs_p1 & $past(
      par_tx_mask
  )) == 0);

  a_hs_tag_once :
  assert property (@(posedge lclk) disable iff (!rst_n) cfg_run |-> hs_held_next >= 0)
  else $error("a handshake NOP tag left the packer without entering it");

  a_hs_tag_kept :
  assert property (@(posedge lclk) disable iff (!rst_n) txp_paused && !rdi_lp_valid |-> hs_held_q == 0)
  else $error("%0d handshake NOP tags lost in the packer", $sampled(hs_held_q));

  c_hs_tag :
  cover property (@(posedge lclk) disable iff (!rst_n) rdi_lp_valid && rdi_pl_trdy && txp_hs_p1 != 0);

  c_hs_tag_parity :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rdi_lp_valid && txp_hs_p1 != 0 && par_tx_shift);

  c_parity_lane :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_load && (par_tx_mask != 0) && txp_framed);

  c_need_fill :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_need_fill);

  c_trdy_hold :
  cover property (@(posedge lclk) disable iff (!rst_n) rdi_lp_valid && !rdi_pl_trdy);

  c_stallack :
  cover property (@(posedge lclk) disable iff (!rst_n) $rose(rdi_lp_stallack));

  c_stall_mid_flit :
  cover property (@(posedge lclk) disable iff (!rst_n)
      !WIDE && txp_run && txp_framed && rdi_pl_stallreq && txp_mid_next);

  c_rescue :
  cover property (@(posedge lclk) disable iff (!rst_n) txp_rescue_grant);

  // Mask copy at 512 bytes
  if (WIDE) begin : g_mask_copy
    a_mask_copy :
    assert property (@(posedge lclk) disable iff (!rst_n) txp_mask == par_tx_mask)
    else $error("packer mask %b, parity window mask %b", txp_mask, par_tx_mask);

    a_need_copy :
    assert property (@(posedge lclk) disable iff (!rst_n) txp_need == S - $countones(
        txp_framed ? txp_mask : '0
    ))
    else $error("packer data lane count %0d, mask %b", txp_need, txp_mask);

    c_mask_copy :
    cover property (@(posedge lclk) disable iff (!rst_n) txp_load && (txp_mask != 0));
  end

  // Residue positions and writes at 512 bytes
  // Each Format 2 rank keeps the one-hot entry of the head plus its rank,
  // and the writes ahead of a beat go only into entries that hold no block.
  if (WIDE) begin : g_residue_wide
    logic [DEPTH-1:0] f2_live;
    logic [DEPTH-1:0] live;
    logic [DEPTH-1:0] framed_write;

    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        f2_live[e] = ((e + DEPTH - u_f2.f2_head_q) % DEPTH) < u_f2.f2_count_q;
        live[e]    = ((e + DEPTH - txp_head_q) % DEPTH) < txp_count_q;
      end
    end

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry_write
      assign framed_write[e] = g_entry[e].write;
    end

    a_write_free :
    assert property (@(posedge lclk) disable iff (!rst_n) !txp_f2 |-> (framed_write & live) == 0)
    else $error("write %h into live entries %h", framed_write, live);

    for (genvar r = 0; r < S; r++) begin : g_rank
      a_f2_rank_position :
      assert property (@(posedge lclk) disable iff (!rst_n)
          u_f2.g_rank_at.g_ring[r].hot_q == DEPTH'(1) << ((u_f2.f2_head_q + r) % DEPTH))
      else $error("rank %0d at %b, head %0d", r, u_f2.g_rank_at.g_ring[r].hot_q, u_f2.f2_head_q);
    end

    a_f2_write_free :
    assert property (@(posedge lclk) disable iff (!rst_n) (u_f2.f2_write & f2_live) == 0)
    else $error("write %h into live entries %h", u_f2.f2_write, f2_live);

    c_f2_write_ahead :
    cover property (@(posedge lclk) disable iff (!rst_n) txp_f2_run && txf_valid_f1 && $countones(
        u_f2.f2_write
    ) > u_f2.f2_new_count);
  end

endmodule
