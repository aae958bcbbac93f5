// ============================================================================
// bkd_retx_chk.sv : retry buffer assertions
// ============================================================================

module bkd_retx_chk #(
    parameter int RDI_BYTES   = 256,
    parameter int RETRY_DEPTH = 128,
    parameter int STACKS      = 2
) (
    input logic                           lclk,
    input logic                           rst_n,
    input logic                           cfg_retry,
    input logic [                    2:0] cfg_fmt,
    input logic                           cfg_run,
    input logic                           dp_start,
    input logic                           cfg_par_tx,
    input logic [                    2:0] cfg_par_n,
    input logic [                    1:0] cfg_throttle,
    input logic [                    3:0] csr_flit_time,
    input logic [                    2:0] txp_credit,
    input logic                           rdi_lp_valid,
    input logic                           rdi_pl_trdy,
    input logic [        RDI_BYTES*8-1:0] rdi_lp_data,
    input logic                           lsm_clear,
    input logic [                    3:0] csr_replay_limit,
    input logic                           arb_valid_a1,
    input logic [                    1:0] arb_kind_lane0,
    input logic [                    7:0] arb_seq_lane0,
    input logic                           arb_sof_a1,
    input logic                           arb_eof_a1,
    input logic                           rxs_ack_valid,
    input logic [                    7:0] rtx_next_seq,
    input logic                           rtx_room,
    input logic                           rtx_replay,
    input logic                           rtx_hs,
    input logic                           rtx_hs_nop,
    input logic                           rtx_rp_valid,
    input logic [                    7:0] rtx_rp_seq_lane0,
    input logic                           rtx_rp_sof,
    input logic                           rtx_rp_eof,
    input logic                           rtx_rp_first,
    input logic                           arb_rp_take,
    input logic                           rtx_retrain_req,
    input logic                           rtx_empty,
    input logic [             STACKS-1:0] rtx_stack_pend,
    input logic                           rtx_ce_replay,
    input logic                           rtx_ue_retrain_limit,
    input logic                           rtx_buf_en,
    input logic                           rtx_decide,
    input logic [                    7:0] rtx_old_seq,
    input logic [                    7:0] rtx_new_seq,
    input logic                           rtx_wr_open,
    input logic [                    8:0] rtx_unacked_q,
    input logic [                    3:0] rtx_replay_cnt_q,
    input logic                           rtx_hs_exit,
    input logic                           rtx_nak_trig,
    input logic                           rtx_timer_trig,
    input logic                           rtx_purge,
    input logic [$clog2(4*RETRY_DEPTH):0] rtx_old_pos_ext,
    input logic [$clog2(4*RETRY_DEPTH):0] rtx_wr_pos_ext,
    input logic [                    1:0] rtx_fifo_count_q,
    input logic                           rtx_push,
    input logic                           rtx_pop,
    input logic                           rtx_fifo_pop,
    input logic                           rtx_issue,
    input logic                           rtx_wr_now,
    input logic                           rtx_load,
    input logic                           rtx_mid_q,
    input logic                           rtx_pend_q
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
  localparam int BEATS = 4 / S;
  localparam int F = 256 / RDI_BYTES;

  // Replay start at the arbiter stage, counted from the Ack/Nak port or the
  // timer, in lclk in which the packer grants credit. A parity group in the
  // way adds ceil(N/S), and a flit position left to the 50% throttle adds F.
  localparam int REPLAY_BOUND = 2 * F + 1;

  wire f2 = (cfg_fmt == 3'd2);
  wire on = cfg_retry && (cfg_fmt inside {3'd2, 3'd3, 3'd4, 3'd5, 3'd6});
  wire new_sof = arb_valid_a1 && (arb_kind_lane0 == 2'b01) && arb_sof_a1 && cfg_run;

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
  assert property (@(posedge lclk) disable iff (!rst_n) on && new_sof |-> !$past(rtx_replay));

  a_new_with_room :
  assert property (@(posedge lclk) disable iff (!rst_n) on && new_sof |-> $past(rtx_room));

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
  // Without parity a 256-byte flit starts on a beat, so the header beat is
  // found by counting transfers from the start of the datapath run. Format 2
  // and parity move flits off the beat grid and are not measured.
  localparam int HDR_F3 = 236;
  localparam int HDR_BEAT_F3 = HDR_F3 / RDI_BYTES;
  localparam int HDR_BYTE_F3 = HDR_F3 % RDI_BYTES;

  logic [31:0] lclk_count;
  logic [1:0] rdi_beat_q;
  logic [31:0] rdi_flit_at_q;
  logic [31:0] hs_rdi_at_q;
  logic hs_rdi_seen_q;
  logic par_tx_q;

  wire rdi_xfer = rdi_lp_valid && rdi_pl_trdy;
  wire hdr_f3 = (cfg_fmt == 3'd3);
  wire [1:0] hdr_beat = hdr_f3 ? 2'(HDR_BEAT_F3) : 2'd0;
  wire [15:0] rdi_hdr = hdr_f3 ? rdi_lp_data[HDR_BYTE_F3*8+:16] : rdi_lp_data[15:0];
  wire rdi_hs_nop = (rdi_hdr[7:4] == 4'b0010) && (rdi_hdr[15:14] == 2'b00);
  wire [31:0] rdi_flit_at = (rdi_beat_q == 2'd0) ? lclk_count : rdi_flit_at_q;
  wire         hs_rdi_xfer = on && !f2 && cfg_run && !par_tx_q && rdi_xfer &&
      (rdi_beat_q == hdr_beat) && rdi_hs_nop;
  wire [5:0] hs_period = 6'((csr_flit_time == 4'd0) ? 4 : 4 * csr_flit_time);

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      lclk_count    <= '0;
      rdi_beat_q    <= '0;
      rdi_flit_at_q <= '0;
      hs_rdi_at_q   <= '0;
      hs_rdi_seen_q <= 1'b0;
      par_tx_q      <= 1'b0;
    end else begin
      lclk_count <= lclk_count + 1;
      if (dp_start) par_tx_q <= cfg_par_tx;
      if (!cfg_run || dp_start) begin
        rdi_beat_q    <= '0;
        hs_rdi_seen_q <= 1'b0;
      end else if (rdi_xfer) begin
        rdi_beat_q <= (rdi_beat_q == 2'(BEATS - 1)) ? 2'd0 : rdi_beat_q + 2'd1;
        if (rdi_beat_q == 2'd0) rdi_flit_at_q <= lclk_count;
        if (hs_rdi_xfer) begin
          hs_rdi_at_q   <= rdi_flit_at;
          hs_rdi_seen_q <= 1'b1;
        end
      end
    end
  end

  // The first beats of two handshake NOPs transfer at least 4 flit times apart
  a_hs_nop_rdi_spacing :
  assert property (@(posedge lclk) disable iff (!rst_n)
      hs_rdi_xfer && hs_rdi_seen_q |-> (rdi_flit_at - hs_rdi_at_q) >= 32'(hs_period));

  // ==========================================================================
  // Replay-start bound
  // ==========================================================================
  // From a replay decided by a Nak or the timer to the arbiter's take of the
  // first replayed beat. A restart counts from its own decision, and a
  // replay that an Ack ends first, or the end of the run, stops the count.
  logic       rp_wait_q;
  logic [7:0] rp_lclk_q;

  wire        rp_decided = on && cfg_run && (rtx_nak_trig || rtx_timer_trig) && rtx_decide;
  wire        rp_first_taken = arb_rp_take && rtx_rp_first && rtx_rp_sof;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rp_wait_q <= 1'b0;
      rp_lclk_q <= '0;
    end else if (!cfg_run || lsm_clear) begin
      rp_wait_q <= 1'b0;
      rp_lclk_q <= '0;
    end else if (rp_decided) begin
      rp_wait_q <= 1'b1;
      rp_lclk_q <= 8'd1;
    end else if (rp_wait_q && (rp_first_taken || !rtx_replay)) begin
      rp_wait_q <= 1'b0;
    end else if (rp_wait_q && txp_credit != 3'd0 && rp_lclk_q != 8'hFF) begin
      rp_lclk_q <= rp_lclk_q + 8'd1;
    end
  end

  wire [7:0] rp_parity = par_tx_q ? 8'((int'(cfg_par_n) + S - 1) / S) : 8'd0;
  wire [7:0] rp_throttle = (|cfg_throttle) ? 8'(F) : 8'd0;

  a_replay_start_bound :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rp_wait_q && rp_first_taken |->
      rp_lclk_q + 8'd1 <= 8'(REPLAY_BOUND) + rp_parity + rp_throttle);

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
      (4 * RETRY_DEPTH) == int'(rtx_wr_pos_ext));

  a_empty :
  assert property (@(posedge lclk) disable iff (!rst_n)
      on |-> rtx_empty == (rtx_unacked_q == 9'd0));

  a_pend_empty :
  assert property (@(posedge lclk) disable iff (!rst_n) on && rtx_empty |-> rtx_stack_pend == '0);

  a_replay_count :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rtx_replay_cnt_q <= csr_replay_limit || $past(
      dp_start
  ) || $changed(
      csr_replay_limit
  ));

  a_off_no_replay :
  assert property (@(posedge lclk) disable iff (!rst_n) !rtx_buf_en |-> !rtx_replay && !rtx_hs);

  // ==========================================================================
  // Prefetch queue and bank port
  // ==========================================================================
  a_fifo_bound :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_fifo_count_q <= 2'd3);

  a_fifo_no_overflow :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rtx_push && !rtx_fifo_pop |-> rtx_fifo_count_q < 2'd3);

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
