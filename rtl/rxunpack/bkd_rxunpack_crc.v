// ============================================================================
// bkd_rxunpack_crc.v : unpacker CRC engines and compares
// ============================================================================

module bkd_rxunpack_crc (
    lclk,
    rst_n,
    rxu_crc_mid_q,
    rxu_hdr_end_q,
    rxu_valid_u1,
    rxu_raw_u1,
    rxu_start_u1,
    rxu_pair_u1,
    rxu_f2_u1,
    rxu_lanes_u1,
    rxu_pds_u1,
    rxu_resync_u1,
    rxu_ue_u1,
    rxu_ue_hdr,
    rxu_data_u1,
    rxu_tails_u1,
    rxu_valid_c,
    rxu_raw_c,
    rxu_start_c,
    rxu_pair_c,
    rxu_f2_c,
    rxu_lanes_c,
    rxu_pds_c,
    rxu_resync_c,
    rxu_ue_c,
    rxu_ue_hdr_c,
    rxu_hdr_c,
    rxu_f2_hdr_c,
    rxu_data_c,
    rxu_crc_good,
    rxu_f2_crc_good
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;
  localparam integer GROUP_BITS = LANES * BKD_BLOCK_BITS;
  localparam integer SLOTS = LANES / BKD_FLIT_BLOCKS;
  localparam integer SLOT_BITS = BKD_FLIT_BLOCKS * BKD_BLOCK_BITS;

  // At S = 8 a register splits the engines from their compares
  localparam integer DEEP = (S > 4) ? 1 : 0;

  input wire lclk;
  input wire rst_n;
  input wire rxu_crc_mid_q;
  input wire rxu_hdr_end_q;
  input wire rxu_valid_u1;
  input wire rxu_raw_u1;
  input wire rxu_start_u1;
  input wire rxu_pair_u1;
  input wire rxu_f2_u1;
  input wire [LANES-1:0] rxu_lanes_u1;
  input wire [LANES-1:0] rxu_pds_u1;
  input wire rxu_resync_u1;
  input wire rxu_ue_u1;
  input wire [15:0] rxu_ue_hdr;
  input wire [GROUP_BITS-1:0] rxu_data_u1;
  input wire [LANES*32-1:0] rxu_tails_u1;
  output wire rxu_valid_c;
  output wire rxu_raw_c;
  output wire rxu_start_c;
  output wire rxu_pair_c;
  output wire rxu_f2_c;
  output wire [LANES-1:0] rxu_lanes_c;
  output wire [LANES-1:0] rxu_pds_c;
  output wire rxu_resync_c;
  output wire rxu_ue_c;
  output wire [15:0] rxu_ue_hdr_c;
  output wire [SLOTS*16-1:0] rxu_hdr_c;
  output wire [LANES*16-1:0] rxu_f2_hdr_c;
  output wire [GROUP_BITS-1:0] rxu_data_c;
  output reg [SLOTS-1:0] rxu_crc_good;
  output reg [LANES-1:0] rxu_f2_crc_good;

  // ==========================================================================
  // CRC engines and header
  // ==========================================================================
  // Bytes past each message end are zeroed before the engines: 242..255 for
  // CRC1 of Formats 3 and 4, 126..127 and 254..255 in Formats 5 and 6.
  localparam integer F34_TAIL_BITS = (BKD_FLIT_BLOCKS * BKD_BLOCK_BYTES - BKD_F34_CRC0_OFS) * 8;
  localparam integer F56_TAIL_BITS = 2 * 8;

  // Per 256-byte slot: computed and received CRCs {CRC1, CRC0}, and header
  wire [SLOTS*32-1:0] rxu_crc_calc;
  wire [SLOTS*32-1:0] rxu_crc_sent;
  wire [SLOTS*16-1:0] rxu_hdr;

  // Format 2 lanes: lanes 0 and 2 of each slot reuse the low-half engines of
  // the slot, lanes 1 and 3 need their own, and bytes 64 and 65 add a small
  // high-half term
  wire [LANES*16-1:0] rxu_f2_head_crc;
  wire [LANES*16-1:0] rxu_f2_tail_crc;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [SLOT_BITS-1:0] flit = rxu_data_u1[slot*SLOT_BITS+:SLOT_BITS];
      wire [BKD_BLOCK_BITS-1:0] blk0 = flit[0*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      wire [BKD_BLOCK_BITS-1:0] blk1 = flit[1*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      wire [BKD_BLOCK_BITS-1:0] blk2 = flit[2*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];

      wire [BKD_BLOCK_BITS-1:0] msg1 = rxu_crc_mid_q ?
          {{F56_TAIL_BITS{1'b0}}, blk1[BKD_BLOCK_BITS-F56_TAIL_BITS-1:0]} : blk1;
      wire [BKD_BLOCK_BITS-1:0] msg3 = rxu_crc_mid_q ?
          {{F56_TAIL_BITS{1'b0}}, flit[3*BKD_BLOCK_BITS+:BKD_BLOCK_BITS-F56_TAIL_BITS]} :
          {{F34_TAIL_BITS{1'b0}}, flit[3*BKD_BLOCK_BITS+:BKD_BLOCK_BITS-F34_TAIL_BITS]};

      wire [15:0] part0;
      wire [15:0] part1;
      wire [15:0] part2;
      wire [15:0] part3;

      bkd_crc16_blk #(
          .HALF(0)
      ) u_crc_blk0 (
          .block(blk0),
          .crc  (part0)
      );

      bkd_crc16_blk #(
          .HALF(1)
      ) u_crc_blk1 (
          .block(msg1),
          .crc  (part1)
      );

      bkd_crc16_blk #(
          .HALF(0)
      ) u_crc_blk2 (
          .block(blk2),
          .crc  (part2)
      );

      bkd_crc16_blk #(
          .HALF(1)
      ) u_crc_blk3 (
          .block(msg3),
          .crc  (part3)
      );

      assign rxu_crc_calc[slot*32+:32] = {part2 ^ part3, part0 ^ part1};
      assign rxu_crc_sent[slot*32+:32] = rxu_crc_mid_q ?
          {flit[BKD_F56_CRC1_OFS*8+:16], flit[BKD_F56_CRC0_OFS*8+:16]} :
          {flit[BKD_F34_CRC1_OFS*8+:16], flit[BKD_F34_CRC0_OFS*8+:16]};

      // Header {B1, B0}
      assign rxu_hdr[slot*16+:16] = rxu_raw_u1 ? 16'd0 : rxu_hdr_end_q ?
          flit[BKD_HDR_OFS_F3*8+:16] : flit[BKD_HDR_OFS_OTHER*8+:16];

      assign rxu_f2_head_crc[(slot*BKD_FLIT_BLOCKS)*16+:16] = part0;
      assign rxu_f2_head_crc[(slot*BKD_FLIT_BLOCKS+2)*16+:16] = part2;
    end
  endgenerate

  genvar crc_lane;
  generate
    for (crc_lane = 0; crc_lane < LANES; crc_lane = crc_lane + 1) begin : g_f2_crc
      if (crc_lane % 2 == 1) begin : g_head
        if (crc_lane < S) begin : g_used
          bkd_crc16_blk #(
              .HALF(0)
          ) u_crc_head (
              .block(rxu_data_u1[crc_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]),
              .crc  (rxu_f2_head_crc[crc_lane*16+:16])
          );
        end else begin : g_unused
          assign rxu_f2_head_crc[crc_lane*16+:16] = 16'd0;
        end
      end

      bkd_crc16_blk #(
          .HALF(1)
      ) u_crc_tail (
          .block({{BKD_BLOCK_BITS - 16{1'b0}}, rxu_tails_u1[crc_lane*32+:16]}),
          .crc  (rxu_f2_tail_crc[crc_lane*16+:16])
      );
    end
  endgenerate

  reg     [  LANES*16-1:0] rxu_f2_calc;
  reg     [  LANES*16-1:0] rxu_f2_sent;
  reg     [  LANES*16-1:0] rxu_f2_hdr;
  reg     [GROUP_BITS-1:0] rxu_f2_payload;
  integer                  check_lane;

  always @(*) begin
    for (check_lane = 0; check_lane < LANES; check_lane = check_lane + 1) begin
      rxu_f2_calc[check_lane*16+:16] =
          rxu_f2_head_crc[check_lane*16+:16] ^ rxu_f2_tail_crc[check_lane*16+:16];
      rxu_f2_sent[check_lane*16+:16] = rxu_tails_u1[check_lane*32+16+:16];
      rxu_f2_hdr[check_lane*16+:16] = rxu_lanes_u1[check_lane] ?
          rxu_data_u1[check_lane*BKD_BLOCK_BITS+:16] : 16'd0;
      rxu_f2_payload[check_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = {
        rxu_tails_u1[check_lane*32+:16],
        rxu_data_u1[check_lane*BKD_BLOCK_BITS+16+:BKD_BLOCK_BITS-16]
      };
    end
  end

  // --------------------------------------------------------------------------
  // CRC compare, one stage after the engines at S = 8
  // --------------------------------------------------------------------------
  wire [SLOTS*32-1:0] rxu_crc_calc_c;
  wire [SLOTS*32-1:0] rxu_crc_sent_c;
  wire [LANES*16-1:0] rxu_f2_calc_c;
  wire [LANES*16-1:0] rxu_f2_sent_c;

  generate
    if (DEEP != 0) begin : g_check_stage
      reg                  rxu_ck_valid_q;
      reg                  rxu_ck_raw_q;
      reg                  rxu_ck_start_q;
      reg                  rxu_ck_pair_q;
      reg                  rxu_ck_f2_q;
      reg [     LANES-1:0] rxu_ck_lanes_q;
      reg [     LANES-1:0] rxu_ck_pds_q;
      reg                  rxu_ck_resync_q;
      reg                  rxu_ck_ue_q;
      reg [          15:0] rxu_ck_ue_hdr_q;
      reg [  SLOTS*32-1:0] rxu_ck_crc_calc_q;
      reg [  SLOTS*32-1:0] rxu_ck_crc_sent_q;
      reg [  SLOTS*16-1:0] rxu_ck_hdr_q;
      reg [  LANES*16-1:0] rxu_ck_f2_calc_q;
      reg [  LANES*16-1:0] rxu_ck_f2_sent_q;
      reg [  LANES*16-1:0] rxu_ck_f2_hdr_q;
      reg [GROUP_BITS-1:0] rxu_ck_data_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxu_ck_valid_q  <= 1'b0;
          rxu_ck_raw_q    <= 1'b0;
          rxu_ck_start_q  <= 1'b0;
          rxu_ck_pair_q   <= 1'b0;
          rxu_ck_f2_q     <= 1'b0;
          rxu_ck_lanes_q  <= {LANES{1'b0}};
          rxu_ck_pds_q    <= {LANES{1'b0}};
          rxu_ck_resync_q <= 1'b0;
          rxu_ck_ue_q     <= 1'b0;
          rxu_ck_ue_hdr_q <= 16'd0;
        end else begin
          rxu_ck_valid_q  <= rxu_valid_u1;
          rxu_ck_raw_q    <= rxu_raw_u1;
          rxu_ck_start_q  <= rxu_start_u1;
          rxu_ck_pair_q   <= rxu_valid_u1 && rxu_pair_u1;
          rxu_ck_f2_q     <= rxu_f2_u1;
          rxu_ck_lanes_q  <= rxu_valid_u1 ? rxu_lanes_u1 : {LANES{1'b0}};
          rxu_ck_pds_q    <= rxu_valid_u1 ? rxu_pds_u1 : {LANES{1'b0}};
          rxu_ck_resync_q <= rxu_resync_u1;
          rxu_ck_ue_q     <= rxu_ue_u1;
          rxu_ck_ue_hdr_q <= rxu_ue_u1 ? rxu_ue_hdr : 16'd0;
        end
      end

      always @(posedge lclk) begin
        if (rxu_valid_u1) begin
          rxu_ck_crc_calc_q <= rxu_crc_calc;
          rxu_ck_crc_sent_q <= rxu_crc_sent;
          rxu_ck_hdr_q      <= rxu_hdr;
          rxu_ck_f2_calc_q  <= rxu_f2_calc;
          rxu_ck_f2_sent_q  <= rxu_f2_sent;
          rxu_ck_f2_hdr_q   <= rxu_f2_hdr;
          rxu_ck_data_q     <= rxu_f2_u1 ? rxu_f2_payload : rxu_data_u1;
        end
      end

      assign rxu_valid_c    = rxu_ck_valid_q;
      assign rxu_raw_c      = rxu_ck_raw_q;
      assign rxu_start_c    = rxu_ck_start_q;
      assign rxu_pair_c     = rxu_ck_pair_q;
      assign rxu_f2_c       = rxu_ck_f2_q;
      assign rxu_lanes_c    = rxu_ck_lanes_q;
      assign rxu_pds_c      = rxu_ck_pds_q;
      assign rxu_resync_c   = rxu_ck_resync_q;
      assign rxu_ue_c       = rxu_ck_ue_q;
      assign rxu_ue_hdr_c   = rxu_ck_ue_hdr_q;
      assign rxu_crc_calc_c = rxu_ck_crc_calc_q;
      assign rxu_crc_sent_c = rxu_ck_crc_sent_q;
      assign rxu_hdr_c      = rxu_ck_hdr_q;
      assign rxu_f2_calc_c  = rxu_ck_f2_calc_q;
      assign rxu_f2_sent_c  = rxu_ck_f2_sent_q;
      assign rxu_f2_hdr_c   = rxu_ck_f2_hdr_q;
      assign rxu_data_c     = rxu_ck_data_q;
    end else begin : g_check_direct
      // The compare follows the engines in the same stage
      (* unused *) wire stage_unused = ^{lclk, rst_n};

      assign rxu_valid_c    = rxu_valid_u1;
      assign rxu_raw_c      = rxu_raw_u1;
      assign rxu_start_c    = rxu_start_u1;
      assign rxu_pair_c     = rxu_pair_u1;
      assign rxu_f2_c       = rxu_f2_u1;
      assign rxu_lanes_c    = rxu_lanes_u1;
      assign rxu_pds_c      = rxu_pds_u1;
      assign rxu_resync_c   = rxu_resync_u1;
      assign rxu_ue_c       = rxu_ue_u1;
      assign rxu_ue_hdr_c   = rxu_ue_hdr;
      assign rxu_crc_calc_c = rxu_crc_calc;
      assign rxu_crc_sent_c = rxu_crc_sent;
      assign rxu_hdr_c      = rxu_hdr;
      assign rxu_f2_calc_c  = rxu_f2_calc;
      assign rxu_f2_sent_c  = rxu_f2_sent;
      assign rxu_f2_hdr_c   = rxu_f2_hdr;
      assign rxu_data_c     = rxu_f2_u1 ? rxu_f2_payload : rxu_data_u1;
    end
  endgenerate

  integer good_slot;
  integer good_lane;

  always @(*) begin
    for (good_slot = 0; good_slot < SLOTS; good_slot = good_slot + 1) begin
      rxu_crc_good[good_slot] = rxu_raw_c ||
          (rxu_crc_calc_c[good_slot*32+:32] == rxu_crc_sent_c[good_slot*32+:32]);
    end
    for (good_lane = 0; good_lane < LANES; good_lane = good_lane + 1) begin
      rxu_f2_crc_good[good_lane] = rxu_lanes_c[good_lane] && !rxu_pds_c[good_lane] &&
          (rxu_f2_calc_c[good_lane*16+:16] == rxu_f2_sent_c[good_lane*16+:16]);
    end
  end


endmodule
