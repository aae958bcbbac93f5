// ============================================================================
// bkd_retx_buf.v : retry buffer banks and replay prefetch
// ============================================================================

module bkd_retx_buf (
    lclk,
    rst_n,
    cfg_run,
    lsm_clear,
    rtx_buf_en,
    rtx_f2,
    arb_valid_a1,
    arb_lanes_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    rtx_decide,
    rtx_decide_now,
    rtx_old_seq,
    rtx_old_pos,
    rtx_new_seq,
    rtx_wr_open,
    rtx_old_left,
    rtx_replay,
    rtx_rp_valid,
    rtx_rp_lanes,
    rtx_rp_data,
    rtx_rp_stack,
    rtx_rp_protid,
    rtx_rp_seq,
    rtx_rp_sof,
    rtx_rp_eof,
    rtx_rp_first,
    arb_rp_take
);

  parameter integer RDI_BYTES = 256;
  parameter integer RETRY_DEPTH = 128;

  `include "bkd_defs.vh"
  `include "bkd_retx.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer BEATS = (S > BKD_FLIT_BLOCKS) ? 1 : BKD_FLIT_BLOCKS / S;
  localparam integer PAIR = (S == 8) ? 1 : 0;
  localparam integer BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam integer ROWS = RTX_BLOCKS / S;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer LANE_SHIFT = (S > 1) ? $clog2(S) : 0;
  localparam integer LANE_W = (S > 1) ? $clog2(S) : 1;
  localparam integer LAST_BEAT_INT = BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_INT[BEAT_W-1:0];

  // Meta fields of a prefetched beat
  localparam integer META_SIDE = 0;
  localparam integer META_SEQ = META_SIDE + 3 * S;
  localparam integer META_ROT = META_SEQ + 8 * S;
  localparam integer META_LANES = META_ROT + LANE_W;
  localparam integer META_EOF = META_LANES + S;
  localparam integer META_SOF = META_EOF + 1;
  localparam integer META_FIRST = META_SOF + 1;
  localparam integer META_W = META_FIRST + 1;

  localparam [RTX_POS_W:0] RTX_BLOCKS_EXT = RTX_BLOCKS[RTX_POS_W:0];
  localparam [RTX_POS_W-1:0] RTX_FLIT_STEP = 4;
  localparam integer S_INT = S;
  localparam [3:0] S_CNT = S_INT[3:0];
  localparam [3:0] PAIR_CNT = 4'd2;
  localparam [2:0] RTX_PREFETCH = 3'd3;
  localparam [1:0] RTX_PREFETCH_LAST = 2'd2;

  input wire lclk;
  input wire rst_n;
  input wire cfg_run;
  input wire lsm_clear;
  input wire rtx_buf_en;
  input wire rtx_f2;
  input wire arb_valid_a1;
  input wire [S-1:0] arb_lanes_a1;
  input wire [BEAT_BITS-1:0] arb_data_a1;
  input wire [2*S-1:0] arb_kind_a1;
  input wire [S-1:0] arb_stack_a1;
  input wire [2*S-1:0] arb_protid_a1;
  input wire [8*S-1:0] arb_seq_a1;
  input wire arb_sof_a1;
  input wire arb_eof_a1;
  input wire rtx_decide;
  input wire rtx_decide_now;
  input wire [7:0] rtx_old_seq;
  input wire [RTX_POS_W-1:0] rtx_old_pos;
  input wire [7:0] rtx_new_seq;
  input wire rtx_wr_open;
  input wire [7:0] rtx_old_left;
  output wire rtx_replay;
  output wire rtx_rp_valid;
  output wire [S-1:0] rtx_rp_lanes;
  output wire [BEAT_BITS-1:0] rtx_rp_data;
  output wire [S-1:0] rtx_rp_stack;
  output wire [2*S-1:0] rtx_rp_protid;
  output wire [8*S-1:0] rtx_rp_seq;
  output wire rtx_rp_sof;
  output wire rtx_rp_eof;
  output wire rtx_rp_first;
  input wire arb_rp_take;

  genvar lane;
  genvar bank;
  integer                 pick;

  // ==========================================================================
  // Write side
  // ==========================================================================
  // In Format 2 the NEW lanes of a beat are ranked in stream order, and the
  // flit of rank j goes to position wr_pos + j, so bank (wr_pos + j) mod S.
  reg     [RTX_POS_W-1:0] rtx_wr_pos_q;
  reg     [   BEAT_W-1:0] rtx_wr_beat_q;

  wire                    rtx_wr_beat_on;
  wire                    rtx_ranked;
  wire    [        S-1:0] rtx_new_lanes;
  wire    [          3:0] rtx_new_cnt;
  wire                    rtx_wr_now;
  wire    [   BEAT_W-1:0] rtx_wr_beat;

  assign rtx_wr_beat_on = arb_valid_a1 && rtx_buf_en && cfg_run;

  // At 512 bytes the four lanes of a 256-byte flit are ranked like Format 2
  // lanes, so two flits go to two halves of the banks, block by block.
  assign rtx_ranked     = rtx_f2 || (PAIR == 1);

  // NEW lanes of the a1 beat, before the run and buffer qualification
  wire [S-1:0] rtx_a1_new_lanes;

  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_new_lane
      assign rtx_a1_new_lanes[lane] = arb_lanes_a1[lane] &&
                                      (arb_kind_a1[2*lane+:2] == BKD_KIND_NEW);
      assign rtx_new_lanes[lane] = rtx_wr_beat_on && rtx_a1_new_lanes[lane];
    end
  endgenerate

  assign rtx_new_cnt = lane_count({{(8 - S) {1'b0}}, rtx_new_lanes});
  assign rtx_wr_now  = rtx_ranked ? (rtx_new_cnt != 4'd0) : rtx_new_lanes[0];
  assign rtx_wr_beat = arb_sof_a1 ? {BEAT_W{1'b0}} : rtx_wr_beat_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_wr_pos_q  <= {RTX_POS_W{1'b0}};
      rtx_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (lsm_clear) begin
      rtx_wr_pos_q  <= {RTX_POS_W{1'b0}};
      rtx_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (!cfg_run) begin
      rtx_wr_beat_q <= {BEAT_W{1'b0}};
    end else if (rtx_wr_now && rtx_ranked) begin
      rtx_wr_pos_q <= pos_add(rtx_wr_pos_q, {{(RTX_POS_W - 4) {1'b0}}, rtx_new_cnt});
    end else if (rtx_wr_now) begin
      rtx_wr_beat_q <= rtx_wr_beat + 1'b1;
      if (arb_eof_a1) begin
        rtx_wr_pos_q  <= pos_add(rtx_wr_pos_q, RTX_FLIT_STEP);
        rtx_wr_beat_q <= {BEAT_W{1'b0}};
      end
    end
  end

  // Ranks that the NEW lanes fill, as a thermometer of their count, so that
  // each bank picks its bit by its registered rank
  wire [S-1:0] rtx_new_more;

  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_more
      localparam [3:0] RANK = lane;
      assign rtx_new_more[lane] = (rtx_new_cnt > RANK);
    end
  endgenerate

  // Rank of each lane among the NEW lanes ahead of it. The data select takes
  // the lanes of a1 as they are, because the write enable alone carries the
  // run and valid qualification.
  reg [LANE_W-1:0] rtx_rank[0:S-1];

  always @(*) begin
    for (pick = 0; pick < S; pick = pick + 1) begin
      rtx_rank[pick] = {LANE_W{1'b0}};
    end
    for (pick = 1; pick < S; pick = pick + 1) begin
      rtx_rank[pick] = rtx_rank[pick-1] + {{(LANE_W - 1) {1'b0}}, rtx_a1_new_lanes[pick-1]};
    end
  end

  // Per-flit side information, by sequence number
  reg [2:0] rtx_side[0:255];

  always @(posedge lclk) begin
    for (pick = 0; pick < S; pick = pick + 1) begin
      if (rtx_f2 ? rtx_new_lanes[pick] :
          ((pick % BKD_FLIT_BLOCKS == 0) && rtx_new_lanes[pick] && arb_sof_a1)) begin
        rtx_side[arb_seq_a1[8*pick+:8]] <= {arb_protid_a1[2*pick+:2], arb_stack_a1[pick]};
      end
    end
  end

  // ==========================================================================
  // Replay control
  // ==========================================================================
  reg                      rtx_active_q;
  reg                      rtx_pend_q;
  reg                      rtx_mid_q;
  reg  [              7:0] rtx_rd_seq_q;
  reg  [    RTX_POS_W-1:0] rtx_rd_pos_q;
  reg  [       BEAT_W-1:0] rtx_rd_beat_q;
  reg                      rtx_rd_first_q;
  reg                      rtx_rd_valid_r1;
  reg  [META_W-1:META_SEQ] rtx_rd_meta_r1;
  reg  [META_W-1:META_SEQ] rtx_rd_load_meta_r1;
  reg                      rtx_rd_load_r1;
  reg  [              1:0] rtx_fifo_count_q;
  reg                      rtx_fifo_empty_q;

  wire                     rtx_abort;
  wire                     rtx_port_busy;
  wire                     rtx_load;
  wire                     rtx_load_read;
  wire                     rtx_rd_done;
  wire                     rtx_fifo_room;
  wire                     rtx_issue;
  wire [              7:0] rtx_is_seq;
  wire [    RTX_POS_W-1:0] rtx_is_pos;
  wire [       BEAT_W-1:0] rtx_is_beat;
  wire                     rtx_is_first;
  wire                     rtx_is_last;
  wire [              7:0] rtx_is_next_seq;
  wire [    RTX_POS_W-1:0] rtx_is_next_pos;
  wire                     rtx_is_final;
  wire [      S*ROW_W-1:0] rtx_is_rows;
  wire                     rtx_fifo_empty;
  wire                     rtx_push;
  wire                     rtx_pop;
  wire                     rtx_fifo_pop;
  wire [              1:0] rtx_fifo_count_next;
  wire                     rtx_rd_valid_next;
  wire                     rtx_rd_done_next;

  assign rtx_abort = lsm_clear || !cfg_run || !rtx_buf_en;

  // The single port is taken by a new flit being written, which may still be
  // finishing when a replay is decided. Its beats are written first. The
  // check leaves out cfg_run, which reaches every register of the read side
  // through rtx_abort anyway, so that the run flag's wide fan-out stays off
  // the replay decision.
  wire rtx_wr_busy = arb_valid_a1 && rtx_buf_en &&
      (rtx_ranked ? (rtx_a1_new_lanes != {S{1'b0}}) : rtx_a1_new_lanes[0]);

  assign rtx_port_busy = rtx_wr_busy || rtx_wr_open;

  // A new or restarted replay begins from the oldest flit once no replay
  // flit is half taken. Prefetched beats of the old order are dropped.
  assign rtx_load = (rtx_pend_q || rtx_decide_now) && !rtx_mid_q && !rtx_port_busy;
  assign rtx_load_read = rtx_load && (rtx_old_seq != rtx_new_seq);

  assign rtx_rd_done = (rtx_rd_seq_q == rtx_new_seq) && (rtx_rd_beat_q == {BEAT_W{1'b0}});
  assign rtx_fifo_room = ({1'b0, rtx_fifo_count_q} + {2'b00, rtx_rd_valid_r1}) < RTX_PREFETCH;
  // While a restart waits for a half-taken flit, reads of the old order go on
  // so that the flit's remaining beats arrive back to back.
  assign rtx_issue = rtx_load_read ||
                     (rtx_active_q && !(rtx_pend_q && !rtx_mid_q) && !rtx_rd_done &&
                      rtx_fifo_room && !rtx_port_busy);

  // Both read candidates are formed from registers, the oldest flit for a
  // load and the read pointer otherwise, so that the late load select only
  // picks one. A Format 2 beat takes up to S flits, as many as are left to
  // send, and a 512-byte beat of the 256-byte formats up to two. The last
  // read is found from the distance alone: the read after this one would
  // reach rtx_new_seq exactly when at most the count read are left.
  wire [3:0] rtx_is_max = rtx_f2 ? S_CNT : (PAIR == 1) ? PAIR_CNT : 4'd1;

  genvar cand;
  generate
    for (cand = 0; cand < 2; cand = cand + 1) begin : g_cand
      wire [          7:0] rtx_cand_seq;
      wire [RTX_POS_W-1:0] rtx_cand_pos;
      wire [   BEAT_W-1:0] rtx_cand_beat;
      wire                 rtx_cand_first;
      wire [          7:0] rtx_cand_left;
      wire [          3:0] rtx_cand_cnt;
      wire [          3:0] rtx_cand_blocks;
      wire                 rtx_cand_last;
      wire [          7:0] rtx_cand_next_seq;
      wire [RTX_POS_W-1:0] rtx_cand_next_pos;
      wire                 rtx_cand_final;
      wire [   LANE_W-1:0] rtx_cand_rot;
      wire [      S*8-1:0] rtx_cand_seqs;
      wire [        S-1:0] rtx_cand_lanes;
      wire [  S*ROW_W-1:0] rtx_cand_rows;

      // Flits left from the oldest one are those unacknowledged
      if (cand == 1) begin : g_load
        assign rtx_cand_left  = rtx_old_left;
        assign rtx_cand_seq   = rtx_old_seq;
        assign rtx_cand_pos   = rtx_old_pos;
        assign rtx_cand_beat  = {BEAT_W{1'b0}};
        assign rtx_cand_first = 1'b1;
      end else begin : g_next
        assign rtx_cand_left  = seq_dist(rtx_new_seq, rtx_rd_seq_q);
        assign rtx_cand_seq   = rtx_rd_seq_q;
        assign rtx_cand_pos   = rtx_rd_pos_q;
        assign rtx_cand_beat  = rtx_rd_beat_q;
        assign rtx_cand_first = rtx_rd_first_q;
      end

      assign rtx_cand_cnt = (rtx_cand_left >= {4'd0, rtx_is_max}) ? rtx_is_max : rtx_cand_left[3:0];
      assign rtx_cand_blocks = rtx_f2 ? rtx_cand_cnt : {rtx_cand_cnt[1:0], 2'b00};
      assign rtx_cand_last = rtx_ranked || (rtx_cand_beat == LAST_BEAT);
      assign rtx_cand_next_seq = seq_add(rtx_cand_seq, rtx_cand_cnt);
      assign rtx_cand_next_pos = pos_add(
          rtx_cand_pos, rtx_ranked ? {{(RTX_POS_W - 4) {1'b0}}, rtx_cand_blocks} : RTX_FLIT_STEP
      );
      assign rtx_cand_final = rtx_cand_last && (rtx_cand_left <= {4'd0, rtx_is_max});
      assign rtx_cand_rot = rtx_ranked ? rtx_cand_pos[LANE_W-1:0] : {LANE_W{1'b0}};

      for (lane = 0; lane < S; lane = lane + 1) begin : g_lane
        localparam [3:0] LANE_NUM = lane;
        localparam integer SLOT_INT = lane / BKD_FLIT_BLOCKS;
        localparam [3:0] SLOT_NUM = SLOT_INT[3:0];
        assign rtx_cand_seqs[8*lane+:8] = rtx_f2 ? seq_add(
            rtx_cand_seq, LANE_NUM
        ) : (SLOT_NUM != 4'd0) ? seq_add(
            rtx_cand_seq, SLOT_NUM
        ) : rtx_cand_seq;
        assign rtx_cand_lanes[lane] = rtx_f2 ? (LANE_NUM < rtx_cand_cnt) : (SLOT_NUM < rtx_cand_cnt);
      end

      // Row of each bank. The position of a bank's flit is below
      // 4*RETRY_DEPTH + S, so one subtract wraps it, and a 256-byte flit
      // never wraps inside itself.
      for (bank = 0; bank < S; bank = bank + 1) begin : g_row
        localparam [LANE_W-1:0] BANK_ID = bank;
        wire [   LANE_W-1:0] rtx_cand_off;
        wire [RTX_POS_W-1:0] rtx_cand_at;

        if (S > 1) begin : g_multi
          assign rtx_cand_off = BANK_ID - rtx_cand_rot;
        end else begin : g_single
          assign rtx_cand_off = {LANE_W{1'b0}};
        end
        assign rtx_cand_at = pos_add(rtx_cand_pos, rtx_ranked ? offset_ext(rtx_cand_off) : 0);
        assign rtx_cand_rows[bank*ROW_W+:ROW_W] = row_add(
            rtx_cand_at[RTX_POS_W-1:LANE_SHIFT], rtx_ranked ? 0 : rtx_cand_beat
        );
        if (S > 1) begin : g_low
          wire rtx_unused_at;
          assign rtx_unused_at = ^rtx_cand_at[LANE_SHIFT-1:0];
        end
      end
    end
  endgenerate

  assign rtx_is_seq = rtx_load ? g_cand[1].rtx_cand_seq : g_cand[0].rtx_cand_seq;
  assign rtx_is_pos = rtx_load ? g_cand[1].rtx_cand_pos : g_cand[0].rtx_cand_pos;
  assign rtx_is_beat = rtx_load ? g_cand[1].rtx_cand_beat : g_cand[0].rtx_cand_beat;
  assign rtx_is_first = rtx_load ? g_cand[1].rtx_cand_first : g_cand[0].rtx_cand_first;
  assign rtx_is_last = rtx_load ? g_cand[1].rtx_cand_last : g_cand[0].rtx_cand_last;
  assign rtx_is_next_seq = rtx_load ? g_cand[1].rtx_cand_next_seq : g_cand[0].rtx_cand_next_seq;
  assign rtx_is_next_pos = rtx_load ? g_cand[1].rtx_cand_next_pos : g_cand[0].rtx_cand_next_pos;
  assign rtx_is_final = rtx_load ? g_cand[1].rtx_cand_final : g_cand[0].rtx_cand_final;
  assign rtx_is_rows = rtx_load ? g_cand[1].rtx_cand_rows : g_cand[0].rtx_cand_rows;

  // A beat read into an empty queue is offered straight from the bank, and
  // stored only when it is not taken at once.
  assign rtx_fifo_empty = rtx_fifo_empty_q;
  assign rtx_pop = arb_rp_take && rtx_rp_valid;
  assign rtx_push = rtx_rd_valid_r1 && !rtx_load && !(rtx_fifo_empty && rtx_pop);
  assign rtx_fifo_pop = rtx_pop && !rtx_fifo_empty;
  assign rtx_fifo_count_next = rtx_load ? 2'd0 :
                               rtx_fifo_count_q + {1'b0, rtx_push} - {1'b0, rtx_fifo_pop};
  assign rtx_rd_valid_next = rtx_issue;

  // The arbiter's take arrives late, so whether the queue is empty after
  // this cycle is formed for both values of the pop and picked by it last
  wire rtx_empty_no_pop = rtx_load || (rtx_fifo_empty && !rtx_rd_valid_r1);
  wire rtx_empty_on_pop = rtx_load || rtx_fifo_empty ||
      ((rtx_fifo_count_q == 2'd1) && !rtx_rd_valid_r1);
  wire rtx_fifo_empty_next = rtx_pop ? rtx_empty_on_pop : rtx_empty_no_pop;
  assign rtx_rd_done_next = rtx_load ? (!rtx_load_read || rtx_is_final) :
                            rtx_issue ? rtx_is_final : rtx_rd_done;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_active_q    <= 1'b0;
      rtx_pend_q      <= 1'b0;
      rtx_mid_q       <= 1'b0;
      rtx_rd_seq_q    <= BKD_SEQ_FIRST;
      rtx_rd_pos_q    <= {RTX_POS_W{1'b0}};
      rtx_rd_beat_q   <= {BEAT_W{1'b0}};
      rtx_rd_first_q  <= 1'b0;
      rtx_rd_valid_r1 <= 1'b0;
    end else if (rtx_abort) begin
      rtx_active_q    <= 1'b0;
      rtx_pend_q      <= 1'b0;
      rtx_mid_q       <= 1'b0;
      rtx_rd_first_q  <= 1'b0;
      rtx_rd_valid_r1 <= 1'b0;
    end else begin
      if (rtx_decide) begin
        rtx_active_q <= 1'b1;
      end else if (!rtx_pend_q && rtx_rd_done_next && !rtx_rd_valid_next &&
                   rtx_fifo_empty_next) begin
        rtx_active_q <= 1'b0;
      end

      if (rtx_decide && !(rtx_decide_now && rtx_load)) begin
        rtx_pend_q <= 1'b1;
      end else if (rtx_load) begin
        rtx_pend_q <= 1'b0;
      end

      if (rtx_pop) begin
        rtx_mid_q <= !rtx_rp_eof;
      end

      if (rtx_load && !rtx_load_read) begin
        rtx_rd_seq_q   <= rtx_old_seq;
        rtx_rd_pos_q   <= rtx_old_pos;
        rtx_rd_beat_q  <= {BEAT_W{1'b0}};
        rtx_rd_first_q <= 1'b0;
      end else if (rtx_issue && rtx_is_last) begin
        rtx_rd_seq_q   <= rtx_is_next_seq;
        rtx_rd_pos_q   <= rtx_is_next_pos;
        rtx_rd_beat_q  <= {BEAT_W{1'b0}};
        rtx_rd_first_q <= 1'b0;
      end else if (rtx_issue) begin
        rtx_rd_seq_q   <= rtx_is_seq;
        rtx_rd_pos_q   <= rtx_is_pos;
        rtx_rd_beat_q  <= rtx_is_beat + 1'b1;
        rtx_rd_first_q <= rtx_is_first;
      end

      rtx_rd_valid_r1 <= rtx_issue;
    end
  end

  // The fields of both read candidates are registered in every cycle, and
  // the registered load flag picks one, so the late load select and the
  // issue stay off these registers. They are read only with rtx_rd_valid_r1.
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_rd_meta_r1      <= {(META_W - META_SEQ) {1'b0}};
      rtx_rd_load_meta_r1 <= {(META_W - META_SEQ) {1'b0}};
      rtx_rd_load_r1      <= 1'b0;
    end else begin
      rtx_rd_meta_r1 <= {
        g_cand[0].rtx_cand_first,
        (g_cand[0].rtx_cand_beat == {BEAT_W{1'b0}}),
        g_cand[0].rtx_cand_last,
        g_cand[0].rtx_cand_lanes,
        g_cand[0].rtx_cand_rot,
        g_cand[0].rtx_cand_seqs
      };
      rtx_rd_load_meta_r1 <= {
        g_cand[1].rtx_cand_first,
        (g_cand[1].rtx_cand_beat == {BEAT_W{1'b0}}),
        g_cand[1].rtx_cand_last,
        g_cand[1].rtx_cand_lanes,
        g_cand[1].rtx_cand_rot,
        g_cand[1].rtx_cand_seqs
      };
      rtx_rd_load_r1 <= rtx_load;
    end
  end

  wire [META_W-1:META_SEQ] rtx_r1_fields = rtx_rd_load_r1 ? rtx_rd_load_meta_r1 : rtx_rd_meta_r1;

  // ==========================================================================
  // Banks
  // ==========================================================================
  // A 256-byte flit takes BEATS rows of every bank. A 68-byte flit takes one
  // row of one bank, so each bank has its own row in Format 2.
  wire [    BEAT_BITS-1:0] rtx_ram_rdata;

  generate
    for (bank = 0; bank < S; bank = bank + 1) begin : g_bank
      localparam [LANE_W-1:0] BANK_ID = bank;
      wire [        LANE_W-1:0] rtx_bank_id;
      wire [        LANE_W-1:0] rtx_wr_rank;
      wire [         ROW_W-1:0] rtx_wr_row;
      wire [         ROW_W-1:0] rtx_rd_row;
      wire                      rtx_bank_we;
      reg  [BKD_BLOCK_BITS-1:0] rtx_bank_wdata;

      assign rtx_bank_id = BANK_ID;
      if (S > 1) begin : g_multi
        assign rtx_wr_rank = rtx_bank_id - rtx_wr_pos_q[LANE_W-1:0];
      end else begin : g_single
        wire rtx_unused_bank;
        assign rtx_unused_bank = ^rtx_bank_id;
        assign rtx_wr_rank     = {LANE_W{1'b0}};
      end

      // The position of this bank's flit is below 4*RETRY_DEPTH + S, so one
      // subtract wraps it. A 256-byte flit never wraps inside itself.
      wire [RTX_POS_W-1:0] rtx_wr_at;
      wire                 rtx_unused_at;

      assign rtx_wr_at  = pos_add(rtx_wr_pos_q, rtx_ranked ? offset_ext(rtx_wr_rank) : 0);
      assign rtx_wr_row = row_add(rtx_wr_at[RTX_POS_W-1:LANE_SHIFT], rtx_ranked ? 0 : rtx_wr_beat);
      assign rtx_rd_row = rtx_is_rows[bank*ROW_W+:ROW_W];
      if (S > 1) begin : g_low
        assign rtx_unused_at = ^rtx_wr_at[LANE_SHIFT-1:0];
      end else begin : g_no_low
        assign rtx_unused_at = 1'b0;
      end
      assign rtx_bank_we = rtx_ranked ? (rtx_wr_now && rtx_new_more[rtx_wr_rank]) : rtx_wr_now;

      always @(*) begin
        rtx_bank_wdata = arb_data_a1[bank*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        if (rtx_ranked) begin
          for (pick = 0; pick < S; pick = pick + 1) begin
            if (rtx_a1_new_lanes[pick] && (rtx_rank[pick] == rtx_wr_rank)) begin
              rtx_bank_wdata = arb_data_a1[pick*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            end
          end
        end
      end

      // A read is issued only while no NEW flit is on a1, so the address is
      // selected by the a1 beat alone and not by the later write enable
      bkd_ram_sp #(
          .WIDTH(BKD_BLOCK_BITS),
          .DEPTH(ROWS)
      ) u_ram (
          .clk  (lclk),
          .ce   (rtx_bank_we || rtx_issue),
          .we   (rtx_bank_we),
          .addr (rtx_wr_busy ? rtx_wr_row : rtx_rd_row),
          .wdata(rtx_bank_wdata),
          .rdata(rtx_ram_rdata[bank*BKD_BLOCK_BITS+:BKD_BLOCK_BITS])
      );
    end
  endgenerate

  // Stack and protocol identifier of each lane, looked up from the numbers
  // read in the previous cycle. The lookup stays off the replay decision and
  // the bank address, and no NEW flit is written while a replay reads.
  wire [   S*3-1:0] rtx_r1_side;
  wire [META_W-1:0] rtx_r1_meta;

  // Both candidates are looked up and the load flag picks the result, which
  // keeps the flag's fanout ahead of the table read off the arbiter's data
  // path
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_r1_side
      wire [2:0] rtx_side_read;
      wire [2:0] rtx_side_load;

      assign rtx_side_read          = rtx_side[rtx_rd_meta_r1[META_SEQ+8*lane+:8]];
      assign rtx_side_load          = rtx_side[rtx_rd_load_meta_r1[META_SEQ+8*lane+:8]];
      assign rtx_r1_side[3*lane+:3] = rtx_rd_load_r1 ? rtx_side_load : rtx_side_read;
    end
  endgenerate

  assign rtx_r1_meta = {rtx_r1_fields, rtx_r1_side};

  // Lane i of a Format 2 beat comes from bank (position + i) mod S. The bank
  // of each lane is a one-hot select registered with the read, so that the
  // load flag and the rotate add stay off the replay data.
  wire [BEAT_BITS-1:0] rtx_ram_lanes;
  wire [   LANE_W-1:0] rtx_is_rot = rtx_load ? g_cand[1].rtx_cand_rot : g_cand[0].rtx_cand_rot;
  wire [      S*S-1:0] rtx_src_sel_next;
  reg  [      S*S-1:0] rtx_src_sel_r1;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_src_sel_r1 <= {(S * S) {1'b0}};
    end else begin
      rtx_src_sel_r1 <= rtx_src_sel_next;
    end
  end

  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_rotate
      localparam [LANE_W-1:0] LANE_ID = lane;
      reg [BKD_BLOCK_BITS-1:0] rtx_src_data;

      for (bank = 0; bank < S; bank = bank + 1) begin : g_sel
        localparam [LANE_W-1:0] BANK_ID = bank;
        if (S > 1) begin : g_multi
          assign rtx_src_sel_next[lane*S+bank] = (LANE_ID + rtx_is_rot) == BANK_ID;
        end else begin : g_single
          assign rtx_src_sel_next[lane*S+bank] = 1'b1;
        end
      end

      always @(*) begin
        rtx_src_data = {BKD_BLOCK_BITS{1'b0}};
        for (pick = 0; pick < S; pick = pick + 1) begin
          rtx_src_data = rtx_src_data | ({BKD_BLOCK_BITS{rtx_src_sel_r1[lane*S+pick]}} &
              rtx_ram_rdata[pick*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]);
        end
      end

      assign rtx_ram_lanes[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = rtx_src_data;
    end
  endgenerate

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  // Three entries in flops, written and read by pointer
  reg [BEAT_BITS-1:0] rtx_fifo_data_0;
  reg [BEAT_BITS-1:0] rtx_fifo_data_1;
  reg [BEAT_BITS-1:0] rtx_fifo_data_2;
  reg [   META_W-1:0] rtx_fifo_meta_0;
  reg [   META_W-1:0] rtx_fifo_meta_1;
  reg [   META_W-1:0] rtx_fifo_meta_2;
  reg [          1:0] rtx_fifo_wr_q;
  reg [          1:0] rtx_fifo_rd_q;

  // The empty flag has a register of its own, because it selects the head
  // of the queue across the whole beat and a decode of the count in front of
  // that select took the margin of the arbiter's data path
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_fifo_wr_q    <= 2'd0;
      rtx_fifo_rd_q    <= 2'd0;
      rtx_fifo_count_q <= 2'd0;
      rtx_fifo_empty_q <= 1'b1;
    end else if (rtx_abort || rtx_load) begin
      rtx_fifo_wr_q    <= 2'd0;
      rtx_fifo_rd_q    <= 2'd0;
      rtx_fifo_count_q <= 2'd0;
      rtx_fifo_empty_q <= 1'b1;
    end else begin
      if (rtx_push) begin
        rtx_fifo_wr_q <= ptr_inc(rtx_fifo_wr_q);
      end
      if (rtx_fifo_pop) begin
        rtx_fifo_rd_q <= ptr_inc(rtx_fifo_rd_q);
      end
      rtx_fifo_count_q <= rtx_fifo_count_next;
      rtx_fifo_empty_q <= rtx_fifo_empty_next;
    end
  end

  // Every read beat is written at the write pointer, which the push alone
  // moves. The entry there is free, because a read is issued only with room
  // for it, so the arbiter's late take stays off the enables of the entries.
  always @(posedge lclk) begin
    if (rtx_rd_valid_r1 && (rtx_fifo_wr_q == 2'd0)) begin
      rtx_fifo_data_0 <= rtx_ram_lanes;
      rtx_fifo_meta_0 <= rtx_r1_meta;
    end
    if (rtx_rd_valid_r1 && (rtx_fifo_wr_q == 2'd1)) begin
      rtx_fifo_data_1 <= rtx_ram_lanes;
      rtx_fifo_meta_1 <= rtx_r1_meta;
    end
    if (rtx_rd_valid_r1 && (rtx_fifo_wr_q == 2'd2)) begin
      rtx_fifo_data_2 <= rtx_ram_lanes;
      rtx_fifo_meta_2 <= rtx_r1_meta;
    end
  end

  reg [BEAT_BITS-1:0] rtx_head_data;
  reg [   META_W-1:0] rtx_head_meta;

  always @(*) begin
    case (rtx_fifo_empty ? 2'd3 : rtx_fifo_rd_q)
      2'd1: begin
        rtx_head_data = rtx_fifo_data_1;
        rtx_head_meta = rtx_fifo_meta_1;
      end
      2'd2: begin
        rtx_head_data = rtx_fifo_data_2;
        rtx_head_meta = rtx_fifo_meta_2;
      end
      2'd0: begin
        rtx_head_data = rtx_fifo_data_0;
        rtx_head_meta = rtx_fifo_meta_0;
      end
      default: begin
        rtx_head_data = rtx_ram_lanes;
        rtx_head_meta = rtx_r1_meta;
      end
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rtx_replay = rtx_active_q || rtx_decide;
  assign rtx_rp_valid = rtx_active_q && (!rtx_fifo_empty || rtx_rd_valid_r1) &&
                        !(rtx_pend_q && !rtx_mid_q) && !rtx_load;
  assign rtx_rp_data = rtx_head_data;
  assign rtx_rp_first = rtx_head_meta[META_FIRST];
  assign rtx_rp_sof = rtx_head_meta[META_SOF];
  assign rtx_rp_eof = rtx_head_meta[META_EOF];
  assign rtx_rp_lanes = rtx_head_meta[META_LANES+:S];
  assign rtx_rp_seq = rtx_head_meta[META_SEQ+:8*S];

  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_rp_lane
      assign rtx_rp_stack[lane]       = rtx_head_meta[META_SIDE+3*lane];
      assign rtx_rp_protid[2*lane+:2] = rtx_head_meta[META_SIDE+3*lane+1+:2];
    end
  endgenerate

  // ==========================================================================
  // Functions
  // ==========================================================================
  function automatic [RTX_POS_W-1:0] pos_add;
    input [RTX_POS_W-1:0] pos;
    input [RTX_POS_W-1:0] step;
    reg [RTX_POS_W:0] sum;
    begin
      sum     = {1'b0, pos} + {1'b0, step};
      pos_add = (sum >= RTX_BLOCKS_EXT) ? sum[RTX_POS_W-1:0] - RTX_BLOCKS_POS : sum[RTX_POS_W-1:0];
    end
  endfunction

  function automatic [RTX_POS_W-1:0] offset_ext;
    input [LANE_W-1:0] offset;
    begin
      offset_ext = {{(RTX_POS_W - LANE_W) {1'b0}}, offset};
    end
  endfunction

  function automatic [ROW_W-1:0] row_add;
    input [ROW_W-1:0] row;
    input [BEAT_W-1:0] beat;
    begin
      row_add = (BEATS > 1) ? row + {{(ROW_W - BEAT_W) {1'b0}}, beat} : row;
    end
  endfunction

  function automatic [1:0] ptr_inc;
    input [1:0] ptr;
    begin
      ptr_inc = (ptr == RTX_PREFETCH_LAST) ? 2'd0 : ptr + 2'd1;
    end
  endfunction

endmodule
