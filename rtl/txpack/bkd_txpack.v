// ============================================================================
// bkd_txpack.v : RDI gearbox and output register
// ============================================================================

module bkd_txpack (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_run,
    dp_start,
    txf_valid_f1,
    txf_lanes_f1,
    txf_data_f1,
    txf_sof_f1,
    txf_eof_f1,
    txf_restart_f1,
    txf_pds_f1,
    txf_pds_hdr_f1,
    txf_hs_f1,
    txp_credit,
    txp_need_fill,
    txp_paused,
    txp_pause_req,
    txp_level,
    par_tx_mask,
    par_tx_mask_step,
    par_tx_mask_hold,
    par_tx_shift,
    txp_load,
    txp_next_data,
    par_tx_data,
    rdi_lp_valid,
    rdi_lp_data,
    txp_hs_p1,
    rdi_pl_trdy,
    rdi_pl_stallreq,
    rdi_lp_stallack
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"
  `include "bkd_txpack.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer WIDE = (S > BKD_FLIT_BLOCKS) ? 1 : 0;
  localparam integer FLIT_BEATS = (WIDE != 0) ? 1 : BKD_FLIT_BLOCKS / S;
  localparam integer PTR_W = (WIDE != 0) ? TXP_PTR_W_WIDE : TXP_PTR_W;
  localparam integer LANE_W = (WIDE != 0) ? TXP_LANE_W_WIDE : 3;
  localparam integer DEPTH = TXP_DEPTH_BEATS * S + BKD_FLIT_BLOCKS;
  localparam integer GRANT_MAX = DEPTH - S * (FLIT_BEATS + TXP_CREDIT_LAG);
  localparam integer HOLD_AHEAD = (WIDE != 0) ? DEPTH + 3 * S : DEPTH;
  localparam integer HOLD_FROM = TXP_WINDOW_QUANTUM - HOLD_AHEAD;

  // Fill starts no later than the hold is refused. An idle stream between the
  // two would neither pause nor move, and a stall request would never end.
  localparam integer FILL_LEAST = (WIDE != 0) ? TXP_FILL_AHEAD_BEATS * S : TXP_FILL_AHEAD;
  localparam integer FILL_AHEAD = (FILL_LEAST > HOLD_AHEAD) ? FILL_LEAST : HOLD_AHEAD;
  localparam integer FILL_FROM = TXP_WINDOW_QUANTUM - FILL_AHEAD;

  localparam [PTR_W:0] DEPTH_SIZED = DEPTH[PTR_W:0];
  localparam [PTR_W-1:0] S_SIZED = S[PTR_W-1:0];
  localparam [PTR_W-1:0] LANE_MASK = S_SIZED - 1'b1;
  localparam [PTR_W-1:0] GRANT_SIZED = GRANT_MAX[PTR_W-1:0];
  localparam [PTR_W-1:0] FLIT_SIZED = BKD_FLIT_BLOCKS[PTR_W-1:0];
  localparam [TXP_DCOUNT_W-1:0] FILL_SIZED = FILL_FROM[TXP_DCOUNT_W-1:0];
  localparam [TXP_DCOUNT_W-1:0] HOLD_SIZED = HOLD_FROM[TXP_DCOUNT_W-1:0];

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_run;
  input wire dp_start;
  input wire txf_valid_f1;
  input wire [S-1:0] txf_lanes_f1;
  input wire [S*BKD_LANE_BITS-1:0] txf_data_f1;
  input wire txf_sof_f1;
  input wire txf_eof_f1;
  input wire txf_restart_f1;
  input wire txf_pds_f1;
  input wire [15:0] txf_pds_hdr_f1;
  input wire [S-1:0] txf_hs_f1;
  output wire [LANE_W-1:0] txp_credit;
  output wire txp_need_fill;
  output wire txp_paused;
  output wire txp_pause_req;
  output wire [PTR_W-1:0] txp_level;
  input wire [S-1:0] par_tx_mask;
  input wire [S-1:0] par_tx_mask_step;
  input wire [S-1:0] par_tx_mask_hold;
  input wire par_tx_shift;
  output wire txp_load;
  output wire [S*BKD_BLOCK_BITS-1:0] txp_next_data;
  input wire [S*BKD_BLOCK_BITS-1:0] par_tx_data;
  output wire rdi_lp_valid;
  output wire [W-1:0] rdi_lp_data;
  output wire [S-1:0] txp_hs_p1;
  input wire rdi_pl_trdy;
  input wire rdi_pl_stallreq;
  output wire rdi_lp_stallack;

  // ==========================================================================
  // State
  // ==========================================================================
  reg [PTR_W-1:0] txp_head_q;
  reg [PTR_W-1:0] txp_tail_q;
  reg [PTR_W-1:0] txp_count_q;
  reg [1:0] txp_got_q;
  reg txp_rescue_q;
  reg txp_resid_d1_q;
  reg [TXP_DCOUNT_W-1:0] txp_dcount_q;
  reg txp_wrapped_q;
  reg txp_credit_q;
  reg txp_credit_d1_q;
  reg txp_need_fill_q;
  reg txp_paused_q;
  reg txp_stall_hold_q;
  reg txp_stallack_q;
  reg txp_valid_p1;
  reg [W-1:0] txp_data_p1;
  reg txp_framed;
  reg txp_raw;
  reg txp_f2;

  wire [DEPTH*BKD_BLOCK_BITS-1:0] txp_fifo;
  wire [DEPTH-1:0] txp_fifo_hs;

  // ==========================================================================
  // Format
  // ==========================================================================
  // Class flags are registered to keep the decode off the load path. cfg_fmt
  // settles before dp_run rises, so the flags are ready in its first cycle.
  wire txp_framed_next = (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
      (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txp_framed <= 1'b0;
      txp_raw    <= 1'b0;
      txp_f2     <= 1'b0;
    end else begin
      txp_framed <= txp_framed_next;
      txp_raw    <= cfg_fmt == BKD_FMT_RAW;
      txp_f2     <= cfg_fmt == BKD_FMT_68B;
    end
  end

  // Format 2 runs in bkd_txpack_f2 and shares the residue storage
  wire         txp_run = cfg_run && (txp_framed || txp_raw);
  wire         txp_f2_run = cfg_run && txp_f2;

  // ==========================================================================
  // Parity mask
  // ==========================================================================
  // At 512 bytes the mask is kept here as a copy of the parity window's own
  // register, loaded from the two candidates that bkd_parity offers, so that
  // the lane plan starts from a register of this unit. The number of data
  // lanes that the copy leaves is registered with it.
  wire [S-1:0] txp_mask;
  wire [S-1:0] txp_mask_next = txp_load ? par_tx_mask_step : par_tx_mask_hold;

  generate
    if (WIDE != 0) begin : g_mask_copy
      reg     [     S-1:0] mask_q;
      reg     [LANE_W-1:0] need_q;
      reg     [LANE_W-1:0] need_step;
      reg     [LANE_W-1:0] need_hold;
      integer              need_lane;

      always @(*) begin
        need_step = {LANE_W{1'b0}};
        need_hold = {LANE_W{1'b0}};
        for (need_lane = 0; need_lane < S; need_lane = need_lane + 1) begin
          need_step = need_step + {{(LANE_W - 1) {1'b0}}, ~par_tx_mask_step[need_lane]};
          need_hold = need_hold + {{(LANE_W - 1) {1'b0}}, ~par_tx_mask_hold[need_lane]};
        end
      end

      wire [LANE_W-1:0] need_next = !txp_framed_next ? S_SIZED[LANE_W-1:0] :
          txp_load ? need_step : need_hold;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= {S{1'b0}};
          need_q <= S_SIZED[LANE_W-1:0];
        end else begin
          mask_q <= txp_mask_next;
          need_q <= need_next;
        end
      end

      assign txp_mask = mask_q;
      (* unused *) wire mask_unused = ^par_tx_mask;
    end else begin : g_mask_port
      assign txp_mask = par_tx_mask;
      (* unused *) wire mask_unused = ^txp_mask_next;
    end
  endgenerate

  // ==========================================================================
  // Beat plan
  // ==========================================================================
  wire             txp_in = txp_run && txf_valid_f1;
  wire [    S-1:0] txp_par_lanes = txp_framed ? txp_mask : {S{1'b0}};
  wire [PTR_W-1:0] txp_in_count;

  // A 512-byte beat holds one flit in slot 0 or two
  generate
    if (WIDE != 0) begin : g_in_slots
      wire both = txf_lanes_f1[S-1] || !txp_framed;
      assign txp_in_count = !txp_in ? {PTR_W{1'b0}} : both ? S_SIZED :
          txf_lanes_f1[0] ? FLIT_SIZED : {PTR_W{1'b0}};
    end else begin : g_in_whole
      assign txp_in_count = txp_in ? S_SIZED : {PTR_W{1'b0}};
    end
  endgenerate

  // Rank of each lane among the data lanes of the beat
  reg     [LANE_W*S-1:0] txp_rank;
  reg     [  LANE_W-1:0] txp_rank_count;
  wire    [  LANE_W-1:0] txp_need;
  integer                rank_lane;

  always @(*) begin
    txp_rank_count = {LANE_W{1'b0}};
    for (rank_lane = 0; rank_lane < S; rank_lane = rank_lane + 1) begin
      txp_rank[rank_lane*LANE_W+:LANE_W] = txp_rank_count;
      txp_rank_count = txp_rank_count + {{(LANE_W - 1) {1'b0}}, ~txp_par_lanes[rank_lane]};
    end
  end

  generate
    if (WIDE != 0) begin : g_need_copy
      assign txp_need = g_mask_copy.need_q;
      (* unused *) wire need_unused = ^txp_rank_count;
    end else begin : g_need_count
      assign txp_need = txp_rank_count;
    end
  endgenerate

  // ==========================================================================
  // Load decision
  // ==========================================================================
  // At 512 bytes every beat passes through the residue, which is the rotation
  // stage p0, so the output register takes only blocks written before
  wire [PTR_W:0] txp_avail = {1'b0, txp_count_q} +
      ((WIDE != 0) ? {(PTR_W + 1) {1'b0}} : {1'b0, txp_in_count});
  wire txp_out_free = !txp_valid_p1 || rdi_pl_trdy;

  // Flit position on f1
  wire [1:0] txp_got_next = !txp_in ? txp_got_q :
      (txp_framed && !txf_eof_f1) ? txp_got_q + 2'd1 : 2'd0;
  wire txp_mid_next = txp_got_next != 2'd0;

  // A beat of parity alone waits for data, so a paused stream stays empty.
  // A part flit is not held back under a stall request, because the arbiter
  // sends the beats of a started flit back to back and holding them would add
  // up to three lclk to the stall acknowledge.
  wire txp_load_now = txp_run && txp_out_free && (txp_avail != 0) &&
      (txp_avail >= {{(PTR_W + 1 - LANE_W) {1'b0}}, txp_need});
  wire [PTR_W-1:0] txp_taken = txp_load_now ? {{(PTR_W - LANE_W) {1'b0}}, txp_need} : {PTR_W{1'b0}};

  // ==========================================================================
  // Read positions
  // ==========================================================================
  // At 512 bytes the residue entry of every lane, the head plus the lane's
  // rank among the data lanes, is registered. The entry of each rank is
  // formed from registers for both outcomes of the load, one-hot ranks from
  // the two mask candidates pick among them, and the late load decision and
  // format class pick last.
  generate
    if (WIDE != 0) begin : g_read
      reg     [    S*S-1:0] hot_step;
      reg     [    S*S-1:0] hot_hold;
      reg     [      S-1:0] mark_step;
      reg     [      S-1:0] mark_hold;
      wire    [PTR_W*S-1:0] load_at;
      wire    [PTR_W*S-1:0] hold_at;
      integer               plan_lane;

      // One-hot rank of each lane
      always @(*) begin
        mark_step = {{(S - 1) {1'b0}}, 1'b1};
        mark_hold = {{(S - 1) {1'b0}}, 1'b1};
        for (plan_lane = 0; plan_lane < S; plan_lane = plan_lane + 1) begin
          hot_step[plan_lane*S+:S] = mark_step;
          hot_hold[plan_lane*S+:S] = mark_hold;
          if (!par_tx_mask_step[plan_lane]) begin
            mark_step = {mark_step[S-2:0], 1'b0};
          end
          if (!par_tx_mask_hold[plan_lane]) begin
            mark_hold = {mark_hold[S-2:0], 1'b0};
          end
        end
      end

      // Entry of each rank
      genvar rank;
      for (rank = 0; rank < S; rank = rank + 1) begin : g_rank
        localparam [PTR_W:0] RANK_SIZED = rank;
        wire [PTR_W:0] load_sum = {1'b0, txp_head_q} +
            {{(PTR_W + 1 - LANE_W) {1'b0}}, txp_need} + RANK_SIZED;
        wire [PTR_W:0] hold_sum = {1'b0, txp_head_q} + RANK_SIZED;
        wire [PTR_W-1:0] load_less = load_sum[PTR_W-1:0] - DEPTH_SIZED[PTR_W-1:0];
        wire [PTR_W-1:0] hold_less = hold_sum[PTR_W-1:0] - DEPTH_SIZED[PTR_W-1:0];
        assign load_at[rank*PTR_W+:PTR_W] = (load_sum >= DEPTH_SIZED) ? load_less :
            load_sum[PTR_W-1:0];
        assign hold_at[rank*PTR_W+:PTR_W] = (hold_sum >= DEPTH_SIZED) ? hold_less :
            hold_sum[PTR_W-1:0];
      end

      genvar read_lane;
      for (read_lane = 0; read_lane < S; read_lane = read_lane + 1) begin : g_read_lane
        localparam [PTR_W-1:0] LANE_SIZED = read_lane;
        wire    [    S-1:0] step_hot = hot_step[read_lane*S+:S];
        wire    [    S-1:0] hold_hot = hot_hold[read_lane*S+:S];
        reg     [PTR_W-1:0] step_rank;
        reg     [PTR_W-1:0] hold_rank;
        reg     [PTR_W-1:0] load_index;
        reg     [PTR_W-1:0] hold_index;
        integer             pick;

        always @(*) begin
          step_rank  = {PTR_W{1'b0}};
          hold_rank  = {PTR_W{1'b0}};
          load_index = {PTR_W{1'b0}};
          hold_index = {PTR_W{1'b0}};
          for (pick = 0; pick <= read_lane; pick = pick + 1) begin
            step_rank  = step_rank | ({PTR_W{step_hot[pick]}} & pick[PTR_W-1:0]);
            hold_rank  = hold_rank | ({PTR_W{hold_hot[pick]}} & pick[PTR_W-1:0]);
            load_index = load_index | ({PTR_W{step_hot[pick]}} & load_at[pick*PTR_W+:PTR_W]);
            hold_index = hold_index | ({PTR_W{hold_hot[pick]}} & hold_at[pick*PTR_W+:PTR_W]);
          end
        end

        wire [PTR_W-1:0] stop_index = txp_load ? step_rank : hold_rank;
        wire [PTR_W-1:0] framed_index = !txp_run ? stop_index :
            txp_load_now ? load_index : hold_index;

        // Without framing no lane is parity, so each lane is its own rank
        wire [PTR_W-1:0] plain_index = !txp_run ? LANE_SIZED :
            txp_load_now ? load_at[read_lane*PTR_W+:PTR_W] : hold_at[read_lane*PTR_W+:PTR_W];
        wire [PTR_W-1:0] index_next = txp_framed_next ? framed_index : plain_index;
        reg [PTR_W-1:0] index_q;

        always @(posedge lclk or negedge rst_n) begin
          if (!rst_n) begin
            index_q <= LANE_SIZED;
          end else begin
            index_q <= index_next;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Lane selection
  // ==========================================================================
  // The data lane of rank k takes residue entry head + k while k is below the
  // residue count, else incoming lane k - count.
  wire [    S*BKD_BLOCK_BITS-1:0] txp_head_blocks;
  wire [    S*BKD_BLOCK_BITS-1:0] txp_beat;
  wire [                   W-1:0] txp_out_beat;
  wire [               DEPTH-1:0] txp_f2_write;
  wire [DEPTH*BKD_BLOCK_BITS-1:0] txp_f2_block;
  wire                            txp_f2_load;
  wire [    S*BKD_BLOCK_BITS-1:0] txp_f2_beat;
  wire [                   S-1:0] txp_head_hs;
  wire [                   S-1:0] txp_out_hs;
  wire [               DEPTH-1:0] txp_f2_hs;
  wire [                   S-1:0] txp_f2_beat_hs;

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane
      localparam [PTR_W:0] LANE_SIZED = lane;
      wire [PTR_W:0] read_sum = {1'b0, txp_head_q} + LANE_SIZED;
      wire [PTR_W:0] read_wrapped = (read_sum >= DEPTH_SIZED) ? read_sum - DEPTH_SIZED : read_sum;
      wire [PTR_W:0] read_index;
      wire [LANE_W-1:0] rank = txp_rank[lane*LANE_W+:LANE_W];
      wire from_residue = (WIDE != 0) || ({{(PTR_W - LANE_W) {1'b0}}, rank} < txp_count_q);
      wire [LANE_W-1:0] in_lane = rank - txp_count_q[LANE_W-1:0];
      reg [BKD_BLOCK_BITS-1:0] head_block;
      reg head_hs;
      reg [BKD_BLOCK_BITS-1:0] in_block;
      reg in_hs;
      integer position;
      integer source;

      // The registered position already holds the rank at 512 bytes
      if (WIDE != 0) begin : g_at_rank
        assign read_index = {1'b0, g_read.g_read_lane[lane].index_q};
        (* unused *) wire wrapped_unused = ^read_wrapped;
      end else begin : g_at_lane
        assign read_index = read_wrapped;
      end

      always @(*) begin
        head_block = {BKD_BLOCK_BITS{1'b0}};
        head_hs    = 1'b0;
        for (position = 0; position < DEPTH; position = position + 1) begin
          if (read_index == position[PTR_W:0]) begin
            head_block = txp_fifo[position*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            head_hs    = txp_fifo_hs[position];
          end
        end
      end

      always @(*) begin
        in_block = {BKD_BLOCK_BITS{1'b0}};
        in_hs    = 1'b0;
        for (source = 0; source < S; source = source + 1) begin
          if (in_lane == source[LANE_W-1:0]) begin
            in_block = txf_data_f1[source*BKD_LANE_BITS+:BKD_BLOCK_BITS];
            in_hs    = txf_hs_f1[source];
          end
        end
      end

      assign txp_head_blocks[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = head_block;
      assign txp_head_hs[lane]                                    = head_hs;
    end

    for (lane = 0; lane < S; lane = lane + 1) begin : g_pick
      localparam [LANE_W-1:0] LANE_AT = lane;
      wire    [        LANE_W-1:0] pick = (WIDE != 0) ? LANE_AT : g_lane[lane].rank;
      reg     [BKD_BLOCK_BITS-1:0] residue_block;
      reg                          residue_hs;
      wire    [BKD_BLOCK_BITS-1:0] block;
      integer                      source;

      always @(*) begin
        residue_block = {BKD_BLOCK_BITS{1'b0}};
        residue_hs    = 1'b0;
        for (source = 0; source < S; source = source + 1) begin
          if (pick == source[LANE_W-1:0]) begin
            residue_block = txp_head_blocks[source*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            residue_hs    = txp_head_hs[source];
          end
        end
      end

      assign block = txp_par_lanes[lane] ? {BKD_BLOCK_BITS{1'b0}} :
          g_lane[lane].from_residue ? residue_block : g_lane[lane].in_block;
      assign txp_beat[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = block;

      wire [BKD_BLOCK_BITS-1:0] out_block = txp_f2 ?
          txp_f2_beat[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] : block;
      wire out_parity = txp_f2 ? txp_mask[lane] : txp_par_lanes[lane];

      // Parity blocks from bkd_parity go into the reserved lanes
      assign txp_out_beat[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = out_parity ?
          par_tx_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] : out_block;

      // Handshake NOP tag of the block
      wire framed_hs = g_lane[lane].from_residue ? residue_hs : g_lane[lane].in_hs;
      assign txp_out_hs[lane] = !out_parity && (txp_f2 ? txp_f2_beat_hs[lane] : framed_hs);
    end
  endgenerate

  assign txp_next_data = txp_f2 ? txp_f2_beat : txp_beat;
  assign txp_load      = txp_f2 ? txp_f2_load : txp_load_now;

  // ==========================================================================
  // Residue buffer
  // ==========================================================================
  // Every incoming lane is written at tail + j. Lanes that go straight to the
  // output register are written too and skipped by the head pointer, which
  // is safe because the credit keeps that room free.
  wire [PTR_W-1:0] txp_count_next;

  // At 512 bytes the count less the blocks of the load is formed ahead of
  // it, and the load only picks
  generate
    if (WIDE != 0) begin : g_count_ahead
      wire [PTR_W-1:0] kept = txp_count_q - {{(PTR_W - LANE_W) {1'b0}}, txp_need};
      wire [PTR_W-1:0] base = txp_load_now ? kept : txp_count_q;
      assign txp_count_next = base + txp_in_count;
    end else begin : g_count_sum
      assign txp_count_next = txp_count_q + txp_in_count - txp_taken;
    end
  endgenerate

  wire [PTR_W:0] txp_head_sum = {1'b0, txp_head_q} + {1'b0, txp_taken};
  wire [PTR_W:0] txp_tail_sum = {1'b0, txp_tail_q} + {1'b0, txp_in_count};
  wire [PTR_W-1:0] txp_head_less = txp_head_sum[PTR_W-1:0] - DEPTH_SIZED[PTR_W-1:0];
  wire [PTR_W-1:0] txp_tail_less = txp_tail_sum[PTR_W-1:0] - DEPTH_SIZED[PTR_W-1:0];
  wire [PTR_W-1:0] txp_head_next = (txp_head_sum >= DEPTH_SIZED) ?
      txp_head_less : txp_head_sum[PTR_W-1:0];
  wire [PTR_W-1:0] txp_tail_next = (txp_tail_sum >= DEPTH_SIZED) ?
      txp_tail_less : txp_tail_sum[PTR_W-1:0];

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_W:0] ENTRY_SIZED = entry;
      wire [PTR_W:0] tail = {1'b0, txp_tail_q};
      wire [PTR_W:0] offset = (ENTRY_SIZED >= tail) ? ENTRY_SIZED - tail :
          ENTRY_SIZED + DEPTH_SIZED - tail;
      wire framed_write;
      wire write = txp_f2 ? txp_f2_write[entry] : framed_write;

      // At 512 bytes every cycle writes each free entry that a beat can
      // reach, as in Format 2, so the write enables come from registers
      if (WIDE != 0) begin : g_write_wide
        wire [PTR_W:0] room = DEPTH_SIZED - {1'b0, txp_count_q};
        assign framed_write = (offset < {1'b0, S_SIZED}) && (offset < room);
      end else begin : g_write_whole
        assign framed_write = offset < {1'b0, txp_in_count};
      end
      reg     [BKD_BLOCK_BITS-1:0] block_q;
      reg     [BKD_BLOCK_BITS-1:0] block_in;
      reg                          hs_q;
      reg                          hs_in;
      integer                      source;

      always @(*) begin
        block_in = {BKD_BLOCK_BITS{1'b0}};
        hs_in    = 1'b0;
        for (source = 0; source < S; source = source + 1) begin
          if (offset == source[PTR_W:0]) begin
            block_in = txf_data_f1[source*BKD_LANE_BITS+:BKD_BLOCK_BITS];
            hs_in    = txf_hs_f1[source];
          end
        end
      end

      always @(posedge lclk) begin
        if (write) begin
          block_q <= txp_f2 ? txp_f2_block[entry*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] : block_in;
        end
      end

      // The tag is reset, unlike the block, so that an idle entry never shows a tag
      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          hs_q <= 1'b0;
        end else if (write) begin
          hs_q <= txp_f2 ? txp_f2_hs[entry] : hs_in;
        end
      end

      assign txp_fifo[entry*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = block_q;
      assign txp_fifo_hs[entry]                             = hs_q;
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txp_head_q  <= {PTR_W{1'b0}};
      txp_tail_q  <= {PTR_W{1'b0}};
      txp_count_q <= {PTR_W{1'b0}};
    end else if (!txp_run) begin
      txp_head_q  <= {PTR_W{1'b0}};
      txp_tail_q  <= {PTR_W{1'b0}};
      txp_count_q <= {PTR_W{1'b0}};
    end else begin
      txp_head_q  <= txp_head_next;
      txp_tail_q  <= txp_tail_next;
      txp_count_q <= txp_count_next;
    end
  end

  // ==========================================================================
  // Stream position
  // ==========================================================================
  // Parity windows of every N end on a multiple of 1024 data blocks, so the
  // count modulo 1024 tells when a parity slot may be near without knowing N.
  //
  // A held stream still loads its residue and the credit on its way, up to
  // DEPTH blocks and at 512 bytes three beats more. A parity slot in that
  // drain would move the grid under the held stream and leave a part beat,
  // so the hold is not taken that many data blocks ahead of a window end.
  wire [TXP_DCOUNT_W-1:0] txp_dcount_next;
  wire                    txp_wrapped_next;
  wire                    txp_near_parity;
  wire                    txp_near_hold;

  // At 512 bytes both outcomes of the load are compared ahead of it
  generate
    if (WIDE != 0) begin : g_window_ahead
      wire [TXP_DCOUNT_W*2-1:0] count;
      wire [               1:0] wrapped;
      wire [               1:0] parity;
      wire [               1:0] hold;

      genvar moved;
      for (moved = 0; moved < 2; moved = moved + 1) begin : g_case
        wire [TXP_DCOUNT_W:0] sum = {1'b0, txp_dcount_q} +
            {{(TXP_DCOUNT_W + 1 - LANE_W) {1'b0}}, txp_need & {LANE_W{moved != 0}}};
        wire at_end = (sum[TXP_DCOUNT_W-1:0] == {TXP_DCOUNT_W{1'b0}}) && wrapped[moved];
        assign count[moved*TXP_DCOUNT_W+:TXP_DCOUNT_W] = sum[TXP_DCOUNT_W-1:0];
        assign wrapped[moved] = txp_wrapped_q || sum[TXP_DCOUNT_W];
        assign parity[moved] = (sum[TXP_DCOUNT_W-1:0] >= FILL_SIZED) || at_end;
        assign hold[moved] = (sum[TXP_DCOUNT_W-1:0] >= HOLD_SIZED) || at_end;
      end

      assign txp_dcount_next = txp_load_now ? count[TXP_DCOUNT_W+:TXP_DCOUNT_W] :
          count[0+:TXP_DCOUNT_W];
      assign txp_wrapped_next = wrapped[txp_load_now];
      assign txp_near_parity = parity[txp_load_now];
      assign txp_near_hold = hold[txp_load_now];
    end else begin : g_window_sum
      wire [TXP_DCOUNT_W:0] txp_dcount_sum = {1'b0, txp_dcount_q} +
          {{(TXP_DCOUNT_W - PTR_W + 1) {1'b0}}, txp_taken};
      wire txp_window_end = (txp_dcount_next == {TXP_DCOUNT_W{1'b0}}) && txp_wrapped_next;
      assign txp_dcount_next  = txp_dcount_sum[TXP_DCOUNT_W-1:0];
      assign txp_wrapped_next = txp_wrapped_q || txp_dcount_sum[TXP_DCOUNT_W];
      assign txp_near_parity  = (txp_dcount_next >= FILL_SIZED) || txp_window_end;
      assign txp_near_hold    = (txp_dcount_next >= HOLD_SIZED) || txp_window_end;
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txp_got_q     <= 2'd0;
      txp_dcount_q  <= {TXP_DCOUNT_W{1'b0}};
      txp_wrapped_q <= 1'b0;
    end else if (!txp_run) begin
      txp_got_q     <= 2'd0;
      txp_dcount_q  <= {TXP_DCOUNT_W{1'b0}};
      txp_wrapped_q <= 1'b0;
    end else begin
      txp_got_q     <= txp_got_next;
      txp_dcount_q  <= txp_dcount_next;
      txp_wrapped_q <= txp_wrapped_next;
    end
  end

  // ==========================================================================
  // Credit, fill and pause
  // ==========================================================================
  wire             txp_valid_next = txp_load_now || (txp_valid_p1 && !txp_out_free);
  wire             txp_parity_ahead = txp_framed && par_tx_shift && txp_near_parity;
  wire             txp_hold_ahead = txp_framed && par_tx_shift && txp_near_hold;

  // The stream may pause behind any whole number of beats in the residue.
  // At 512 bytes the drain counts only the blocks left after the next beat
  // loads.
  wire             txp_on_grid_next;
  wire             txp_safe_next = txp_on_grid_next && !txp_mid_next && !txp_hold_ahead;
  wire [PTR_W-1:0] txp_behind_next;
  reg  [PTR_W-1:0] txp_behind_q;
  wire             txp_count_none;

  // A residue that is not a whole number of beats cannot leave on its own.
  // Only a parity slot changes the residue modulo S, so the fill request is
  // raised ahead of a slot that moves the grid, to cover the two beats that
  // are already on their way when the arbiter sees the request. It is also
  // raised wherever the hold is refused near a window end, so that the
  // stream runs on to a point where it may pause.
  wire             txp_fill_next = txp_run && txp_framed && (!txp_on_grid_next || txp_parity_ahead);

  // Credit at 512 bytes is two flits or one, against the free entries less
  // the blocks of the credit still on its way
  localparam integer ROOM_W = PTR_W + 2;
  localparam [ROOM_W-1:0] DEPTH_ROOM = DEPTH[ROOM_W-1:0];
  localparam [ROOM_W-1:0] S_ROOM = S[ROOM_W-1:0];
  localparam [ROOM_W-1:0] FLIT_ROOM = BKD_FLIT_BLOCKS[ROOM_W-1:0];

  reg txp_half_q;
  reg txp_half_d1_q;
  wire [ROOM_W-1:0] txp_way_blocks = (txp_credit_q ? (txp_half_q ? FLIT_ROOM : S_ROOM) :
      {ROOM_W{1'b0}}) + (txp_credit_d1_q ? (txp_half_d1_q ? FLIT_ROOM : S_ROOM) :
      {ROOM_W{1'b0}});
  wire txp_room_full;
  wire txp_room_half;

  // A residue one flit off the beat grid, once the credit on its way has
  // arrived, gets credit for one flit, so that an arbiter filling its beats
  // to the credit brings the stream back to the grid
  wire txp_one_off;

  // Withheld credits still on their way each take up to one beat out of the
  // residue, so a drain is asked for only while a whole beat remains after
  // them. The residue must also have been held for the last two cycles, so
  // that the arbiter has seen it and leaves no gap of its own among the beats
  // already on their way.
  wire [1:0] txp_gaps_ahead = {1'b0, !txp_credit_q} + {1'b0, !txp_credit_d1_q};
  reg [PTR_W-1:0] txp_drain_level;

  always @(*) begin
    case (txp_gaps_ahead)
      2'd0:    txp_drain_level = S_SIZED;
      2'd1:    txp_drain_level = S_SIZED + S_SIZED;
      default: txp_drain_level = S_SIZED + S_SIZED + S_SIZED;
    endcase
  end

  wire txp_resid_now = (WIDE != 0) ? (txp_behind_q != {PTR_W{1'b0}}) :
      (txp_count_q != {PTR_W{1'b0}});

  // At 512 bytes a half credit on its way takes half a beat out of the
  // residue, so the drain compares blocks rather than withheld credits. No
  // f1 beat passes the residue, and a beat that a half credit or a parity
  // slot shortens would leave the output short, so a drain keeps one beat
  // more behind the next load.
  localparam integer DRAIN_BLOCKS = 4 * S;
  localparam [ROOM_W-1:0] DRAIN_ROOM = DRAIN_BLOCKS[ROOM_W-1:0];
  wire txp_drain_wide;

  // At 512 bytes the residue left by each outcome of the load and of the
  // incoming beat is compared ahead of them, and the late decisions pick
  generate
    if (WIDE != 0) begin : g_credit_ahead
      localparam integer CASES = 6;

      wire    [      CASES-1:0] on_grid;
      wire    [      CASES-1:0] none;
      wire    [      CASES-1:0] full;
      wire    [      CASES-1:0] half;
      wire    [      CASES-1:0] off;
      wire    [      CASES-1:0] drain;
      wire    [PTR_W*CASES-1:0] behind;
      reg     [      PTR_W-1:0] behind_pick;
      integer                   pick_case;

      genvar outcome;
      for (outcome = 0; outcome < CASES; outcome = outcome + 1) begin : g_case
        localparam integer ADDED = ((outcome % 3) == 2) ? S :
            ((outcome % 3) == 1) ? BKD_FLIT_BLOCKS : 0;
        localparam [PTR_W-1:0] ADDED_SIZED = ADDED[PTR_W-1:0];
        wire [ PTR_W-1:0] base = (outcome >= 3) ? g_count_ahead.kept : txp_count_q;
        wire [ PTR_W-1:0] count = base + ADDED_SIZED;
        wire [ROOM_W-1:0] commit = {2'b00, count} + txp_way_blocks;
        wire [ PTR_W-1:0] left = (count > S_SIZED) ? count - S_SIZED : {PTR_W{1'b0}};
        assign on_grid[outcome]             = (count & LANE_MASK) == {PTR_W{1'b0}};
        assign none[outcome]                = count == {PTR_W{1'b0}};
        assign full[outcome]                = commit + S_ROOM <= DEPTH_ROOM;
        assign half[outcome]                = commit + FLIT_ROOM <= DEPTH_ROOM;
        assign off[outcome]                 = (commit[2:0] & LANE_MASK[2:0]) == FLIT_ROOM[2:0];
        assign drain[outcome]               = {2'b00, left} + txp_way_blocks >= DRAIN_ROOM;
        assign behind[outcome*PTR_W+:PTR_W] = left;
      end

      // The outcome taken, with no beat, a lone flit or a whole beat coming
      wire in_beat = txp_in && g_in_slots.both;
      wire in_flit = txp_in && !g_in_slots.both && txf_lanes_f1[0];
      wire in_none = !in_beat && !in_flit;
      wire [CASES-1:0] pick = {
        txp_load_now && in_beat,
        txp_load_now && in_flit,
        txp_load_now && in_none,
        !txp_load_now && in_beat,
        !txp_load_now && in_flit,
        !txp_load_now && in_none
      };

      always @(*) begin
        behind_pick = {PTR_W{1'b0}};
        for (pick_case = 0; pick_case < CASES; pick_case = pick_case + 1) begin
          behind_pick = behind_pick | ({PTR_W{pick[pick_case]}} & behind[pick_case*PTR_W+:PTR_W]);
        end
      end

      assign txp_on_grid_next = (pick & on_grid) != {CASES{1'b0}};
      assign txp_count_none   = (pick & none) != {CASES{1'b0}};
      assign txp_room_full    = (pick & full) != {CASES{1'b0}};
      assign txp_room_half    = (pick & half) != {CASES{1'b0}};
      assign txp_one_off      = (pick & off) != {CASES{1'b0}};
      assign txp_drain_wide   = (pick & drain) != {CASES{1'b0}};
      assign txp_behind_next  = behind_pick;
    end else begin : g_credit_count
      wire [ROOM_W-1:0] txp_commit = {2'b00, txp_count_next} + txp_way_blocks;
      assign txp_on_grid_next = (txp_count_next & LANE_MASK) == {PTR_W{1'b0}};
      assign txp_count_none   = txp_count_next == {PTR_W{1'b0}};
      assign txp_room_full    = txp_commit + S_ROOM <= DEPTH_ROOM;
      assign txp_room_half    = txp_commit + FLIT_ROOM <= DEPTH_ROOM;
      assign txp_one_off      = (txp_commit[2:0] & LANE_MASK[2:0]) == FLIT_ROOM[2:0];
      assign txp_drain_wide   = {2'b00, txp_behind_next} + txp_way_blocks >= DRAIN_ROOM;
      assign txp_behind_next  = txp_count_next;
    end
  endgenerate
  wire txp_drain_narrow = txp_behind_next >= txp_drain_level;
  wire txp_drain = ((WIDE != 0) ? txp_drain_wide : txp_drain_narrow) && txp_resid_now &&
      txp_resid_d1_q;

  // Below 512 bytes credit is given only while at most one beat stays in the
  // residue. The output register, that beat, the two beats the arbiter has
  // issued and the flit of a new credit then take at most one flit time plus
  // four beats, which is the stall acknowledge bound after any spell of
  // rdi_pl_trdy low. Parity slots that move the grid keep the deeper limit,
  // because the stream cannot pause before the grid returns and a part beat
  // needs the residue to ride over withheld credit.
  wire txp_room_narrow = par_tx_shift ? txp_count_next <= GRANT_SIZED : txp_count_next <= S_SIZED;
  wire txp_room = (WIDE != 0) ? txp_room_half : txp_room_narrow;

  // A flit that stops for lack of credit gets exactly the credit it still
  // needs, counting credit already on its way. An arbiter that continues a
  // flit without credit never stops inside one, so this never fires for it.
  localparam [2:0] FLIT_BEATS_SIZED = FLIT_BEATS[2:0];
  wire txp_mid_gap = txp_run && txp_framed && (txp_got_q != 2'd0) && !txp_in;
  wire txp_rescue_next = txp_mid_next && (txp_rescue_q || txp_mid_gap);
  wire [2:0] txp_owed = FLIT_BEATS_SIZED - {1'b0, txp_got_next};
  wire [2:0] txp_on_way = {2'b00, txp_credit_q} + {2'b00, txp_credit_d1_q};
  wire txp_rescue_grant = txp_rescue_next && (txp_owed > txp_on_way);

  wire txp_stall_hold_next = rdi_pl_stallreq && (txp_stall_hold_q || !txp_run || txp_safe_next);

  // Below 512 bytes a credit given inside a flit would start the next flit
  // behind the pause point at its end, so a request that can pause there
  // stops credit at once
  wire txp_stall_credit = txp_stall_hold_next || ((WIDE == 0) && rdi_pl_stallreq &&
      txp_on_grid_next && !txp_hold_ahead);

  // A held stream at 512 bytes that is left with one flit in its last beat,
  // once the credit on its way has arrived, gets credit for the flit that
  // completes the beat, because a part beat never leaves
  wire txp_half_grant = (WIDE != 0) && txp_run && txp_framed && txp_stall_hold_next &&
      !txp_on_grid_next && !txp_credit_q && !txp_credit_d1_q;
  wire txp_drained_next = !txp_run || (txp_count_none && !txp_mid_next &&
      !txp_valid_next && !txp_credit_q && !txp_credit_d1_q);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txp_credit_q     <= 1'b0;
      txp_credit_d1_q  <= 1'b0;
      txp_need_fill_q  <= 1'b0;
      txp_paused_q     <= 1'b1;
      txp_stall_hold_q <= 1'b0;
      txp_stallack_q   <= 1'b0;
      txp_rescue_q     <= 1'b0;
      txp_resid_d1_q   <= 1'b0;
      txp_behind_q     <= {PTR_W{1'b0}};
      txp_half_q       <= 1'b0;
      txp_half_d1_q    <= 1'b0;
    end else begin
      txp_rescue_q <= txp_rescue_next;
      txp_resid_d1_q <= txp_run && txp_resid_now;
      txp_behind_q <= txp_run ? txp_behind_next : {PTR_W{1'b0}};
      txp_credit_q <= txp_run && ((txp_room && !txp_drain && !txp_stall_credit) ||
          txp_rescue_grant || txp_half_grant);
      txp_half_q <= (WIDE != 0) && (txp_half_grant || !txp_room_full || txp_one_off);
      txp_credit_d1_q <= txp_credit_q;
      txp_half_d1_q <= txp_half_q;
      txp_need_fill_q <= txp_fill_next;
      txp_paused_q <= !txp_run || (txp_count_none && !txp_mid_next && !txp_valid_next);
      txp_stall_hold_q <= txp_stall_hold_next;
      txp_stallack_q <= txp_stall_hold_next && txp_drained_next;
    end
  end

  // ==========================================================================
  // Format 2
  // ==========================================================================
  wire [LANE_W-1:0] txp_f2_credit;
  wire              txp_f2_pause_req;
  wire              txp_f2_paused;
  wire              txp_f2_stallack;
  wire [ PTR_W-1:0] txp_f2_level;

  bkd_txpack_f2 #(
      .RDI_BYTES(RDI_BYTES),
      .DEPTH    (DEPTH)
  ) u_f2 (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .f2_run         (txp_f2_run),
      .txf_valid_f1   (txf_valid_f1),
      .txf_lanes_f1   (txf_lanes_f1),
      .txf_data_f1    (txf_data_f1),
      .txf_restart_f1 (txf_restart_f1),
      .txf_pds_f1     (txf_pds_f1),
      .txf_pds_hdr_f1 (txf_pds_hdr_f1),
      .txf_hs_f1      (txf_hs_f1),
      .par_tx_mask    (txp_mask),
      .out_valid      (txp_valid_p1),
      .out_free       (txp_out_free),
      .rdi_pl_stallreq(rdi_pl_stallreq),
      .f2_fifo        (txp_fifo),
      .f2_fifo_hs     (txp_fifo_hs),
      .f2_write       (txp_f2_write),
      .f2_block       (txp_f2_block),
      .f2_block_hs    (txp_f2_hs),
      .f2_load        (txp_f2_load),
      .f2_beat        (txp_f2_beat),
      .f2_beat_hs     (txp_f2_beat_hs),
      .f2_credit      (txp_f2_credit),
      .f2_pause_req   (txp_f2_pause_req),
      .f2_level       (txp_f2_level),
      .f2_paused      (txp_f2_paused),
      .f2_stallack    (txp_f2_stallack)
  );

  assign txp_credit = txp_f2 ? txp_f2_credit : !txp_credit_q ? {LANE_W{1'b0}} :
      txp_half_q ? FLIT_SIZED[LANE_W-1:0] : S_SIZED[LANE_W-1:0];
  assign txp_need_fill = txp_need_fill_q;
  assign txp_paused = txp_f2 ? txp_f2_paused : txp_paused_q;
  assign txp_pause_req = txp_f2_pause_req;
  assign txp_level = txp_f2 ? txp_f2_level : {PTR_W{1'b0}};
  assign rdi_lp_stallack = txp_f2 ? txp_f2_stallack : txp_stallack_q;

  // ==========================================================================
  // RDI output register
  // ==========================================================================
  wire txp_out_next = txp_load || (txp_valid_p1 && !txp_out_free);

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txp_valid_p1 <= 1'b0;
    end else begin
      txp_valid_p1 <= cfg_run && txp_out_next;
    end
  end

  always @(posedge lclk) begin
    if (txp_load) begin
      txp_data_p1 <= txp_out_beat;
    end
  end

  // The tag loads with the data and reads as 0 while the register is empty
  reg [S-1:0] txp_hs_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txp_hs_q <= {S{1'b0}};
    end else if (txp_load) begin
      txp_hs_q <= txp_out_hs;
    end
  end

  assign rdi_lp_valid = txp_valid_p1;
  assign rdi_lp_data  = txp_data_p1;
  assign txp_hs_p1    = txp_hs_q & {S{txp_valid_p1}};

  // ==========================================================================
  // Unused inputs
  // ==========================================================================
  // The flit count already follows txf_eof_f1, and the stream starts in the
  // first cycle of cfg_run.
  (* unused *) wire txp_unused = dp_start ^ txf_sof_f1;

endmodule
