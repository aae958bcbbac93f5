// ============================================================================
// bkd_retx_chk.sv : retry buffer assertions
// ============================================================================

module bkd_retx_chk #(
    parameter int RDI_BYTES   = 256,
    parameter int RETRY_DEPTH = 128,
    parameter int STACKS      = 2,
    parameter int MODULES     = 1,
    // Buffer positions, which wrap at an even flit count at 512 bytes
    parameter int BLOCKS_PORT = (RDI_BYTES >= 512) ? 8 * ((RETRY_DEPTH + 1) / 2) : 4 * RETRY_DEPTH
) (
    input logic                         lclk,
    input logic                         rst_n,
    input logic                         cfg_retry,
    input logic [                  2:0] cfg_fmt,
    input logic                         cfg_run,
    input logic                         dp_start,
    input logic                         cfg_par_tx,
    input logic [                  2:0] cfg_par_n,
    input logic [                  1:0] cfg_throttle,
    input logic [                  4:0] csr_flit_time,
    input logic                         rdi_lp_valid,
    input logic                         rdi_pl_trdy,
    input logic                         rdi_pl_stallreq,
    input logic [      RDI_BYTES*8-1:0] rdi_lp_data,
    input logic [     RDI_BYTES/64-1:0] txp_hs_p1,
    input logic                         lsm_clear,
    input logic [                  3:0] csr_replay_limit,
    input logic                         arb_valid_a1,
    input logic [     RDI_BYTES/64-1:0] arb_lanes_a1,
    input logic [   2*RDI_BYTES/64-1:0] arb_kind_a1,
    input logic [     RDI_BYTES/64-1:0] arb_hs_a1,
    input logic [                  1:0] arb_kind_lane0,
    input logic [                  7:0] arb_seq_lane0,
    input logic                         arb_sof_a1,
    input logic                         arb_eof_a1,
    input logic                         rxs_ack_valid,
    input logic [                  7:0] rtx_next_seq,
    input logic                         rtx_room,
    input logic                         rtx_replay,
    input logic                         rtx_hs,
    input logic                         rtx_hs_nop,
    input logic                         rtx_rp_valid,
    input logic [                  7:0] rtx_rp_seq_lane0,
    input logic                         rtx_rp_sof,
    input logic                         rtx_rp_eof,
    input logic                         rtx_rp_first,
    input logic                         arb_rp_take,
    input logic                         rtx_retrain_req,
    input logic                         rtx_empty,
    input logic [           STACKS-1:0] rtx_stack_pend,
    input logic                         rtx_ce_replay,
    input logic                         rtx_ue_retrain_limit,
    input logic                         rtx_buf_en,
    input logic                         rtx_decide,
    input logic [                  7:0] rtx_old_seq,
    input logic [                  7:0] rtx_new_seq,
    input logic                         rtx_wr_open,
    input logic [                  8:0] rtx_unacked_q,
    input logic [                  3:0] rtx_replay_cnt_q,
    input logic [                  8:0] rtx_timer_q,
    input logic                         rtx_hs_exit,
    input logic                         rtx_nak_trig,
    input logic                         rtx_timer_trig,
    input logic                         rtx_purge,
    input logic [$clog2(BLOCKS_PORT):0] rtx_old_pos_ext,
    input logic [$clog2(BLOCKS_PORT):0] rtx_wr_pos_ext,
    input logic [                  1:0] rtx_fifo_count_q,
    input logic                         rtx_fifo_empty_q,
    input logic                         rtx_push,
    input logic                         rtx_pop,
    input logic                         rtx_fifo_pop,
    input logic                         rtx_issue,
    input logic                         rtx_wr_now,
    input logic                         rtx_load,
    input logic                         rtx_mid_q,
    input logic                         rtx_pend_q,
    input logic                         tb_link_clean,
    input logic                         tb_link_trdy,
    input int                           tb_link_latency
);

  localparam int WINDOW = (RETRY_DEPTH < 254) ? RETRY_DEPTH : 254;
  localparam int WINDOW_F2 = (4 * RETRY_DEPTH < 254) ? 4 * RETRY_DEPTH : 254;

  function automatic logic [7:0] dist255(logic [7:0] later, logic [7:0] earlier);
    int a, b, d;
    a = (later == 8'd255) ? 0 : int'(later);
    b = (earlier == 8'd255) ? 0 : int'(earlier);
    d = a - b;
    if (d < 0) d += 255;
    return 8'(d);
  endfunction

  localparam int S = RDI_BYTES / 64;

  // Beats per 256-byte flit, in half beats so that the half of 512 bytes
  // stays whole
  localparam int F_HALF = 512 / RDI_BYTES;

  // Replay start at the arbiter stage, counted from the Ack/Nak port or the
  // timer, in lclk in which the packer grants credit. A parity group in the
  // way adds ceil(N/S), and a flit position left to the 50% throttle adds F,
  // rounded up. At 512 bytes no flit spans beats and the bound allows one
  // lclk more than the 3 lclk of the path.
  localparam int REPLAY_BOUND = (S == 8) ? 4 : F_HALF + 1;
  localparam int THROTTLE_WAIT = (F_HALF + 1) / 2;

  wire  f2 = (cfg_fmt == 3'd2);
  wire  on = cfg_retry && (cfg_fmt inside {3'd2, 3'd3, 3'd4, 3'd5, 3'd6});
  wire  new_sof = arb_valid_a1 && (arb_kind_lane0 == 2'b01) && arb_sof_a1 && cfg_run;

  // Any NEW flit on a1, which at 512 bytes may lie in slot 1 alone
  logic new_any;
  always_comb begin
    new_any = 1'b0;
    for (int lane = 0; lane < S; lane++)
    if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == 2'b01) new_any = 1'b1;
    new_any = new_any && arb_valid_a1 && arb_sof_a1 && cfg_run;
  end

  // ==========================================================================
  // Arbiter handshake
  // ==========================================================================
  a_take_valid :
  assert property (@(posedge lclk) disable iff (!rst_n) arb_rp_take |-> rtx_rp_valid);

  a_valid_in_replay :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_rp_valid |-> rtx_replay);

  a_beat_held :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rtx_rp_valid && !arb_rp_take && cfg_run && !rtx_decide && !lsm_clear |=>
      rtx_load || (rtx_rp_valid && $stable(
      rtx_rp_seq_lane0
  ) && $stable(
      rtx_rp_sof
  ) && $stable(
      rtx_rp_eof
  )));

  a_flit_back_to_back :
  assert property (@(posedge lclk) disable iff (!rst_n)
      arb_rp_take && !rtx_rp_eof && cfg_run |=>
      !cfg_run || lsm_clear || (rtx_rp_valid && !rtx_rp_sof && $stable(
      rtx_rp_seq_lane0
  )));

  a_no_new_in_replay :
  assert property (@(posedge lclk) disable iff (!rst_n) on && new_any |-> !$past(rtx_replay));

  a_new_with_room :
  assert property (@(posedge lclk) disable iff (!rst_n) on && new_any |-> $past(rtx_room));

  a_new_number :
  assert property (@(posedge lclk) disable iff (!rst_n) on && new_sof |-> arb_seq_lane0 == $past(
      rtx_next_seq
  ) && arb_seq_lane0 != 8'd0);

  a_hs_nop_in_hs :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_hs_nop |-> rtx_hs);

  a_hs_nop_spacing :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_hs_nop |=> !rtx_hs_nop [* 3]);

  // ==========================================================================
  // Handshake NOPs at the RDI
  // ==========================================================================
  // The transmit stream is cut at the RDI with its own parity slot count. A
  // 256-byte flit starts on a data block and its header lies in block 0, or
  // in block 3 in Format 3. A Format 2 flit starts on any 4-byte word, and a
  // marked NOP header is found by its pattern while a handshake NOP taken
  // from a1 is still on its way, because nothing but NOPs, PDS, fill and
  // parity can lie ahead of it. Each handshake NOP is timed by the transfer
  // of the beat that holds its first byte.
  localparam int WORDS = 16;
  localparam int GROUPS = (MODULES >= 4) ? 4 : (MODULES >= 2) ? 2 : 1;

  logic [31:0] lclk_count;
  logic par_tx_q;
  int par_n_q;
  int slot_data_q;
  int slot_parity_q;
  logic [1:0] flit_block_q;
  logic [31:0] flit_at_q;
  int hs_ahead_q;
  logic [31:0] hs_rdi_at_q;
  logic hs_rdi_seen_q;
  logic hs_rdi_close_q;
  int hs_rdi_gap_q;

  int slot_data;
  int slot_parity;
  logic [1:0] flit_block;
  logic [31:0] flit_at;
  int hs_ahead;
  logic [31:0] hs_rdi_at;
  logic hs_rdi_seen;
  logic hs_rdi_close;
  int hs_rdi_found;
  int hs_rdi_gap;
  logic [S-1:0] hs_rdi_lanes;
  logic hs_tag_bad_q;
  logic [S-1:0] hs_tag_seen_q;
  logic [S-1:0] hs_tag_want_q;

  wire rdi_xfer = rdi_lp_valid && rdi_pl_trdy;
  wire f3 = (cfg_fmt == 3'd3);
  wire framed = cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6};
  wire [5:0] hs_period = 6'((csr_flit_time == 5'd0) ? 2 : 2 * csr_flit_time);
  wire [2:0] par_n_eff = ((cfg_par_n == 3'd4) && (GROUPS >= 4)) ? 3'd4 :
      ((cfg_par_n >= 3'd2) && (GROUPS >= 2)) ? 3'd2 : 3'd1;

  function automatic logic hs_marked(logic [15:0] hdr);
    return hdr[7:6] == 2'b00 && hdr[5] && !hdr[4] && hdr[15:14] == 2'b00;
  endfunction

  function automatic int hs_on_a1();
    int count;
    count = 0;
    for (int lane = 0; lane < S; lane++)
    if (arb_lanes_a1[lane] && arb_hs_a1[lane] && arb_kind_a1[2*lane+:2] == 2'b11) count++;
    return count;
  endfunction

  always_comb begin
    slot_data    = slot_data_q;
    slot_parity  = slot_parity_q;
    flit_block   = flit_block_q;
    flit_at      = flit_at_q;
    hs_ahead     = hs_ahead_q;
    hs_rdi_at    = hs_rdi_at_q;
    hs_rdi_seen  = hs_rdi_seen_q;
    hs_rdi_close = 1'b0;
    hs_rdi_found = 0;
    hs_rdi_gap   = 0;
    hs_rdi_lanes = '0;
    if (on && cfg_run && rdi_xfer) begin
      for (int lane = 0; lane < S; lane++) begin
        logic [511:0] block;
        logic [ 31:0] first_at;
        bit           parity_slot;
        block       = rdi_lp_data[lane*512+:512];
        parity_slot = 1'b0;
        if (par_tx_q) begin
          if (slot_parity > 0) begin
            slot_parity--;
            parity_slot = 1'b1;
          end else if (++slot_data == 1024 * par_n_q) begin
            slot_data   = 0;
            slot_parity = par_n_q;
          end
        end
        if (parity_slot) continue;
        for (int word = 0; word < WORDS; word++) begin
          bit found;
          found = 1'b0;
          if (f2) begin
            found = hs_ahead > 0 && hs_marked(block[word*32+:16]);
            if (found) hs_ahead--;
            first_at = lclk_count;
          end else if (framed && word == 0) begin
            if (flit_block == 2'd0) flit_at = lclk_count;
            first_at = flit_at;
            found = (flit_block == (f3 ? 2'd3 : 2'd0)) &&
                hs_marked(block[(f3?8*(236-192) : 0)+:16]);
            flit_block++;
          end
          if (found) begin
            hs_rdi_lanes[lane] = 1'b1;
            hs_rdi_found++;
            if (hs_rdi_seen && first_at - hs_rdi_at < 32'(hs_period)) begin
              hs_rdi_close = 1'b1;
              hs_rdi_gap   = int'(first_at - hs_rdi_at);
            end
            hs_rdi_at   = first_at;
            hs_rdi_seen = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lclk_count     <= '0;
      par_tx_q       <= 1'b0;
      par_n_q        <= 1;
      slot_data_q    <= 0;
      slot_parity_q  <= 0;
      flit_block_q   <= '0;
      flit_at_q      <= '0;
      hs_ahead_q     <= 0;
      hs_rdi_at_q    <= '0;
      hs_rdi_seen_q  <= 1'b0;
      hs_rdi_close_q <= 1'b0;
      hs_rdi_gap_q   <= 0;
      hs_tag_bad_q   <= 1'b0;
      hs_tag_seen_q  <= '0;
      hs_tag_want_q  <= '0;
    end else begin
      lclk_count     <= lclk_count + 1;
      hs_tag_bad_q   <= cfg_run && rdi_xfer && (txp_hs_p1 != hs_rdi_lanes);
      hs_tag_seen_q  <= txp_hs_p1;
      hs_tag_want_q  <= hs_rdi_lanes;
      hs_rdi_close_q <= hs_rdi_close;
      if (hs_rdi_close) hs_rdi_gap_q <= hs_rdi_gap;
      if (dp_start) begin
        par_tx_q <= cfg_par_tx;
        par_n_q  <= int'(par_n_eff);
      end
      if (!cfg_run || dp_start) begin
        slot_data_q   <= 0;
        slot_parity_q <= 0;
        flit_block_q  <= '0;
        hs_ahead_q    <= 0;
        hs_rdi_seen_q <= 1'b0;
      end else begin
        slot_data_q   <= slot_data;
        slot_parity_q <= slot_parity;
        flit_block_q  <= flit_block;
        flit_at_q     <= flit_at;
        hs_ahead_q    <= hs_ahead + ((f2 && arb_valid_a1) ? hs_on_a1() : 0);
        hs_rdi_at_q   <= hs_rdi_at;
        hs_rdi_seen_q <= hs_rdi_seen;
      end
    end
  end

  // The first beats of two handshake NOPs transfer at least 4 flit times
  // apart, in every format and with parity. The result is registered, so
  // the assertion fails one lclk after the second transfer.
  a_hs_nop_rdi_spacing :
  assert property (@(posedge lclk) disable iff (!rst_n) !hs_rdi_close_q)
  else $error("handshake NOPs %0d lclk apart at the RDI, %0d needed", hs_rdi_gap_q, hs_period);

  // The packer's tag marks exactly the lanes in which a handshake NOP header
  // leaves, as the header scan above finds them
  a_hs_tag_with_header :
  assert property (@(posedge lclk) disable iff (!rst_n) !hs_tag_bad_q)
  else
    $error(
        "txp_hs_p1 %b on a transfer whose handshake NOP headers are in lanes %b",
        $sampled(
            hs_tag_seen_q
        ),
        $sampled(
            hs_tag_want_q
        )
    );

  c_hs_rdi_f2 :
  cover property (@(posedge lclk) disable iff (!rst_n) f2 && hs_rdi_found > 0 && hs_rdi_seen_q);
  c_hs_rdi_parity :
  cover property (@(posedge lclk) disable iff (!rst_n)
      par_tx_q && hs_rdi_found > 0 && hs_rdi_seen_q);

  // ==========================================================================
  // Replay-start bound
  // ==========================================================================
  // From a replay decided by a Nak or the timer to the arbiter's take of the
  // first replayed beat, both lclk included. A restart counts from its own
  // decision, and a replay that an Ack ends first, or the end of the run,
  // stops the count.
  logic rp_wait_q;
  logic [7:0] rp_lclk_q;
  logic [2:0] rp_held_q;
  logic [2:0] rp_stall_q;

  // Format 2 has a bound of its own at the RDI output register, asserted by
  // the replay-start property checker, so this count runs in Formats 3 to 6.
  wire rp_decided = on && framed && cfg_run && (rtx_nak_trig || rtx_timer_trig) && rtx_decide;
  wire rp_first_taken = arb_rp_take && rtx_rp_first && rtx_rp_sof;

  // An lclk with rdi_pl_trdy low or a stall request is left out, and so are
  // the three lclk after a held RDI beat or a stall request, because the
  // packer's credit passes these on to the arbiter that late.
  wire rp_counted = rdi_pl_trdy && !rdi_pl_stallreq && rp_held_q == 3'b000 && rp_stall_q == 3'b000;
  wire [7:0] rp_step = {7'd0, rp_counted};

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rp_held_q  <= '0;
      rp_stall_q <= '0;
    end else begin
      rp_held_q  <= {rp_held_q[1:0], rdi_lp_valid && !rdi_pl_trdy};
      rp_stall_q <= {rp_stall_q[1:0], rdi_pl_stallreq};
    end
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rp_wait_q <= 1'b0;
      rp_lclk_q <= '0;
    end else if (!cfg_run || lsm_clear) begin
      rp_wait_q <= 1'b0;
      rp_lclk_q <= '0;
    end else if (rp_decided) begin
      rp_wait_q <= 1'b1;
      rp_lclk_q <= rp_step;
    end else if (rp_wait_q && (rp_first_taken || !rtx_replay)) begin
      rp_wait_q <= 1'b0;
    end else if (rp_wait_q && rp_lclk_q != 8'hFF) begin
      rp_lclk_q <= rp_lclk_q + rp_step;
    end
  end

  wire [7:0] rp_parity = par_tx_q ? 8'((int'(cfg_par_n) + S - 1) / S) : 8'd0;
  wire [7:0] rp_throttle = (|cfg_throttle) ? 8'(THROTTLE_WAIT) : 8'd0;

  a_replay_start_bound :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rp_wait_q && rp_first_taken |->
      rp_lclk_q + rp_step <= 8'(REPLAY_BOUND) + rp_parity + rp_throttle)
  else
    $error(
        "replay start %0d lclk, bound %0d",
        $sampled(
            rp_lclk_q + rp_step
        ),
        $sampled(
            8'(REPLAY_BOUND) + rp_parity + rp_throttle
        )
    );

  // ==========================================================================
  // Progress bound
  // ==========================================================================
  // While the link is clean, the oldest unacknowledged flit is purged, or
  // Retrain or LinkError is requested, within the bound of the interface
  // specification, section 12.6.1. The count starts again at every purge,
  // while the buffer is empty and in every lclk in which the bound is not
  // armed, and leaves out the lclk in which either rdi_pl_trdy is low.
  localparam int START_256 = (S == 8) ? 13 : F_HALF + 7;
  localparam int START_BASE = (S == 8) ? 12 : 9;
  localparam int START_F2 = START_BASE + (5 * S + 4 + S - 1) / S + (6 + S - 1) / S + 1;

  logic pg_escalated_q;
  logic [31:0] pg_lclk_q;
  logic [31:0] pg_max_q;
  int pg_max_bound_q;

  wire [4:0] pg_flit_time = (csr_flit_time == 5'd0) ? 5'd1 : csr_flit_time;
  wire pg_armed = on && cfg_run && !lsm_clear && !rtx_hs && !pg_escalated_q && tb_link_clean;
  wire pg_waiting = pg_armed && rtx_unacked_q != 9'd0;
  int pg_start;
  int pg_bound;

  always_comb begin
    pg_start = (f2 ? START_F2 : START_256) + int'(rp_parity) + int'(rp_throttle);
    pg_bound = (375 * int'(pg_flit_time) + 1) / 2 + 2 * pg_start + 2 * F_HALF + tb_link_latency;
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      pg_escalated_q <= 1'b0;
      pg_lclk_q      <= '0;
      pg_max_q       <= '0;
      pg_max_bound_q <= 0;
    end else begin
      if (!cfg_run) begin
        pg_escalated_q <= 1'b0;
      end else if (rtx_retrain_req || rtx_ue_retrain_limit) begin
        pg_escalated_q <= 1'b1;
      end

      if (!pg_waiting || rtx_purge) begin
        pg_lclk_q <= '0;
      end else if (tb_link_trdy) begin
        pg_lclk_q <= pg_lclk_q + 32'd1;
      end

      if (pg_waiting && pg_lclk_q > pg_max_q) begin
        pg_max_q       <= pg_lclk_q;
        pg_max_bound_q <= pg_bound;
      end
    end
  end

  a_progress_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) pg_waiting |-> int'(pg_lclk_q) <= pg_bound)
  else
    $error(
        "%0d unacknowledged flits, no purge or escalation for %0d lclk on a clean link, bound %0d",
        $sampled(
            rtx_unacked_q
        ),
        $sampled(
            pg_lclk_q
        ),
        $sampled(
            pg_bound
        )
    );

  c_progress_purge :
  cover property (@(posedge lclk) disable iff (!rst_n) pg_waiting && rtx_purge && pg_lclk_q > 32'd0);

  final begin
    if (pg_max_q > 0)
      $display("%m: longest clean wait for a purge %0d lclk, bound %0d", pg_max_q, pg_max_bound_q);
  end

  a_escalation_exclusive :
  assert property (@(posedge lclk) disable iff (!rst_n) !(rtx_retrain_req && rtx_ue_retrain_limit));

  // ==========================================================================
  // Window and buffer invariants
  // ==========================================================================
  a_window :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_unacked_q <= (f2 ? WINDOW_F2 : WINDOW));

  a_numbers_match_count :
  assert property (@(posedge lclk) disable iff (!rst_n) {1'b0, dist255(
      rtx_new_seq, rtx_old_seq
  )} == rtx_unacked_q);

  // A 256-byte flit takes four buffer positions and a 68-byte flit one
  a_positions_match_count :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (int'(rtx_old_pos_ext) + (f2 ? 1 : 4) * (int'(rtx_unacked_q) - int'(rtx_wr_open))) %
      BLOCKS_PORT == int'(rtx_wr_pos_ext));

  a_empty :
  assert property (@(posedge lclk) disable iff (!rst_n)
      on |-> rtx_empty == (rtx_unacked_q == 9'd0));

  a_pend_empty :
  assert property (@(posedge lclk) disable iff (!rst_n) on && rtx_empty |-> rtx_stack_pend == '0);

  a_off_no_replay :
  assert property (@(posedge lclk) disable iff (!rst_n) !rtx_buf_en |-> !rtx_replay && !rtx_hs);

  // ==========================================================================
  // Replay count and limit
  // ==========================================================================
  // REPLAY_LIMIT can be written at any time, so a count above the limit is
  // legal after a lower write. A counted step taken with the count at or
  // above the limit in effect must then escalate instead of replaying. Once
  // Retrain or LinkError is requested, replays are uncounted until the run
  // ends.
  logic cnt_escalated_q;
  logic [3:0] cnt_prev_q;
  logic [3:0] limit_prev_q;
  logic run_prev_q;

  wire cnt_free = cnt_escalated_q || rtx_retrain_req || rtx_ue_retrain_limit;
  wire cnt_step = on && cfg_run && !lsm_clear && !cnt_free && (rtx_nak_trig || rtx_timer_trig);
  wire [3:0] cnt_eff = rtx_purge ? 4'd0 : rtx_replay_cnt_q;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_escalated_q <= 1'b0;
      cnt_prev_q      <= '0;
      limit_prev_q    <= '0;
      run_prev_q      <= 1'b0;
    end else begin
      if (!cfg_run || lsm_clear) begin
        cnt_escalated_q <= 1'b0;
      end else if (rtx_retrain_req || rtx_ue_retrain_limit) begin
        cnt_escalated_q <= 1'b1;
      end
      cnt_prev_q   <= rtx_replay_cnt_q;
      limit_prev_q <= csr_replay_limit;
      run_prev_q   <= cfg_run;
    end
  end

  a_replay_count :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cnt_step && rtx_decide |-> cnt_eff < csr_replay_limit);

  a_replay_limit_escalates :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cnt_step && cnt_eff >= csr_replay_limit |=> rtx_retrain_req || rtx_ue_retrain_limit);

  // The count rises by one, and only to the limit in effect when it rises
  a_replay_count_step :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rtx_replay_cnt_q > cnt_prev_q |->
      rtx_replay_cnt_q == cnt_prev_q + 4'd1 && rtx_replay_cnt_q <= limit_prev_q);

  // ==========================================================================
  // Active entry and replay timer
  // ==========================================================================
  // The timer counts only while the transmit side runs after the handshake,
  // so nothing left from the last Active period can replay or escalate at
  // the next Active entry.
  a_timer_stopped :
  assert property (@(posedge lclk) disable iff (!rst_n)
      !run_prev_q || rtx_hs |-> rtx_timer_q == 9'd0);

  a_start_no_replay :
  assert property (@(posedge lclk) disable iff (!rst_n) on && dp_start |-> !rtx_decide);

  a_start_no_escalation :
  assert property (@(posedge lclk) disable iff (!rst_n)
      on && dp_start && !lsm_clear |=> !rtx_retrain_req && !rtx_ue_retrain_limit);

  c_replay_count_over_limit :
  cover property (@(posedge lclk) disable iff (!rst_n)
      on && cfg_run && rtx_replay_cnt_q > csr_replay_limit);

  // ==========================================================================
  // Prefetch queue and bank port
  // ==========================================================================
  a_fifo_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_fifo_count_q <= 2'd3);

  a_fifo_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rtx_push && !rtx_fifo_pop |-> rtx_fifo_count_q < 2'd3);

  a_fifo_empty_flag :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_fifo_empty_q == (rtx_fifo_count_q == 2'd0));

  a_fifo_no_underflow :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_fifo_pop |-> rtx_fifo_count_q != 2'd0);

  a_single_port :
  assert property (@(posedge lclk) disable iff (!rst_n) !(rtx_issue && rtx_wr_now));

  a_load_at_boundary :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_load |-> !rtx_mid_q);

  a_load_when_asked :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_load |-> rtx_pend_q || rtx_decide);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_replay :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_ce_replay);
  c_restart :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_decide && rtx_replay);
  c_hs_exit_replay :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_hs_exit && rtx_decide);
  c_timeout :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_timer_trig);
  c_retrain :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_retrain_req);
  c_retrain_limit :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_ue_retrain_limit);
  c_full :
  cover property (@(posedge lclk) disable iff (!rst_n) on && cfg_run && !rtx_room);
  c_wrap :
  cover property (@(posedge lclk) disable iff (!rst_n) new_sof && arb_seq_lane0 == 8'd255);
  c_prefetch_full :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_fifo_count_q == 2'd3);
  c_purge :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_purge && rtx_replay);
  c_ack_in_hs :
  cover property (@(posedge lclk) disable iff (!rst_n) rtx_hs && rxs_ack_valid);

endmodule
