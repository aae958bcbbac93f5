// ============================================================================
// bkd_txpack_f2.v : Format 2 packing, PDS fill and credit
// ============================================================================

module bkd_txpack_f2 (
    lclk,
    rst_n,
    f2_run,
    txf_valid_f1,
    txf_lanes_f1,
    txf_data_f1,
    txf_restart_f1,
    txf_pds_f1,
    txf_pds_hdr_f1,
    txf_hs_f1,
    par_tx_mask,
    out_valid,
    out_free,
    rdi_pl_stallreq,
    f2_fifo,
    f2_fifo_hs,
    f2_write,
    f2_block,
    f2_block_hs,
    f2_load,
    f2_beat,
    f2_beat_hs,
    f2_credit,
    f2_pause_req,
    f2_level,
    f2_paused,
    f2_stallack
);

  parameter integer RDI_BYTES = 256;
  parameter integer DEPTH = 24;

  `include "bkd_defs.vh"
  `include "bkd_txpack.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer WIDE = (S > BKD_FLIT_BLOCKS) ? 1 : 0;
  localparam integer PTR_W = (WIDE != 0) ? TXP_PTR_W_WIDE : TXP_PTR_W;
  localparam integer LANE_W = (WIDE != 0) ? TXP_LANE_W_WIDE : 3;
  localparam integer IN_WORDS = TXP_FLIT_WORDS * S;
  localparam integer NEW_BLOCKS = S + 2;
  localparam integer WIN_WORDS = TXP_BLOCK_WORDS * NEW_BLOCKS;
  localparam integer WB = TXP_WORD_BITS;

  localparam [PTR_W:0] DEPTH_SIZED = DEPTH[PTR_W:0];
  localparam [PTR_W:0] RESERVE_SIZED = TXP_F2_RESERVE[PTR_W:0];

  input wire lclk;
  input wire rst_n;
  input wire f2_run;
  input wire txf_valid_f1;
  input wire [S-1:0] txf_lanes_f1;
  input wire [S*BKD_LANE_BITS-1:0] txf_data_f1;
  input wire txf_restart_f1;
  input wire txf_pds_f1;
  input wire [15:0] txf_pds_hdr_f1;
  input wire [S-1:0] txf_hs_f1;
  input wire [S-1:0] par_tx_mask;
  input wire out_valid;
  input wire out_free;
  input wire rdi_pl_stallreq;
  input wire [DEPTH*BKD_BLOCK_BITS-1:0] f2_fifo;
  input wire [DEPTH-1:0] f2_fifo_hs;
  output wire [DEPTH-1:0] f2_write;
  output wire [DEPTH*BKD_BLOCK_BITS-1:0] f2_block;
  output wire [DEPTH-1:0] f2_block_hs;
  output wire f2_load;
  output wire [S*BKD_BLOCK_BITS-1:0] f2_beat;
  output wire [S-1:0] f2_beat_hs;
  output wire [LANE_W-1:0] f2_credit;
  output wire f2_pause_req;
  output wire [PTR_W-1:0] f2_level;
  output wire f2_paused;
  output wire f2_stallack;

  // ==========================================================================
  // State
  // ==========================================================================
  reg     [             PTR_W-1:0] f2_head_q;
  reg     [             PTR_W-1:0] f2_tail_q;
  reg     [             PTR_W-1:0] f2_count_q;
  reg     [           2*DEPTH-1:0] f2_tag_q;
  reg                              f2_running_q;
  reg     [                   3:0] f2_carry_count_q;
  reg     [TXP_CARRY_WORDS*WB-1:0] f2_carry_q;
  reg     [            LANE_W-1:0] f2_fill_q;
  reg     [               PTR_W:0] f2_owed_q;
  reg     [                   1:0] f2_dmod_q;
  reg     [            LANE_W-1:0] f2_credit_q;
  reg     [            LANE_W-1:0] f2_credit_d1_q;
  reg                              f2_pause_q;
  reg                              f2_paused_q;
  reg                              f2_stallack_q;

  // ==========================================================================
  // Incoming beat
  // ==========================================================================
  wire                             f2_beat_in = f2_run && txf_valid_f1;

  reg     [            LANE_W-1:0] f2_lane_count;
  integer                          count_lane;

  always @(*) begin
    f2_lane_count = {LANE_W{1'b0}};
    for (count_lane = 0; count_lane < S; count_lane = count_lane + 1) begin
      f2_lane_count = f2_lane_count + {{(LANE_W - 1) {1'b0}}, txf_lanes_f1[count_lane]};
    end
  end

  wire [LANE_W-1:0] f2_in_lanes = f2_beat_in ? f2_lane_count : {LANE_W{1'b0}};
  wire f2_restart_in = f2_beat_in && txf_restart_f1;

  // A restart or PDS closes only a running stream. One that finds the stream
  // closed has nothing to fill and is dropped.
  wire f2_restart_close = f2_restart_in && f2_running_q;
  wire f2_pds_close = f2_beat_in && txf_pds_f1 &&
      ((f2_in_lanes != {LANE_W{1'b0}}) || (f2_running_q && !f2_restart_in));

  wire [3:0] f2_shift = f2_restart_in ? 4'd0 : f2_carry_count_q;
  wire [WB-1:0] f2_hdr_word = {16'h0000, txf_pds_hdr_f1};

  // Beat flags of the data
  // Entries and the carry load only on a beat, so at 512 bytes the data
  // takes the beat as given, and cfg_run and txf_valid_f1 reach the write
  // enables only.
  wire f2_data_beat;
  wire f2_data_restart_close;
  wire f2_data_pds_close;

  generate
    if (WIDE != 0) begin : g_data_ahead
      assign f2_data_beat = 1'b1;
      assign f2_data_restart_close = txf_restart_f1 && f2_running_q;
      assign f2_data_pds_close = txf_pds_f1 && ((|txf_lanes_f1) ||
          (f2_running_q && !txf_restart_f1));
    end else begin : g_data_beat
      assign f2_data_beat          = f2_beat_in;
      assign f2_data_restart_close = f2_restart_close;
      assign f2_data_pds_close     = f2_pds_close;
    end
  endgenerate

  // ==========================================================================
  // Word stream of the beat
  // ==========================================================================
  // Flit words with the PDS header word after the last valid lane, and the
  // handshake NOP tag on the first word of its flit. A flit is longer than a
  // block, so its first word never waits in the carry, and the carry needs no
  // tag.
  wire [(IN_WORDS+1)*WB-1:0] f2_words;
  wire [         IN_WORDS:0] f2_words_hs;

  genvar word;
  generate
    for (word = 0; word < IN_WORDS; word = word + 1) begin : g_word
      localparam integer LANE = word / TXP_FLIT_WORDS;
      localparam integer FIRST = ((word % TXP_FLIT_WORDS) == 0) ? 1 : 0;
      wire lane_on = f2_data_beat && txf_lanes_f1[LANE];
      wire prev_on;
      if (LANE == 0) begin : g_first
        assign prev_on = 1'b1;
      end else begin : g_later
        assign prev_on = txf_lanes_f1[LANE-1];
      end
      wire hdr_here = (FIRST != 0) && f2_data_pds_close && !txf_lanes_f1[LANE] && prev_on;
      assign f2_words[word*WB+:WB] = lane_on ? txf_data_f1[word*WB+:WB] :
          hdr_here ? f2_hdr_word : {WB{1'b0}};
      assign f2_words_hs[word] = (FIRST != 0) && lane_on && txf_hs_f1[LANE];
    end
  endgenerate

  assign f2_words[IN_WORDS*WB+:WB] = (f2_data_pds_close && txf_lanes_f1[S-1]) ? f2_hdr_word :
      {WB{1'b0}};
  assign f2_words_hs[IN_WORDS] = 1'b0;

  // Rotator
  // Window word q is carry word q below the shift and stream word q - shift
  // from there on. The padding keeps every select of the loop in range.
  localparam integer PAD_LOW = TXP_BLOCK_WORDS - 1;
  localparam integer PAD_HIGH = WIN_WORDS - IN_WORDS - 1;

  wire [(WIN_WORDS+PAD_LOW)*WB-1:0] f2_padded = {
    {PAD_HIGH * WB{1'b0}}, f2_words, {PAD_LOW * WB{1'b0}}
  };
  wire [WIN_WORDS*WB-1:0] f2_window;
  wire [WIN_WORDS+PAD_LOW-1:0] f2_padded_hs = {{PAD_HIGH{1'b0}}, f2_words_hs, {PAD_LOW{1'b0}}};
  wire [WIN_WORDS-1:0] f2_window_hs;

  // At 512 bytes the rotator turns by the carry count alone. A restart, which
  // starts the window at word 0, then picks the unturned words after it.
  wire [3:0] f2_turn = (WIDE != 0) ? f2_carry_count_q : f2_shift;

  generate
    for (word = 0; word < WIN_WORDS; word = word + 1) begin : g_win
      reg     [WB-1:0] value;
      reg              value_hs;
      wire    [WB-1:0] turned;
      integer          shift;

      always @(*) begin
        value    = {WB{1'b0}};
        value_hs = 1'b0;
        for (shift = 0; shift < TXP_BLOCK_WORDS; shift = shift + 1) begin
          if (f2_turn == shift[3:0]) begin
            value    = f2_padded[(word-shift+PAD_LOW)*WB+:WB];
            value_hs = f2_padded_hs[word-shift+PAD_LOW];
          end
        end
      end

      if (word < TXP_CARRY_WORDS) begin : g_carry
        localparam [3:0] WORD_SIZED = word;
        assign turned = (WORD_SIZED < f2_turn) ? f2_carry_q[word*WB+:WB] : value;
      end else begin : g_stream
        assign turned = value;
      end

      if (WIDE != 0) begin : g_restart
        assign f2_window[word*WB+:WB] = txf_restart_f1 ? f2_padded[(word+PAD_LOW)*WB+:WB] : turned;
        assign f2_window_hs[word]     = txf_restart_f1 ? f2_padded_hs[word+PAD_LOW] : value_hs;
      end else begin : g_turned
        assign f2_window[word*WB+:WB] = turned;
        assign f2_window_hs[word]     = value_hs;
      end
    end
  endgenerate

  // ==========================================================================
  // New residue entries
  // ==========================================================================
  wire [LANE_W-1:0] f2_data_full;
  wire [       3:0] f2_carry_count_next;
  wire [LANE_W-1:0] f2_new_count;

  // At 512 bytes the counts follow from the flit count directly. A flit is
  // 17 words, so k flits behind a carry of c words fill k blocks, and one
  // more where c + k reaches 16, and leave (c + k) mod 16 words. A restart
  // starts from no carry.
  generate
    if (WIDE != 0) begin : g_count_ahead
      wire [3:0] word_sum = f2_shift + f2_in_lanes;
      wire over = !txf_restart_f1 && (({1'b0, f2_carry_count_q} + {1'b0, f2_lane_count}) >= 5'd16);
      wire [LANE_W-1:0] beat_count = f2_data_full + {{(LANE_W - 1) {1'b0}}, f2_data_pds_close} +
          {{(LANE_W - 1) {1'b0}}, f2_data_restart_close};
      assign f2_data_full        = f2_lane_count + {{(LANE_W - 1) {1'b0}}, over};
      assign f2_carry_count_next = f2_pds_close ? 4'd0 : word_sum;
      assign f2_new_count        = f2_beat_in ? beat_count : {LANE_W{1'b0}};
    end else begin : g_count_total
      localparam integer WORDS_W = LANE_W + 4;

      wire [WORDS_W-1:0] f2_in_words = {f2_in_lanes, 4'b0000} + {4'b0000, f2_in_lanes};
      wire [WORDS_W-1:0] f2_total = {{(WORDS_W - 4) {1'b0}}, f2_shift} + f2_in_words;
      wire [ LANE_W-1:0] f2_full_blocks = f2_total[WORDS_W-1:4];
      wire [ LANE_W-1:0] f2_win_count = f2_full_blocks + {{(LANE_W - 1) {1'b0}}, f2_pds_close};
      assign f2_data_full        = f2_full_blocks;
      assign f2_carry_count_next = f2_pds_close ? 4'd0 : f2_total[3:0];
      assign f2_new_count        = f2_win_count + {{(LANE_W - 1) {1'b0}}, f2_restart_close};
    end
  endgenerate

  // Restart block: the carry padded with zeros, or a zero block
  wire [BKD_BLOCK_BITS-1:0] f2_restart_block;

  generate
    for (word = 0; word < TXP_BLOCK_WORDS; word = word + 1) begin : g_pad
      if (word < TXP_CARRY_WORDS) begin : g_carry
        localparam [3:0] WORD_SIZED = word;
        assign f2_restart_block[word*WB+:WB] = (WORD_SIZED < f2_carry_count_q) ?
            f2_carry_q[word*WB+:WB] : {WB{1'b0}};
      end else begin : g_zero
        assign f2_restart_block[word*WB+:WB] = {WB{1'b0}};
      end
    end
  endgenerate

  wire [1:0] f2_restart_tag = (f2_carry_count_q != 4'd0) ? TXP_TAG_CLOSE : TXP_TAG_ZERO;

  // New entry list in stream order
  wire [NEW_BLOCKS*BKD_BLOCK_BITS-1:0] f2_new;
  wire [2*NEW_BLOCKS-1:0] f2_new_tag;
  wire [NEW_BLOCKS-1:0] f2_new_hs;

  genvar block;
  generate
    for (block = 0; block < NEW_BLOCKS; block = block + 1) begin : g_new
      localparam [LANE_W-1:0] BLOCK_SIZED = block;
      wire [1:0] win_tag = (f2_data_pds_close && (f2_data_full == BLOCK_SIZED)) ? TXP_TAG_CLOSE : TXP_TAG_DATA;
      wire [BKD_BLOCK_BITS-1:0] win_block = f2_window[block*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      wire win_hs = |f2_window_hs[block*TXP_BLOCK_WORDS+:TXP_BLOCK_WORDS];
      if (block == 0) begin : g_head
        assign f2_new[0+:BKD_BLOCK_BITS] = f2_data_restart_close ? f2_restart_block : win_block;
        assign f2_new_tag[1:0]           = f2_data_restart_close ? f2_restart_tag : win_tag;
        assign f2_new_hs[0]              = !f2_data_restart_close && win_hs;
      end else begin : g_rest
        localparam [LANE_W-1:0] PREV_SIZED = block - 1;
        wire [1:0] prev_tag = (f2_data_pds_close && (f2_data_full == PREV_SIZED)) ? TXP_TAG_CLOSE :
            TXP_TAG_DATA;
        assign f2_new[block*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = f2_data_restart_close ?
            f2_window[(block-1)*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] : win_block;
        assign f2_new_tag[block*2+:2] = f2_data_restart_close ? prev_tag : win_tag;
        assign f2_new_hs[block] = f2_data_restart_close ?
            (|f2_window_hs[(block-1)*TXP_BLOCK_WORDS+:TXP_BLOCK_WORDS]) : win_hs;
      end
    end
  endgenerate

  // Carry left after the beat
  reg     [TXP_CARRY_WORDS*WB-1:0] f2_carry_next;
  integer                          carry_block;

  always @(*) begin
    f2_carry_next = {TXP_CARRY_WORDS * WB{1'b0}};
    for (carry_block = 0; carry_block < NEW_BLOCKS; carry_block = carry_block + 1) begin
      if (f2_data_full == carry_block[LANE_W-1:0]) begin
        f2_carry_next = f2_window[carry_block*BKD_BLOCK_BITS+:TXP_CARRY_WORDS*WB];
      end
    end
  end

  // ==========================================================================
  // Beat plan
  // ==========================================================================
  // Rank of each lane among the data lanes of the beat
  reg     [LANE_W*S-1:0] f2_rank;
  reg     [  LANE_W-1:0] f2_data_lanes;
  integer                rank_lane;

  always @(*) begin
    f2_data_lanes = {LANE_W{1'b0}};
    for (rank_lane = 0; rank_lane < S; rank_lane = rank_lane + 1) begin
      f2_rank[rank_lane*LANE_W+:LANE_W] = f2_data_lanes;
      f2_data_lanes = f2_data_lanes + {{(LANE_W - 1) {1'b0}}, ~par_tx_mask[rank_lane]};
    end
  end

  // At 512 bytes the new entries reach the output only from the residue, one
  // stage after they are written, so the word rotator and the head select
  // lie in separate stages
  wire [PTR_W:0] f2_avail = {1'b0, f2_count_q} +
      ((WIDE != 0) ? {(PTR_W + 1) {1'b0}} : {{(PTR_W + 1 - LANE_W) {1'b0}}, f2_new_count});

  // Source of each rank: residue head, else the new entries
  wire [LANE_W-1:0] f2_taken;
  wire [S*BKD_BLOCK_BITS-1:0] f2_src;
  wire [2*S-1:0] f2_src_tag;
  wire [S-1:0] f2_src_hs;
  wire [S-1:0] f2_close;

  // At 512 bytes every rank keeps its own residue position, one-hot, which
  // moves with the head, so neither an add nor a decode lies between the
  // head and the entry select. A move by t takes the position of rank r + t,
  // which for r + t >= S is that of rank r + t - S turned by S entries, so
  // the late take only picks.
  wire [S:0] f2_taken_hot;

  generate
    if (WIDE != 0) begin : g_rank_at
      wire [  DEPTH*S-1:0] at;
      wire [DEPTH*2*S-1:0] ahead;

      genvar ring;
      for (ring = 0; ring < S; ring = ring + 1) begin : g_ring
        localparam [DEPTH-1:0] RING_AT = {{(DEPTH - 1) {1'b0}}, 1'b1} << ring;
        reg     [DEPTH-1:0] hot_q;
        reg     [DEPTH-1:0] hot_next;
        integer             step;

        assign at[ring*DEPTH+:DEPTH]        = hot_q;
        assign ahead[ring*DEPTH+:DEPTH]     = hot_q;
        assign ahead[(S+ring)*DEPTH+:DEPTH] = {hot_q[DEPTH-S-1:0], hot_q[DEPTH-1:DEPTH-S]};

        always @(*) begin
          hot_next = {DEPTH{1'b0}};
          for (step = 0; step <= S; step = step + 1) begin
            hot_next = hot_next | ({DEPTH{f2_taken_hot[step]}} & ahead[(ring+step)*DEPTH+:DEPTH]);
          end
        end

        always @(posedge lclk or negedge rst_n) begin
          if (!rst_n) begin
            hot_q <= RING_AT;
          end else if (!f2_run) begin
            hot_q <= RING_AT;
          end else begin
            hot_q <= hot_next;
          end
        end
      end
    end
  endgenerate

  genvar rank;
  generate
    for (rank = 0; rank < S; rank = rank + 1) begin : g_src
      localparam [PTR_W:0] RANK_SIZED = rank;
      wire                         from_residue = (WIDE != 0) || (RANK_SIZED < {1'b0, f2_count_q});
      wire    [        LANE_W-1:0] new_index = RANK_SIZED[LANE_W-1:0] - f2_count_q[LANE_W-1:0];
      reg     [BKD_BLOCK_BITS-1:0] head_block;
      reg     [               1:0] head_tag;
      reg                          head_hs;
      reg     [BKD_BLOCK_BITS-1:0] new_block;
      reg     [               1:0] new_tag;
      reg                          new_hs;
      integer                      source;

      if (WIDE != 0) begin : g_ring_at
        wire    [DEPTH-1:0] hot = g_rank_at.at[rank*DEPTH+:DEPTH];
        integer             position;

        always @(*) begin
          head_block = {BKD_BLOCK_BITS{1'b0}};
          head_tag   = TXP_TAG_DATA;
          head_hs    = 1'b0;
          for (position = 0; position < DEPTH; position = position + 1) begin
            head_block = head_block | ({BKD_BLOCK_BITS{hot[position]}} &
                f2_fifo[position*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]);
            head_tag = head_tag | ({2{hot[position]}} & f2_tag_q[position*2+:2]);
            head_hs = head_hs | (hot[position] && f2_fifo_hs[position]);
          end
        end
      end else begin : g_head_sum
        wire [PTR_W:0] read_sum = {1'b0, f2_head_q} + RANK_SIZED;
        wire [PTR_W:0] read_index = (read_sum >= DEPTH_SIZED) ? read_sum - DEPTH_SIZED : read_sum;
        integer position;

        always @(*) begin
          head_block = {BKD_BLOCK_BITS{1'b0}};
          head_tag   = TXP_TAG_DATA;
          head_hs    = 1'b0;
          for (position = 0; position < DEPTH; position = position + 1) begin
            if (read_index == position[PTR_W:0]) begin
              head_block = f2_fifo[position*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
              head_tag   = f2_tag_q[position*2+:2];
              head_hs    = f2_fifo_hs[position];
            end
          end
        end
      end

      always @(*) begin
        new_block = {BKD_BLOCK_BITS{1'b0}};
        new_tag   = TXP_TAG_DATA;
        new_hs    = 1'b0;
        for (source = 0; source <= rank; source = source + 1) begin
          if (new_index == source[LANE_W-1:0]) begin
            new_block = f2_new[source*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            new_tag   = f2_new_tag[source*2+:2];
            new_hs    = f2_new_hs[source];
          end
        end
      end

      assign f2_src[rank*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = from_residue ? head_block : new_block;
      assign f2_src_tag[rank*2+:2] = from_residue ? head_tag : new_tag;
      assign f2_src_hs[rank] = from_residue ? head_hs : new_hs;
      assign f2_close[rank] = (RANK_SIZED < f2_avail) && (f2_src_tag[rank*2+:2] != TXP_TAG_DATA);
    end
  endgenerate

  // Ranks up to the first close take entries, later ranks are fill
  reg     [     S-1:0] f2_take;
  reg     [LANE_W-1:0] f2_consume;
  reg                  f2_has_close;
  reg     [       1:0] f2_close_tag;
  reg     [LANE_W-1:0] f2_close_rank;
  integer              take_rank;

  always @(*) begin
    f2_take       = {S{1'b0}};
    f2_consume    = {LANE_W{1'b0}};
    f2_has_close  = 1'b0;
    f2_close_tag  = TXP_TAG_DATA;
    f2_close_rank = {LANE_W{1'b0}};
    for (take_rank = 0; take_rank < S; take_rank = take_rank + 1) begin
      if ((take_rank[LANE_W-1:0] < f2_data_lanes) && !f2_has_close) begin
        f2_take[take_rank] = 1'b1;
        f2_consume         = f2_consume + 1'b1;
        if (f2_close[take_rank]) begin
          f2_has_close  = 1'b1;
          f2_close_tag  = f2_src_tag[take_rank*2+:2];
          f2_close_rank = take_rank[LANE_W-1:0];
        end
      end
    end
  end

  // ==========================================================================
  // Fill
  // ==========================================================================
  // After a close block come its owed zero blocks, zeros up to a multiple of
  // four data blocks since cfg_run rose, and zeros to the end of the beat.
  // f2_fill_q holds the first two parts still owed after the beat loaded.
  wire f2_fill_beat = f2_fill_q != {LANE_W{1'b0}};
  wire [1:0] f2_close_mod = f2_dmod_q + f2_close_rank[1:0] + 2'd1 + f2_close_tag;
  wire [LANE_W-1:0] f2_fill_owed = {{(LANE_W - 2) {1'b0}}, f2_close_tag} +
      {{(LANE_W - 2) {1'b0}}, 2'd0 - f2_close_mod};
  wire [LANE_W-1:0] f2_fill_room = f2_data_lanes - f2_close_rank - 1'b1;
  wire [LANE_W-1:0] f2_fill_after = (f2_fill_owed > f2_fill_room) ?
      f2_fill_owed - f2_fill_room : {LANE_W{1'b0}};
  wire [LANE_W-1:0] f2_fill_left = (f2_fill_q > f2_data_lanes) ? f2_fill_q - f2_data_lanes :
      {LANE_W{1'b0}};

  // ==========================================================================
  // Load decision
  // ==========================================================================
  // A beat of parity alone loads only while the stream has something to send
  wire f2_enough = (f2_data_lanes == {LANE_W{1'b0}}) ?
      ((f2_avail != {(PTR_W + 1) {1'b0}}) || (f2_carry_count_q != 4'd0)) :
      ((f2_avail >= {{(PTR_W + 1 - LANE_W) {1'b0}}, f2_data_lanes}) || f2_has_close);
  wire f2_load_now = f2_run && out_free && (f2_fill_beat || f2_enough);
  assign f2_taken = (f2_load_now && !f2_fill_beat) ? f2_consume : {LANE_W{1'b0}};

  // The taken ranks are a run from rank 0, so the take ends where the run ends
  generate
    if (WIDE != 0) begin : g_taken_hot
      wire         move = f2_load_now && !f2_fill_beat;
      wire [S+1:0] run = {1'b0, f2_take, 1'b1};
      genvar stop;
      for (stop = 0; stop <= S; stop = stop + 1) begin : g_stop
        wire here = run[stop] && !run[stop+1];
        if (stop == 0) begin : g_none
          assign f2_taken_hot[stop] = !move || here;
        end else begin : g_some
          assign f2_taken_hot[stop] = move && here;
        end
      end
    end else begin : g_taken_count
      assign f2_taken_hot = {(S + 1) {1'b0}};
      (* unused *) wire taken_hot_unused = ^f2_taken_hot;
    end
  endgenerate

  wire [LANE_W-1:0] f2_fill_sel = f2_fill_beat ? f2_fill_left :
      f2_has_close ? f2_fill_after : {LANE_W{1'b0}};
  wire [LANE_W-1:0] f2_fill_next = f2_load_now ? f2_fill_sel : f2_fill_q;
  wire [1:0] f2_dmod_next = f2_load_now ? f2_dmod_q + f2_data_lanes[1:0] : f2_dmod_q;

  // Output lanes, parity lanes left at zero
  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_out
      wire    [        LANE_W-1:0] rank_of = f2_rank[lane*LANE_W+:LANE_W];
      reg     [BKD_BLOCK_BITS-1:0] block_out;
      reg                          block_out_hs;
      integer                      source;

      always @(*) begin
        block_out    = {BKD_BLOCK_BITS{1'b0}};
        block_out_hs = 1'b0;
        for (source = 0; source < S; source = source + 1) begin
          if ((rank_of == source[LANE_W-1:0]) && f2_take[source]) begin
            block_out    = f2_src[source*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            block_out_hs = f2_src_hs[source];
          end
        end
      end

      assign f2_beat[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
          (par_tx_mask[lane] || f2_fill_beat) ? {BKD_BLOCK_BITS{1'b0}} : block_out;
      assign f2_beat_hs[lane] = !par_tx_mask[lane] && !f2_fill_beat && block_out_hs;
    end
  endgenerate

  assign f2_load = f2_load_now;

  // ==========================================================================
  // Residue buffer
  // ==========================================================================
  // Every new entry is written at tail + i, and entries that go straight to
  // the output register are skipped by the head pointer.
  wire [PTR_W-1:0] f2_count_next;
  wire             f2_count_none;

  // At 512 bytes the count less the take is formed ahead of the load
  generate
    if (WIDE != 0) begin : g_count_next_ahead
      wire [PTR_W-1:0] kept = f2_count_q - {{(PTR_W - LANE_W) {1'b0}}, f2_consume};
      wire [PTR_W-1:0] base = (f2_load_now && !f2_fill_beat) ? kept : f2_count_q;
      assign f2_count_next = base + {{(PTR_W - LANE_W) {1'b0}}, f2_new_count};

      // A sum of two counts is zero only where both are
      assign f2_count_none = (base == {PTR_W{1'b0}}) && (f2_new_count == {LANE_W{1'b0}});
    end else begin : g_count_next_sum
      assign f2_count_next = f2_count_q + {{(PTR_W - LANE_W) {1'b0}}, f2_new_count} -
          {{(PTR_W - LANE_W) {1'b0}}, f2_taken};
      assign f2_count_none = f2_count_next == {PTR_W{1'b0}};
    end
  endgenerate

  wire [PTR_W:0] f2_head_sum = {1'b0, f2_head_q} + {{(PTR_W + 1 - LANE_W) {1'b0}}, f2_taken};
  wire [PTR_W:0] f2_tail_sum = {1'b0, f2_tail_q} + {{(PTR_W + 1 - LANE_W) {1'b0}}, f2_new_count};
  wire [PTR_W-1:0] f2_head_less = f2_head_sum[PTR_W-1:0] - DEPTH_SIZED[PTR_W-1:0];
  wire [PTR_W-1:0] f2_tail_less = f2_tail_sum[PTR_W-1:0] - DEPTH_SIZED[PTR_W-1:0];
  wire [PTR_W-1:0] f2_head_next = (f2_head_sum >= DEPTH_SIZED) ? f2_head_less :
      f2_head_sum[PTR_W-1:0];
  wire [PTR_W-1:0] f2_tail_next = (f2_tail_sum >= DEPTH_SIZED) ? f2_tail_less :
      f2_tail_sum[PTR_W-1:0];
  wire [2*DEPTH-1:0] f2_tag_in;

  // At 512 bytes every cycle writes each free entry that a new entry can
  // reach, with a beat or without, so the write enables come from registers.
  // Entries past the new ones stay free, and only a cycle without txp_load
  // shows their blocks on txp_next_data.
  generate
    if (WIDE != 0) begin : g_free
      wire [PTR_W:0] room = DEPTH_SIZED - {1'b0, f2_count_q};
    end
  endgenerate

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_W:0] ENTRY_SIZED = entry;
      wire [PTR_W:0] tail = {1'b0, f2_tail_q};
      wire [PTR_W:0] offset = (ENTRY_SIZED >= tail) ? ENTRY_SIZED - tail :
          ENTRY_SIZED + DEPTH_SIZED - tail;
      reg [BKD_BLOCK_BITS-1:0] block_in;
      reg [1:0] tag_in;
      reg hs_in;
      integer source;

      always @(*) begin
        block_in = {BKD_BLOCK_BITS{1'b0}};
        tag_in   = TXP_TAG_DATA;
        hs_in    = 1'b0;
        for (source = 0; source < NEW_BLOCKS; source = source + 1) begin
          if (offset == source[PTR_W:0]) begin
            block_in = f2_new[source*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            tag_in   = f2_new_tag[source*2+:2];
            hs_in    = f2_new_hs[source];
          end
        end
      end

      if (WIDE != 0) begin : g_write_free
        localparam [PTR_W:0] REACH = NEW_BLOCKS[PTR_W:0];
        assign f2_write[entry] = (offset < REACH) && (offset < g_free.room);
      end else begin : g_write_count
        assign f2_write[entry] = offset < {{(PTR_W + 1 - LANE_W) {1'b0}}, f2_new_count};
      end
      assign f2_block[entry*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = block_in;
      assign f2_block_hs[entry] = hs_in;
      assign f2_tag_in[entry*2+:2] = f2_write[entry] ? tag_in : f2_tag_q[entry*2+:2];
    end
  endgenerate

  // Fill owed by the closing entries in the residue
  // The pad of an entry is known only when it loads, so each closing entry
  // counts its whole zero blocks and the largest pad to four data blocks.
  localparam [3:0] PAD_MAX = 4'd3;
  localparam [3:0] CLOSE_OWED = {2'b00, TXP_TAG_CLOSE} + PAD_MAX;

  wire [3:0] f2_restart_owed = f2_restart_close ? {2'b00, f2_restart_tag} + PAD_MAX : 4'd0;
  wire [3:0] f2_new_owed = f2_restart_owed + (f2_pds_close ? CLOSE_OWED : 4'd0);
  wire [3:0] f2_taken_owed = (f2_load_now && !f2_fill_beat && f2_has_close) ?
      {2'b00, f2_close_tag} + PAD_MAX : 4'd0;
  wire [PTR_W:0] f2_owed_next = f2_owed_q + {{(PTR_W - 3) {1'b0}}, f2_new_owed} -
      {{(PTR_W - 3) {1'b0}}, f2_taken_owed};

  wire f2_running_next = (f2_in_lanes != {LANE_W{1'b0}}) ? !f2_pds_close :
      (f2_running_q && !f2_restart_in && !f2_pds_close);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      f2_head_q        <= {PTR_W{1'b0}};
      f2_tail_q        <= {PTR_W{1'b0}};
      f2_count_q       <= {PTR_W{1'b0}};
      f2_tag_q         <= {2 * DEPTH{1'b0}};
      f2_running_q     <= 1'b0;
      f2_carry_count_q <= 4'd0;
      f2_fill_q        <= {LANE_W{1'b0}};
      f2_dmod_q        <= 2'd0;
      f2_owed_q        <= {(PTR_W + 1) {1'b0}};
    end else if (!f2_run) begin
      f2_head_q        <= {PTR_W{1'b0}};
      f2_tail_q        <= {PTR_W{1'b0}};
      f2_count_q       <= {PTR_W{1'b0}};
      f2_tag_q         <= {2 * DEPTH{1'b0}};
      f2_running_q     <= 1'b0;
      f2_carry_count_q <= 4'd0;
      f2_fill_q        <= {LANE_W{1'b0}};
      f2_dmod_q        <= 2'd0;
      f2_owed_q        <= {(PTR_W + 1) {1'b0}};
    end else begin
      f2_head_q        <= f2_head_next;
      f2_tail_q        <= f2_tail_next;
      f2_count_q       <= f2_count_next;
      f2_tag_q         <= f2_tag_in;
      f2_running_q     <= f2_running_next;
      f2_carry_count_q <= f2_carry_count_next;
      f2_fill_q        <= f2_fill_next;
      f2_dmod_q        <= f2_dmod_next;
      f2_owed_q        <= f2_owed_next;
    end
  end

  always @(posedge lclk) begin
    if (f2_beat_in) begin
      f2_carry_q <= f2_carry_next;
    end
  end

  // ==========================================================================
  // Credit and stall
  // ==========================================================================
  // Credit assumes that nothing leaves before the lanes granted now arrive,
  // so a PHY that holds rdi_pl_trdy low never overruns the residue.
  //
  // The fill still owed by closed streams, less the fill of one closing
  // entry, counts against the room as well. Otherwise streams closed in quick
  // succession queue several fills ahead of a restart, past the replay-start
  // bound. One fill is left out, so a stream opened behind a single PDS gets
  // its credit as before, and a running stream that still runs short while
  // credit is withheld is closed by the arbiter.
  //
  // While that fill holds credit back, credit is S or 0. The residue can then
  // be short, and a stream fed a part beat on a part credit would idle on the
  // RDI before the arbiter's dry close arrives.
  localparam integer COMMIT_W = PTR_W + 2;
  localparam [COMMIT_W-1:0] DEPTH_WIDE = DEPTH[COMMIT_W-1:0];
  localparam [COMMIT_W-1:0] ONE_FILL = {{(COMMIT_W - 4) {1'b0}}, CLOSE_OWED};

  wire [COMMIT_W-1:0] f2_early = {{(COMMIT_W - LANE_W) {1'b0}}, f2_credit_q} +
      {{(COMMIT_W - LANE_W) {1'b0}}, f2_credit_d1_q} + {1'b0, RESERVE_SIZED};
  wire [COMMIT_W-1:0] f2_left_free = DEPTH_WIDE - f2_early;
  wire f2_fill_held;
  wire [COMMIT_W-1:0] f2_room;

  // At 512 bytes the room is formed for every case of the beat, each with a
  // take and without, and the late beat and load decisions pick last
  generate
    if (WIDE != 0) begin : g_room_ahead
      localparam integer GAP_W = COMMIT_W + 1;
      localparam integer CASES = 5;

      wire                        move = f2_load_now && !f2_fill_beat;
      wire [           CASES-1:0] held;
      wire [2*CASES*COMMIT_W-1:0] rooms;

      // Case 0 is a cycle without a beat, and cases 1 to 4 a beat that closes
      // nothing, closes with a PDS, with a restart, or with both, so the owed
      // fill and the closing entries of each case come from registers
      genvar close_case;
      genvar move_case;
      for (close_case = 0; close_case < CASES; close_case = close_case + 1) begin : g_close
        localparam integer RESTARTS = (close_case >= 3) ? 1 : 0;
        localparam integer PDS = (close_case == 2 || close_case == 4) ? 1 : 0;
        localparam integer CLOSE_COUNT = RESTARTS + PDS;
        localparam [GAP_W-1:0] CLOSES = CLOSE_COUNT[GAP_W-1:0];

        wire [3:0] owed = ((RESTARTS != 0) ? {2'b00, f2_restart_tag} + PAD_MAX : 4'd0) +
            ((PDS != 0) ? CLOSE_OWED : 4'd0);
        wire [COMMIT_W-1:0] fill_ahead = {1'b0, f2_owed_q} + {{(COMMIT_W - 4) {1'b0}}, owed} +
            {{(COMMIT_W - LANE_W) {1'b0}}, f2_fill_q};
        wire [COMMIT_W-1:0] extra = held[close_case] ? fill_ahead - ONE_FILL : {COMMIT_W{1'b0}};
        wire [COMMIT_W-1:0] left = (extra >= f2_left_free) ? {COMMIT_W{1'b0}} :
            f2_left_free - extra;
        wire [LANE_W-1:0] full = f2_data_full & {LANE_W{close_case != 0}};

        assign held[close_case] = fill_ahead > ONE_FILL;

        // Room is what is left less the count after the beat, when positive
        for (move_case = 0; move_case < 2; move_case = move_case + 1) begin : g_move
          wire [LANE_W-1:0] taken = f2_consume & {LANE_W{move_case != 0}};
          wire [ GAP_W-1:0] ahead = {1'b0, left} + {{(GAP_W - LANE_W) {1'b0}}, taken} -
              {{(GAP_W - PTR_W) {1'b0}}, f2_count_q} - CLOSES;
          wire [GAP_W-1:0] gap = ahead - {{(GAP_W - LANE_W) {1'b0}}, full};
          assign rooms[(2*close_case+move_case)*COMMIT_W+:COMMIT_W] = gap[GAP_W-1] ?
              {COMMIT_W{1'b0}} : gap[COMMIT_W-1:0];
        end
      end

      wire [2:0] close_pick = !f2_beat_in ? 3'd0 :
          3'd1 + {1'b0, f2_data_restart_close, f2_data_pds_close};
      assign f2_fill_held = held[close_pick];
      reg     [COMMIT_W-1:0] room_pick;
      integer                pick_case;

      always @(*) begin
        room_pick = {COMMIT_W{1'b0}};
        for (pick_case = 0; pick_case < 2 * CASES; pick_case = pick_case + 1) begin
          if ({close_pick, move} == pick_case[3:0]) begin
            room_pick = rooms[pick_case*COMMIT_W+:COMMIT_W];
          end
        end
      end

      assign f2_room = room_pick;
    end else begin : g_room_count
      // Room before the entries of this cycle
      // It comes from registers and f1 alone, so the late entry count only
      // meets one subtract and the final select.
      wire [COMMIT_W-1:0] f2_fill_ahead = {1'b0, f2_owed_q} +
          {{(COMMIT_W - 4) {1'b0}}, f2_new_owed} + {{(COMMIT_W - LANE_W) {1'b0}}, f2_fill_q};
      wire [COMMIT_W-1:0] f2_fill_extra = f2_fill_held ? f2_fill_ahead - ONE_FILL :
          {COMMIT_W{1'b0}};
      wire [COMMIT_W-1:0] f2_left = (f2_fill_extra >= f2_left_free) ? {COMMIT_W{1'b0}} :
          f2_left_free - f2_fill_extra;
      wire [COMMIT_W-1:0] f2_count_wide = {2'b00, f2_count_next};
      assign f2_fill_held = f2_fill_ahead > ONE_FILL;
      assign f2_room      = (f2_count_wide >= f2_left) ? {COMMIT_W{1'b0}} : f2_left - f2_count_wide;
    end
  endgenerate

  wire f2_pause_next = f2_run && rdi_pl_stallreq;
  localparam [LANE_W-1:0] S_CREDIT = S[LANE_W-1:0];
  wire [LANE_W-1:0] f2_credit_next = (!f2_run || f2_pause_next) ? {LANE_W{1'b0}} :
      (f2_room >= {{(COMMIT_W - LANE_W) {1'b0}}, S_CREDIT}) ? S_CREDIT :
      f2_room[LANE_W-1:0] & {LANE_W{!f2_fill_held}};

  wire f2_valid_next = f2_load_now || (out_valid && !out_free);
  wire f2_empty_next = !f2_running_next && f2_count_none &&
      (f2_fill_next == {LANE_W{1'b0}}) && !f2_valid_next;
  wire f2_drained = f2_pause_q && f2_empty_next && (f2_credit_q == {LANE_W{1'b0}}) &&
      (f2_credit_d1_q == {LANE_W{1'b0}});

  // An acknowledge holds until the request falls. A transmitter that starts
  // under an acknowledged request sees f2_pause_q only one lclk later, and no
  // credit has been given since the acknowledge, so nothing can reach the
  // stream meanwhile.
  wire f2_stallack_next = rdi_pl_stallreq && (!f2_run || f2_drained || f2_stallack_q);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      f2_credit_q    <= {LANE_W{1'b0}};
      f2_credit_d1_q <= {LANE_W{1'b0}};
      f2_pause_q     <= 1'b0;
      f2_paused_q    <= 1'b1;
      f2_stallack_q  <= 1'b0;
    end else begin
      f2_credit_q    <= f2_credit_next;
      f2_credit_d1_q <= f2_credit_q;
      f2_pause_q     <= f2_pause_next;
      f2_paused_q    <= !f2_run || f2_empty_next;
      f2_stallack_q  <= f2_stallack_next;
    end
  end

  // At 512 bytes the residue also holds the beat that leaves next, which the
  // arbiter's fill rule counts on f1, so the level leaves one beat out
  localparam integer LEVEL_LAG_BLOCKS = (WIDE != 0) ? S : 0;
  localparam [PTR_W-1:0] LEVEL_LAG = LEVEL_LAG_BLOCKS[PTR_W-1:0];

  assign f2_credit    = f2_credit_q;
  assign f2_pause_req = f2_pause_q;
  assign f2_level     = (f2_count_q > LEVEL_LAG) ? f2_count_q - LEVEL_LAG : {PTR_W{1'b0}};
  assign f2_paused    = f2_paused_q;
  assign f2_stallack  = f2_stallack_q;

endmodule
