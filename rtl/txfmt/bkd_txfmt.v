// ============================================================================
// bkd_txfmt.v : flit header and CRC insertion
// ============================================================================

module bkd_txfmt (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    lsm_session,
    cfg_run,
    dp_start,
    arb_valid_a1,
    arb_lanes_a1,
    arb_data_a1,
    arb_kind_a1,
    arb_stack_a1,
    arb_protid_a1,
    arb_seq_a1,
    arb_sof_a1,
    arb_eof_a1,
    arb_explicit_a1,
    arb_hs_a1,
    arb_pds_a1,
    arb_pds_seq_a1,
    arb_restart_a1,
    rxs_ack_pend,
    rxs_nak_sched,
    rxs_good_seq,
    txf_ack_sent,
    txf_nak_sent_cnt,
    txf_valid_f1,
    txf_lanes_f1,
    txf_data_f1,
    txf_sof_f1,
    txf_eof_f1,
    txf_restart_f1,
    txf_pds_f1,
    txf_pds_hdr_f1,
    txf_hs_f1
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer BEAT_BITS = S * BKD_BLOCK_BITS;
  localparam integer CRC_BITS = 16;
  localparam integer HDR_BITS = 16;
  localparam integer BLK_W = 2;
  localparam integer PAD_BITS = BKD_LANE_BITS - BKD_BLOCK_BITS;
  localparam integer SLOTS = (S > BKD_FLIT_BLOCKS) ? S / BKD_FLIT_BLOCKS : 1;
  localparam integer SLOT_LANES = S / SLOTS;
  localparam integer BEATS = (S > BKD_FLIT_BLOCKS) ? 1 : BKD_FLIT_BLOCKS / S;
  localparam integer LAST_BEAT_NUM = BEATS - 1;
  localparam [BLK_W-1:0] LAST_BEAT = LAST_BEAT_NUM[BLK_W-1:0];

  // Byte positions within the block that holds them
  localparam integer HDR_F3_BYTE = BKD_HDR_OFS_F3 % BKD_BLOCK_BYTES;
  localparam integer HDR_LEAD_BYTE = BKD_HDR_OFS_OTHER % BKD_BLOCK_BYTES;
  localparam integer F34_CRC0_BYTE = BKD_F34_CRC0_OFS % BKD_BLOCK_BYTES;
  localparam integer F34_CRC1_BYTE = BKD_F34_CRC1_OFS % BKD_BLOCK_BYTES;
  localparam integer F56_CRC0_BYTE = BKD_F56_CRC0_OFS % BKD_BLOCK_BYTES;
  localparam integer F56_CRC1_BYTE = BKD_F56_CRC1_OFS % BKD_BLOCK_BYTES;
  localparam integer F34_LAST_BYTE = BKD_F34_CRC0_OFS % BKD_BLOCK_BYTES - 1;
  localparam integer F56_LAST_BYTE = BKD_F56_CRC0_OFS % BKD_BLOCK_BYTES - 1;

  // Blocks that hold the header and the CRCs
  localparam integer BLK_HDR_F3_NUM = BKD_HDR_OFS_F3 / BKD_BLOCK_BYTES;
  localparam integer BLK_HDR_LEAD_NUM = BKD_HDR_OFS_OTHER / BKD_BLOCK_BYTES;
  localparam integer BLK_F34_CRC_NUM = BKD_F34_CRC0_OFS / BKD_BLOCK_BYTES;
  localparam integer BLK_F56_CRC0_NUM = BKD_F56_CRC0_OFS / BKD_BLOCK_BYTES;
  localparam integer BLK_F56_CRC1_NUM = BKD_F56_CRC1_OFS / BKD_BLOCK_BYTES;
  localparam [BLK_W-1:0] BLK_HDR_F3 = BLK_HDR_F3_NUM[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_HDR_LEAD = BLK_HDR_LEAD_NUM[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_F34_CRC = BLK_F34_CRC_NUM[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_F56_CRC0 = BLK_F56_CRC0_NUM[BLK_W-1:0];
  localparam [BLK_W-1:0] BLK_F56_CRC1 = BLK_F56_CRC1_NUM[BLK_W-1:0];

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire [1:0] lsm_session;
  input wire cfg_run;
  input wire dp_start;
  input wire arb_valid_a1;
  input wire [S-1:0] arb_lanes_a1;
  input wire [S*BKD_BLOCK_BITS-1:0] arb_data_a1;
  input wire [2*S-1:0] arb_kind_a1;
  input wire [S-1:0] arb_stack_a1;
  input wire [2*S-1:0] arb_protid_a1;
  input wire [8*S-1:0] arb_seq_a1;
  input wire arb_sof_a1;
  input wire arb_eof_a1;
  input wire [S-1:0] arb_explicit_a1;
  input wire [S-1:0] arb_hs_a1;
  input wire arb_pds_a1;
  input wire [7:0] arb_pds_seq_a1;
  input wire arb_restart_a1;
  input wire rxs_ack_pend;
  input wire rxs_nak_sched;
  input wire [7:0] rxs_good_seq;
  output wire txf_ack_sent;
  output wire [3:0] txf_nak_sent_cnt;
  output wire txf_valid_f1;
  output wire [S-1:0] txf_lanes_f1;
  output wire [S*BKD_LANE_BITS-1:0] txf_data_f1;
  output wire txf_sof_f1;
  output wire txf_eof_f1;
  output wire txf_restart_f1;
  output wire txf_pds_f1;
  output wire [15:0] txf_pds_hdr_f1;
  output wire [S-1:0] txf_hs_f1;

  // --------------------------------------------------------------------------
  // Byte masks
  // --------------------------------------------------------------------------
  function automatic [BKD_BLOCK_BITS-1:0] byte_span;
    input integer first;
    input integer last;
    integer index;
    begin
      byte_span = {BKD_BLOCK_BITS{1'b0}};
      for (index = first; index <= last; index = index + 1) begin
        byte_span[index*8+:8] = 8'hff;
      end
    end
  endfunction

  // Next number in the 1 to 255 cycle
  function automatic [7:0] seq_inc;
    input [7:0] seq;
    begin
      seq_inc = (seq == BKD_SEQ_LAST) ? BKD_SEQ_FIRST : seq + 1'b1;
    end
  endfunction

  localparam [BKD_BLOCK_BITS-1:0] KEEP_ALL = {BKD_BLOCK_BITS{1'b1}};
  localparam [BKD_BLOCK_BITS-1:0] KEEP_F3_HDR = byte_span(
      0, HDR_F3_BYTE - 1
  ) | byte_span(
      HDR_F3_BYTE + 2, F34_LAST_BYTE
  );
  localparam [BKD_BLOCK_BITS-1:0] KEEP_F34_CRC = byte_span(0, F34_LAST_BYTE);
  localparam [BKD_BLOCK_BITS-1:0] KEEP_LEAD_HDR = byte_span(HDR_LEAD_BYTE + 2, BKD_BLOCK_BYTES - 1);
  localparam [BKD_BLOCK_BITS-1:0] KEEP_F56_CRC = byte_span(0, F56_LAST_BYTE);

  // --------------------------------------------------------------------------
  // Format and beat position
  // --------------------------------------------------------------------------
  reg txf_fmt_f3;
  reg txf_fmt_f56;
  reg txf_fmt_flit;
  reg txf_fmt_raw;
  reg txf_fmt_lane;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txf_fmt_f3   <= 1'b0;
      txf_fmt_f56  <= 1'b0;
      txf_fmt_flit <= 1'b0;
      txf_fmt_raw  <= 1'b0;
      txf_fmt_lane <= 1'b0;
    end else begin
      txf_fmt_f3 <= (cfg_fmt == BKD_FMT_STD_END);
      txf_fmt_f56 <= (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
      txf_fmt_flit <= (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
          (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
      txf_fmt_raw <= (cfg_fmt == BKD_FMT_RAW);
      txf_fmt_lane <= (cfg_fmt == BKD_FMT_68B);
    end
  end

  reg [BLK_W-1:0] txf_next_beat;
  reg [CRC_BITS-1:0] txf_acc0;
  reg [CRC_BITS-1:0] txf_acc1;
  reg txf_prev_expl;
  reg [7:0] txf_prev_seq;

  wire txf_beat_valid = arb_valid_a1 & cfg_run & txf_fmt_flit;
  wire [BLK_W-1:0] txf_beat = arb_sof_a1 ? {BLK_W{1'b0}} : txf_next_beat;
  wire [BLK_W-1:0] txf_hdr_blk = txf_fmt_f3 ? BLK_HDR_F3 : BLK_HDR_LEAD;

  // --------------------------------------------------------------------------
  // Slot headers
  // --------------------------------------------------------------------------
  // A 512-byte beat carries a flit in each slot, and the header rules run over
  // the slots in order as they run over Format 2 lanes.
  //
  // rxs_ack_pend still shows an Ack that went out in the previous cycle, so it
  // is masked for one cycle to avoid a second implicit flit for it.
  wire txf_pend = rxs_ack_pend & ~txf_ack_sent;
  wire [1:0] txf_ack_cmd = rxs_nak_sched ? BKD_CMD_NAK : BKD_CMD_ACK;
  wire [BLK_W-1:0] txf_hdr_at = (S >= 4) ? {BLK_W{1'b0}} : (S == 2) ? {1'b0, txf_hdr_blk[1]} :
      txf_hdr_blk;
  wire txf_hdr_beat = txf_beat_valid & (txf_hdr_at == txf_beat);

  reg [SLOTS*HDR_BITS-1:0] txf_slot_hdr;
  reg [SLOTS*HDR_BITS-1:0] txf_slot_hdr_expl;
  reg [SLOTS*HDR_BITS-1:0] txf_slot_hdr_ack;
  reg [SLOTS-1:0] txf_slot_used;
  reg [SLOTS-1:0] txf_slot_on;
  reg [SLOTS-1:0] txf_slot_carry;
  reg [SLOTS-1:0] txf_slot_hs;
  reg txf_slot_expl_out;
  reg [7:0] txf_slot_seq_out;

  integer hdr_slot;
  reg slot_expl;
  reg [7:0] slot_prev_seq;
  reg slot_pend;
  reg [1:0] slot_kind;
  reg slot_nop;
  reg slot_payload;
  reg slot_implicit;
  reg [7:0] slot_seq;
  reg [7:0] slot_hdr_seq;
  reg [7:0] slot_expl_seq;
  reg [7:0] slot_ack_seq;
  reg [1:0] slot_cmd;
  reg [1:0] slot_protid;
  reg slot_stack_bit;
  reg slot_session;

  always @(*) begin
    slot_expl     = txf_prev_expl;
    slot_prev_seq = txf_prev_seq;
    slot_pend     = txf_pend;
    for (hdr_slot = 0; hdr_slot < SLOTS; hdr_slot = hdr_slot + 1) begin
      txf_slot_used[hdr_slot] = (hdr_slot == 0) || arb_lanes_a1[hdr_slot*SLOT_LANES];
      txf_slot_on[hdr_slot] = txf_hdr_beat & txf_slot_used[hdr_slot];
      slot_kind = arb_kind_a1[2*hdr_slot*SLOT_LANES+:2];
      slot_nop = (slot_kind == BKD_KIND_NOP);
      slot_payload = (slot_kind == BKD_KIND_NEW) || (slot_kind == BKD_KIND_REPLAY);
      slot_seq = arb_seq_a1[8*hdr_slot*SLOT_LANES+:8];
      slot_implicit = slot_expl & (slot_seq == seq_inc(slot_prev_seq)) &
          slot_pend & ~arb_explicit_a1[hdr_slot*SLOT_LANES];
      txf_slot_carry[hdr_slot] = cfg_retry & (slot_nop | slot_implicit);
      slot_cmd = txf_slot_carry[hdr_slot] ? txf_ack_cmd : BKD_CMD_EXPLICIT;
      slot_session = ~slot_nop & lsm_session[arb_stack_a1[hdr_slot*SLOT_LANES]];
      slot_hdr_seq = ~cfg_retry ? {7'd0, slot_session} :
          txf_slot_carry[hdr_slot] ? rxs_good_seq : slot_seq;
      slot_protid = slot_nop ? BKD_PROTID_ADAPTER : arb_protid_a1[2*hdr_slot*SLOT_LANES+:2];
      slot_stack_bit = slot_nop ? arb_hs_a1[hdr_slot*SLOT_LANES] :
          arb_stack_a1[hdr_slot*SLOT_LANES];
      txf_slot_hs[hdr_slot] = txf_beat_valid & txf_slot_used[hdr_slot] & slot_nop &
          arb_hs_a1[hdr_slot*SLOT_LANES];
      txf_slot_hdr[hdr_slot*HDR_BITS+:HDR_BITS] = {
        2'b00, slot_cmd, slot_hdr_seq[3:0], slot_protid, slot_stack_bit, 1'b0, slot_hdr_seq[7:4]
      };
      slot_expl_seq = ~cfg_retry ? {7'd0, slot_session} : slot_seq;
      slot_ack_seq = ~cfg_retry ? {7'd0, slot_session} : rxs_good_seq;
      txf_slot_hdr_expl[hdr_slot*HDR_BITS+:HDR_BITS] = {
        2'b00,
        BKD_CMD_EXPLICIT,
        slot_expl_seq[3:0],
        slot_protid,
        slot_stack_bit,
        1'b0,
        slot_expl_seq[7:4]
      };
      txf_slot_hdr_ack[hdr_slot*HDR_BITS+:HDR_BITS] = {
        2'b00, txf_ack_cmd, slot_ack_seq[3:0], slot_protid, slot_stack_bit, 1'b0, slot_ack_seq[7:4]
      };

      // One header with the command clears the pending Ack for later slots
      if (txf_slot_on[hdr_slot] && txf_slot_carry[hdr_slot]) begin
        slot_pend = 1'b0;
      end
      if (txf_slot_on[hdr_slot] && slot_payload) begin
        slot_expl     = ~slot_implicit;
        slot_prev_seq = slot_seq;
      end
    end
    txf_slot_expl_out = slot_expl;
    txf_slot_seq_out  = slot_prev_seq;
  end

  // --------------------------------------------------------------------------
  // Header contribution to the CRC
  // --------------------------------------------------------------------------
  // The header enters the CRC through a separate 16-bit term, so the Ack and
  // sequence decision stays off the XOR trees of the data blocks. The term is
  // formed for both headers a slot can take and then selected.
  wire [SLOTS*CRC_BITS-1:0] txf_slot_hdr_crc;
  wire                      txf_hdr_msg = txf_hdr_blk[1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_hdr_crc
      wire [2*HDR_BITS-1:0] hdr_pair = {
        txf_slot_hdr_ack[slot*HDR_BITS+:HDR_BITS], txf_slot_hdr_expl[slot*HDR_BITS+:HDR_BITS]
      };
      wire [2*CRC_BITS-1:0] crc_pair;
      genvar choice;

      for (choice = 0; choice < 2; choice = choice + 1) begin : g_choice
        wire [HDR_BITS-1:0] hdr = hdr_pair[choice*HDR_BITS+:HDR_BITS];
        wire [CRC_BITS-1:0] crc_f3;
        wire [CRC_BITS-1:0] crc_lead;

        bkd_crc16_blk #(
            .HALF(BLK_HDR_F3_NUM % 2)
        ) u_hdr_crc_f3 (
            .block({
              {(BKD_BLOCK_BITS - HDR_F3_BYTE * 8 - HDR_BITS) {1'b0}},
              hdr,
              {(HDR_F3_BYTE * 8) {1'b0}}
            }),
            .crc(crc_f3)
        );

        bkd_crc16_blk #(
            .HALF(BLK_HDR_LEAD_NUM % 2)
        ) u_hdr_crc_lead (
            .block({{(BKD_BLOCK_BITS - HDR_BITS) {1'b0}}, hdr}),
            .crc  (crc_lead)
        );

        assign crc_pair[choice*CRC_BITS+:CRC_BITS] = txf_fmt_f3 ? crc_f3 : crc_lead;
      end

      assign txf_slot_hdr_crc[slot*CRC_BITS+:CRC_BITS] = txf_slot_carry[slot] ?
          crc_pair[CRC_BITS+:CRC_BITS] : crc_pair[0+:CRC_BITS];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Block lanes
  // --------------------------------------------------------------------------
  wire [    S*CRC_BITS-1:0] txf_lane_crc;
  wire [             S-1:0] txf_lane_msg;
  wire [     BEAT_BITS-1:0] txf_lane_clean;
  wire [SLOTS*CRC_BITS-1:0] txf_crc0_now;
  wire [SLOTS*CRC_BITS-1:0] txf_crc1_now;
  wire [     BEAT_BITS-1:0] txf_beat_data;
  wire [             S-1:0] txf_blk_hs;

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_lane
      localparam integer SLOT = lane / SLOT_LANES;
      localparam integer LANE_IN_SLOT = lane % SLOT_LANES;
      localparam [BLK_W-1:0] LANE_OFS = LANE_IN_SLOT[BLK_W-1:0];
      wire [BLK_W-1:0] txf_blk = (S >= 4) ? LANE_OFS : (S == 2) ? {txf_beat[0], LANE_OFS[0]} :
          txf_beat;
      wire [BKD_BLOCK_BITS-1:0] txf_block = arb_data_a1[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      wire [HDR_BITS-1:0] txf_hdr = txf_slot_hdr[SLOT*HDR_BITS+:HDR_BITS];
      wire [CRC_BITS-1:0] txf_crc0 = txf_crc0_now[SLOT*CRC_BITS+:CRC_BITS];
      wire [CRC_BITS-1:0] txf_crc1 = txf_crc1_now[SLOT*CRC_BITS+:CRC_BITS];
      wire txf_blk_hdr = (txf_blk == txf_hdr_blk);
      wire txf_blk_f34_crc = ~txf_fmt_f56 & (txf_blk == BLK_F34_CRC);
      wire txf_blk_f56_crc0 = txf_fmt_f56 & (txf_blk == BLK_F56_CRC0);
      wire txf_blk_f56_crc1 = txf_fmt_f56 & (txf_blk == BLK_F56_CRC1);
      reg [BKD_BLOCK_BITS-1:0] txf_keep;
      reg [BKD_BLOCK_BITS-1:0] txf_insert;

      // Header and CRC bytes are cleared before the CRC and filled after it
      always @(*) begin
        txf_keep = KEEP_ALL;
        if (txf_fmt_f3 && txf_blk_hdr) begin
          txf_keep = KEEP_F3_HDR;
        end else if (txf_blk_hdr) begin
          txf_keep = KEEP_LEAD_HDR;
        end else if (txf_blk_f34_crc) begin
          txf_keep = KEEP_F34_CRC;
        end else if (txf_blk_f56_crc0 || txf_blk_f56_crc1) begin
          txf_keep = KEEP_F56_CRC;
        end
      end

      assign txf_lane_clean[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = txf_block & txf_keep;
      assign txf_lane_msg[lane]                                  = txf_blk[1];
      assign txf_blk_hs[lane]                                    = txf_slot_hs[SLOT] & txf_blk_hdr;

      if (S == 1) begin : g_crc_both
        wire [CRC_BITS-1:0] txf_crc_lo;
        wire [CRC_BITS-1:0] txf_crc_hi;

        bkd_crc16_blk #(
            .HALF(0)
        ) u_crc_lo (
            .block(txf_lane_clean[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]),
            .crc  (txf_crc_lo)
        );

        bkd_crc16_blk #(
            .HALF(1)
        ) u_crc_hi (
            .block(txf_lane_clean[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]),
            .crc  (txf_crc_hi)
        );

        assign txf_lane_crc[lane*CRC_BITS+:CRC_BITS] = txf_blk[0] ? txf_crc_hi : txf_crc_lo;
      end else begin : g_crc_one
        bkd_crc16_blk #(
            .HALF(lane % 2)
        ) u_crc (
            .block(txf_lane_clean[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]),
            .crc  (txf_lane_crc[lane*CRC_BITS+:CRC_BITS])
        );
      end

      always @(*) begin
        txf_insert = {BKD_BLOCK_BITS{1'b0}};
        if (txf_fmt_f3 && txf_blk_hdr) begin
          txf_insert[HDR_F3_BYTE*8+:HDR_BITS] = txf_hdr;
        end else if (txf_blk_hdr) begin
          txf_insert[HDR_LEAD_BYTE*8+:HDR_BITS] = txf_hdr;
        end
        if (txf_blk_f34_crc) begin
          txf_insert[F34_CRC0_BYTE*8+:CRC_BITS] = txf_crc0;
          txf_insert[F34_CRC1_BYTE*8+:CRC_BITS] = txf_crc1;
        end
        if (txf_blk_f56_crc0) begin
          txf_insert[F56_CRC0_BYTE*8+:CRC_BITS] = txf_crc0;
        end
        if (txf_blk_f56_crc1) begin
          txf_insert[F56_CRC1_BYTE*8+:CRC_BITS] = txf_crc1;
        end
      end

      assign txf_beat_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
          txf_lane_clean[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] | txf_insert;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // CRC of the two messages of each slot
  // --------------------------------------------------------------------------
  // Each 128-byte message has its own engine, two lane terms and the header
  // term, and only S = 1 and 2 carry a sum from one beat into the next.
  reg     [SLOTS*CRC_BITS-1:0] txf_sum0;
  reg     [SLOTS*CRC_BITS-1:0] txf_sum1;

  integer                      sum_slot;
  integer                      sum_lane;
  always @(*) begin
    for (sum_slot = 0; sum_slot < SLOTS; sum_slot = sum_slot + 1) begin
      txf_sum0[sum_slot*CRC_BITS+:CRC_BITS] = (arb_sof_a1 || (sum_slot != 0)) ?
          {CRC_BITS{1'b0}} : txf_acc0;
      txf_sum1[sum_slot*CRC_BITS+:CRC_BITS] = (arb_sof_a1 || (sum_slot != 0)) ?
          {CRC_BITS{1'b0}} : txf_acc1;
      for (
          sum_lane = sum_slot * SLOT_LANES;
          sum_lane < (sum_slot + 1) * SLOT_LANES;
          sum_lane = sum_lane + 1
      ) begin
        if (txf_lane_msg[sum_lane]) begin
          txf_sum1[sum_slot*CRC_BITS+:CRC_BITS] = txf_sum1[sum_slot*CRC_BITS+:CRC_BITS] ^
              txf_lane_crc[sum_lane*CRC_BITS+:CRC_BITS];
        end else begin
          txf_sum0[sum_slot*CRC_BITS+:CRC_BITS] = txf_sum0[sum_slot*CRC_BITS+:CRC_BITS] ^
              txf_lane_crc[sum_lane*CRC_BITS+:CRC_BITS];
        end
      end
      if (txf_hdr_beat && txf_hdr_msg) begin
        txf_sum1[sum_slot*CRC_BITS+:CRC_BITS] = txf_sum1[sum_slot*CRC_BITS+:CRC_BITS] ^
            txf_slot_hdr_crc[sum_slot*CRC_BITS+:CRC_BITS];
      end else if (txf_hdr_beat) begin
        txf_sum0[sum_slot*CRC_BITS+:CRC_BITS] = txf_sum0[sum_slot*CRC_BITS+:CRC_BITS] ^
            txf_slot_hdr_crc[sum_slot*CRC_BITS+:CRC_BITS];
      end
    end
  end

  assign txf_crc0_now = txf_sum0;
  assign txf_crc1_now = txf_sum1;
  // --------------------------------------------------------------------------
  // Format 2 headers
  // --------------------------------------------------------------------------
  // The header rules run over the lanes in order. A restart or a PDS clears
  // the explicit state, so the next payload flit carries its number.
  //
  // The command clears the pending Ack for the lanes after it, so only the
  // first lane that carries it can be implicit, and a payload lane with a
  // payload lane ahead of it then follows an explicit number. Each lane
  // therefore decides from the registered state and its nearest payload lane
  // ahead, and a prefix OR finds the first carrier, so no decision passes
  // from lane to lane.
  wire                     txf_lane_valid = arb_valid_a1 & cfg_run & txf_fmt_lane;
  wire                     txf_lane_expl_in = txf_prev_expl & ~arb_restart_a1;

  reg     [         S-1:0] txf_kind_nop;
  reg     [         S-1:0] txf_kind_payload;
  reg     [         S-1:0] txf_lane_nop;
  reg     [         S-1:0] txf_lane_payload;
  reg     [         S-1:0] txf_lane_offer;
  reg     [         S-1:0] txf_lane_implicit;
  reg     [S*HDR_BITS-1:0] txf_lane_hdr_expl;
  reg     [S*HDR_BITS-1:0] txf_lane_hdr_ack;
  reg     [         S-1:0] txf_lane_carry;
  reg     [         S-1:0] txf_lane_hs;
  reg                      txf_lane_expl_out;
  reg     [           7:0] txf_lane_seq_out;

  integer                  hdr_lane;
  integer                  ahead_lane;
  reg                      lane_behind;
  reg                      lane_follows;
  reg                      lane_between;
  reg                      lane_offered;
  reg     [           7:0] lane_seq;
  reg     [           7:0] lane_expl_seq;
  reg     [           7:0] lane_ack_seq;
  reg     [           1:0] lane_protid;
  reg                      lane_stack_bit;
  reg                      lane_session;

  always @(*) begin
    for (hdr_lane = 0; hdr_lane < S; hdr_lane = hdr_lane + 1) begin
      txf_kind_nop[hdr_lane] = (arb_kind_a1[2*hdr_lane+:2] == BKD_KIND_NOP);
      txf_kind_payload[hdr_lane] = (arb_kind_a1[2*hdr_lane+:2] == BKD_KIND_NEW) ||
          (arb_kind_a1[2*hdr_lane+:2] == BKD_KIND_REPLAY);
      txf_lane_nop[hdr_lane] = arb_lanes_a1[hdr_lane] & txf_kind_nop[hdr_lane];
      txf_lane_payload[hdr_lane] = arb_lanes_a1[hdr_lane] & txf_kind_payload[hdr_lane];
    end

    // Offer of each lane, as if no lane ahead had carried the command. The
    // nearest payload lane ahead is found as a sum of products, one term per
    // lane ahead with no payload lane between, to keep the compare results
    // off a priority chain.
    for (hdr_lane = 0; hdr_lane < S; hdr_lane = hdr_lane + 1) begin
      lane_seq     = arb_seq_a1[8*hdr_lane+:8];
      lane_behind  = 1'b0;
      lane_follows = 1'b0;
      lane_between = 1'b1;
      for (ahead_lane = hdr_lane - 1; ahead_lane >= 0; ahead_lane = ahead_lane - 1) begin
        lane_behind = lane_behind | txf_lane_payload[ahead_lane];
        lane_follows = lane_follows | (lane_between & txf_lane_payload[ahead_lane] &
            (lane_seq == seq_inc(arb_seq_a1[8*ahead_lane+:8])));
        lane_between = lane_between & ~txf_lane_payload[ahead_lane];
      end
      lane_follows = lane_follows | (~lane_behind & (lane_seq == seq_inc(txf_prev_seq)));
      txf_lane_offer[hdr_lane] = cfg_retry & (txf_lane_nop[hdr_lane] | (txf_lane_payload[hdr_lane] &
          txf_pend & (lane_behind | txf_lane_expl_in) & lane_follows &
          ~arb_explicit_a1[hdr_lane]));
    end

    // First carrier, then the headers
    lane_offered = 1'b0;
    for (hdr_lane = 0; hdr_lane < S; hdr_lane = hdr_lane + 1) begin
      txf_lane_implicit[hdr_lane] = txf_lane_payload[hdr_lane] & txf_lane_offer[hdr_lane] &
          ~lane_offered;
      txf_lane_carry[hdr_lane] = (cfg_retry & txf_lane_nop[hdr_lane]) | txf_lane_implicit[hdr_lane];
      lane_offered = lane_offered | txf_lane_offer[hdr_lane];
      lane_seq = arb_seq_a1[8*hdr_lane+:8];
      lane_session = txf_kind_payload[hdr_lane] & lsm_session[arb_stack_a1[hdr_lane]];
      lane_protid = txf_kind_nop[hdr_lane] ? BKD_PROTID_ADAPTER : arb_protid_a1[2*hdr_lane+:2];
      lane_stack_bit = txf_kind_nop[hdr_lane] ? arb_hs_a1[hdr_lane] : arb_stack_a1[hdr_lane];
      txf_lane_hs[hdr_lane] = txf_lane_valid & txf_lane_nop[hdr_lane] & arb_hs_a1[hdr_lane];
      // Both headers a lane can take, so that its CRC term is ready before
      // the choice between them
      lane_expl_seq = ~cfg_retry ? {7'd0, lane_session} : lane_seq;
      lane_ack_seq = ~cfg_retry ? {7'd0, lane_session} : rxs_good_seq;
      txf_lane_hdr_expl[hdr_lane*HDR_BITS+:HDR_BITS] = {
        2'b00,
        BKD_CMD_EXPLICIT,
        lane_expl_seq[3:0],
        lane_protid,
        lane_stack_bit,
        1'b0,
        lane_expl_seq[7:4]
      };
      txf_lane_hdr_ack[hdr_lane*HDR_BITS+:HDR_BITS] = {
        2'b00, txf_ack_cmd, lane_ack_seq[3:0], lane_protid, lane_stack_bit, 1'b0, lane_ack_seq[7:4]
      };
    end

    // State after the last payload lane
    txf_lane_expl_out = txf_lane_expl_in;
    txf_lane_seq_out  = txf_prev_seq;
    for (hdr_lane = 0; hdr_lane < S; hdr_lane = hdr_lane + 1) begin
      if (txf_lane_payload[hdr_lane]) begin
        txf_lane_expl_out = ~txf_lane_implicit[hdr_lane];
        txf_lane_seq_out  = arb_seq_a1[8*hdr_lane+:8];
      end
    end
    txf_lane_expl_out = txf_lane_expl_out & ~arb_pds_a1;
  end

  wire [S*BKD_LANE_BITS-1:0] txf_lane_data;

  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_f2_lane
      bkd_txfmt_lane u_lane (
          .block   (arb_data_a1[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]),
          .hdr_expl(txf_lane_hdr_expl[lane*HDR_BITS+:HDR_BITS]),
          .hdr_ack (txf_lane_hdr_ack[lane*HDR_BITS+:HDR_BITS]),
          .carry   (txf_lane_carry[lane]),
          .flit    (txf_lane_data[lane*BKD_LANE_BITS+:BKD_LANE_BITS])
      );
    end
  endgenerate

  // PDS header
  wire [7:0] txf_pds_seq = cfg_retry ? arb_pds_seq_a1 : 8'd0;
  wire [HDR_BITS-1:0] txf_pds_hdr = {
    2'b11, BKD_CMD_PDS, txf_pds_seq[3:0], BKD_PROTID_ADAPTER, 1'b0, 1'b1, txf_pds_seq[7:4]
  };

  // --------------------------------------------------------------------------
  // Flit state
  // --------------------------------------------------------------------------
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txf_next_beat <= {BLK_W{1'b0}};
      txf_acc0      <= {CRC_BITS{1'b0}};
      txf_acc1      <= {CRC_BITS{1'b0}};
      txf_prev_expl <= 1'b0;
      txf_prev_seq  <= 8'd0;
    end else if (!cfg_run || dp_start) begin
      txf_next_beat <= {BLK_W{1'b0}};
      txf_acc0      <= {CRC_BITS{1'b0}};
      txf_acc1      <= {CRC_BITS{1'b0}};
      txf_prev_expl <= 1'b0;
      txf_prev_seq  <= 8'd0;
    end else if (txf_beat_valid) begin
      txf_next_beat <= (arb_eof_a1 || (txf_beat == LAST_BEAT)) ? {BLK_W{1'b0}} : txf_beat + 1'b1;
      txf_acc0      <= txf_crc0_now[CRC_BITS-1:0];
      txf_acc1      <= txf_crc1_now[CRC_BITS-1:0];
      txf_prev_expl <= txf_slot_expl_out;
      txf_prev_seq  <= txf_slot_seq_out;
    end else if (txf_lane_valid) begin
      txf_prev_expl <= txf_lane_expl_out;
      txf_prev_seq  <= txf_lane_seq_out;
    end
  end

  // --------------------------------------------------------------------------
  // Stage f1
  // --------------------------------------------------------------------------
  reg                           txf_valid_q;
  reg     [              S-1:0] txf_lanes_q;
  reg                           txf_sof_q;
  reg                           txf_eof_q;
  reg                           txf_ack_q;
  reg     [                3:0] txf_nak_q;
  reg                           txf_restart_q;
  reg                           txf_pds_q;
  reg     [       HDR_BITS-1:0] txf_pds_hdr_q;
  reg     [              S-1:0] txf_hs_q;
  reg     [S*BKD_LANE_BITS-1:0] txf_data_q;

  wire                          txf_raw_valid = arb_valid_a1 & cfg_run & txf_fmt_raw;
  wire                          txf_send = txf_beat_valid | txf_raw_valid | txf_lane_valid;

  // Nak headers of the beat, up to eight Format 2 lanes
  wire    [          SLOTS-1:0] txf_slot_ack = txf_slot_on & txf_slot_carry;
  reg     [                3:0] txf_nak_count;
  integer                       nak_lane;

  // A Format 2 beat carries the command in its NOP lanes and in at most one
  // implicit lane, so the count of NOP lanes is taken off the carrier chain
  always @(*) begin
    txf_nak_count = 4'd0;
    for (nak_lane = 0; nak_lane < S; nak_lane = nak_lane + 1) begin
      if (txf_lane_valid) begin
        txf_nak_count = txf_nak_count + {3'd0, txf_lane_nop[nak_lane] & cfg_retry};
      end else if (nak_lane < SLOTS) begin
        txf_nak_count = txf_nak_count + {3'd0, txf_slot_ack[nak_lane]};
      end
    end
    if (txf_lane_valid) begin
      txf_nak_count = txf_nak_count + {3'd0, |txf_lane_implicit};
    end
    if (!rxs_nak_sched) begin
      txf_nak_count = 4'd0;
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      txf_valid_q   <= 1'b0;
      txf_lanes_q   <= {S{1'b0}};
      txf_sof_q     <= 1'b0;
      txf_eof_q     <= 1'b0;
      txf_ack_q     <= 1'b0;
      txf_nak_q     <= 4'd0;
      txf_restart_q <= 1'b0;
      txf_pds_q     <= 1'b0;
      txf_pds_hdr_q <= {HDR_BITS{1'b0}};
      txf_hs_q      <= {S{1'b0}};
    end else begin
      txf_valid_q   <= txf_send;
      txf_lanes_q   <= txf_send ? arb_lanes_a1 : {S{1'b0}};
      txf_sof_q     <= txf_send & arb_sof_a1;
      txf_eof_q     <= txf_send & arb_eof_a1;
      txf_ack_q     <= (|txf_slot_ack) | (txf_lane_valid & (|txf_lane_carry));
      txf_nak_q     <= txf_nak_count;
      txf_restart_q <= txf_lane_valid & arb_restart_a1;
      txf_pds_q     <= txf_lane_valid & arb_pds_a1;
      if (txf_lane_valid && arb_pds_a1) begin
        txf_pds_hdr_q <= txf_pds_hdr;
      end
      txf_hs_q <= txf_lane_hs | txf_blk_hs;
    end
  end

  genvar out_lane;
  generate
    for (out_lane = 0; out_lane < S; out_lane = out_lane + 1) begin : g_out
      always @(posedge lclk) begin
        if (txf_send) begin
          txf_data_q[out_lane*BKD_LANE_BITS+:BKD_LANE_BITS] <=
              txf_fmt_lane ? txf_lane_data[out_lane*BKD_LANE_BITS+:BKD_LANE_BITS] :
              {{PAD_BITS{1'b0}}, txf_fmt_raw ?
              arb_data_a1[out_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] :
              txf_beat_data[out_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]};
        end
      end
    end
  endgenerate

  assign txf_data_f1      = txf_data_q;
  assign txf_valid_f1     = txf_valid_q;
  assign txf_lanes_f1     = txf_lanes_q;
  assign txf_sof_f1       = txf_sof_q;
  assign txf_eof_f1       = txf_eof_q;
  assign txf_restart_f1   = txf_restart_q;
  assign txf_pds_f1       = txf_pds_q;
  assign txf_pds_hdr_f1   = txf_pds_hdr_q;
  assign txf_hs_f1        = txf_hs_q;
  assign txf_ack_sent     = txf_ack_q;
  assign txf_nak_sent_cnt = txf_nak_q;

endmodule
