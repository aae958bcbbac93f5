// ============================================================================
// bkd_fdi_txq.v : FDI transmit queue with header check
// ============================================================================

module bkd_fdi_txq (
    lclk,
    rst_n,
    cfg_fmt,
    lsm_tx_en,
    lsm_flush,
    lsm_clear,
    fdi_lp_valid,
    fdi_lp_lanes,
    fdi_lp_data,
    fdi_lp_protid,
    fdi_pl_ready,
    txq_count,
    txq_data,
    txq_protid,
    txq_pop,
    fdi_ue_tx_hdr,
    fdi_ue_hdr
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer WIDE = (S > BKD_FLIT_BLOCKS) ? 1 : 0;
  localparam integer SLOTS = (WIDE != 0) ? (S / BKD_FLIT_BLOCKS) : 1;
  localparam integer SLOT_LANES = (WIDE != 0) ? BKD_FLIT_BLOCKS : S;
  localparam integer QUEUE = (WIDE != 0) ? BKD_TXQ_BLOCKS_W512 : BKD_TXQ_BLOCKS;
  localparam integer IDX_W = (WIDE != 0) ? 5 : 3;
  localparam integer CNT_W = IDX_W + 1;
  localparam integer KEEP_W = IDX_W;
  localparam integer PART_W = 2;
  localparam integer SLOT_SHIFT = 2;
  localparam integer HDR_BITS = 16;
  localparam integer HDR_F3_BLOCK_OFS = (BKD_HDR_OFS_F3 % BKD_BLOCK_BYTES) * 8;
  localparam integer HDR_F3_LANE_OFS = (SLOT_LANES - 1) * BKD_BLOCK_BITS + HDR_F3_BLOCK_OFS;
  localparam integer HDR_OTHER_OFS = BKD_HDR_OFS_OTHER * 8;
  localparam integer SLOT_BITS = BKD_FLIT_BLOCKS * BKD_BLOCK_BITS;
  localparam [CNT_W-1:0] BEAT_BLOCKS = S[CNT_W-1:0];
  localparam [CNT_W-1:0] FLIT_BLOCKS = BKD_FLIT_BLOCKS[CNT_W-1:0];
  localparam [CNT_W-1:0] QUEUE_BLOCKS = QUEUE[CNT_W-1:0];
  localparam [IDX_W-1:0] BEAT_STEP = S[IDX_W-1:0];
  localparam [IDX_W:0] QUEUE_SIZED = QUEUE[IDX_W:0];
  localparam [HDR_BITS-1:0] LANE_DROP_HDR = {8'h00, BKD_PROTID_ADAPTER, 6'b000000};

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire lsm_tx_en;
  input wire lsm_flush;
  input wire lsm_clear;
  input wire fdi_lp_valid;
  input wire [S-1:0] fdi_lp_lanes;
  input wire [W-1:0] fdi_lp_data;
  input wire [2*S-1:0] fdi_lp_protid;
  output wire fdi_pl_ready;
  output wire [4:0] txq_count;
  output reg [S*BKD_BLOCK_BITS-1:0] txq_data;
  output reg [2*S-1:0] txq_protid;
  input wire [3:0] txq_pop;
  output wire fdi_ue_tx_hdr;
  output wire [HDR_BITS-1:0] fdi_ue_hdr;

  // Block and identifier of a lane picked by index
  function [BKD_BLOCK_BITS-1:0] block_at;
    input [S*BKD_BLOCK_BITS-1:0] blocks;
    input [IDX_W-1:0] index;
    integer position;
    begin
      block_at = {BKD_BLOCK_BITS{1'b0}};
      for (position = 0; position < S; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          block_at = blocks[position*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        end
      end
    end
  endfunction

  function [1:0] pid_at;
    input [2*S-1:0] pids;
    input [IDX_W-1:0] index;
    integer position;
    begin
      pid_at = 2'b00;
      for (position = 0; position < S; position = position + 1) begin
        if (index == position[IDX_W-1:0]) begin
          pid_at = pids[2*position+:2];
        end
      end
    end
  endfunction

  // Lane of the n-th set bit of a mask
  function [IDX_W-1:0] nth_lane;
    input [S-1:0] mask;
    input [IDX_W-1:0] rank;
    integer             bit_index;
    reg     [IDX_W-1:0] seen;
    begin
      nth_lane = {IDX_W{1'b0}};
      seen     = {IDX_W{1'b0}};
      for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
        if (mask[bit_index]) begin
          if (seen == rank) begin
            nth_lane = bit_index[IDX_W-1:0];
          end
          seen = seen + 1'b1;
        end
      end
    end
  endfunction

  // Number of set bits of a mask below a position
  function [IDX_W-1:0] kept_below;
    input [S-1:0] mask;
    input integer position;
    integer bit_index;
    begin
      kept_below = {IDX_W{1'b0}};
      for (bit_index = 0; bit_index < S; bit_index = bit_index + 1) begin
        if (bit_index < position) begin
          kept_below = kept_below + {{(IDX_W - 1) {1'b0}}, mask[bit_index]};
        end
      end
    end
  endfunction

  // Index of a sum of an index and a step, the queue need not be a power of two
  function [IDX_W-1:0] wrap;
    input [IDX_W:0] sum;
    begin
      wrap = (sum >= QUEUE_SIZED) ? sum[IDX_W-1:0] - QUEUE_SIZED[IDX_W-1:0] : sum[IDX_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Storage and pointers
  // --------------------------------------------------------------------------
  wire [BKD_BLOCK_BITS-1:0] fdi_tx_mem       [0:QUEUE-1];
  wire [               1:0] fdi_tx_pid       [0:QUEUE-1];

  reg  [         IDX_W-1:0] fdi_tx_rd_idx;
  reg  [         IDX_W-1:0] fdi_tx_wr_idx;
  reg  [         IDX_W-1:0] fdi_tx_cm_idx;
  reg  [         CNT_W-1:0] fdi_tx_vis;
  reg  [        PART_W-1:0] fdi_tx_part;
  reg                       fdi_tx_room;
  reg  [      HDR_BITS-1:0] fdi_tx_hdr_first;
  reg                       fdi_tx_ue;
  reg  [      HDR_BITS-1:0] fdi_tx_ue_hdr;

  // --------------------------------------------------------------------------
  // Format classes
  // --------------------------------------------------------------------------
  reg                       fdi_tx_fmt_flit;
  reg                       fdi_tx_fmt_raw;
  reg                       fdi_tx_fmt_f3;
  reg                       fdi_tx_fmt_lane;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_tx_fmt_flit <= 1'b0;
      fdi_tx_fmt_raw  <= 1'b0;
      fdi_tx_fmt_f3   <= 1'b0;
      fdi_tx_fmt_lane <= 1'b0;
    end else begin
      fdi_tx_fmt_flit <= (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
          (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
      fdi_tx_fmt_raw <= (cfg_fmt == BKD_FMT_RAW);
      fdi_tx_fmt_f3 <= (cfg_fmt == BKD_FMT_STD_END);
      fdi_tx_fmt_lane <= (cfg_fmt == BKD_FMT_68B);
    end
  end

  // Transfers written packed from the write index: Format 2 lanes, and the
  // kept flit slots of the 512-byte build
  wire fdi_tx_fmt_packed = fdi_tx_fmt_lane | ((WIDE != 0) & fdi_tx_fmt_flit);

  // --------------------------------------------------------------------------
  // Accept and header check
  // --------------------------------------------------------------------------
  assign fdi_pl_ready = fdi_tx_room & lsm_tx_en & ~lsm_flush &
      (fdi_tx_fmt_flit | fdi_tx_fmt_raw | fdi_tx_fmt_lane);

  wire fdi_tx_xfer = fdi_lp_valid & fdi_pl_ready;
  wire [CNT_W-1:0] fdi_tx_part_ext = {{(CNT_W - PART_W) {1'b0}}, fdi_tx_part};
  wire fdi_tx_last = (WIDE != 0) || ((fdi_tx_part_ext + BEAT_BLOCKS) == FLIT_BLOCKS);

  wire [HDR_BITS-1:0] fdi_tx_hdr_f3 = fdi_lp_data[HDR_F3_LANE_OFS+:HDR_BITS];
  wire [HDR_BITS-1:0] fdi_tx_hdr_start = fdi_lp_data[HDR_OTHER_OFS+:HDR_BITS];
  wire [HDR_BITS-1:0] fdi_tx_hdr_other = (fdi_tx_part == {PART_W{1'b0}}) ? fdi_tx_hdr_start :
      fdi_tx_hdr_first;
  wire [HDR_BITS-1:0] fdi_tx_hdr = fdi_tx_fmt_f3 ? fdi_tx_hdr_f3 : fdi_tx_hdr_other;

  // Header of each flit slot, checked alone. Slot 0 is the whole transfer
  // below 512 bytes, and slot 1 is valid on fdi_lp_lanes[4].
  wire [SLOTS*HDR_BITS-1:0] fdi_tx_slot_hdr;
  wire [SLOTS-1:0] fdi_tx_slot_valid;
  wire [SLOTS-1:0] fdi_tx_slot_bad;
  wire [SLOTS-1:0] fdi_tx_slot_keep;
  wire [2*S-1:0] fdi_tx_slot_pid;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam integer SLOT_OFS = slot * SLOT_BITS;
      wire [HDR_BITS-1:0] fdi_tx_hdr_here;
      if (slot == 0) begin : g_first
        assign fdi_tx_hdr_here         = fdi_tx_hdr;
        assign fdi_tx_slot_valid[slot] = 1'b1;
      end else begin : g_later
        assign fdi_tx_hdr_here = fdi_tx_fmt_f3 ?
            fdi_lp_data[SLOT_OFS+HDR_F3_LANE_OFS+:HDR_BITS] :
            fdi_lp_data[SLOT_OFS+HDR_OTHER_OFS+:HDR_BITS];
        assign fdi_tx_slot_valid[slot] = fdi_lp_lanes[slot*BKD_FLIT_BLOCKS];
      end
      assign fdi_tx_slot_hdr[slot*HDR_BITS+:HDR_BITS] = fdi_tx_hdr_here;
      assign fdi_tx_slot_bad[slot] =
          (fdi_tx_hdr_here[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO] == BKD_PROTID_ADAPTER);
      assign fdi_tx_slot_keep[slot] = fdi_tx_slot_valid[slot] & ~fdi_tx_slot_bad[slot];
      assign fdi_tx_slot_pid[2*slot*SLOT_LANES+:2*SLOT_LANES] =
          {SLOT_LANES{fdi_tx_hdr_here[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO]}};
    end
  endgenerate

  wire                fdi_tx_hdr_bad = |(fdi_tx_slot_valid & fdi_tx_slot_bad);

  wire                fdi_tx_flit_end = fdi_tx_xfer & fdi_tx_fmt_flit & fdi_tx_last;
  wire                fdi_tx_drop = fdi_tx_flit_end & fdi_tx_hdr_bad;
  wire                fdi_tx_commit_flit = fdi_tx_flit_end & (|fdi_tx_slot_keep);
  wire                fdi_tx_commit_raw = fdi_tx_xfer & fdi_tx_fmt_raw;

  // The first failing slot gives the logged header
  wire [HDR_BITS-1:0] fdi_tx_drop_hdr;

  generate
    if (SLOTS > 1) begin : g_drop_hdr_slots
      assign fdi_tx_drop_hdr = fdi_tx_slot_bad[0] ? fdi_tx_slot_hdr[0+:HDR_BITS] :
          fdi_tx_slot_hdr[HDR_BITS+:HDR_BITS];
    end else begin : g_drop_hdr_one
      assign fdi_tx_drop_hdr = fdi_tx_slot_hdr;
    end
  endgenerate

  // Format 2 lanes, an adapter identifier drops its lane
  wire [S-1:0] fdi_tx_lane_bad;
  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane_check
      assign fdi_tx_lane_bad[lane] = (fdi_lp_protid[2*lane+:2] == BKD_PROTID_ADAPTER);
    end
  endgenerate

  wire [     S-1:0] fdi_tx_lane_keep = fdi_lp_lanes & ~fdi_tx_lane_bad;
  wire [KEEP_W-1:0] fdi_tx_keep_count;
  wire [ IDX_W-1:0] fdi_tx_lane_step;

  generate
    if (WIDE != 0) begin : g_keep_wide
      wire [       2:0] fdi_tx_keep_low;
      wire [       2:0] fdi_tx_keep_high;
      wire [KEEP_W-1:0] fdi_tx_slot_blocks;

      bkd_popcount #(
          .WIDTH(S / 2)
      ) u_keep_low (
          .bits (fdi_tx_lane_keep[S/2-1:0]),
          .count(fdi_tx_keep_low)
      );

      bkd_popcount #(
          .WIDTH(S / 2)
      ) u_keep_high (
          .bits (fdi_tx_lane_keep[S-1:S/2]),
          .count(fdi_tx_keep_high)
      );

      assign fdi_tx_keep_count = {1'b0, fdi_tx_keep_low} + {1'b0, fdi_tx_keep_high};
      assign fdi_tx_slot_blocks = (fdi_tx_slot_keep == 2'b11) ? BEAT_BLOCKS[KEEP_W-1:0] :
          (fdi_tx_slot_keep != 2'b00) ? FLIT_BLOCKS[KEEP_W-1:0] : {KEEP_W{1'b0}};
      assign fdi_tx_lane_step = fdi_tx_fmt_lane ? fdi_tx_keep_count : fdi_tx_slot_blocks;
    end else begin : g_keep_narrow
      bkd_popcount #(
          .WIDTH(S)
      ) u_keep_count (
          .bits (fdi_tx_lane_keep),
          .count(fdi_tx_keep_count)
      );

      assign fdi_tx_lane_step = fdi_tx_keep_count;
    end
  endgenerate

  wire fdi_tx_commit_lane = fdi_tx_xfer & fdi_tx_fmt_lane;
  wire fdi_tx_drop_lane = fdi_tx_commit_lane & (|(fdi_lp_lanes & fdi_tx_lane_bad));
  wire fdi_tx_commit_packed = fdi_tx_xfer & fdi_tx_fmt_packed;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  wire [CNT_W-1:0] fdi_tx_pop;
  wire [CNT_W-1:0] fdi_tx_added = fdi_tx_commit_packed ? {1'b0, fdi_tx_lane_step} :
      fdi_tx_commit_flit ? FLIT_BLOCKS :
      fdi_tx_commit_raw ? BEAT_BLOCKS : {CNT_W{1'b0}};
  wire [CNT_W-1:0] fdi_tx_vis_next = fdi_tx_vis - fdi_tx_pop + fdi_tx_added;
  wire [PART_W-1:0] fdi_tx_part_next = (fdi_tx_xfer & fdi_tx_fmt_flit & ~fdi_tx_last) ?
      fdi_tx_part + BEAT_BLOCKS[PART_W-1:0] : (fdi_tx_xfer ? {PART_W{1'b0}} : fdi_tx_part);

  generate
    if (WIDE != 0) begin : g_port_wide
      (* unused *) wire fdi_tx_vis_unused = fdi_tx_vis[CNT_W-1];
      assign fdi_tx_pop = {{(CNT_W - 4) {1'b0}}, txq_pop};
      assign txq_count  = fdi_tx_vis[4:0];
    end else begin : g_port_narrow
      (* unused *) wire fdi_tx_pop_unused = txq_pop[3];
      assign fdi_tx_pop = {1'b0, txq_pop[CNT_W-2:0]};
      assign txq_count  = {1'b0, fdi_tx_vis};
    end
  endgenerate

  // Flush
  // Flits start on 4-block boundaries in the 256-byte formats. A read index
  // off a boundary means that the arbiter has sent the first beats of a flit
  // and will send the rest without asking again, so a flush keeps that rest
  // visible and drops the unstarted flits at the next boundary. A part flit
  // stays in place. Room is set during the flush, while ready is 0, and is
  // counted again from the cycle after it.
  // The read index after every pop is formed from the register alone, and the
  // late pop only selects one
  reg     [IDX_W-1:0] fdi_tx_rd_step;
  integer             step;

  always @(*) begin
    fdi_tx_rd_step = fdi_tx_rd_idx;
    for (step = 1; step <= S; step = step + 1) begin
      if (txq_pop == step[3:0]) begin
        fdi_tx_rd_step = wrap({1'b0, fdi_tx_rd_idx} + step[IDX_W:0]);
      end
    end
  end

  wire [PART_W-1:0] fdi_tx_rd_ofs = fdi_tx_rd_step[PART_W-1:0];
  wire              fdi_tx_started = fdi_tx_fmt_flit & (fdi_tx_rd_ofs != {PART_W{1'b0}});
  wire [ CNT_W-1:0] fdi_tx_rest = FLIT_BLOCKS - {{(CNT_W - PART_W) {1'b0}}, fdi_tx_rd_ofs};

  // The dropped flits still lie between the started flit and the commit index,
  // so the read index skips them once the started flit has gone and they count
  // as used until then. Only 64 and 128 bytes take a flit over several beats.
  wire [ IDX_W-1:0] fdi_tx_rd_next;
  wire [ IDX_W-1:0] fdi_tx_gap_left;

  generate
    if (BKD_FLIT_BLOCKS > S) begin : g_gap
      reg [IDX_W-1:0] fdi_tx_gap;
      wire [IDX_W-1:0] fdi_tx_rest_idx = fdi_tx_rest[IDX_W-1:0];
      wire fdi_tx_gap_take = (fdi_tx_gap != {IDX_W{1'b0}}) & (fdi_tx_rd_ofs == {PART_W{1'b0}});

      assign fdi_tx_rd_next  = fdi_tx_gap_take ? (fdi_tx_rd_step + fdi_tx_gap) : fdi_tx_rd_step;
      assign fdi_tx_gap_left = fdi_tx_gap_take ? {IDX_W{1'b0}} : fdi_tx_gap;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          fdi_tx_gap <= {IDX_W{1'b0}};
        end else if (lsm_clear) begin
          fdi_tx_gap <= {IDX_W{1'b0}};
        end else if (lsm_flush) begin
          fdi_tx_gap <= fdi_tx_started ? (fdi_tx_cm_idx - fdi_tx_rd_step - fdi_tx_rest_idx) :
              {IDX_W{1'b0}};
        end else begin
          fdi_tx_gap <= fdi_tx_gap_left;
        end
      end
    end else begin : g_no_gap
      assign fdi_tx_rd_next  = fdi_tx_rd_step;
      assign fdi_tx_gap_left = {IDX_W{1'b0}};
    end
  endgenerate

  wire [CNT_W-1:0] fdi_tx_used_next = fdi_tx_vis_next +
      {{(CNT_W - PART_W) {1'b0}}, fdi_tx_part_next} + {1'b0, fdi_tx_gap_left};
  // Ready asks for a whole beat of room after the pop of this cycle. At 512
  // bytes a Format 2 pop of seven lanes leaves nine, so the queue holds three
  // beats there, or a saturated stack would miss a transfer and run down to
  // one lane.
  wire fdi_tx_room_next = (QUEUE_BLOCKS - fdi_tx_used_next) >= BEAT_BLOCKS;
  wire [IDX_W-1:0] fdi_tx_wr_packed = wrap({1'b0, fdi_tx_wr_idx} + {1'b0, fdi_tx_lane_step});
  wire [IDX_W-1:0] fdi_tx_wr_beat = wrap({1'b0, fdi_tx_wr_idx} + {1'b0, BEAT_STEP});

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_tx_rd_idx <= {IDX_W{1'b0}};
      fdi_tx_wr_idx <= {IDX_W{1'b0}};
      fdi_tx_cm_idx <= {IDX_W{1'b0}};
      fdi_tx_vis    <= {CNT_W{1'b0}};
      fdi_tx_part   <= {PART_W{1'b0}};
      fdi_tx_room   <= 1'b0;
    end else if (lsm_clear) begin
      fdi_tx_rd_idx <= {IDX_W{1'b0}};
      fdi_tx_wr_idx <= {IDX_W{1'b0}};
      fdi_tx_cm_idx <= {IDX_W{1'b0}};
      fdi_tx_vis    <= {CNT_W{1'b0}};
      fdi_tx_part   <= {PART_W{1'b0}};
      fdi_tx_room   <= 1'b1;
    end else if (lsm_flush) begin
      fdi_tx_rd_idx <= fdi_tx_started ? fdi_tx_rd_next : fdi_tx_cm_idx;
      fdi_tx_vis    <= fdi_tx_started ? fdi_tx_rest : {CNT_W{1'b0}};
      fdi_tx_room   <= 1'b1;
    end else begin
      fdi_tx_rd_idx <= fdi_tx_rd_next;
      if (fdi_tx_commit_packed) begin
        fdi_tx_wr_idx <= fdi_tx_wr_packed;
      end else if (fdi_tx_drop) begin
        fdi_tx_wr_idx <= fdi_tx_cm_idx;
      end else if (fdi_tx_xfer) begin
        fdi_tx_wr_idx <= fdi_tx_wr_beat;
      end
      if (fdi_tx_commit_packed) begin
        fdi_tx_cm_idx <= fdi_tx_wr_packed;
      end else if (fdi_tx_commit_flit | fdi_tx_commit_raw) begin
        fdi_tx_cm_idx <= fdi_tx_wr_beat;
      end
      fdi_tx_vis  <= fdi_tx_vis_next;
      fdi_tx_part <= fdi_tx_part_next;
      fdi_tx_room <= fdi_tx_room_next;
    end
  end

  // --------------------------------------------------------------------------
  // Header of the flit start, and the drop report
  // --------------------------------------------------------------------------
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_tx_hdr_first <= {HDR_BITS{1'b0}};
      fdi_tx_ue        <= 1'b0;
      fdi_tx_ue_hdr    <= {HDR_BITS{1'b0}};
    end else begin
      if (fdi_tx_xfer && (fdi_tx_part == {PART_W{1'b0}})) begin
        fdi_tx_hdr_first <= fdi_tx_hdr_start;
      end
      fdi_tx_ue <= fdi_tx_drop | fdi_tx_drop_lane;
      if (fdi_tx_drop) begin
        fdi_tx_ue_hdr <= fdi_tx_drop_hdr;
      end else if (fdi_tx_drop_lane) begin
        fdi_tx_ue_hdr <= LANE_DROP_HDR;
      end
    end
  end

  assign fdi_ue_tx_hdr = fdi_tx_ue;
  assign fdi_ue_hdr    = fdi_tx_ue_hdr;

  // --------------------------------------------------------------------------
  // Write lanes
  // --------------------------------------------------------------------------
  // Entry e is written from class e mod S. The 256-byte formats write aligned
  // beats, so class c takes lane c. Format 2 writes the kept lanes packed from
  // the write index, so class c takes the kept lane of rank (c - index) mod S.
  // At 512 bytes the kept flit slots are packed the same way, four blocks each.
  wire [BKD_BLOCK_BITS-1:0] fdi_tx_class_data[0:S-1];
  wire [1:0] fdi_tx_class_pid[0:S-1];
  wire [           2*S-1:0] fdi_tx_pid_source = ((WIDE != 0) && fdi_tx_fmt_flit) ?
      fdi_tx_slot_pid : fdi_lp_protid;

  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_class
      localparam [IDX_W-1:0] CLASS = lane;
      localparam [IDX_W-1:0] CLASS_MASK = BEAT_STEP - 1'b1;
      wire [IDX_W-1:0] fdi_tx_rank = (CLASS - fdi_tx_wr_idx) & CLASS_MASK;
      if (WIDE != 0) begin : g_src_wide
        // The source lane is picked one-hot, each lane comparing the kept
        // lanes or slots below it with the rank, so no lane index is encoded
        // and decoded again on the way from the identifiers to the data.
        localparam [IDX_W-1:0] SLOT_MASK = FLIT_BLOCKS[IDX_W-1:0] - 1'b1;
        wire [IDX_W-1:0] fdi_tx_slot_rank = fdi_tx_rank >> SLOT_SHIFT;
        wire [IDX_W-1:0] fdi_tx_block_rank = fdi_tx_rank & SLOT_MASK;
        wire [    S-1:0] fdi_tx_slot_wide = {{(S - SLOTS) {1'b0}}, fdi_tx_slot_keep};
        wire [    S-1:0] fdi_tx_hit;
        genvar source;

        for (source = 0; source < S; source = source + 1) begin : g_source
          localparam integer SOURCE_SLOT = source / BKD_FLIT_BLOCKS;
          localparam [31:0] SOURCE_WORD = source % BKD_FLIT_BLOCKS;
          localparam [IDX_W-1:0] SOURCE_BLOCK = SOURCE_WORD[IDX_W-1:0];
          wire fdi_tx_lane_hit = fdi_tx_lane_keep[source] & (kept_below(
              fdi_tx_lane_keep, source
          ) == fdi_tx_rank);
          wire fdi_tx_slot_hit = fdi_tx_slot_keep[SOURCE_SLOT] & (kept_below(
              fdi_tx_slot_wide, SOURCE_SLOT
          ) == fdi_tx_slot_rank) & (SOURCE_BLOCK == fdi_tx_block_rank);
          assign fdi_tx_hit[source] = fdi_tx_fmt_lane ? fdi_tx_lane_hit :
              fdi_tx_fmt_flit ? fdi_tx_slot_hit : (source == lane);
        end

        reg     [BKD_BLOCK_BITS-1:0] fdi_tx_pick;
        reg     [               1:0] fdi_tx_pick_pid;
        integer                      pick_lane;

        always @(*) begin
          fdi_tx_pick     = {BKD_BLOCK_BITS{1'b0}};
          fdi_tx_pick_pid = 2'b00;
          for (pick_lane = 0; pick_lane < S; pick_lane = pick_lane + 1) begin
            fdi_tx_pick = fdi_tx_pick | ({BKD_BLOCK_BITS{fdi_tx_hit[pick_lane]}} &
                fdi_lp_data[pick_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]);
            fdi_tx_pick_pid = fdi_tx_pick_pid |
                ({2{fdi_tx_hit[pick_lane]}} & fdi_tx_pid_source[2*pick_lane+:2]);
          end
        end

        assign fdi_tx_class_data[lane] = fdi_tx_pick;
        assign fdi_tx_class_pid[lane]  = fdi_tx_pick_pid;
      end else begin : g_src_narrow
        wire [IDX_W-1:0] fdi_tx_src = fdi_tx_fmt_lane ? nth_lane(
            fdi_tx_lane_keep, fdi_tx_rank
        ) : CLASS;
        assign fdi_tx_class_data[lane] = block_at(fdi_lp_data, fdi_tx_src);
        assign fdi_tx_class_pid[lane]  = pid_at(fdi_tx_pid_source, fdi_tx_src);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Block storage
  // --------------------------------------------------------------------------
  // Below 512 bytes the identifier of a flit is known at its last transfer and
  // is written into its four entries then
  genvar entry;
  generate
    for (entry = 0; entry < QUEUE; entry = entry + 1) begin : g_entry
      localparam [IDX_W-1:0] ENTRY = entry;
      localparam integer LANE = entry % S;
      wire [IDX_W-1:0] fdi_tx_wr_ofs;
      if (QUEUE == (1 << IDX_W)) begin : g_ofs_pow2
        assign fdi_tx_wr_ofs = ENTRY - fdi_tx_wr_idx;
      end else begin : g_ofs_wrap
        assign fdi_tx_wr_ofs = (ENTRY >= fdi_tx_wr_idx) ? ENTRY - fdi_tx_wr_idx :
            ENTRY + QUEUE_SIZED[IDX_W-1:0] - fdi_tx_wr_idx;
      end
      wire [IDX_W-1:0] fdi_tx_cm_ofs = ENTRY - fdi_tx_cm_idx;
      // Every entry within a beat of the write index is written on a
      // transfer, also past the kept lanes. Ready stands for a whole beat of
      // room, so those entries are free, and the count of kept lanes stays
      // off the enables.
      wire fdi_tx_wr_here = fdi_tx_xfer & ({1'b0, fdi_tx_wr_ofs} < {1'b0, BEAT_STEP});
      wire fdi_tx_cm_here = fdi_tx_commit_flit & (WIDE == 0) &
          (fdi_tx_cm_ofs < FLIT_BLOCKS[IDX_W-1:0]);
      reg [BKD_BLOCK_BITS-1:0] fdi_tx_block;
      reg [1:0] fdi_tx_block_pid;

      always @(posedge lclk) begin
        if (fdi_tx_wr_here) begin
          fdi_tx_block <= fdi_tx_class_data[LANE];
        end
        if (fdi_tx_cm_here) begin
          fdi_tx_block_pid <= fdi_tx_hdr[BKD_HB0_PROTID_HI:BKD_HB0_PROTID_LO];
        end else if (fdi_tx_wr_here && (fdi_tx_fmt_packed || !fdi_tx_fmt_flit)) begin
          fdi_tx_block_pid <= fdi_tx_class_pid[LANE];
        end
      end

      assign fdi_tx_mem[entry] = fdi_tx_block;
      assign fdi_tx_pid[entry] = fdi_tx_block_pid;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Head of the queue
  // --------------------------------------------------------------------------
  generate
    if (QUEUE == (1 << IDX_W)) begin : g_head_pow2
      integer head_lane;
      always @(*) begin
        for (head_lane = 0; head_lane < S; head_lane = head_lane + 1) begin
          txq_data[head_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
              fdi_tx_mem[wrap({1'b0, fdi_tx_rd_idx}+head_lane[IDX_W:0])];
          txq_protid[2*head_lane+:2] = fdi_tx_pid[wrap({1'b0, fdi_tx_rd_idx}+head_lane[IDX_W:0])];
        end
      end
    end else begin : g_head_split
      // The 24 entries are read as 16 and 8, and the top index bit picks the
      // upper 8, so no read index passes the end of either part
      localparam integer LOWER = 1 << (IDX_W - 1);
      localparam integer UPPER = QUEUE - LOWER;
      localparam integer UPPER_W = $clog2(UPPER);
      wire [BKD_BLOCK_BITS-1:0] fdi_tx_mem_upper[0:UPPER-1];
      wire [               1:0] fdi_tx_pid_upper[0:UPPER-1];

      for (entry = 0; entry < UPPER; entry = entry + 1) begin : g_upper
        assign fdi_tx_mem_upper[entry] = fdi_tx_mem[LOWER+entry];
        assign fdi_tx_pid_upper[entry] = fdi_tx_pid[LOWER+entry];
      end

      for (lane = 0; lane < S; lane = lane + 1) begin : g_head
        localparam [IDX_W:0] LANE_STEP = lane;
        wire [  IDX_W-1:0] fdi_tx_head_idx = wrap({1'b0, fdi_tx_rd_idx} + LANE_STEP);
        wire               fdi_tx_head_upper = fdi_tx_head_idx[IDX_W-1];
        wire [UPPER_W-1:0] fdi_tx_head_high = fdi_tx_head_idx[UPPER_W-1:0];
        wire [  IDX_W-1:0] fdi_tx_head_low = {1'b0, fdi_tx_head_idx[IDX_W-2:0]};

        always @(*) begin
          txq_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = fdi_tx_head_upper ?
              fdi_tx_mem_upper[fdi_tx_head_high] : fdi_tx_mem[fdi_tx_head_low];
          txq_protid[2*lane+:2] = fdi_tx_head_upper ? fdi_tx_pid_upper[fdi_tx_head_high] :
              fdi_tx_pid[fdi_tx_head_low];
        end
      end
    end
  endgenerate

endmodule
