// ============================================================================
// bkd_retx_ctl.v : retry window, replay decisions and escalation
// ============================================================================

module bkd_retx_ctl (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_run,
    dp_start,
    lsm_clear,
    csr_replay_limit,
    csr_retrain_limit,
    csr_flit_time,
    arb_valid_a1,
    arb_lanes_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_seq_a1,
    arb_hs_a1,
    arb_sof_a1,
    arb_eof_a1,
    rdi_xfer,
    txp_hs_p1,
    rxs_ack_valid,
    rxs_ack_nak,
    rxs_ack_seq,
    rxs_nak_cnt,
    rtx_next_seq,
    rtx_room,
    rtx_hs,
    rtx_hs_nop,
    rtx_retrain_req,
    rtx_empty,
    rtx_stack_pend,
    rtx_ce_replay,
    rtx_ue_retrain_limit,
    rtx_nak_rx_cnt,
    rtx_buf_en,
    rtx_decide,
    rtx_decide_now,
    rtx_old_seq,
    rtx_old_pos,
    rtx_f2,
    rtx_new_seq,
    rtx_wr_open,
    rtx_old_left
);

  parameter integer RDI_BYTES = 256;
  parameter integer RETRY_DEPTH = 128;
  parameter integer STACKS = 2;

  `include "bkd_defs.vh"
  `include "bkd_retx.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer RTX_COUNT_W = 9;
  localparam integer RTX_WINDOW = (RETRY_DEPTH < BKD_MAX_UNACKED) ? RETRY_DEPTH : BKD_MAX_UNACKED;
  localparam [11:0] RTX_BLOCKS_12 = RTX_BLOCKS[11:0];
  localparam integer RTX_F2_FLITS = 4 * RETRY_DEPTH;
  localparam integer RTX_WINDOW_F2 = (RTX_F2_FLITS < BKD_MAX_UNACKED) ? RTX_F2_FLITS :
                                     BKD_MAX_UNACKED;
  localparam [8:0] RTX_TIMER_MAX = 9'h1FF;

  // Room is given while two more flits fit when a flit is one beat, because
  // one flit may then already be on its way from the arbiter when the
  // registered room reaches it. Longer flits leave the arbiter time to see it.
  // A 512-byte beat holds two flits, so it needs room for four.
  localparam integer RTX_BEATS = BKD_FLIT_BLOCKS * 64 / RDI_BYTES;
  localparam integer RTX_ROOM_GAP = (S == 8) ? 4 : (RTX_BEATS == 1) ? 2 : 1;
  localparam integer RTX_ROOM_INT = RTX_WINDOW - RTX_ROOM_GAP;
  localparam [RTX_COUNT_W-1:0] RTX_ROOM_MAX = RTX_ROOM_INT[RTX_COUNT_W-1:0];

  // In Format 2 a beat of S flits may be on a1 while the arbiter decides the
  // next one, so room is given while 2S more flits fit.
  localparam integer RTX_ROOM_F2_INT = RTX_WINDOW_F2 - 2 * S;
  localparam [RTX_COUNT_W-1:0] RTX_ROOM_MAX_F2 = RTX_ROOM_F2_INT[RTX_COUNT_W-1:0];

  // At 512 bytes a beat of the 256-byte formats holds a flit in lanes 0 to 3
  // and another in lanes 4 to 7
  localparam integer PAIR = (S == 8) ? 1 : 0;
  localparam integer SLOT1 = (S == 8) ? 4 : 0;

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire cfg_run;
  input wire dp_run;
  input wire dp_start;
  input wire lsm_clear;
  input wire [3:0] csr_replay_limit;
  input wire [3:0] csr_retrain_limit;
  input wire [4:0] csr_flit_time;
  input wire arb_valid_a1;
  input wire [S-1:0] arb_lanes_a1;
  input wire [2*S-1:0] arb_kind_a1;
  input wire [S-1:0] arb_stack_a1;
  input wire [8*S-1:0] arb_seq_a1;
  input wire [S-1:0] arb_hs_a1;
  input wire arb_sof_a1;
  input wire arb_eof_a1;
  input wire rdi_xfer;
  input wire [S-1:0] txp_hs_p1;
  input wire rxs_ack_valid;
  input wire rxs_ack_nak;
  input wire [7:0] rxs_ack_seq;
  input wire [3:0] rxs_nak_cnt;
  output wire [7:0] rtx_next_seq;
  output wire rtx_room;
  output wire rtx_hs;
  output wire rtx_hs_nop;
  output wire rtx_retrain_req;
  output wire rtx_empty;
  output wire [STACKS-1:0] rtx_stack_pend;
  output wire rtx_ce_replay;
  output wire rtx_ue_retrain_limit;
  output wire [3:0] rtx_nak_rx_cnt;
  output wire rtx_buf_en;
  output wire rtx_decide;
  output wire rtx_decide_now;
  output wire [7:0] rtx_old_seq;
  output wire [RTX_POS_W-1:0] rtx_old_pos;
  output wire rtx_f2;
  output wire [7:0] rtx_new_seq;
  output wire rtx_wr_open;
  output wire [7:0] rtx_old_left;

  // ==========================================================================
  // Mode
  // ==========================================================================
  // The format is decoded into flops, because it changes only while the
  // datapath is stopped and the decode would otherwise sit on the Ack path.
  reg  rtx_bypass_q;
  reg  rtx_on_q;
  reg  rtx_f2_q;
  reg  rtx_f3_q;

  wire rtx_bypass;
  wire rtx_on;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_bypass_q <= 1'b0;
      rtx_on_q     <= 1'b0;
      rtx_f2_q     <= 1'b0;
      rtx_f3_q     <= 1'b0;
    end else begin
      rtx_bypass_q <= !cfg_retry || (cfg_fmt == BKD_FMT_RAW);
      rtx_on_q     <= cfg_retry && ((cfg_fmt == BKD_FMT_68B) ||
                                    (cfg_fmt == BKD_FMT_STD_END) ||
                                    (cfg_fmt == BKD_FMT_STD_START) ||
                                    (cfg_fmt == BKD_FMT_LAT_OPT) ||
                                    (cfg_fmt == BKD_FMT_LAT_FULL));
      rtx_f2_q <= (cfg_fmt == BKD_FMT_68B);
      rtx_f3_q <= (cfg_fmt == BKD_FMT_STD_END);
    end
  end

  assign rtx_bypass = rtx_bypass_q;
  assign rtx_on     = rtx_on_q;

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [            7:0] rtx_next_q;
  reg  [            7:0] rtx_base_q;
  reg  [            7:0] rtx_old_q;
  reg  [            7:0] rtx_top_q;
  reg  [  RTX_POS_W-1:0] rtx_old_pos_q;
  reg  [RTX_COUNT_W-1:0] rtx_unacked_q;
  reg                    rtx_room_q;
  reg                    rtx_open_q;
  reg  [            7:0] rtx_open_seq_q;
  reg                    rtx_nak_valid_q;
  reg  [            7:0] rtx_nak_seq_q;
  reg  [            3:0] rtx_replay_cnt_q;
  reg  [            3:0] rtx_retrain_cnt_q;
  reg  [            8:0] rtx_timer_q;
  reg  [            4:0] rtx_tick_cnt_q;
  reg                    rtx_sent_q;
  reg                    rtx_retrain_req_q;
  reg                    rtx_ue_q;
  reg                    rtx_ce_replay_q;

  // ==========================================================================
  // Flits on the arbiter output
  // ==========================================================================
  wire [          S-1:0] rtx_new_lanes;
  wire [          S-1:0] rtx_new_marks;
  wire [            3:0] rtx_new_f2;
  wire [            3:0] rtx_lanes_f2;
  wire [            3:0] rtx_new_cnt;
  wire [            3:0] rtx_flit_cnt;
  wire                   rtx_new_sof;
  wire                   rtx_new_eof;
  wire                   rtx_flit_end;
  wire                   rtx_rollback;

  // A 256-byte flit counts once, at its first beat in the first lane of its
  // slot. A Format 2 beat counts every lane.
  wire [          S-1:0] rtx_valid_lanes;
  wire [          S-1:0] rtx_slot_lanes;

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane
      localparam integer SLOT_HEAD = ((lane == 0) || (lane == SLOT1)) ? 1 : 0;
      assign rtx_valid_lanes[lane] = arb_valid_a1 && arb_lanes_a1[lane];
      assign rtx_slot_lanes[lane] = (SLOT_HEAD == 1) && rtx_valid_lanes[lane];
      assign rtx_new_lanes[lane] = rtx_valid_lanes[lane] && rtx_on && cfg_run &&
                                   (arb_kind_a1[2*lane+:2] == BKD_KIND_NEW);
      assign rtx_new_marks[lane] = rtx_f2_q ? rtx_new_lanes[lane] :
                                   ((SLOT_HEAD == 1) && rtx_new_lanes[lane] && arb_sof_a1);
    end
  endgenerate

  assign rtx_new_f2   = lane_count({{(8 - S) {1'b0}}, rtx_new_lanes});
  assign rtx_lanes_f2 = lane_count({{(8 - S) {1'b0}}, rtx_valid_lanes});

  generate
    if (PAIR == 1) begin : g_pair_cnt
      assign rtx_new_cnt  = rtx_f2_q ? rtx_new_f2 :
                            {2'b00, rtx_new_marks[0] && rtx_new_marks[SLOT1],
                             rtx_new_marks[0] != rtx_new_marks[SLOT1]};
      assign rtx_flit_cnt = rtx_f2_q ? rtx_lanes_f2 :
                            {2'b00, rtx_slot_lanes[0] && rtx_slot_lanes[SLOT1],
                             rtx_slot_lanes[0] != rtx_slot_lanes[SLOT1]};
      assign rtx_new_eof = rtx_new_sof;

      wire rtx_unused_eof;
      assign rtx_unused_eof = arb_eof_a1;
    end else begin : g_single_cnt
      wire rtx_unused_slot;
      assign rtx_unused_slot = ^rtx_slot_lanes;
      assign rtx_new_cnt     = rtx_f2_q ? rtx_new_f2 : {3'b000, rtx_new_marks[0]};
      assign rtx_flit_cnt    = rtx_f2_q ? rtx_lanes_f2 : {3'b000, arb_valid_a1 && arb_eof_a1};
      assign rtx_new_eof     = rtx_f2_q ? rtx_new_sof : (rtx_new_lanes[0] && arb_eof_a1);
    end
  endgenerate

  assign rtx_new_sof  = (rtx_new_cnt != 4'd0);
  assign rtx_flit_end = (rtx_flit_cnt != 4'd0);

  // The next number after each count of NEW flits is formed from the
  // register, and the late count on a1 selects one
  reg     [7:0] rtx_next_sum;
  integer       rank;

  always @(*) begin
    rtx_next_sum = rtx_next_q;
    for (rank = 1; rank <= S; rank = rank + 1) begin
      if (rtx_new_cnt == rank[3:0]) begin
        rtx_next_sum = seq_add(rtx_next_q, rank[3:0]);
      end
    end
  end

  // A flit cut off by the end of the datapath run gives its number back, so
  // the buffer never replays a half-written flit.
  assign rtx_rollback = rtx_open_q && !cfg_run;

  // ==========================================================================
  // Ack and Nak
  // ==========================================================================
  reg        rtx_early_q;
  reg        rtx_early_nak_q;
  reg  [7:0] rtx_early_seq_q;

  wire       rtx_early_use;
  wire       rtx_ack_nak;
  wire [7:0] rtx_ack_seq;
  wire       rtx_ack;
  wire [7:0] rtx_ack_norm;
  wire [7:0] rtx_ack_dist;
  wire       rtx_ack_inside;
  wire       rtx_ack_at_base;
  wire       rtx_ack_at_top;
  wire       rtx_purge;
  wire [7:0] rtx_purge_cnt;
  wire       rtx_nonempty;
  wire       rtx_nak_repeat;

  // An Ack or Nak that arrives before the transmit side runs, or in its
  // dp_start cycle, is held and handled in the first cycle of the handshake,
  // which it then ends. A newer one arriving in that cycle takes its place.
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_early_q     <= 1'b0;
      rtx_early_nak_q <= 1'b0;
      rtx_early_seq_q <= 8'd0;
    end else if (lsm_clear || !dp_run) begin
      rtx_early_q <= 1'b0;
    end else if (rxs_ack_valid && rtx_on && (!cfg_run || dp_start)) begin
      rtx_early_q     <= 1'b1;
      rtx_early_nak_q <= rxs_ack_nak;
      rtx_early_seq_q <= rxs_ack_seq;
    end else if (cfg_run && !dp_start) begin
      rtx_early_q <= 1'b0;
    end
  end

  assign rtx_early_use = rtx_early_q && rtx_hs && !rxs_ack_valid;
  assign rtx_ack_nak   = rxs_ack_valid ? rxs_ack_nak : rtx_early_nak_q;
  assign rtx_ack_seq   = rxs_ack_valid ? rxs_ack_seq : rtx_early_seq_q;
  assign rtx_ack       = ((rxs_ack_valid && !dp_start) || rtx_early_use) && rtx_on && cfg_run;
  assign rtx_ack_norm  = seq_norm(rtx_ack_seq);

  // The distance from A is formed both ways round the number cycle from the
  // normalized number, and the compare with A picks one, so the late number
  // passes one subtract
  wire       rtx_ack_behind = (rtx_ack_norm < rtx_base_q);
  wire [7:0] rtx_base_wrap = 8'd255 - rtx_base_q;
  wire [7:0] rtx_ack_ahead = rtx_ack_norm - rtx_base_q;
  wire [7:0] rtx_ack_round = rtx_ack_norm + rtx_base_wrap;

  assign rtx_ack_dist = rtx_ack_behind ? rtx_ack_round : rtx_ack_ahead;

  // The window runs from the last acknowledged number to the newest one sent,
  // both held normalized. Comparing against its two ends keeps the distance
  // subtract off the replay decision, which the arbiter's select waits for.
  assign rtx_ack_at_base = (rtx_ack_norm == rtx_base_q);
  assign rtx_ack_at_top = (rtx_ack_norm == rtx_top_q);
  assign rtx_ack_inside = (rtx_top_q >= rtx_base_q) ?
                          ((rtx_ack_norm >= rtx_base_q) && (rtx_ack_norm <= rtx_top_q)) :
                          ((rtx_ack_norm >= rtx_base_q) || (rtx_ack_norm <= rtx_top_q));
  assign rtx_purge = rtx_ack && rtx_ack_inside && !rtx_ack_at_base;
  assign rtx_purge_cnt = rtx_purge ? rtx_ack_dist : 8'd0;
  assign rtx_nonempty   = (rtx_purge ? !rtx_ack_at_top :
                           (rtx_unacked_q != {RTX_COUNT_W{1'b0}})) || rtx_new_sof;
  assign rtx_nak_repeat = rtx_nak_valid_q && (rtx_nak_seq_q == rtx_ack_norm);

  // ==========================================================================
  // Replay and retrain decisions
  // ==========================================================================
  reg        rtx_escalated_q;

  wire       rtx_hs_exit;
  wire       rtx_hs_timeout;
  wire       rtx_nak_trig;
  wire       rtx_timer_trig;
  wire       rtx_counted;
  wire [3:0] rtx_replay_eff;
  wire [3:0] rtx_retrain_eff;
  wire       rtx_replay_full;
  wire       rtx_retrain_full;
  wire       rtx_hs_replay;
  wire       rtx_retrain_need;
  wire       rtx_nak_store;
  wire       rtx_own_store;
  wire [7:0] rtx_acked_next;

  assign rtx_nak_trig = rtx_ack && rtx_ack_nak && rtx_ack_inside && !rtx_nak_repeat &&
                        rtx_nonempty && !rtx_hs;

  // rtx_hs is set only after the dp_start cycle, so the timer is masked in
  // that cycle, as the Ack port is.
  assign rtx_timer_trig = rtx_on && cfg_run && !dp_start && !rtx_hs &&
                          (rtx_timer_q >= BKD_REPLAY_TIMEOUT) &&
                          (rtx_unacked_q != {RTX_COUNT_W{1'b0}});
  assign rtx_counted = rtx_nak_trig || rtx_timer_trig;

  // A purge in the same cycle shows progress, so it clears both counts first.
  assign rtx_replay_eff = rtx_purge ? 4'd0 : rtx_replay_cnt_q;
  assign rtx_retrain_eff = rtx_purge ? 4'd0 : rtx_retrain_cnt_q;
  // Once a Retrain or LinkError has been requested, replays go on uncounted
  // until the datapath stops, so a slow PHY cannot be escalated twice.
  assign rtx_replay_full = (rtx_replay_eff >= csr_replay_limit) && !rtx_escalated_q;
  assign rtx_retrain_full = (rtx_retrain_eff >= csr_retrain_limit);

  assign rtx_hs_replay = rtx_hs_exit && rtx_nonempty;
  assign rtx_retrain_need = (rtx_counted && rtx_replay_full) || rtx_hs_timeout;
  assign rtx_decide = (rtx_counted && !rtx_replay_full) || rtx_hs_replay;
  assign rtx_nak_store = rtx_ack && rtx_ack_nak && rtx_ack_inside && !rtx_nak_repeat && !rtx_hs;

  // Timeout and handshake replays store A, the number just before their
  // first flit, so the receiver's Nak for the same loss is taken as a repeat.
  assign rtx_own_store = (rtx_timer_trig && !rtx_replay_full) || rtx_hs_replay;
  assign rtx_acked_next = rtx_purge ? rtx_ack_norm : rtx_base_q;

  // A timeout replay reads the buffer in its own cycle. This early start is
  // taken from registers only, to keep the Ack path off the bank address; an
  // Ack in the same cycle then only adds duplicates to the replay.
  assign rtx_decide_now = rtx_timer_trig &&
                          ((rtx_replay_cnt_q < csr_replay_limit) || rtx_escalated_q);

  // ==========================================================================
  // Window update
  // ==========================================================================
  wire [RTX_COUNT_W-1:0] rtx_unacked_keep;
  wire [RTX_COUNT_W-1:0] rtx_unacked_cut;
  wire [RTX_COUNT_W-1:0] rtx_unacked_next;
  wire                   rtx_room_next;
  wire [RTX_COUNT_W-1:0] rtx_room_max;
  wire [           11:0] rtx_ack_blocks;
  wire [           11:0] rtx_pos_base;
  wire [           11:0] rtx_pos_round;
  wire [           11:0] rtx_pos_limit;
  wire [           11:0] rtx_round_limit;
  wire                   rtx_pos_wrap;
  wire                   rtx_round_wrap;
  wire [  RTX_POS_W-1:0] rtx_pos_low;
  wire [  RTX_POS_W-1:0] rtx_round_low;
  wire [  RTX_POS_W-1:0] rtx_ack_low;
  wire [  RTX_POS_W-1:0] rtx_pos_sum      [0:3];
  wire [  RTX_POS_W-1:0] rtx_old_pos_next;

  // Both outcomes of a purge are formed ahead of the window compare, which
  // only selects between them.
  assign rtx_unacked_keep = rtx_unacked_q + {{(RTX_COUNT_W - 4) {1'b0}}, rtx_new_cnt} -
                            {{(RTX_COUNT_W - 1) {1'b0}}, rtx_rollback};
  assign rtx_unacked_cut = rtx_unacked_keep - {1'b0, rtx_ack_dist};
  assign rtx_unacked_next = rtx_purge ? rtx_unacked_cut : rtx_unacked_keep;
  assign rtx_room_max = rtx_f2_q ? RTX_ROOM_MAX_F2 : RTX_ROOM_MAX;
  assign rtx_room_next = rtx_purge ? (rtx_unacked_cut <= rtx_room_max) :
                                     (rtx_unacked_keep <= rtx_room_max);

  // The new oldest position is the old one plus the purged blocks. It is
  // used only for a purge, whose blocks never exceed those held, so one
  // subtract brings it back inside the buffer. The sums are formed from the
  // number itself, against the position less A's blocks, once for each way
  // round the number cycle and each wrap, and compares of the number with
  // the room left before the wrap pick one, so the late number passes a
  // single add. The sums are taken modulo 2^RTX_POS_W, which holds every
  // position.
  assign rtx_ack_blocks = rtx_f2_q ? {4'd0, rtx_ack_norm} : {2'd0, rtx_ack_norm, 2'b00};
  assign rtx_pos_base = {{(12 - RTX_POS_W) {1'b0}}, rtx_old_pos_q} -
                        (rtx_f2_q ? {4'd0, rtx_base_q} : {2'd0, rtx_base_q, 2'b00});
  assign rtx_pos_round = rtx_pos_base + (rtx_f2_q ? 12'd255 : 12'd1020);
  assign rtx_pos_limit = RTX_BLOCKS_12 - rtx_pos_base;
  assign rtx_round_limit = RTX_BLOCKS_12 - rtx_pos_round;
  assign rtx_pos_wrap = (rtx_ack_blocks >= rtx_pos_limit);
  assign rtx_round_wrap = rtx_round_limit[11] || (rtx_ack_blocks >= rtx_round_limit);
  assign rtx_pos_low = rtx_pos_base[RTX_POS_W-1:0];
  assign rtx_round_low = rtx_pos_round[RTX_POS_W-1:0];
  assign rtx_ack_low = rtx_ack_blocks[RTX_POS_W-1:0];
  assign rtx_pos_sum[0] = rtx_pos_low + rtx_ack_low;
  assign rtx_pos_sum[1] = rtx_pos_low - RTX_BLOCKS_POS + rtx_ack_low;
  assign rtx_pos_sum[2] = rtx_round_low + rtx_ack_low;
  assign rtx_pos_sum[3] = rtx_round_low - RTX_BLOCKS_POS + rtx_ack_low;
  assign rtx_old_pos_next = rtx_ack_behind ?
      (rtx_round_wrap ? rtx_pos_sum[3] : rtx_pos_sum[2]) :
      (rtx_pos_wrap ? rtx_pos_sum[1] : rtx_pos_sum[0]);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_next_q     <= BKD_SEQ_FIRST;
      rtx_base_q     <= 8'd0;
      rtx_old_q      <= BKD_SEQ_FIRST;
      rtx_top_q      <= 8'd0;
      rtx_old_pos_q  <= {RTX_POS_W{1'b0}};
      rtx_unacked_q  <= {RTX_COUNT_W{1'b0}};
      rtx_room_q     <= 1'b0;
      rtx_open_q     <= 1'b0;
      rtx_open_seq_q <= 8'd0;
    end else if (lsm_clear) begin
      rtx_next_q     <= BKD_SEQ_FIRST;
      rtx_base_q     <= 8'd0;
      rtx_old_q      <= BKD_SEQ_FIRST;
      rtx_top_q      <= 8'd0;
      rtx_old_pos_q  <= {RTX_POS_W{1'b0}};
      rtx_unacked_q  <= {RTX_COUNT_W{1'b0}};
      rtx_room_q     <= 1'b0;
      rtx_open_q     <= 1'b0;
      rtx_open_seq_q <= 8'd0;
    end else begin
      if (rtx_rollback) begin
        rtx_next_q <= rtx_open_seq_q;
        rtx_top_q  <= seq_dec_norm(rtx_top_q);
      end else if (rtx_new_sof) begin
        rtx_next_q <= rtx_next_sum;
        rtx_top_q  <= seq_add_norm(rtx_top_q, rtx_new_cnt);
      end

      if (rtx_purge) begin
        rtx_base_q    <= rtx_ack_norm;
        rtx_old_q     <= rtx_ack_norm + 8'd1;
        rtx_old_pos_q <= rtx_old_pos_next;
      end

      rtx_unacked_q <= rtx_unacked_next;
      rtx_room_q    <= rtx_room_next;

      if (rtx_new_sof) begin
        rtx_open_seq_q <= arb_seq_a1[7:0];
      end
      if (!cfg_run || rtx_new_eof) begin
        rtx_open_q <= 1'b0;
      end else if (rtx_new_sof) begin
        rtx_open_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Counts and stored Nak
  // ==========================================================================
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_nak_valid_q   <= 1'b0;
      rtx_nak_seq_q     <= 8'd0;
      rtx_replay_cnt_q  <= 4'd0;
      rtx_retrain_cnt_q <= 4'd0;
      rtx_retrain_req_q <= 1'b0;
      rtx_ue_q          <= 1'b0;
      rtx_ce_replay_q   <= 1'b0;
      rtx_escalated_q   <= 1'b0;
    end else if (lsm_clear) begin
      rtx_nak_valid_q   <= 1'b0;
      rtx_nak_seq_q     <= 8'd0;
      rtx_replay_cnt_q  <= 4'd0;
      rtx_retrain_cnt_q <= 4'd0;
      rtx_retrain_req_q <= 1'b0;
      rtx_ue_q          <= 1'b0;
      rtx_ce_replay_q   <= 1'b0;
      rtx_escalated_q   <= 1'b0;
    end else begin
      if (dp_start) begin
        rtx_nak_valid_q <= 1'b0;
      end else if (rtx_nak_store) begin
        rtx_nak_valid_q <= 1'b1;
        rtx_nak_seq_q   <= rtx_ack_norm;
      end else if (rtx_own_store) begin
        rtx_nak_valid_q <= 1'b1;
        rtx_nak_seq_q   <= rtx_acked_next;
      end else if (rtx_purge) begin
        rtx_nak_valid_q <= 1'b0;
      end

      if (dp_start) begin
        rtx_replay_cnt_q <= 4'd0;
      end else if (rtx_counted && !rtx_replay_full && !rtx_escalated_q) begin
        rtx_replay_cnt_q <= rtx_replay_eff + 4'd1;
      end else begin
        rtx_replay_cnt_q <= rtx_replay_eff;
      end

      if (rtx_retrain_need && !rtx_retrain_full) begin
        rtx_retrain_cnt_q <= rtx_retrain_eff + 4'd1;
      end else begin
        rtx_retrain_cnt_q <= rtx_retrain_eff;
      end

      rtx_retrain_req_q <= rtx_retrain_need && !rtx_retrain_full;
      rtx_ue_q          <= rtx_retrain_need && rtx_retrain_full;
      rtx_ce_replay_q   <= rtx_decide;

      if (!cfg_run) begin
        rtx_escalated_q <= 1'b0;
      end else if (rtx_retrain_need) begin
        rtx_escalated_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Flit time and replay timer
  // ==========================================================================
  wire [4:0] rtx_flit_time;
  wire [5:0] rtx_half_sum;
  wire [5:0] rtx_flit_one;
  wire [5:0] rtx_flit_two;
  wire       rtx_tick_stale;
  wire       rtx_tick;
  wire       rtx_tick_two;
  wire [5:0] rtx_half_left;
  wire [1:0] rtx_ticks;
  wire [3:0] rtx_slot_inc;
  wire [3:0] rtx_inc;
  wire       rtx_timer_inc;
  wire [9:0] rtx_timer_sum;
  wire       rtx_timer_run;
  wire       rtx_timer_clear;

  // The flit time is counted in half-lclk, two per lclk. At most two flit
  // times end in one lclk, and one that ends in mid-lclk counts in that lclk.
  // A count left above a flit time shortened by a register write ends one
  // flit time at once.
  assign rtx_flit_time = (csr_flit_time == 5'd0) ? 5'd1 : csr_flit_time;
  assign rtx_half_sum = {1'b0, rtx_tick_cnt_q} + 6'd2;
  assign rtx_flit_one = {1'b0, rtx_flit_time};
  assign rtx_flit_two = {rtx_flit_time, 1'b0};
  assign rtx_tick_stale = (rtx_tick_cnt_q >= rtx_flit_time);
  assign rtx_tick = (rtx_half_sum >= rtx_flit_one);
  assign rtx_tick_two = !rtx_tick_stale && (rtx_half_sum >= rtx_flit_two);
  assign rtx_ticks = rtx_tick_two ? 2'd2 : {1'b0, rtx_tick};
  assign rtx_half_left = rtx_tick_stale ? 6'd0 :
                         rtx_tick_two ? rtx_half_sum - rtx_flit_two :
                         rtx_tick ? rtx_half_sum - rtx_flit_one : rtx_half_sum;

  // What is left of a flit time is below the flit time itself
  wire rtx_unused_half;
  assign rtx_unused_half = rtx_half_left[5];

  // Every flit sent counts. In the 256-byte formats a flit time of the beat
  // that holds no flit counts as well, so two slots of a 512-byte beat add 2
  // whether they hold two flits, one or none. A flit time without any flit
  // counts in every format.
  assign rtx_slot_inc = (!rtx_f2_q && ({2'b00, rtx_ticks} > rtx_flit_cnt)) ? {2'b00, rtx_ticks} :
                        rtx_flit_cnt;
  assign rtx_inc = rtx_flit_end ? rtx_slot_inc : rtx_sent_q ? 4'd0 : {2'b00, rtx_ticks};
  assign rtx_timer_inc = (rtx_inc != 4'd0);

  // Each possible increment is added ahead of the late count, which selects
  // one sum
  reg     [9:0] rtx_timer_sum_sel;
  integer       step;

  always @(*) begin
    rtx_timer_sum_sel = {1'b0, rtx_timer_q};
    for (step = 1; step <= 8; step = step + 1) begin
      if (rtx_inc == step[3:0]) begin
        rtx_timer_sum_sel = {1'b0, rtx_timer_q} + step[9:0];
      end
    end
  end

  assign rtx_timer_sum = rtx_timer_sum_sel;
  assign rtx_timer_run = rtx_on && cfg_run && !rtx_hs &&
                         ((rtx_unacked_q != {RTX_COUNT_W{1'b0}}) || rtx_new_sof);
  // The count is dropped while the transmit side is stopped, because a count
  // that reached the timeout as the RDI left Active would otherwise replay at
  // the next Active entry.
  assign rtx_timer_clear = !cfg_run || dp_start || rtx_purge || rtx_decide || rtx_retrain_need;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_tick_cnt_q <= 5'd0;
      rtx_sent_q     <= 1'b0;
      rtx_timer_q    <= 9'd0;
    end else if (lsm_clear) begin
      rtx_tick_cnt_q <= 5'd0;
      rtx_sent_q     <= 1'b0;
      rtx_timer_q    <= 9'd0;
    end else begin
      if (dp_start || !cfg_run) begin
        rtx_tick_cnt_q <= 5'd0;
      end else begin
        rtx_tick_cnt_q <= rtx_half_left[4:0];
      end

      if (dp_start || !cfg_run || rtx_tick) begin
        rtx_sent_q <= 1'b0;
      end else if (rtx_flit_end) begin
        rtx_sent_q <= 1'b1;
      end

      if (rtx_timer_clear) begin
        rtx_timer_q <= 9'd0;
      end else if (rtx_timer_run && rtx_timer_inc) begin
        rtx_timer_q <= rtx_timer_sum[9] ? RTX_TIMER_MAX : rtx_timer_sum[8:0];
      end
    end
  end

  // ==========================================================================
  // Sequence-number handshake
  // ==========================================================================
  bkd_retx_hs #(
      .RDI_BYTES(RDI_BYTES)
  ) u_hs (
      .lclk          (lclk),
      .rst_n         (rst_n),
      .cfg_run       (cfg_run),
      .dp_start      (dp_start),
      .lsm_clear     (lsm_clear),
      .rtx_on        (rtx_on),
      .rtx_f2        (rtx_f2_q),
      .rtx_f3        (rtx_f3_q),
      .rtx_flit_time (rtx_flit_time),
      .rtx_flit_cnt  (rtx_flit_cnt),
      .rtx_ack       (rtx_ack),
      .rtx_escalated (rtx_escalated_q),
      .arb_valid_a1  (arb_valid_a1),
      .arb_lanes_a1  (arb_lanes_a1),
      .arb_kind_a1   (arb_kind_a1),
      .arb_hs_a1     (arb_hs_a1),
      .rdi_xfer      (rdi_xfer),
      .txp_hs_p1     (txp_hs_p1),
      .rtx_hs        (rtx_hs),
      .rtx_hs_nop    (rtx_hs_nop),
      .rtx_hs_exit   (rtx_hs_exit),
      .rtx_hs_timeout(rtx_hs_timeout)
  );

  // ==========================================================================
  // Unacknowledged flits per stack
  // ==========================================================================
  reg     [  STACKS-1:0] rtx_pend_q;
  reg     [8*STACKS-1:0] rtx_last_seq_q;

  // The newest flit of a stack is purged when it lies within the purged
  // range, which starts at the oldest flit. In Format 2 the last NEW lane of
  // the stack in the beat gives its newest number.
  integer                pick;
  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_stack
      reg        rtx_stack_new;
      reg  [7:0] rtx_stack_seq;
      wire [7:0] rtx_stack_dist;
      wire       rtx_stack_purged;

      always @(*) begin
        rtx_stack_new = 1'b0;
        rtx_stack_seq = arb_seq_a1[7:0];
        for (pick = 0; pick < S; pick = pick + 1) begin
          if (rtx_new_marks[pick] && (arb_stack_a1[pick] == stack)) begin
            rtx_stack_new = 1'b1;
            rtx_stack_seq = arb_seq_a1[8*pick+:8];
          end
        end
      end

      assign rtx_stack_dist   = seq_dist(rtx_last_seq_q[8*stack+:8], rtx_old_seq);
      assign rtx_stack_purged = rtx_purge && (rtx_stack_dist < rtx_purge_cnt);

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rtx_pend_q[stack]          <= 1'b0;
          rtx_last_seq_q[8*stack+:8] <= 8'd0;
        end else if (lsm_clear) begin
          rtx_pend_q[stack]          <= 1'b0;
          rtx_last_seq_q[8*stack+:8] <= 8'd0;
        end else if (rtx_stack_new) begin
          rtx_pend_q[stack]          <= 1'b1;
          rtx_last_seq_q[8*stack+:8] <= rtx_stack_seq;
        end else if (rtx_stack_purged) begin
          rtx_pend_q[stack] <= 1'b0;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rtx_next_seq         = !rtx_on ? 8'd0 : rtx_next_sum;
  assign rtx_room             = rtx_bypass || (rtx_on && rtx_room_q);
  assign rtx_retrain_req      = rtx_retrain_req_q;
  assign rtx_ue_retrain_limit = rtx_ue_q;
  assign rtx_ce_replay        = rtx_ce_replay_q;
  assign rtx_empty            = rtx_bypass || (rtx_unacked_q == {RTX_COUNT_W{1'b0}});
  assign rtx_stack_pend       = rtx_bypass ? {STACKS{1'b0}} : rtx_pend_q;
  // Beats taken before dp_run fell still drain through the receive side, and
  // their Naks are counted even though they are no longer applied.
  assign rtx_nak_rx_cnt       = rtx_on ? rxs_nak_cnt : 4'd0;

  assign rtx_buf_en           = rtx_on;
  assign rtx_old_seq          = rtx_old_q;
  assign rtx_old_left         = rtx_unacked_q[7:0];
  assign rtx_old_pos          = rtx_old_pos_q;
  assign rtx_f2               = rtx_f2_q;
  assign rtx_new_seq          = rtx_next_q;
  assign rtx_wr_open          = rtx_open_q;

  // ==========================================================================
  // Functions
  // ==========================================================================
  // Normalized numbers run 0..254, with 255 held as 0
  function automatic [7:0] seq_add_norm;
    input [7:0] value;
    input [3:0] count;
    reg [8:0] sum;
    begin
      sum          = {1'b0, value} + {5'd0, count};
      seq_add_norm = (sum >= 9'd255) ? sum[7:0] + 8'd1 : sum[7:0];
    end
  endfunction

  function automatic [7:0] seq_dec_norm;
    input [7:0] value;
    begin
      seq_dec_norm = (value == 8'd0) ? 8'd254 : value - 8'd1;
    end
  endfunction

endmodule
