// ============================================================================
// bkd_retx_chk.sv : retry buffer assertions
// ============================================================================

module bkd_retx_chk #(
    parameter int RDI_BYTES   = 256,
    parameter int RETRY_DEPTH = 128,
    parameter int STACKS      = 2
) (
    input logic                         lclk,
    input logic                         rst_n,
    input logic                         cfg_retry,
    input logic [                  2:0] cfg_fmt,
    input logic                         cfg_run,
    input logic                         dp_start,
    input logic                         lsm_clear,
    input logic [                  3:0] csr_replay_limit,
    input logic                         arb_valid_a1,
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
    input logic                         rtx_hs_exit,
    input logic                         rtx_timer_trig,
    input logic                         rtx_purge,
    input logic [$clog2(RETRY_DEPTH):0] rtx_old_slot_ext,
    input logic [$clog2(RETRY_DEPTH):0] rtx_wr_slot_ext,
    input logic [                  1:0] rtx_fifo_count_q,
    input logic                         rtx_push,
    input logic                         rtx_pop,
    input logic                         rtx_fifo_pop,
    input logic                         rtx_issue,
    input logic                         rtx_wr_now,
    input logic                         rtx_load,
    input logic                         rtx_mid_q,
    input logic                         rtx_pend_q
);

  localparam int WINDOW = (RETRY_DEPTH < 254) ? RETRY_DEPTH : 254;

  function automatic logic [7:0] dist255(logic [7:0] later, logic [7:0] earlier);
    int a, b, d;
    a = (later == 8'd255) ? 0 : int'(later);
    b = (earlier == 8'd255) ? 0 : int'(earlier);
    d = a - b;
    if (d < 0) d += 255;
    return 8'(d);
  endfunction

  wire on = cfg_retry && (cfg_fmt inside {3'd3, 3'd4, 3'd5, 3'd6});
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

  a_escalation_exclusive :
  assert property (@(posedge lclk) disable iff (!rst_n) !(rtx_retrain_req && rtx_ue_retrain_limit));

  // ==========================================================================
  // Window and buffer invariants
  // ==========================================================================
  a_window :
  assert property (@(posedge lclk) disable iff (!rst_n) rtx_unacked_q <= WINDOW);

  a_numbers_match_count :
  assert property (@(posedge lclk) disable iff (!rst_n) {1'b0, dist255(
      rtx_new_seq, rtx_old_seq
  )} == rtx_unacked_q);

  a_slots_match_count :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (rtx_old_slot_ext + rtx_unacked_q - rtx_wr_open) % RETRY_DEPTH == rtx_wr_slot_ext);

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
