// ============================================================================
// bkd_retx_tb.sv : retry buffer unit testbench
// ============================================================================

module bkd_retx_tb #(
    parameter int RDI_BYTES   = 256,
    parameter int RETRY_DEPTH = 128,
    parameter int STACKS      = 2
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int BEATS = (S > 4) ? 1 : 4 / S;
  localparam int FLIT_TIME = 512 / RDI_BYTES;
  // At 512 bytes a beat of the 256-byte formats holds two flit slots
  localparam bit PAIR = (S == 8);
  localparam int BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam int FLIT_BITS = 4 * BKD_BLOCK_BITS;
  localparam int CAPACITY = (RETRY_DEPTH < BKD_MAX_UNACKED) ? RETRY_DEPTH : BKD_MAX_UNACKED;
  localparam int CAPACITY_F2 = (4 * RETRY_DEPTH < BKD_MAX_UNACKED) ? 4 * RETRY_DEPTH :
      BKD_MAX_UNACKED;

  // Format 2 (+F2): every beat holds up to S whole 68-byte flits
  bit         f2;
  // 256-byte format (+FORMAT=3..6), whose header is in the last beat of the
  // flit in Format 3 and in the first beat otherwise
  logic [2:0] fmt_std;
  int         fbeats;
  int         capacity;
  localparam int TIMEOUT = 375;

  // Handshake NOP count once its timeout has been answered, far enough below
  // zero that no later NOP of the same handshake reaches the limit again
  localparam int HS_ANSWERED = -100000;

  // Flit time in half-lclk, RETRY_CTRL.FLIT_TIME
  int flit_time = FLIT_TIME;

  // Flit time in lclk, rounded up
  function automatic int flit_lclk();
    return (flit_time + 1) / 2;
  endfunction

  // Handshake NOP spacing in lclk. A request takes 4 lclk to reach the RDI,
  // so shorter flit times still see NOPs 4 lclk apart.
  function automatic int hs_spacing();
    return (2 * flit_time > 4) ? 2 * flit_time : 4;
  endfunction

  // The model counts idle flit times on its own grid, which restarts after
  // every beat sent, so the design may count up to two more or fewer. At the
  // 512-byte reset flit time two flit times end in each lclk, and the slack
  // covers the lclk by which a retrain request follows its decision.
  function automatic int timeout_slack();
    return (flit_time == 1) ? 6 : 2;
  endfunction

  function automatic int timeout_early();
    return TIMEOUT - timeout_slack();
  endfunction

  function automatic int timeout_late();
    return TIMEOUT + timeout_slack();
  endfunction

  // Longest wait for a timeout from the timer's clear, in lclk
  function automatic int timeout_cycles();
    return (timeout_late() + 1) * ((flit_lclk() > fbeats) ? flit_lclk() : fbeats) + 4;
  endfunction

  // Replay start bound from the Ack/Nak port to the arbiter taking the first
  // beat: decision 1 and buffer read 1, plus F-1 when a flit is in progress
  localparam int REPLAY_BOUND = 2;

  // ==========================================================================
  // Clock, reset and control
  // ==========================================================================
  logic       lclk;
  logic       rst_n;
  logic [2:0] cfg_fmt;
  logic       cfg_retry;
  logic       cfg_run;
  logic       dp_run;
  logic       dp_start;
  logic       lsm_clear;
  logic [3:0] csr_replay_limit;
  logic [3:0] csr_retrain_limit;
  logic [4:0] csr_flit_time;

  initial lclk = 1'b0;
  always #1 lclk = ~lclk;

  // ==========================================================================
  // Arbiter stage a1 and Ack port
  // ==========================================================================
  logic                   arb_valid_a1;
  logic [          S-1:0] arb_lanes_a1;
  logic [  BEAT_BITS-1:0] arb_data_a1;
  logic [        2*S-1:0] arb_kind_a1;
  logic [          S-1:0] arb_stack_a1;
  logic [        2*S-1:0] arb_protid_a1;
  logic [        8*S-1:0] arb_seq_a1;
  logic [          S-1:0] arb_hs_a1;
  logic                   arb_sof_a1;
  logic                   arb_eof_a1;
  logic                   arb_rp_take;
  logic                   rxs_ack_valid;
  logic                   rxs_ack_nak;
  logic [            7:0] rxs_ack_seq;
  logic                   rdi_lp_valid;
  logic                   rdi_pl_trdy;
  logic [RDI_BYTES*8-1:0] rdi_lp_data;
  logic [          S-1:0] txp_hs_p1;

  // ==========================================================================
  // Design outputs
  // ==========================================================================
  logic [            7:0] rtx_next_seq;
  logic                   rtx_room;
  logic                   rtx_replay;
  logic                   rtx_hs;
  logic                   rtx_hs_nop;
  logic                   rtx_rp_valid;
  logic [          S-1:0] rtx_rp_lanes;
  logic [  BEAT_BITS-1:0] rtx_rp_data;
  logic [          S-1:0] rtx_rp_stack;
  logic [        2*S-1:0] rtx_rp_protid;
  logic [        8*S-1:0] rtx_rp_seq;
  logic                   rtx_rp_sof;
  logic                   rtx_rp_eof;
  logic                   rtx_rp_first;
  logic                   rtx_retrain_req;
  logic                   rtx_empty;
  logic [     STACKS-1:0] rtx_stack_pend;
  logic                   rtx_ce_replay;
  logic                   rtx_ue_retrain_limit;
  logic [            3:0] rtx_nak_rx_cnt;

  bkd_retx #(
      .RDI_BYTES  (RDI_BYTES),
      .RETRY_DEPTH(RETRY_DEPTH),
      .STACKS     (STACKS)
  ) u_retx (
      .lclk                (lclk),
      .rst_n               (rst_n),
      .cfg_fmt             (cfg_fmt),
      .cfg_retry           (cfg_retry),
      .cfg_run             (cfg_run),
      .dp_run              (dp_run),
      .dp_start            (dp_start),
      .lsm_clear           (lsm_clear),
      .csr_replay_limit    (csr_replay_limit),
      .csr_retrain_limit   (csr_retrain_limit),
      .csr_flit_time       (csr_flit_time),
      .arb_valid_a1        (arb_valid_a1),
      .arb_lanes_a1        (arb_lanes_a1),
      .arb_data_a1         (arb_data_a1),
      .arb_kind_a1         (arb_kind_a1),
      .arb_stack_a1        (arb_stack_a1),
      .arb_protid_a1       (arb_protid_a1),
      .arb_seq_a1          (arb_seq_a1),
      .arb_hs_a1           (arb_hs_a1),
      .arb_sof_a1          (arb_sof_a1),
      .arb_eof_a1          (arb_eof_a1),
      .rdi_lp_valid        (rdi_lp_valid),
      .rdi_pl_trdy         (rdi_pl_trdy),
      .txp_hs_p1           (txp_hs_p1),
      .rxs_ack_valid       (rxs_ack_valid),
      .rxs_ack_nak         (rxs_ack_nak),
      .rxs_ack_seq         (rxs_ack_seq),
      .rxs_nak_cnt         ({3'b000, rxs_ack_valid && rxs_ack_nak}),
      .rtx_next_seq        (rtx_next_seq),
      .rtx_room            (rtx_room),
      .rtx_replay          (rtx_replay),
      .rtx_hs              (rtx_hs),
      .rtx_hs_nop          (rtx_hs_nop),
      .rtx_rp_valid        (rtx_rp_valid),
      .rtx_rp_lanes        (rtx_rp_lanes),
      .rtx_rp_data         (rtx_rp_data),
      .rtx_rp_stack        (rtx_rp_stack),
      .rtx_rp_protid       (rtx_rp_protid),
      .rtx_rp_seq          (rtx_rp_seq),
      .rtx_rp_sof          (rtx_rp_sof),
      .rtx_rp_eof          (rtx_rp_eof),
      .rtx_rp_first        (rtx_rp_first),
      .arb_rp_take         (arb_rp_take),
      .rtx_retrain_req     (rtx_retrain_req),
      .rtx_empty           (rtx_empty),
      .rtx_stack_pend      (rtx_stack_pend),
      .rtx_ce_replay       (rtx_ce_replay),
      .rtx_ue_retrain_limit(rtx_ue_retrain_limit),
      .rtx_nak_rx_cnt      (rtx_nak_rx_cnt)
  );

  // ==========================================================================
  // Sequence arithmetic
  // ==========================================================================
  // Numbers run 1..255 and 0 stands just behind 1, so 0 and 255 share a
  // position on the 255-number cycle.
  function automatic int seq_pos(input int value);
    return value % 255;
  endfunction

  function automatic logic [7:0] seq_next(input logic [7:0] value);
    return (value == 8'd255) ? 8'd1 : value + 8'd1;
  endfunction

  function automatic int seq_add(input int value, input int count);
    int position;
    if (count == 0) return value;
    position = (seq_pos(value) + count) % 255;
    return (position == 0) ? 255 : position;
  endfunction

  function automatic int seq_dist(input int later, input int earlier);
    return (seq_pos(later) - seq_pos(earlier) + 255) % 255;
  endfunction

  // ==========================================================================
  // Errors and verdict
  // ==========================================================================
  string test;
  string test_name;
  int    errors;
  int    checks;
  int    cycle;

  function automatic void error(input string reason);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, reason);
  endfunction

  function automatic void check(input bit condition, input string reason);
    checks++;
    if (!condition) error(reason);
  endfunction

  // ==========================================================================
  // Reference model state
  // ==========================================================================
  logic [FLIT_BITS-1:0] flit_data                                                            [256];
  logic                 flit_stack                                                           [256];
  logic [          1:0] flit_protid                                                          [256];

  logic [          7:0] model_acked;  // A, newest purged number
  logic [          7:0] model_sent;  // T, newest number started on a1
  logic [          7:0] arb_next_seq;  // number the arbiter gives the next NEW flit
  int                   model_hs;
  int                   stored_nak;  // -1 when none
  int                   replay_count;
  int                   retrain_count;
  bit                   escalated;  // Retrain or LinkError requested, datapath still running
  bit                   early_valid;  // Ack or Nak held from before the handshake
  bit                   early_nak;
  int                   early_value;
  int                   timer_count;  // REPLAY_TIMEOUT_FLIT_COUNT
  int                   idle_run;
  bit                   timer_exact;
  int                   hs_sent;
  int                   hs_nop_last;
  int                   hs_sent_full_cycle;
  int                   hs_at_escalation;  // handshake NOPs counted at the last timeout
  logic [          7:0] last_complete;
  int                   a1_beat;

  // Expected reactions
  bit                   expect_replay;
  int                   expect_from;
  int                   expect_deadline;
  bit                   expect_counted;
  int                   replay_origin;
  int                   replay_wait;
  bit                   expect_escalate;  // retrain request or UE expected instead
  int                   escalate_deadline;
  bit                   escalate_ue;

  // Replay in progress
  bit                   rp_active;
  int                   rp_next;
  bit                   rp_first_due;
  bit                   rp_restart;
  int                   rp_restart_from;
  int                   rp_beat;
  int                   rp_seq_cur;
  bit                   rp_cur_first;
  bit                   rp_flit_open;

  // Counts
  int                   replays_seen;
  int                   replays_hs;
  int                   new_flits;
  int                   ce_pulses;
  int                   naks_sent;
  int                   naks_counted;
  int                   retrain_pulses;
  int                   ue_pulses;
  int                   max_unacked;
  int                   quiet;
  int                   hs_mismatch;
  bit                   prev_replay;
  bit                   prev_run;

  function automatic int unacked();
    return seq_dist(model_sent, model_acked);
  endfunction

  function automatic bit in_window(input int value);
    return seq_dist(value, model_acked) <= unacked();
  endfunction

  function automatic bit purged(input int value);
    return !in_window(value) || value == model_acked;
  endfunction

  // ==========================================================================
  // Test controls
  // ==========================================================================
  bit                   gen_new;  // the stacks offer flits
  int                   new_percent;
  bit                   nop_fill;  // a NOP whenever nothing else is sent
  bit                   auto_link;  // retrain and LinkError handled as the LSM would
  bit                   stop_req;  // stop at the next flit boundary
  bit                   arb_idle;  // at a flit boundary with nothing in flight
  bit                   debug;
  int                   retrains_served;
  int                   ues_served;

  // ==========================================================================
  // Arbiter model
  // ==========================================================================
  logic                 next_valid;
  logic [BEAT_BITS-1:0] next_data;
  logic [          1:0] next_kind;
  logic                 next_stack;
  logic [          1:0] next_protid;
  logic [          7:0] next_seq;
  logic                 next_sof;
  logic                 next_eof;
  logic                 next_hs;

  int                   beats_left;
  logic [          1:0] cur_kind;
  logic                 cur_stack;
  logic [          1:0] cur_protid;
  logic [          7:0] cur_seq;
  logic [FLIT_BITS-1:0] cur_data;
  int                   cur_beat;
  bit                   hs_nop_pending;

  // A flit that the arbiter has started may delay a replay by up to F-1 lclk
  function automatic int flit_in_progress();
    return (beats_left > 0 || (arb_valid_a1 && !arb_eof_a1)) ? fbeats - 1 : 0;
  endfunction

  function automatic logic [FLIT_BITS-1:0] random_flit();
    logic [FLIT_BITS-1:0] value;
    for (int w = 0; w < FLIT_BITS / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  task automatic beat_from_current();
    next_valid  = 1'b1;
    next_kind   = cur_kind;
    next_stack  = cur_stack;
    next_protid = cur_protid;
    next_seq    = cur_seq;
    next_data   = cur_data[cur_beat*BEAT_BITS+:BEAT_BITS];
    next_sof    = (cur_beat == 0);
    next_eof    = (cur_beat == BEATS - 1);
    cur_beat++;
    beats_left--;
  endtask

  task automatic take_replay_beat();
    arb_rp_take = 1'b1;
    next_valid  = 1'b1;
    next_kind   = BKD_KIND_REPLAY;
    next_stack  = rtx_rp_stack[0];
    next_protid = rtx_rp_protid[1:0];
    next_seq    = rtx_rp_seq[7:0];
    next_data   = rtx_rp_data;
    next_sof    = rtx_rp_sof;
    next_eof    = rtx_rp_eof;
    beats_left  = rtx_rp_eof ? 0 : (beats_left == 0 ? BEATS - 1 : beats_left - 1);
    cur_kind    = BKD_KIND_REPLAY;
  endtask

  task automatic start_flit(input logic [1:0] kind, input logic [7:0] seq);
    cur_kind   = kind;
    cur_stack  = (kind == BKD_KIND_NEW && STACKS > 1) ? 1'($urandom) : 1'b0;
    cur_protid = (kind == BKD_KIND_NEW) ? 2'($urandom_range(3, 1)) : 2'b00;
    cur_seq    = seq;
    cur_data   = (kind == BKD_KIND_NEW) ? random_flit() : '0;
    cur_beat   = 0;
    beats_left = BEATS;
    beat_from_current();
  endtask

  // Format 2 beat: lanes contiguous from lane 0, each a whole flit
  logic [  S-1:0] f2_lanes;
  logic [2*S-1:0] f2_kind;
  logic [  S-1:0] f2_stack;
  logic [2*S-1:0] f2_protid;
  logic [8*S-1:0] f2_seq;
  logic [  S-1:0] f2_hs;
  bit             f2_full;  // NEW beats always fill all S lanes

  task automatic f2_lane(input int lane, input logic [1:0] kind, input logic [7:0] seq);
    f2_lanes[lane] = 1'b1;
    f2_kind[2*lane+:2] = kind;
    f2_seq[8*lane+:8] = seq;
    f2_stack[lane] = (kind == BKD_KIND_NEW && STACKS > 1) ? 1'($urandom) : 1'b0;
    f2_protid[2*lane+:2] = (kind == BKD_KIND_NEW) ? 2'($urandom_range(3, 1)) : 2'b00;
    next_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = (kind == BKD_KIND_NEW) ? random_flit() : '0;
  endtask

  // A NEW beat may hold NOP lanes between its flits, as a throttled stack
  // asks, and its NEW lanes take consecutive numbers in lane order
  task automatic f2_arbiter(input bit offer);
    int count;
    int rank;
    f2_lanes  = '0;
    f2_kind   = '0;
    f2_stack  = '0;
    f2_protid = '0;
    f2_seq    = '0;
    f2_hs     = '0;
    if (!rst_n || !cfg_run) return;
    next_sof = 1'b1;
    next_eof = 1'b1;
    if (!stop_req && !rdi_full() && rtx_replay && rtx_rp_valid) begin
      arb_rp_take = 1'b1;
      next_valid  = 1'b1;
      next_data   = rtx_rp_data;
      f2_lanes    = rtx_rp_lanes;
      f2_stack    = rtx_rp_stack;
      f2_protid   = rtx_rp_protid;
      f2_seq      = rtx_rp_seq;
      for (int lane = 0; lane < S; lane++)
      f2_kind[2*lane+:2] = rtx_rp_lanes[lane] ? BKD_KIND_REPLAY : BKD_KIND_NONE;
    end else if (!stop_req && !rdi_full() && hs_nop_pending) begin
      hs_nop_pending = 1'b0;
      next_valid     = 1'b1;
      f2_lane(0, BKD_KIND_NOP, 8'd0);
      f2_hs[0] = 1'b1;
      next_hs  = 1'b1;
    end else if (offer && cfg_retry && !rtx_replay && !rtx_hs && rtx_room) begin
      check(rtx_next_seq == arb_next_seq, $sformatf(
            "rtx_next_seq %0d, the next number is %0d", rtx_next_seq, arb_next_seq));
      next_valid = 1'b1;
      count      = f2_full ? S : $urandom_range(S, 1);
      rank       = 0;
      for (int lane = 0; lane < count; lane++) begin
        if (lane > 0 && !f2_full && $urandom_range(3) == 0) begin
          f2_lane(lane, BKD_KIND_NOP, 8'd0);
        end else begin
          f2_lane(lane, BKD_KIND_NEW, 8'(seq_add(arb_next_seq, rank)));
          rank++;
        end
      end
      arb_next_seq = 8'(seq_add(arb_next_seq, rank));
    end else if (offer && !cfg_retry) begin
      next_valid = 1'b1;
      for (int lane = 0; lane < S; lane++) f2_lane(lane, BKD_KIND_NEW, 8'd0);
    end else if (!stop_req && !rdi_full() && nop_fill && !rtx_hs) begin
      next_valid = 1'b1;
      f2_lane(0, BKD_KIND_NOP, 8'd0);
    end
    if (!next_valid) begin
      next_sof = 1'b0;
      next_eof = 1'b0;
    end
  endtask

  // A 512-byte beat of the 256-byte formats holds a flit in slot 0 (lanes 0Fh)
  // or two (FFh). Either slot of a pair may be a NOP, and the NEW slots take
  // consecutive numbers in slot order.
  task automatic pair_slot(input int slot, input logic [1:0] kind, input logic [7:0] seq);
    logic       stack;
    logic [1:0] protid;
    stack  = (kind == BKD_KIND_NEW && STACKS > 1) ? 1'($urandom) : 1'b0;
    protid = (kind == BKD_KIND_NEW) ? 2'($urandom_range(3, 1)) : 2'b00;
    for (int lane = 4 * slot; lane < 4 * slot + 4; lane++) begin
      f2_lanes[lane]       = 1'b1;
      f2_kind[2*lane+:2]   = kind;
      f2_seq[8*lane+:8]    = seq;
      f2_stack[lane]       = stack;
      f2_protid[2*lane+:2] = protid;
    end
    next_data[slot*FLIT_BITS+:FLIT_BITS] = (kind == BKD_KIND_NEW) ? random_flit() : '0;
  endtask

  task automatic pair_arbiter(input bit offer);
    int count;
    int rank;
    int nop_slot;
    f2_lanes  = '0;
    f2_kind   = '0;
    f2_stack  = '0;
    f2_protid = '0;
    f2_seq    = '0;
    f2_hs     = '0;
    if (!rst_n || !cfg_run) return;
    next_sof = 1'b1;
    next_eof = 1'b1;
    if (!stop_req && !rdi_full() && rtx_replay && rtx_rp_valid) begin
      arb_rp_take = 1'b1;
      next_valid  = 1'b1;
      next_data   = rtx_rp_data;
      f2_lanes    = rtx_rp_lanes;
      f2_stack    = rtx_rp_stack;
      f2_protid   = rtx_rp_protid;
      f2_seq      = rtx_rp_seq;
      for (int lane = 0; lane < S; lane++)
      f2_kind[2*lane+:2] = rtx_rp_lanes[lane] ? BKD_KIND_REPLAY : BKD_KIND_NONE;
    end else if (!stop_req && !rdi_full() && hs_nop_pending) begin
      hs_nop_pending = 1'b0;
      next_valid     = 1'b1;
      pair_slot(0, BKD_KIND_NOP, 8'd0);
      f2_hs[3:0] = 4'hF;
      next_hs    = 1'b1;
    end else if (offer && cfg_retry && !rtx_replay && !rtx_hs && rtx_room) begin
      check(rtx_next_seq == arb_next_seq, $sformatf(
            "rtx_next_seq %0d, the next number is %0d", rtx_next_seq, arb_next_seq));
      next_valid = 1'b1;
      count      = f2_full ? 2 : $urandom_range(2, 1);
      nop_slot   = (count == 2 && !f2_full && $urandom_range(3) == 0) ? $urandom_range(1) : -1;
      rank       = 0;
      for (int slot = 0; slot < count; slot++) begin
        if (slot == nop_slot) begin
          pair_slot(slot, BKD_KIND_NOP, 8'd0);
        end else begin
          pair_slot(slot, BKD_KIND_NEW, 8'(seq_add(arb_next_seq, rank)));
          rank++;
        end
      end
      arb_next_seq = 8'(seq_add(arb_next_seq, rank));
    end else if (offer && !cfg_retry) begin
      next_valid = 1'b1;
      pair_slot(0, BKD_KIND_NEW, 8'd0);
      pair_slot(1, BKD_KIND_NEW, 8'd0);
    end else if (!stop_req && !rdi_full() && nop_fill && !rtx_hs) begin
      next_valid = 1'b1;
      pair_slot(0, BKD_KIND_NOP, 8'd0);
    end
    if (!next_valid) begin
      next_sof = 1'b0;
      next_eof = 1'b0;
    end
  endtask

  always @(negedge lclk) begin
    bit offer;
    arb_rp_take = 1'b0;
    next_valid  = 1'b0;
    next_data   = '0;
    next_kind   = BKD_KIND_NONE;
    next_stack  = 1'b0;
    next_protid = 2'b00;
    next_seq    = 8'd0;
    next_sof    = 1'b0;
    next_eof    = 1'b0;
    next_hs     = 1'b0;
    offer       = !stop_req && !rdi_full() && gen_new && ($urandom_range(99) < new_percent);

    if (rtx_hs_nop && rtx_hs) hs_nop_pending = 1'b1;
    if (!rtx_hs) hs_nop_pending = 1'b0;

    if (f2) begin
      beats_left = 0;
      f2_arbiter(offer);
    end else if (PAIR) begin
      beats_left = 0;
      pair_arbiter(offer);
    end else if (!rst_n || !cfg_run) begin
      beats_left = 0;
    end else if (beats_left > 0) begin
      // Rest of the flit in progress
      if (cur_kind == BKD_KIND_REPLAY) begin
        if (rtx_rp_valid && !rtx_rp_sof) take_replay_beat();
        else error("replay beat missing in mid-flit");
      end else begin
        beat_from_current();
      end
    end else if (!stop_req && !rdi_full() && rtx_replay && rtx_rp_valid) begin
      if (!rtx_rp_sof) error("replay stream does not start a flit at a flit boundary");
      take_replay_beat();
    end else if (!stop_req && !rdi_full() && hs_nop_pending) begin
      hs_nop_pending = 1'b0;
      start_flit(BKD_KIND_NOP, 8'd0);
      next_hs = 1'b1;
    end else if (offer && cfg_retry && !rtx_replay && !rtx_hs && rtx_room) begin
      check(rtx_next_seq == arb_next_seq, $sformatf(
            "rtx_next_seq %0d, the next number is %0d", rtx_next_seq, arb_next_seq));
      start_flit(BKD_KIND_NEW, arb_next_seq);
      arb_next_seq = seq_next(arb_next_seq);
    end else if (offer && !cfg_retry) begin
      start_flit(BKD_KIND_NEW, 8'd0);
    end else if (!stop_req && !rdi_full() && nop_fill && !rtx_hs) begin
      start_flit(BKD_KIND_NOP, 8'd0);
    end
    arb_idle = (beats_left == 0) && !next_valid;
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      arb_valid_a1  <= 1'b0;
      arb_lanes_a1  <= '0;
      arb_data_a1   <= '0;
      arb_kind_a1   <= '0;
      arb_stack_a1  <= '0;
      arb_protid_a1 <= '0;
      arb_seq_a1    <= '0;
      arb_hs_a1     <= '0;
      arb_sof_a1    <= 1'b0;
      arb_eof_a1    <= 1'b0;
    end else begin
      arb_valid_a1 <= next_valid;
      arb_data_a1  <= next_data;
      if (f2 || PAIR) begin
        arb_lanes_a1  <= f2_lanes;
        arb_kind_a1   <= f2_kind;
        arb_stack_a1  <= f2_stack;
        arb_protid_a1 <= f2_protid;
        arb_seq_a1    <= f2_seq;
        arb_hs_a1     <= f2_hs;
      end else begin
        arb_lanes_a1  <= next_valid ? {S{1'b1}} : '0;
        arb_kind_a1   <= {S{next_kind}};
        arb_stack_a1  <= {S{next_stack}};
        arb_protid_a1 <= {S{next_protid}};
        arb_seq_a1    <= {S{next_seq}};
        arb_hs_a1     <= {S{next_valid && next_hs}};
      end
      arb_sof_a1 <= next_valid && next_sof;
      arb_eof_a1 <= next_valid && next_eof;
    end
  end

  // ==========================================================================
  // Formatter, packer and RDI
  // ==========================================================================
  // An a1 beat passes a formatter stage and reaches the RDI register one lclk
  // later at the earliest, then waits there for rdi_pl_trdy. The arbiter
  // model starts no flit while more than six beats wait, as the packer's
  // credit would. The RDI beat is zero except for the header of a handshake
  // NOP: in Format 3 at byte 236 of the flit, in the beat that holds it, and
  // in Format 2 at a random lane and 4-byte word, as the packer's word grid
  // can place it. txp_hs_p1 tags the lane of that header. Unmarked NOP
  // headers stand in the other words of that beat, which the design must
  // pass over.
  //
  // With +MIMIC=PCT a beat that carries the marked NOP header pattern at a
  // header position, with no tag, goes ahead of that share of the handshake
  // NOPs, as a parity or payload word would. The design must not take it for
  // the NOP. rdi_lp_data keeps the bytes, so that the same stimulus can drive
  // a design that reads the header bits.
  typedef struct {
    bit first;
    bit header;
    bit mimic;
  } rdi_beat_t;

  int        trdy_percent;
  int        mimic_percent;
  int        mimic_beats;
  bit        f1_valid;
  rdi_beat_t f1_beat;
  bit        f1_flit_hs;
  rdi_beat_t rdi_wait_hs   [$];
  rdi_beat_t rdi_reg_beat;
  int        hs_rdi_last;
  int        hs_rdi_nops;

  function automatic bit rdi_full();
    return rdi_wait_hs.size() > 6;
  endfunction

  always @(negedge lclk) rdi_pl_trdy = ($urandom_range(99) < trdy_percent);

  // Data of an RDI beat, and the lane of its marked header pattern
  task automatic rdi_beat_data(input rdi_beat_t beat, output logic [RDI_BYTES*8-1:0] data,
                               output logic [S-1:0] tag);
    int lane;
    int word;
    data = '0;
    tag  = '0;
    if (!beat.header && !beat.mimic) return;
    if (f2) begin
      lane = $urandom_range(S - 1);
      word = $urandom_range(15);
      for (int other = 0; other < 16 * S; other++)
      if ($urandom_range(3) == 0) data[32*other+:16] = 16'h2001;
    end else if (fmt_std == BKD_FMT_STD_END) begin
      lane = beat.header ? S - 1 : $urandom_range(S - 1);
      word = (BKD_HDR_OFS_F3 % 64) / 4;
    end else begin
      lane = beat.header ? 0 : $urandom_range(S - 1);
      word = BKD_HDR_OFS_OTHER / 4;
    end
    data[(64*lane+4*word)*8+:16] = {2'b00, 2'b10, 4'(hs_rdi_nops), 8'h20};
    if (beat.header) tag[lane] = 1'b1;
  endtask

  task automatic rdi_model();
    logic [RDI_BYTES*8-1:0] data;
    logic [          S-1:0] tag;
    if (!cfg_run) begin
      f1_valid = 1'b0;
      rdi_wait_hs.delete();
      rdi_lp_valid <= 1'b0;
      rdi_lp_data  <= '0;
      txp_hs_p1    <= '0;
      return;
    end
    if (rdi_lp_valid && rdi_pl_trdy && rdi_reg_beat.first) begin
      hs_rdi_nops++;
      check(cycle - hs_rdi_last >= 2 * flit_time, $sformatf(
            "handshake NOPs transferred %0d lclk apart on the RDI, at least %0d needed",
            cycle - hs_rdi_last,
            2 * flit_time
            ));
      hs_rdi_last = cycle;
    end
    if (f1_valid) begin
      if (f1_beat.first && ($urandom_range(99) < mimic_percent)) begin
        rdi_wait_hs.push_back('{first: 1'b0, header: 1'b0, mimic: 1'b1});
        mimic_beats++;
      end
      rdi_wait_hs.push_back(f1_beat);
    end
    if (!rdi_lp_valid || rdi_pl_trdy) begin
      if (rdi_wait_hs.size() > 0) begin
        rdi_reg_beat = rdi_wait_hs.pop_front();
        rdi_beat_data(rdi_reg_beat, data, tag);
        rdi_lp_valid <= 1'b1;
        rdi_lp_data  <= data;
        txp_hs_p1    <= tag;
      end else begin
        rdi_reg_beat = '{first: 1'b0, header: 1'b0, mimic: 1'b0};
        rdi_lp_valid <= 1'b0;
        rdi_lp_data  <= '0;
        txp_hs_p1    <= '0;
      end
    end

    // The handshake mark of a 256-byte flit comes with its first beat
    f1_valid = arb_valid_a1;
    if (arb_valid_a1 && arb_sof_a1) f1_flit_hs = arb_kind_a1[1:0] == BKD_KIND_NOP && arb_hs_a1[0];
    f1_beat.first = arb_valid_a1 && arb_sof_a1 && f1_flit_hs;
    f1_beat.header = arb_valid_a1 && f1_flit_hs &&
        (f2 || ((fmt_std == BKD_FMT_STD_END) ? arb_eof_a1 : arb_sof_a1));
    f1_beat.mimic = 1'b0;
  endtask

  // ==========================================================================
  // Reference model of the retry rules
  // ==========================================================================
  task automatic model_clear();
    model_acked     = 8'd0;
    model_sent      = 8'd0;
    last_complete   = 8'd0;
    arb_next_seq    = 8'd1;
    stored_nak      = -1;
    replay_count    = 0;
    retrain_count   = 0;
    timer_count     = 0;
    escalated       = 1'b0;
    early_valid     = 1'b0;
    expect_replay   = 1'b0;
    expect_escalate = 1'b0;
    rp_active       = 1'b0;
    rp_restart      = 1'b0;
    rp_flit_open    = 1'b0;
  endtask

  // Purge through n, true when at least one flit left the window
  function automatic bit purge(input int value);
    if (value == model_acked) return 1'b0;
    model_acked   = value[7:0];
    timer_count   = 0;
    replay_count  = 0;
    retrain_count = 0;
    stored_nak    = -1;
    return 1'b1;
  endfunction

  // Counted replay or its escalation
  task automatic decide_counted(input int from, input int deadline);
    if (replay_count >= csr_replay_limit && !escalated) begin
      escalated         = 1'b1;
      expect_escalate   = 1'b1;
      escalate_ue       = (retrain_count >= csr_retrain_limit);
      escalate_deadline = cycle + deadline;
    end else begin
      expect_replay   = 1'b1;
      expect_from     = from;
      expect_counted  = !escalated;
      expect_deadline = cycle + deadline;
      replay_origin   = cycle;
      replay_wait     = flit_in_progress();
    end
  endtask

  task automatic model_ack(input bit nak, input int value);
    bit in_range;
    in_range = in_window(value);

    // Held until the handshake begins
    if (!cfg_run) begin
      if (dp_run) begin
        early_valid = 1'b1;
        early_nak   = nak;
        early_value = value;
      end
      return;
    end

    // Handshake exit, whose replay stores A as a timeout replay does
    if (model_hs) begin
      model_hs = 0;
      if (in_range) void'(purge(value));
      timer_count = 0;
      if (unacked() > 0) begin
        stored_nak      = model_acked;
        expect_replay   = 1'b1;
        expect_from     = seq_next(model_acked);
        expect_counted  = 1'b0;
        expect_deadline = cycle + 6;
        replay_origin   = cycle;
        replay_wait     = flit_in_progress();
      end
      return;
    end
    if (!in_range) return;

    void'(purge(value));
    if (!nak) return;
    if (value == stored_nak) return;
    stored_nak = value;
    if (value == model_sent && !rp_active) return;
    if (rp_active) begin
      // A new Nak restarts the replay in progress
      if (replay_count >= csr_replay_limit && !escalated) begin
        decide_counted(0, 6 + fbeats);
      end else begin
        if (!escalated) replay_count++;
        rp_restart      = 1'b1;
        rp_restart_from = seq_next(value[7:0]);
        replays_seen++;
        timer_count = 0;
      end
    end else begin
      decide_counted(seq_next(value[7:0]), 6 + fbeats);
    end
  endtask

  // ==========================================================================
  // Monitor, sampled at the clock edge
  // ==========================================================================
  always @(posedge lclk) begin
    cycle++;
    if (!rst_n) begin
      prev_replay = 1'b0;
      prev_run    = 1'b0;
    end else begin
      monitor();
      rdi_model();
      prev_replay = rtx_replay;
      prev_run    = cfg_run;
    end
  end

  task automatic monitor();
    if (debug) begin
      if (arb_valid_a1 && arb_sof_a1)
        $display("[%0d] a1 kind %0d seq %0d", cycle, arb_kind_a1[1:0], arb_seq_a1[7:0]);
      if (rxs_ack_valid) $display("[%0d] %s %0d", cycle, rxs_ack_nak ? "Nak" : "Ack", rxs_ack_seq);
      if (rtx_replay != prev_replay) $display("[%0d] rtx_replay %0d", cycle, rtx_replay);
      if (rtx_rp_valid && arb_rp_take && rtx_rp_first && rtx_rp_sof)
        $display("[%0d] first replay beat %0d taken", cycle, rtx_rp_seq[7:0]);
      if (dp_start || lsm_clear || rtx_retrain_req || rtx_ue_retrain_limit)
        $display(
            "[%0d] dp_start %0d lsm_clear %0d retrain %0d limit %0d next %0d",
            cycle,
            dp_start,
            lsm_clear,
            rtx_retrain_req,
            rtx_ue_retrain_limit,
            rtx_next_seq
        );
    end
    // Clear, Active entry and exit
    if (lsm_clear) begin
      model_clear();
      model_hs = 0;
    end
    if (!dp_run) early_valid = 1'b0;
    if (prev_run && !cfg_run) begin
      escalated     = 1'b0;
      expect_replay = 1'b0;
      rp_active     = 1'b0;
      rp_restart    = 1'b0;
      rp_flit_open  = 1'b0;
    end
    if (dp_start && cfg_retry) begin
      model_hs           = 1;
      hs_sent            = 0;
      hs_nop_last        = -1000;
      hs_sent_full_cycle = -1;
      hs_rdi_last        = -1000;
      stored_nak         = -1;
      replay_count       = 0;
      timer_count        = 0;
      expect_replay      = 1'b0;
    end

    // Writes on a1
    if (f2 && arb_valid_a1 && cfg_retry) begin
      for (int lane = 0; lane < S; lane++) begin
        if (arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] == BKD_KIND_NEW) begin
          check(arb_seq_a1[8*lane+:8] == seq_next(model_sent), "NEW flit out of order on a1");
          model_sent = arb_seq_a1[8*lane+:8];
          new_flits++;
          flit_stack[model_sent] = arb_stack_a1[lane];
          flit_protid[model_sent] = arb_protid_a1[2*lane+:2];
          flit_data[model_sent] = '0;
          flit_data[model_sent][BKD_BLOCK_BITS-1:0] =
              arb_data_a1[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
          last_complete = model_sent;
          check(unacked() <= capacity, $sformatf(
                "%0d flits unacknowledged, capacity %0d", unacked(), capacity));
          if (unacked() > max_unacked) max_unacked = unacked();
        end
      end
    end
    if (f2 && arb_valid_a1 && model_hs) begin
      for (int lane = 0; lane < S; lane++) if (arb_lanes_a1[lane]) hs_sent++;
      if (hs_sent >= 128 && hs_sent_full_cycle < 0) hs_sent_full_cycle = cycle;
    end
    if (!f2 && PAIR && arb_valid_a1 && cfg_retry) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (arb_lanes_a1[4*slot] && arb_kind_a1[8*slot+:2] == BKD_KIND_NEW) begin
          check(arb_seq_a1[32*slot+:8] == seq_next(model_sent), "NEW flit out of order on a1");
          model_sent = arb_seq_a1[32*slot+:8];
          new_flits++;
          flit_stack[model_sent]  = arb_stack_a1[4*slot];
          flit_protid[model_sent] = arb_protid_a1[8*slot+:2];
          flit_data[model_sent]   = arb_data_a1[slot*FLIT_BITS+:FLIT_BITS];
          last_complete           = model_sent;
          check(unacked() <= capacity, $sformatf(
                "%0d flits unacknowledged, capacity %0d", unacked(), capacity));
          if (unacked() > max_unacked) max_unacked = unacked();
        end
      end
    end
    if (!f2 && PAIR && arb_valid_a1 && model_hs) begin
      for (int slot = 0; slot < 2; slot++)
      if (arb_lanes_a1[4*slot] && arb_kind_a1[8*slot+:2] == BKD_KIND_NOP && arb_hs_a1[4*slot])
        hs_sent++;
      if (hs_sent >= 128 && hs_sent_full_cycle < 0) hs_sent_full_cycle = cycle;
    end
    if (!f2 && !PAIR && arb_valid_a1 && arb_kind_a1[1:0] == BKD_KIND_NEW && cfg_retry) begin
      if (arb_sof_a1) begin
        check(arb_seq_a1[7:0] == seq_next(model_sent), "NEW flit out of order on a1");
        model_sent = arb_seq_a1[7:0];
        new_flits++;
        flit_stack[model_sent]  = arb_stack_a1[0];
        flit_protid[model_sent] = arb_protid_a1[1:0];
        check(unacked() <= capacity, $sformatf(
              "%0d flits unacknowledged, capacity %0d", unacked(), capacity));
        if (unacked() > max_unacked) max_unacked = unacked();
      end
      flit_data[model_sent][a1_beat*BEAT_BITS+:BEAT_BITS] = arb_data_a1;
      if (arb_eof_a1) last_complete = model_sent;
    end
    if (!f2 && !PAIR && arb_valid_a1 && arb_kind_a1[1:0] == BKD_KIND_NOP && arb_eof_a1 && model_hs) begin
      hs_sent++;
      if (hs_sent == 128) hs_sent_full_cycle = cycle;
    end

    // Replay beats taken
    if (arb_rp_take && f2) check_replay_beat_f2();
    else if (arb_rp_take && PAIR) check_replay_beat_pair();
    else if (arb_rp_take) check_replay_beat();

    // Ack and Nak, one held from before the handshake first
    if (early_valid && model_hs && cfg_run && !dp_start) begin
      early_valid = 1'b0;
      if (!rxs_ack_valid) model_ack(early_nak, early_value);
    end
    if (rxs_ack_valid) begin
      if (rxs_ack_nak && cfg_retry) naks_sent++;
      if (cfg_run && dp_start && cfg_retry) begin
        early_valid = 1'b1;
        early_nak   = rxs_ack_nak;
        early_value = rxs_ack_seq;
      end else if (cfg_retry) begin
        model_ack(rxs_ack_nak, rxs_ack_seq);
      end
    end
    if (cfg_retry) naks_counted += rtx_nak_rx_cnt;

    // Replay timer, idle flit times counted in half-lclk. A 512-byte beat of
    // the 256-byte formats counts each flit time it spans, two at the reset
    // flit time, or its flits where they are more.
    if (cfg_run && cfg_retry && !model_hs && unacked() > 0) begin
      if (arb_valid_a1) begin
        idle_run = 0;
        if (f2) begin
          for (int lane = 0; lane < S; lane++) if (arb_lanes_a1[lane]) timer_count++;
        end else if (PAIR) begin
          int slots;
          int ticks;
          slots = arb_lanes_a1[S-1] ? 2 : 1;
          ticks = 2 / flit_time;
          timer_count += (ticks > slots) ? ticks : slots;
        end else if (arb_eof_a1) begin
          timer_count++;
        end
      end else begin
        idle_run += 2;
        while (idle_run >= flit_time) begin
          idle_run -= flit_time;
          timer_count++;
        end
      end
    end
    if (timer_exact && cfg_run && !model_hs && !rp_active && !expect_replay && !expect_escalate &&
        unacked() > 0 && timer_count > timeout_late()) begin
      error($sformatf("no replay or escalation with the timer at %0d", timer_count));
      timer_count = 0;
    end

    check_replay_start();
    check_escalation();
    check_handshake();
    check_status();
  endtask

  always @(posedge lclk or negedge rst_n)
    if (!rst_n) a1_beat <= 0;
    else if (arb_valid_a1) a1_beat <= arb_eof_a1 ? 0 : a1_beat + 1;

  // ==========================================================================
  // Replay checks
  // ==========================================================================
  task automatic check_replay_start();
    if (rtx_replay && !prev_replay) begin
      if (expect_replay) begin
        rp_next = expect_from;
        if (expect_counted) replay_count++;
        else replays_hs++;
        expect_replay = 1'b0;
      end else if (!model_hs && unacked() > 0 && timer_count >= timeout_early()) begin
        // Timeout replay of every unacknowledged flit
        if (replay_count >= csr_replay_limit && !escalated)
          error($sformatf("timeout replay with the replay count at the limit %0d", csr_replay_limit
                ));
        if (!escalated) replay_count++;
        stored_nak    = model_acked;
        rp_next       = seq_next(model_acked);
        replay_origin = cycle - 1;
        replay_wait   = flit_in_progress();
        if (debug) $display("[%0d] timeout replay with the timer at %0d", cycle, timer_count);
      end else begin
        error($sformatf(
              "unexpected replay (window %0d..%0d, timer %0d)", model_acked, model_sent, timer_count
              ));
        rp_next = seq_next(model_acked);
      end
      rp_active    = 1'b1;
      rp_first_due = 1'b1;
      rp_restart   = 1'b0;
      timer_count  = 0;
      replays_seen++;
    end
    if (expect_replay && cycle > expect_deadline) begin
      error($sformatf("replay from %0d not started", expect_from));
      expect_replay = 1'b0;
    end
    if (!rtx_replay && prev_replay && rp_active) begin
      check(!rp_flit_open, "replay ended in mid-flit");
      check(!rp_restart, "replay ended before its restart");
      check(seq_dist(rp_next, model_acked) >= unacked() + 1 || unacked() == 0, $sformatf(
            "replay ended at %0d, newest flit is %0d", rp_next, model_sent));
      rp_active = 1'b0;
    end
    if (model_hs && cfg_run) check(!rtx_replay, "replay during the handshake");
  endtask

  task automatic check_replay_beat();
    int seq;
    seq = rtx_rp_seq[7:0];
    if (!rp_active) begin
      error("replay beat taken outside a replay");
      return;
    end
    if (rtx_rp_sof) begin
      if (rp_flit_open) error("replay flit started before the last one ended");
      if (rp_restart && rtx_rp_first) begin
        check(seq == rp_restart_from, $sformatf(
              "restarted replay starts at %0d, expected %0d", seq, rp_restart_from));
        rp_restart   = 1'b0;
        rp_first_due = 1'b0;
        rp_next      = seq;
      end else if (rp_first_due) begin
        check(rtx_rp_first, "first replayed flit without rtx_rp_first");
        check(cycle - replay_origin <= REPLAY_BOUND + replay_wait, $sformatf(
              "first replayed beat taken %0d lclk after the decision input, bound %0d",
              cycle - replay_origin,
              REPLAY_BOUND + replay_wait
              ));
        check(seq == rp_next, $sformatf("replay starts at %0d, expected %0d", seq, rp_next));
        rp_first_due = 1'b0;
        rp_next      = seq;
      end else begin
        check(!rtx_rp_first, $sformatf("rtx_rp_first on flit %0d in mid-replay", seq));
        if (seq != rp_next) begin
          // Flits purged by an Ack during the replay may be skipped
          check(purged(rp_next) && seq_dist(seq, rp_next) <= seq_dist(seq_next(model_acked), rp_next
                ), $sformatf("replay sent %0d, expected %0d", seq, rp_next));
        end
      end
      rp_seq_cur   = seq;
      rp_cur_first = rtx_rp_first;
      rp_beat      = 0;
      rp_flit_open = 1'b1;
    end else begin
      check(rp_flit_open && seq == rp_seq_cur, "replay beat outside its flit");
      check(rp_cur_first || !rtx_rp_first, "rtx_rp_first in mid-flit of a later flit");
    end
    check(rtx_rp_lanes == {S{1'b1}}, "replay lanes not all set");
    check(rtx_rp_data == flit_data[rp_seq_cur][rp_beat*BEAT_BITS+:BEAT_BITS], $sformatf(
          "replayed flit %0d beat %0d data differs", rp_seq_cur, rp_beat));
    check(rtx_rp_stack == {S{flit_stack[rp_seq_cur]}}, $sformatf(
          "replayed flit %0d stack differs", rp_seq_cur));
    check(rtx_rp_protid == {S{flit_protid[rp_seq_cur]}}, $sformatf(
          "replayed flit %0d protocol identifier differs", rp_seq_cur));
    check(rtx_rp_seq == {S{rp_seq_cur[7:0]}}, "replay lanes carry different numbers");
    check(rtx_rp_eof == (rp_beat == BEATS - 1), "replay eof misplaced");
    rp_beat++;
    if (rtx_rp_eof) begin
      rp_flit_open = 1'b0;
      rp_next      = seq_next(rp_seq_cur[7:0]);
    end
  endtask

  // A Format 2 beat holds as many flits as are left after its first, up to S
  task automatic check_replay_beat_f2();
    int seq;
    int count;
    int left;
    seq = rtx_rp_seq[7:0];
    if (!rp_active) begin
      error("replay beat taken outside a replay");
      return;
    end
    check(rtx_rp_sof && rtx_rp_eof, "Format 2 replay beat without sof and eof");
    count = 0;
    while (count < S && rtx_rp_lanes[count]) count++;
    check(rtx_rp_lanes == S'((1 << count) - 1), $sformatf(
          "replay lanes %b not contiguous from lane 0", rtx_rp_lanes));
    left = seq_dist(model_sent, seq) + 1;
    check(count == ((left < S) ? left : S), $sformatf(
          "replay beat from %0d holds %0d flits, %0d are left", seq, count, left));
    if (rp_restart && rtx_rp_first) begin
      check(seq == rp_restart_from, $sformatf(
            "restarted replay starts at %0d, expected %0d", seq, rp_restart_from));
      rp_restart   = 1'b0;
      rp_first_due = 1'b0;
    end else if (rp_first_due) begin
      check(rtx_rp_first, "first replayed beat without rtx_rp_first");
      check(cycle - replay_origin <= REPLAY_BOUND + replay_wait, $sformatf(
            "first replayed beat taken %0d lclk after the decision input, bound %0d",
            cycle - replay_origin,
            REPLAY_BOUND + replay_wait
            ));
      check(seq == rp_next, $sformatf("replay starts at %0d, expected %0d", seq, rp_next));
      rp_first_due = 1'b0;
    end else begin
      check(!rtx_rp_first, $sformatf("rtx_rp_first on flit %0d in mid-replay", seq));
      if (seq != rp_next) begin
        check(purged(rp_next) && seq_dist(seq, rp_next) <= seq_dist(seq_next(model_acked), rp_next),
              $sformatf("replay sent %0d, expected %0d", seq, rp_next));
      end
    end
    for (int lane = 0; lane < count; lane++) begin
      int number;
      number = seq_add(seq, lane);
      check(rtx_rp_seq[8*lane+:8] == number, $sformatf(
            "replay lane %0d carries %0d, expected %0d", lane, rtx_rp_seq[8*lane+:8], number));
      check(
          rtx_rp_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] == flit_data[number][BKD_BLOCK_BITS-1:0],
          $sformatf("replayed flit %0d data differs", number));
      check(rtx_rp_stack[lane] == flit_stack[number], $sformatf(
            "replayed flit %0d stack differs", number));
      check(rtx_rp_protid[2*lane+:2] == flit_protid[number], $sformatf(
            "replayed flit %0d protocol identifier differs", number));
    end
    rp_flit_open = 1'b0;
    rp_next      = seq_add(seq, count);
  endtask

  // A 512-byte replay beat holds two flits, or one where one is left
  task automatic check_replay_beat_pair();
    int seq;
    int count;
    int left;
    seq = rtx_rp_seq[7:0];
    if (!rp_active) begin
      error("replay beat taken outside a replay");
      return;
    end
    check(rtx_rp_sof && rtx_rp_eof, "512-byte replay beat without sof and eof");
    check(rtx_rp_lanes == S'(8'h0F) || rtx_rp_lanes == S'(8'hFF), $sformatf(
          "replay lanes %b are not one or two slots", rtx_rp_lanes));
    count = rtx_rp_lanes[S-1] ? 2 : 1;
    left  = seq_dist(model_sent, seq) + 1;
    check(count == ((left < 2) ? left : 2), $sformatf(
          "replay beat from %0d holds %0d flits, %0d are left", seq, count, left));
    if (rp_restart && rtx_rp_first) begin
      check(seq == rp_restart_from, $sformatf(
            "restarted replay starts at %0d, expected %0d", seq, rp_restart_from));
      rp_restart   = 1'b0;
      rp_first_due = 1'b0;
    end else if (rp_first_due) begin
      check(rtx_rp_first, "first replayed beat without rtx_rp_first");
      check(cycle - replay_origin <= REPLAY_BOUND + replay_wait, $sformatf(
            "first replayed beat taken %0d lclk after the decision input, bound %0d",
            cycle - replay_origin,
            REPLAY_BOUND + replay_wait
            ));
      check(seq == rp_next, $sformatf("replay starts at %0d, expected %0d", seq, rp_next));
      rp_first_due = 1'b0;
    end else begin
      check(!rtx_rp_first, $sformatf("rtx_rp_first on flit %0d in mid-replay", seq));
      if (seq != rp_next) begin
        check(purged(rp_next) && seq_dist(seq, rp_next) <= seq_dist(seq_next(model_acked), rp_next),
              $sformatf("replay sent %0d, expected %0d", seq, rp_next));
      end
    end
    for (int slot = 0; slot < count; slot++) begin
      int number;
      number = seq_add(seq, slot);
      for (int lane = 4 * slot; lane < 4 * slot + 4; lane++) begin
        check(rtx_rp_seq[8*lane+:8] == number, $sformatf(
              "replay lane %0d carries %0d, expected %0d", lane, rtx_rp_seq[8*lane+:8], number));
        check(rtx_rp_stack[lane] == flit_stack[number], $sformatf(
              "replayed flit %0d stack differs", number));
        check(rtx_rp_protid[2*lane+:2] == flit_protid[number], $sformatf(
              "replayed flit %0d protocol identifier differs", number));
      end
      check(rtx_rp_data[slot*FLIT_BITS+:FLIT_BITS] == flit_data[number], $sformatf(
            "replayed flit %0d data differs", number));
    end
    rp_flit_open = 1'b0;
    rp_next      = seq_add(seq, count);
  endtask

  // ==========================================================================
  // Escalation checks
  // ==========================================================================
  task automatic check_escalation();
    bit timeout_due;
    timeout_due = !model_hs && cfg_run && unacked() > 0 && timer_count >= timeout_early() &&
        replay_count >= csr_replay_limit && !escalated;

    if (rtx_ce_replay) ce_pulses++;

    if (rtx_retrain_req) begin
      retrain_pulses++;
      escalated = 1'b1;
      if (expect_escalate && !escalate_ue) begin
        expect_escalate = 1'b0;
        retrain_count++;
      end else if (model_hs && cfg_run && hs_sent >= 127 && retrain_count < csr_retrain_limit) begin
        retrain_count++;
        hs_at_escalation = hs_sent;
        hs_sent          = HS_ANSWERED;
      end else if (timeout_due && retrain_count < csr_retrain_limit) begin
        retrain_count++;
        timer_count = 0;
      end else begin
        error($sformatf(
              "unexpected retrain request (replays %0d, retrains %0d, hs flits %0d)",
              replay_count,
              retrain_count,
              hs_sent
              ));
      end
    end

    if (rtx_ue_retrain_limit) begin
      ue_pulses++;
      escalated = 1'b1;
      if (expect_escalate && escalate_ue) begin
        expect_escalate = 1'b0;
      end else if (model_hs && cfg_run && hs_sent >= 127 && retrain_count >= csr_retrain_limit) begin
        hs_at_escalation = hs_sent;
        hs_sent          = HS_ANSWERED;
      end else if (timeout_due && retrain_count >= csr_retrain_limit) begin
        timer_count = 0;
      end else begin
        error($sformatf(
              "unexpected retrain-limit error (replays %0d, retrains %0d)",
              replay_count,
              retrain_count
              ));
      end
    end

    if (expect_escalate && cycle > escalate_deadline) begin
      error(escalate_ue ? "retrain-limit error not signalled" : "retrain not requested");
      expect_escalate = 1'b0;
    end
    if (hs_sent_full_cycle > 0 && model_hs && hs_sent >= 128 &&
        cycle > hs_sent_full_cycle + 2 * flit_time + 8) begin
      error("no retrain request after 128 handshake flits");
      hs_sent = HS_ANSWERED;
    end
  endtask

  // ==========================================================================
  // Handshake checks
  // ==========================================================================
  task automatic check_handshake();
    if (!cfg_run || !cfg_retry) begin
      hs_mismatch = 0;
      return;
    end
    if (rtx_hs != (model_hs != 0)) hs_mismatch++;
    else hs_mismatch = 0;
    if (hs_mismatch == 4) error($sformatf("rtx_hs is %0d, expected %0d", rtx_hs, model_hs));
    if (rtx_hs_nop) begin
      check(rtx_hs, "handshake NOP requested outside the handshake");
      check(cycle - hs_nop_last >= 2 * flit_time, $sformatf(
            "handshake NOPs %0d lclk apart, at least %0d needed", cycle - hs_nop_last, 2 * flit_time
            ));
      hs_nop_last = cycle;
    end
    // Backpressure on the RDI holds requests back, which the RDI model checks
    if (trdy_percent == 100 && model_hs && rtx_hs && hs_sent >= 0 && hs_sent < 128 &&
        cycle - hs_nop_last > 2 * flit_time + flit_lclk() + 4 && hs_nop_last > 0)
      error("handshake NOPs stopped");
  endtask

  // ==========================================================================
  // Status checks, once the Ack port and a1 have been quiet
  // ==========================================================================
  task automatic check_status();
    bit pend[2];
    if (rxs_ack_valid || arb_valid_a1 || lsm_clear || dp_start) quiet = 0;
    else quiet++;
    if (quiet != 4) return;
    pend[0] = 1'b0;
    pend[1] = 1'b0;
    for (int k = 1; k <= unacked(); k++) begin
      int n;
      n = (seq_pos(model_acked) + k) % 255;
      if (n == 0) n = 255;
      pend[flit_stack[n]] = 1'b1;
    end
    check(rtx_empty == (unacked() == 0), $sformatf(
          "rtx_empty %0d with %0d flits unacknowledged", rtx_empty, unacked()));
    for (int s = 0; s < STACKS; s++)
      check(rtx_stack_pend[s] == pend[s], $sformatf(
            "rtx_stack_pend[%0d] %0d, expected %0d", s, rtx_stack_pend[s], pend[s]));
    if (!rtx_replay && !rtx_hs && cfg_retry)
      check(rtx_next_seq == seq_next(model_sent), $sformatf(
            "rtx_next_seq %0d, expected %0d", rtx_next_seq, seq_next(model_sent)));
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic clocks(input int count);
    repeat (count) @(negedge lclk);
  endtask

  task automatic send_ack(input bit nak, input int value);
    @(negedge lclk);
    rxs_ack_valid = 1'b1;
    rxs_ack_nak   = nak;
    rxs_ack_seq   = value[7:0];
    @(negedge lclk);
    rxs_ack_valid = 1'b0;
    rxs_ack_nak   = 1'b0;
    rxs_ack_seq   = 8'd0;
  endtask

  task automatic wait_idle_boundary();
    stop_req = 1'b1;
    do @(negedge lclk); while (!arb_idle || arb_valid_a1);
  endtask

  task automatic link_down(input int cycles_down);
    wait_idle_boundary();
    cfg_run = 1'b0;
    dp_run  = 1'b0;
    clocks(cycles_down);
  endtask

  task automatic link_up();
    @(negedge lclk);
    cfg_run  = 1'b1;
    dp_run   = 1'b1;
    dp_start = 1'b1;
    stop_req = 1'b0;
    @(negedge lclk);
    dp_start = 1'b0;
  endtask

  // Retrain as the LSM and PHY would answer it
  task automatic retrain();
    link_down(20);
    link_up();
  endtask

  task automatic link_reset();
    link_down(5);
    lsm_clear = 1'b1;
    clocks(5);
    lsm_clear = 1'b0;
    clocks(2);
    link_up();
  endtask

  task automatic wait_replay_done(input int limit);
    int waited;
    waited = 0;
    clocks(2);
    while ((rtx_replay || expect_replay) && waited < limit) begin
      @(negedge lclk);
      waited++;
    end
    serve_link();
    if (waited >= limit) error("replay did not finish");
  endtask

  task automatic handshake_exit(input int value);
    clocks(3);
    send_ack(1'b0, value);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
  endtask

  task automatic reset_dut();
    rst_n             = 1'b0;
    cfg_fmt           = f2 ? BKD_FMT_68B : fmt_std;
    cfg_retry         = 1'b1;
    cfg_run           = 1'b0;
    dp_run            = 1'b0;
    dp_start          = 1'b0;
    lsm_clear         = 1'b1;
    csr_replay_limit  = 4'd4;
    csr_retrain_limit = 4'd2;
    csr_flit_time     = 5'(flit_time);
    rxs_ack_valid     = 1'b0;
    rxs_ack_nak       = 1'b0;
    rxs_ack_seq       = 8'd0;
    gen_new           = 1'b0;
    auto_link         = 1'b0;
    retrains_served   = retrain_pulses;
    ues_served        = ue_pulses;
    new_percent       = 100;
    nop_fill          = 1'b0;
    stop_req          = 1'b0;
    timer_exact       = 1'b0;
    hs_nop_pending    = 1'b0;
    rdi_lp_valid      = 1'b0;
    rdi_lp_data       = '0;
    txp_hs_p1         = '0;
    rdi_reg_beat      = '{first: 1'b0, header: 1'b0, mimic: 1'b0};
    f1_flit_hs        = 1'b0;
    f1_valid          = 1'b0;
    hs_rdi_last       = -1000;
    beats_left        = 0;
    model_clear();
    model_hs = 0;
    clocks(5);
    rst_n = 1'b1;
    clocks(5);
    lsm_clear = 1'b0;
    clocks(2);
    check(rtx_empty && rtx_stack_pend == '0 && !rtx_replay, "state after reset");
    check(rtx_next_seq == 8'd1, $sformatf("rtx_next_seq %0d after reset", rtx_next_seq));
  endtask

  // Bring the link up and leave the handshake with an Ack of the last number
  task automatic bring_up();
    link_up();
    handshake_exit(model_acked);
  endtask

  // Retrain and LinkError answered as the LSM would
  task automatic serve_link();
    if (!auto_link) return;
    if (ue_pulses != ues_served) begin
      ues_served      = ue_pulses;
      retrains_served = retrain_pulses;
      link_reset();
      handshake_exit(0);
    end else if (retrain_pulses != retrains_served) begin
      retrains_served = retrain_pulses;
      retrain();
      handshake_exit(model_acked);
    end
  endtask

  // Send flits until count have been started, with an optional Ack lag
  task automatic send_flits(input int count, input int ack_lag, input int ack_every);
    int target;
    int start;
    start   = new_flits;
    gen_new = 1'b1;
    while (new_flits - start < count) begin
      @(negedge lclk);
      serve_link();
      gen_new = 1'b1;
      if (ack_lag >= 0 && ack_every > 0 && (cycle % ack_every) == 0 && !rtx_replay) begin
        target = last_complete;
        if (seq_dist(target, model_acked) > ack_lag && !rxs_ack_valid)
          send_ack(1'b0, seq_add(target, 255 - ack_lag));
      end
    end
    gen_new = 1'b0;
  endtask

  task automatic drain();
    int target;
    gen_new = 1'b0;
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    clocks(fbeats + 4);
    target = model_sent;
    if (unacked() > 0) send_ack(1'b0, target);
    clocks(10);
    check(rtx_empty, "buffer not empty after the final Ack");
    check(rtx_stack_pend == '0, "stack pending after the final Ack");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Numbering, wrap and Ack purge with a lagging receiver
  task automatic test_basic();
    reset_dut();
    bring_up();
    send_flits(600, 20, 7);
    // Out of window numbers are ignored
    send_ack(1'b0, seq_next(seq_next(model_sent)));
    send_ack(1'b1, seq_next(seq_next(model_sent)));
    clocks(20);
    drain();
  endtask

  // Full buffer and wrap with the buffer kept full
  task automatic test_fill();
    int low_room;
    reset_dut();
    bring_up();
    for (int lap = 0; lap < 8; lap++) begin
      gen_new  = 1'b1;
      low_room = 0;
      while (low_room < 8 * fbeats + 16) begin
        @(negedge lclk);
        if (rtx_room) low_room = 0;
        else low_room++;
      end
      // In Format 2 room holds while 2S more flits fit, and at 512 bytes
      // while four more fit
      if (f2)
        check(unacked() <= capacity && unacked() > capacity - 2 * S, $sformatf(
              "buffer stopped at %0d flits, capacity %0d", unacked(), capacity));
      else if (PAIR)
        check(unacked() <= capacity && unacked() > capacity - 4, $sformatf(
              "buffer stopped at %0d flits, capacity %0d", unacked(), capacity));
      else
        check(unacked() == capacity, $sformatf(
              "buffer stopped at %0d flits, capacity %0d", unacked(), capacity));
      send_ack(1'b0, seq_add(model_acked, capacity / 2 + lap));
    end
    gen_new = 1'b0;
    drain();
    check(max_unacked <= capacity && max_unacked > capacity - (f2 ? 2 * S : PAIR ? 4 : 1),
          $sformatf("at most %0d flits held", max_unacked));
  endtask

  // Go-back-N on Naks, with NEW flits racing the decision
  task automatic test_nak();
    reset_dut();
    bring_up();
    auto_link = 1'b1;
    for (int round = 0; round < 40; round++) begin
      int target;
      int span;
      send_flits($urandom_range(3, 2 * capacity / 3), -1, 0);
      gen_new = 1'b1;
      span    = seq_dist(last_complete, model_acked);
      case (round % 4)
        0:       target = model_acked;
        1:       target = seq_add(model_acked, $urandom_range(span, 1));
        2:       target = seq_add(model_acked, span / 2);
        default: target = seq_add(model_acked, 1);
      endcase
      send_ack(1'b1, target);
      wait_replay_done(20 * RETRY_DEPTH * fbeats);
      gen_new = 1'b0;
      clocks(fbeats + 2);
      send_ack(1'b0, seq_add(model_acked, seq_dist(last_complete, model_acked) / 2));
    end
    drain();
  endtask

  // Stored Nak: repeats do not restart, purge and Active entry clear it
  task automatic test_stored_nak();
    int n;
    int replays_before;
    reset_dut();
    bring_up();
    send_flits(capacity / 2 + 4, -1, 0);
    clocks(fbeats + 2);

    // Repeat during and after the replay
    n              = seq_add(model_acked, 3);
    replays_before = replays_seen;
    send_ack(1'b1, n);
    clocks(fbeats + 4);
    check(rtx_replay || replays_seen > replays_before, "first Nak did not replay");
    send_ack(1'b1, n);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    send_ack(1'b1, n);
    clocks(20);
    check(replays_seen == replays_before + 1, $sformatf(
          "%0d replays for one Nak number repeated three times", replays_seen - replays_before));

    // Active entry clears the stored number. A Nak of the newest flit stores
    // it without a replay, and an Ack of it ends the handshake with nothing
    // to replay, so nothing else is stored.
    n = model_sent;
    send_ack(1'b1, n);
    clocks(10);
    retrain();
    handshake_exit(n);
    send_flits(1, -1, 0);
    clocks(fbeats + 2);
    replays_before = replays_seen;
    send_ack(1'b1, n);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    check(replays_seen == replays_before + 1, "stored Nak kept across an Active entry");

    // A purge clears it: one lap later the same number is Naked again. The
    // Acks lag by more than a 512-byte Format 2 beat, which can overshoot the
    // lap by seven flits.
    send_flits(200, (S > 4) ? 16 : 5, 3);
    send_flits(seq_dist(n, model_sent) + 2, (S > 4) ? 16 : 5, 3);
    clocks(fbeats + 2);
    send_ack(1'b0, n);
    replays_before = replays_seen;
    send_ack(1'b1, n);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    check(replays_seen == replays_before + 1, "stored Nak survived a purge one lap later");
    drain();
  endtask

  // A new Nak during a replay restarts it
  task automatic test_nak_restart();
    int first;
    int second;
    reset_dut();
    bring_up();
    for (int round = 0; round < 10; round++) begin
      send_flits(capacity / 2 + 4, -1, 0);
      clocks(fbeats + 2);
      first  = seq_add(model_acked, 1);
      second = seq_add(model_acked, 2 + round % 3);
      send_ack(1'b1, first);
      clocks(2 * fbeats + 3 + round % 4);
      send_ack(1'b1, second);
      wait_replay_done(20 * RETRY_DEPTH * fbeats);
      send_ack(1'b0, model_sent);
      clocks(10);
    end
    drain();
  endtask

  // Timer replays, REPLAY_LIMIT and RETRAIN_LIMIT
  task automatic test_timeout(input bit with_nops);
    int retrains;
    int ues;
    reset_dut();
    bring_up();
    timer_exact = 1'b1;
    send_flits(capacity / 3 + 1, -1, 0);
    nop_fill = with_nops;

    // Four counted replays, then Retrain, twice, then the limit error
    for (int escalation = 0; escalation < 3; escalation++) begin
      retrains = retrain_pulses;
      ues      = ue_pulses;
      for (int waited = 0; waited < 8 * timeout_cycles(); waited++) begin
        @(negedge lclk);
        if (retrain_pulses != retrains || ue_pulses != ues) break;
      end
      if (escalation < 2) begin
        check(retrain_pulses == retrains + 1 && ue_pulses == ues, $sformatf(
              "escalation %0d: %0d retrain requests, %0d limit errors",
              escalation,
              retrain_pulses - retrains,
              ue_pulses - ues
              ));
        nop_fill = 1'b0;
        retrain();
        handshake_exit(model_acked);
        nop_fill = with_nops;
      end else begin
        check(ue_pulses == ues + 1 && retrain_pulses == retrains, $sformatf(
              "third escalation: %0d retrain requests, %0d limit errors",
              retrain_pulses - retrains,
              ue_pulses - ues
              ));
      end
    end
    nop_fill    = 1'b0;
    timer_exact = 1'b0;
    link_reset();
    handshake_exit(0);
    check(rtx_empty && rtx_next_seq == 8'd1, "state after the link restarted from Reset");
    send_flits(20, 2, 3);
    drain();
  endtask

  // Limits of 0 and a Nak with the timer
  task automatic test_limits();
    reset_dut();
    bring_up();
    send_flits(10, -1, 0);
    clocks(fbeats + 2);

    // REPLAY_LIMIT 0 escalates on the first Nak
    csr_replay_limit = 4'd0;
    send_ack(1'b1, seq_next(model_acked));
    clocks(20);
    check(retrain_pulses == 1, "REPLAY_LIMIT 0 did not request Retrain");
    retrain();
    handshake_exit(model_acked);

    // RETRAIN_LIMIT 0 escalates to the limit error
    csr_retrain_limit = 4'd0;
    send_ack(1'b1, seq_next(model_acked));
    clocks(20);
    check(ue_pulses == 1, "RETRAIN_LIMIT 0 did not signal the limit error");
    link_reset();
    handshake_exit(0);

    // Limit 1: one Nak replay, then the timer escalates
    csr_replay_limit  = 4'd1;
    csr_retrain_limit = 4'd2;
    timer_exact       = 1'b1;
    send_flits(12, -1, 0);
    clocks(fbeats + 2);
    send_ack(1'b1, seq_next(model_acked));
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    clocks(timeout_cycles());
    check(retrain_pulses == 2, "timer after the limit did not request Retrain");
    timer_exact = 1'b0;
    retrain();
    handshake_exit(model_sent);
    drain();
  endtask

  // Handshake NOP spacing, early Ack, exit replay and timeout
  task automatic test_handshake();
    reset_dut();

    // Ack in the cycle after dp_start, before any handshake NOP
    @(negedge lclk);
    cfg_run  = 1'b1;
    dp_run   = 1'b1;
    dp_start = 1'b1;
    @(negedge lclk);
    dp_start      = 1'b0;
    rxs_ack_valid = 1'b1;
    rxs_ack_nak   = 1'b0;
    rxs_ack_seq   = 8'd0;
    @(negedge lclk);
    rxs_ack_valid = 1'b0;
    clocks(10);
    check(!rtx_hs, "handshake kept after an Ack right after dp_start");

    // Exit replays from the oldest flit
    send_flits(capacity / 2, -1, 0);
    clocks(fbeats + 2);
    send_ack(1'b0, seq_add(model_acked, 3));
    retrain();
    clocks(40 * flit_lclk());
    handshake_exit(model_acked);

    // Exit by a Nak that purges
    retrain();
    clocks(10 * flit_lclk());
    send_ack(1'b1, seq_add(model_acked, 2));
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    send_ack(1'b0, model_sent);
    clocks(10);

    // 128 handshake flits without an answer, twice, then the limit error
    send_flits(5, -1, 0);
    clocks(fbeats + 2);
    for (int attempt = 0; attempt < 3; attempt++) begin
      int retrains;
      int ues;
      retrains = retrain_pulses;
      ues      = ue_pulses;
      if (attempt == 0) begin
        link_down(20);
        link_up();
      end
      for (int waited = 0; waited < 140 * hs_spacing(); waited++) begin
        @(negedge lclk);
        if (retrain_pulses != retrains || ue_pulses != ues) break;
      end
      if (attempt < 2) begin
        check(retrain_pulses == retrains + 1, "no retrain after 128 handshake flits");
        retrain();
      end else begin
        check(ue_pulses == ues + 1, "no retrain-limit error at the third handshake timeout");
      end
    end
    link_reset();
    handshake_exit(0);
    send_flits(10, 1, 2);
    drain();
  endtask

  // Handshake timeout on exactly the 128th NOP, for each escalation step
  task automatic test_handshake_timeout();
    reset_dut();
    bring_up();
    send_flits(5, -1, 0);
    clocks(fbeats + 2);

    for (int attempt = 0; attempt < 3; attempt++) begin
      int retrains;
      int ues;
      retrains         = retrain_pulses;
      ues              = ue_pulses;
      hs_at_escalation = -1;
      retrain();
      for (int waited = 0; waited < 140 * hs_spacing(); waited++) begin
        @(negedge lclk);
        if (retrain_pulses != retrains || ue_pulses != ues) break;
      end
      if (attempt < 2) begin
        check(retrain_pulses == retrains + 1, "no retrain after the handshake timeout");
      end else begin
        check(ue_pulses == ues + 1, "no retrain-limit error at the third handshake timeout");
      end
      check(hs_at_escalation == 128, $sformatf(
            "handshake timeout after %0d NOPs, 128 expected", hs_at_escalation));
    end

    link_reset();
    handshake_exit(0);
    send_flits(10, 1, 2);
    drain();
  endtask

  // Timeout and handshake replays store A, so the Nak for the same loss is a
  // repeat, and a purge clears the number again
  task automatic test_stored_own();
    int replays_before;
    int a_before;
    reset_dut();
    bring_up();

    // Handshake replay, then copies of the Nak that ended the handshake
    send_flits(12, -1, 0);
    clocks(fbeats + 2);
    retrain();
    clocks(10 * flit_lclk());
    replays_before = replays_seen;
    a_before       = model_acked;
    send_ack(1'b1, a_before);
    clocks(fbeats + 3);
    send_ack(1'b1, a_before);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    send_ack(1'b1, a_before);
    clocks(20);
    check(replays_seen == replays_before + 1, $sformatf(
          "%0d replays after a handshake-ending Nak and two copies", replays_seen - replays_before
          ));
    check(replay_count == 0, $sformatf("replay count %0d after the handshake replay", replay_count
          ));

    // Timeout replay, then the Nak for the same loss
    timer_exact    = 1'b1;
    replays_before = replays_seen;
    a_before       = model_acked;
    for (int waited = 0; waited < 2 * timeout_cycles(); waited++) begin
      @(negedge lclk);
      if (replays_seen != replays_before) break;
    end
    check(replays_seen == replays_before + 1, "no timeout replay");
    clocks(2 * fbeats);
    send_ack(1'b1, a_before);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    send_ack(1'b1, a_before);
    clocks(20);
    timer_exact = 1'b0;
    check(replays_seen == replays_before + 1, $sformatf(
          "%0d replays for one timeout and its crossing Nak", replays_seen - replays_before));
    check(replay_count == 1, $sformatf("replay count %0d after one timeout", replay_count));

    // A purge clears the stored number, so the next Nak replays
    send_ack(1'b0, seq_add(model_acked, 2));
    replays_before = replays_seen;
    send_ack(1'b1, model_acked);
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    check(replays_seen == replays_before + 1, "no replay for a Nak after a purge");
    drain();
  endtask

  // Once Retrain is requested, replays go on uncounted until the run ends
  task automatic wait_replays(input int count);
    int replays_before;
    replays_before = replays_seen;
    for (int waited = 0; waited < (count + 1) * timeout_cycles(); waited++) begin
      @(negedge lclk);
      if (replays_seen == replays_before + count) break;
    end
    check(replays_seen == replays_before + count, $sformatf(
          "%0d timeout replays, %0d expected", replays_seen - replays_before, count));
  endtask

  task automatic test_escalation();
    int retrains;
    reset_dut();
    bring_up();
    csr_replay_limit = 4'd1;
    timer_exact      = 1'b1;
    send_flits(20, -1, 0);
    clocks(fbeats + 2);

    // One counted timeout replay, then the next timeout asks for Retrain
    wait_replays(1);
    retrains = retrain_pulses;
    for (int waited = 0; waited < 2 * timeout_cycles(); waited++) begin
      @(negedge lclk);
      if (retrain_pulses != retrains) break;
    end
    check(retrain_pulses == retrains + 1, "no retrain request at the limit");

    // The PHY keeps the RDI Active: timeouts replay without counting
    retrains = retrain_pulses;
    wait_replays(3);
    check(retrain_pulses == retrains && ue_pulses == 0, $sformatf(
          "%0d more retrain requests and %0d limit errors before the Retrain",
          retrain_pulses - retrains,
          ue_pulses
          ));
    check(replay_count == 1, $sformatf("replay count %0d while Retrain is pending", replay_count));

    // After the Retrain the limits apply again, and the second Retrain
    // request is the last one below RETRAIN_LIMIT
    retrain();
    handshake_exit(model_acked);
    wait_replays(1);
    retrains = retrain_pulses;
    for (int waited = 0; waited < 2 * timeout_cycles(); waited++) begin
      @(negedge lclk);
      if (retrain_pulses != retrains) break;
    end
    check(retrain_pulses == retrains + 1 && retrain_count == 2, $sformatf(
          "after the Retrain: %0d retrain requests, retrain count %0d",
          retrain_pulses - retrains,
          retrain_count
          ));
    timer_exact = 1'b0;
    retrain();
    handshake_exit(model_sent);
    drain();
  endtask

  // A timer that reaches the timeout in the lclk in which the transmit side
  // stops must not replay at the next Active entry. Every second round the
  // partner's Ack arrives before the restart and ends the handshake at once.
  task automatic hs_quiet(input int count);
    repeat (count) begin
      @(negedge lclk);
      for (int lane = 0; lane < S; lane++) begin
        if (arb_valid_a1 && arb_lanes_a1[lane] && arb_kind_a1[2*lane+:2] != BKD_KIND_NOP)
          error($sformatf(
                "flit of kind %0d in lane %0d during the handshake", arb_kind_a1[2*lane+:2], lane));
      end
      check(!rtx_replay, "replay during the handshake");
    end
  endtask

  task automatic test_timer_stop();
    int replays_before;
    int timer_at_stop;
    reset_dut();
    bring_up();
    for (int round = 0; round < 6; round++) begin
      send_flits(capacity / 3 + 1, -1, 0);
      stop_req = 1'b1;
      do @(negedge lclk); while (u_retx.u_ctl.rtx_timer_q < TIMEOUT);
      timer_at_stop = u_retx.u_ctl.rtx_timer_q;
      check(!rp_active && !expect_replay, "replay before the timer reached the timeout");
      cfg_run = 1'b0;
      dp_run  = 1'b0;
      clocks(4 + round);
      replays_before = replays_seen;
      if (round % 2 == 1) begin
        dp_run = 1'b1;
        clocks(3);
        send_ack(1'b0, model_acked);
        clocks(5);
        link_up();
        wait_replay_done(20 * RETRY_DEPTH * fbeats);
      end else begin
        link_up();
        gen_new = 1'b1;
        hs_quiet(12 * hs_spacing());
        gen_new = 1'b0;
        check(rtx_hs, "handshake ended without an Ack or Nak");
        handshake_exit(model_acked);
      end
      check(replays_seen == replays_before + 1, $sformatf(
            "%0d replays after an Active entry with the timer stopped at %0d",
            replays_seen - replays_before,
            timer_at_stop
            ));
      check(retrain_pulses == 0 && ue_pulses == 0, "escalation at an Active entry");
      send_ack(1'b0, model_sent);
      clocks(10);
    end
    drain();
  endtask

  // An Ack or Nak that arrives while only the receive side runs ends the
  // handshake once the transmit side starts
  task automatic test_early_ack();
    int replays_before;
    reset_dut();

    // Ack of nothing before the first start
    @(negedge lclk);
    dp_run = 1'b1;
    clocks(5);
    send_ack(1'b0, 0);
    clocks(7);
    link_up();
    clocks(2 * flit_time + 4);
    check(!rtx_hs, "handshake kept after an Ack received before the start");

    // A Nak that purges, received before the restart, starts the exit replay
    send_flits(capacity / 2, -1, 0);
    clocks(fbeats + 2);
    link_down(10);
    dp_run = 1'b1;
    clocks(3);
    replays_before = replays_seen;
    send_ack(1'b1, seq_add(model_acked, 2));
    clocks(11);
    link_up();
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    check(!rtx_hs, "handshake kept after a Nak received before the start");
    check(replays_seen == replays_before + 1, "no exit replay after the early Nak");
    check(replay_count == 0, "the exit replay was counted");

    // An Ack in the dp_start cycle itself
    link_down(10);
    @(negedge lclk);
    cfg_run       = 1'b1;
    dp_run        = 1'b1;
    dp_start      = 1'b1;
    stop_req      = 1'b0;
    rxs_ack_valid = 1'b1;
    rxs_ack_nak   = 1'b0;
    rxs_ack_seq   = model_sent;
    @(negedge lclk);
    dp_start      = 1'b0;
    rxs_ack_valid = 1'b0;
    wait_replay_done(20 * RETRY_DEPTH * fbeats);
    check(!rtx_hs, "handshake kept after an Ack in the dp_start cycle");

    // An Ack from before a receive stop is dropped
    link_down(10);
    dp_run = 1'b1;
    send_ack(1'b0, model_sent);
    clocks(3);
    dp_run = 1'b0;
    clocks(3);
    link_up();
    clocks(12 * flit_lclk() + 8);
    check(rtx_hs, "handshake ended by an Ack from before the receive side stopped");
    handshake_exit(model_sent);
    send_flits(10, 1, 2);
    drain();
  endtask

  // Naks of beats that drain after the receive side stops
  task automatic test_nak_drain();
    int counted_before;
    int replays_before;
    int drained;
    reset_dut();
    bring_up();
    send_flits(capacity / 2, -1, 0);
    clocks(fbeats + 2);

    // Three Naks back to back, then one after a gap
    link_down(0);
    counted_before = naks_counted;
    replays_before = replays_seen;
    rxs_ack_valid  = 1'b1;
    rxs_ack_nak    = 1'b1;
    rxs_ack_seq    = seq_add(model_acked, 2);
    clocks(3);
    rxs_ack_valid = 1'b0;
    rxs_ack_nak   = 1'b0;
    clocks(4);
    send_ack(1'b1, seq_add(model_acked, 3));
    clocks(2);
    drained = naks_counted - counted_before;
    check(drained == 4, $sformatf("rtx_nak_rx_cnt counted %0d of 4 drained Naks", drained));

    // Not applied while the transmitter is stopped, so the exit replay still
    // starts behind the Ack from before the stop
    check(replays_seen == replays_before && !rtx_replay, "replay from a drained Nak");
    clocks(10);
    link_up();
    handshake_exit(model_acked);
    send_flits(10, 1, 2);
    drain();
  endtask

  // Handshake NOPs under RDI backpressure
  task automatic test_handshake_bp();
    reset_dut();
    bring_up();
    send_flits(capacity / 2, -1, 0);
    clocks(fbeats + 2);
    for (int round = 0; round < 4; round++) begin
      int nops_before;
      nops_before = hs_rdi_nops;
      retrain();
      clocks(60 * hs_spacing());
      check(hs_rdi_nops - nops_before >= 10, $sformatf(
            "%0d handshake NOPs on the RDI in 60 handshake periods", hs_rdi_nops - nops_before));
      handshake_exit(model_acked);
      send_flits(20, 3, 4);
    end
    drain();
  endtask

  // Reset of the link state in mid-traffic
  task automatic test_clear();
    reset_dut();
    bring_up();
    send_flits(capacity / 2, -1, 0);
    send_ack(1'b1, seq_next(model_acked));
    clocks(fbeats + 1);
    link_reset();
    check(rtx_empty && rtx_stack_pend == '0, "buffer not empty after lsm_clear");
    check(rtx_next_seq == 8'd1, $sformatf("rtx_next_seq %0d after lsm_clear", rtx_next_seq));
    handshake_exit(0);
    send_flits(30, 3, 4);
    drain();
  endtask

  // Retry off: nothing written, no handshake, no replay
  task automatic test_retry_off();
    reset_dut();
    cfg_retry = 1'b0;
    link_up();
    clocks(20);
    check(!rtx_hs, "handshake with retry off");
    gen_new = 1'b1;
    clocks(100 * fbeats);
    gen_new = 1'b0;
    send_ack(1'b1, 8'd0);
    clocks(20);
    check(rtx_empty && !rtx_replay, "flits kept or replayed with retry off");
    check(replays_seen == 0, "replay with retry off");
  endtask

  // Random mix of traffic, Acks, Naks and retrains
  task automatic test_random();
    reset_dut();
    bring_up();
    auto_link = 1'b1;
    for (int round = 0; round < 60; round++) begin
      int choice;
      send_flits($urandom_range(capacity, 1), $urandom_range(capacity / 2, 0), 3);
      choice  = $urandom_range(9);
      gen_new = 1'b1;
      if (choice < 4) begin
        send_ack(1'b1, seq_add(model_acked, $urandom_range(seq_dist(last_complete, model_acked))));
        wait_replay_done(20 * RETRY_DEPTH * fbeats);
      end else if (choice == 4) begin
        retrain();
        clocks($urandom_range(20, 0));
        handshake_exit(model_acked);
      end
      gen_new = 1'b0;
      clocks(fbeats + 2);
    end
    drain();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  int watchdog_cycles;

  initial begin
    errors         = 0;
    replays_hs     = 0;
    new_flits      = 0;
    checks         = 0;
    cycle          = 0;
    replays_seen   = 0;
    ce_pulses      = 0;
    naks_sent      = 0;
    naks_counted   = 0;
    retrain_pulses = 0;
    ue_pulses      = 0;
    max_unacked    = 0;
    quiet          = 0;
    hs_mismatch    = 0;
    rst_n          = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    if (!$value$plusargs("NAME=%s", test_name)) test_name = test;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 300000;
    if (!$value$plusargs("FLIT_TIME=%d", flit_time)) flit_time = FLIT_TIME;
    if (!$value$plusargs("TRDY_PERCENT=%d", trdy_percent)) trdy_percent = 100;
    if (!$value$plusargs("MIMIC=%d", mimic_percent)) mimic_percent = 0;
    mimic_beats = 0;
    f2          = $test$plusargs("F2");
    if (!$value$plusargs("FORMAT=%d", fmt_std) || f2) fmt_std = BKD_FMT_STD_END;
    f2_full     = $test$plusargs("F2_FULL");
    fbeats      = f2 ? 1 : BEATS;
    capacity    = f2 ? CAPACITY_F2 : CAPACITY;
    hs_rdi_nops = 0;
    debug       = $test$plusargs("DEBUG");

    fork
      begin
        case (test)
          "basic":             test_basic();
          "fill":              test_fill();
          "nak":               test_nak();
          "stored_nak":        test_stored_nak();
          "nak_restart":       test_nak_restart();
          "timeout":           test_timeout(1'b0);
          "timeout_nop":       test_timeout(1'b1);
          "limits":            test_limits();
          "handshake":         test_handshake();
          "handshake_timeout": test_handshake_timeout();
          "handshake_bp":      test_handshake_bp();
          "stored_own":        test_stored_own();
          "escalation":        test_escalation();
          "early_ack":         test_early_ack();
          "nak_drain":         test_nak_drain();
          "timer_stop":        test_timer_stop();
          "clear":             test_clear();
          "retry_off":         test_retry_off();
          "random":            test_random();
          default:             error($sformatf("unknown test %s", test));
        endcase
      end
      begin
        while (cycle < watchdog_cycles) @(posedge lclk);
        error($sformatf("watchdog: %0d lclk", watchdog_cycles));
      end
    join_any
    disable fork;

    // Counters over the whole run
    check(naks_counted == naks_sent, $sformatf(
          "rtx_nak_rx_cnt counted %0d Naks, %0d sent", naks_counted, naks_sent));
    check(ce_pulses == replays_seen, $sformatf(
          "rtx_ce_replay pulsed %0d times for %0d replays", ce_pulses, replays_seen));

    $display("%0d lclk, %0d checks, %0d replays (%0d handshake), %0d retrain requests", cycle,
             checks, replays_seen, replays_hs, retrain_pulses);
    $display("%0d limit errors, %0d Naks, %0d new flits", ue_pulses, naks_sent, new_flits);
    $display("at most %0d flits unacknowledged, next number %0d", max_unacked, arb_next_seq);
    if (mimic_percent != 0) begin
      $display("%0d untagged beats with the marked NOP header pattern", mimic_beats);
      check(mimic_beats > 0, "no beat with the marked NOP header pattern was sent");
    end
    if (errors == 0 && checks > 0) begin
      $display("BKD_TEST PASS %s", test_name);
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
      $display("BKD_TEST FAIL %s %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
