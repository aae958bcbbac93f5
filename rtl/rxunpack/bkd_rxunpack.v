// ============================================================================
// bkd_rxunpack.v : receive flit extraction and CRC check
// ============================================================================

module bkd_rxunpack (
    lclk,
    rst_n,
    cfg_fmt,
    cfg_retry,
    cfg_run,
    dp_start,
    rxs_expect_seq,
    rdi_pl_valid,
    rdi_pl_data,
    rxu_beat_valid_u0,
    rxu_beat_data_u0,
    par_rx_mask,
    rxu_valid_u3,
    rxu_lanes_u3,
    rxu_data_u3,
    rxu_hdr_u3,
    rxu_crc_ok_u3,
    rxu_resync_u3,
    rxu_pds_u3,
    rxu_ue_realign,
    rxu_ue_hdr_u3
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer HELD = BKD_FLIT_BLOCKS - 1;
  localparam integer SPAN = HELD + S;

  input wire lclk;
  input wire rst_n;
  input wire [2:0] cfg_fmt;
  input wire cfg_retry;
  input wire cfg_run;
  input wire dp_start;
  input wire [7:0] rxs_expect_seq;
  input wire rdi_pl_valid;
  input wire [W-1:0] rdi_pl_data;
  output wire rxu_beat_valid_u0;
  output wire [W-1:0] rxu_beat_data_u0;
  input wire [S-1:0] par_rx_mask;
  output wire rxu_valid_u3;
  output wire [BKD_GROUP_LANES-1:0] rxu_lanes_u3;
  output wire [BKD_GROUP_BITS-1:0] rxu_data_u3;
  output wire [16*BKD_GROUP_LANES-1:0] rxu_hdr_u3;
  output wire [BKD_GROUP_LANES-1:0] rxu_crc_ok_u3;
  output wire rxu_resync_u3;
  output wire [BKD_GROUP_LANES-1:0] rxu_pds_u3;
  output wire rxu_ue_realign;
  output wire [15:0] rxu_ue_hdr_u3;

  // ==========================================================================
  // Format classes
  // ==========================================================================
  wire rxu_framed = (cfg_fmt == BKD_FMT_STD_END) || (cfg_fmt == BKD_FMT_STD_START) ||
      (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
  wire rxu_raw = (cfg_fmt == BKD_FMT_RAW);
  wire rxu_hdr_end = (cfg_fmt == BKD_FMT_STD_END);
  wire rxu_crc_mid = (cfg_fmt == BKD_FMT_LAT_OPT) || (cfg_fmt == BKD_FMT_LAT_FULL);
  wire rxu_f2 = (cfg_fmt == BKD_FMT_68B);

  // The format is set before dp_run rises, so the registered classes are
  // settled when the first beat reaches u0
  reg rxu_framed_q;
  reg rxu_raw_q;
  reg rxu_hdr_end_q;
  reg rxu_crc_mid_q;
  reg rxu_f2_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_framed_q  <= 1'b0;
      rxu_raw_q     <= 1'b0;
      rxu_hdr_end_q <= 1'b0;
      rxu_crc_mid_q <= 1'b0;
      rxu_f2_q      <= 1'b0;
    end else begin
      rxu_framed_q  <= rxu_framed;
      rxu_raw_q     <= rxu_raw;
      rxu_hdr_end_q <= rxu_hdr_end;
      rxu_crc_mid_q <= rxu_crc_mid;
      rxu_f2_q      <= rxu_f2;
    end
  end

  wire         rxu_run = cfg_run && (rxu_framed_q || rxu_raw_q || rxu_f2_q);

  // ==========================================================================
  // u0: RDI input register
  // ==========================================================================
  reg          rxu_in_valid_u0;
  reg  [W-1:0] rxu_in_data_u0;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_in_valid_u0 <= 1'b0;
    end else begin
      rxu_in_valid_u0 <= cfg_run && rdi_pl_valid;
    end
  end

  always @(posedge lclk) begin
    if (rdi_pl_valid) begin
      rxu_in_data_u0 <= rdi_pl_data;
    end
  end

  assign rxu_beat_valid_u0 = rxu_in_valid_u0;
  assign rxu_beat_data_u0  = rxu_in_data_u0;

  // ==========================================================================
  // u1: parity lane removal and flit assembly
  // ==========================================================================
  // At most three blocks of a flit are held between beats, so one beat can
  // complete at most one flit at every width.
  wire              rxu_take = rxu_run && rxu_in_valid_u0;
  wire    [  S-1:0] rxu_par_lanes = (rxu_framed_q || rxu_f2_q) ? par_rx_mask : {S{1'b0}};

  reg     [3*S-1:0] rxu_rank;
  reg     [    2:0] rxu_data_count;
  integer           rank_lane;

  always @(*) begin
    rxu_data_count = 3'd0;
    for (rank_lane = 0; rank_lane < S; rank_lane = rank_lane + 1) begin
      rxu_rank[rank_lane*3+:3] = rxu_data_count;
      rxu_data_count           = rxu_data_count + {2'b00, ~rxu_par_lanes[rank_lane]};
    end
  end

  // Data lanes packed toward lane 0
  reg     [S*BKD_BLOCK_BITS-1:0] rxu_packed;
  integer                        pack_slot;
  integer                        pack_lane;

  always @(*) begin
    rxu_packed = {S * BKD_BLOCK_BITS{1'b0}};
    for (pack_slot = 0; pack_slot < S; pack_slot = pack_slot + 1) begin
      for (pack_lane = 0; pack_lane < S; pack_lane = pack_lane + 1) begin
        if (!rxu_par_lanes[pack_lane] && (rxu_rank[pack_lane*3+:3] == pack_slot[2:0])) begin
          rxu_packed[pack_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
              rxu_in_data_u0[pack_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        end
      end
    end
  end

  reg     [                    1:0] rxu_held_count_q;
  reg     [HELD*BKD_BLOCK_BITS-1:0] rxu_held_q;

  // Held blocks followed by the packed data lanes
  reg     [SPAN*BKD_BLOCK_BITS-1:0] rxu_span;
  integer                           span_slot;
  integer                           span_lane;

  always @(*) begin
    rxu_span = {SPAN * BKD_BLOCK_BITS{1'b0}};
    for (span_slot = 0; span_slot < SPAN; span_slot = span_slot + 1) begin
      if (span_slot[2:0] < {1'b0, rxu_held_count_q}) begin
        rxu_span[span_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
            rxu_held_q[span_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      end else begin
        for (span_lane = 0; span_lane < S; span_lane = span_lane + 1) begin
          if (span_slot[2:0] == span_lane[2:0] + {1'b0, rxu_held_count_q}) begin
            rxu_span[span_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
                rxu_packed[span_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
          end
        end
      end
    end
  end

  wire [2:0] rxu_total = {1'b0, rxu_held_count_q} + (rxu_take ? rxu_data_count : 3'd0);
  wire rxu_flit_done = rxu_take && rxu_framed_q && (rxu_total >= BKD_FLIT_BLOCKS[2:0]);

  // Blocks left over after a completed flit move down by four
  reg [HELD*BKD_BLOCK_BITS-1:0] rxu_held_next;
  integer held_slot;

  always @(*) begin
    rxu_held_next = rxu_held_q;
    for (held_slot = 0; held_slot < HELD; held_slot = held_slot + 1) begin
      if (rxu_flit_done) begin
        if (held_slot + BKD_FLIT_BLOCKS < SPAN) begin
          rxu_held_next[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
              rxu_span[(held_slot+BKD_FLIT_BLOCKS)*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        end
      end else if (rxu_take && rxu_framed_q) begin
        rxu_held_next[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
            rxu_span[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      end
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_held_count_q <= 2'd0;
    end else if (!rxu_run) begin
      rxu_held_count_q <= 2'd0;
    end else if (rxu_take && rxu_framed_q) begin
      rxu_held_count_q <= rxu_total[1:0];
    end
  end

  always @(posedge lclk) begin
    rxu_held_q <= rxu_held_next;
  end

  // Format 2 flits
  wire                       rxu_f2_valid;
  wire [S*BKD_LANE_BITS-1:0] rxu_f2_flits;
  wire [              S-1:0] rxu_f2_lanes;
  wire [              S-1:0] rxu_f2_pds;
  wire                       rxu_f2_resync;
  wire                       rxu_f2_ue;
  wire                       rxu_f2_ue_fill;
  wire                       rxu_f2_ue_held;
  wire                       rxu_f2_ue_fresh;
  wire [               15:0] rxu_f2_held_hdr;

  bkd_rxunpack_f2 #(
      .RDI_BYTES(RDI_BYTES)
  ) u_f2 (
      .lclk       (lclk),
      .rst_n      (rst_n),
      .run        (rxu_run && rxu_f2_q),
      .retry      (cfg_retry),
      .take       (rxu_take && rxu_f2_q),
      .blocks     (rxu_packed),
      .data_count (rxu_data_count),
      .f2_valid   (rxu_f2_valid),
      .f2_flits   (rxu_f2_flits),
      .f2_lanes   (rxu_f2_lanes),
      .f2_pds     (rxu_f2_pds),
      .f2_resync  (rxu_f2_resync),
      .f2_ue      (rxu_f2_ue),
      .f2_ue_fill (rxu_f2_ue_fill),
      .f2_ue_held (rxu_f2_ue_held),
      .f2_ue_fresh(rxu_f2_ue_fresh),
      .f2_held_hdr(rxu_f2_held_hdr)
  );

  // Flit bytes 0 to 63 of each lane go to the group, bytes 64 to 67 beside it
  reg     [    BKD_GROUP_BITS-1:0] rxu_f2_group;
  reg     [BKD_GROUP_LANES*32-1:0] rxu_f2_tails;
  reg     [   BKD_GROUP_LANES-1:0] rxu_f2_lane_mask;
  reg     [   BKD_GROUP_LANES-1:0] rxu_f2_pds_mask;
  integer                          f2_lane;

  always @(*) begin
    rxu_f2_group     = {BKD_GROUP_BITS{1'b0}};
    rxu_f2_tails     = {BKD_GROUP_LANES * 32{1'b0}};
    rxu_f2_lane_mask = {BKD_GROUP_LANES{1'b0}};
    rxu_f2_pds_mask  = {BKD_GROUP_LANES{1'b0}};
    for (f2_lane = 0; f2_lane < S; f2_lane = f2_lane + 1) begin
      rxu_f2_group[f2_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
          rxu_f2_flits[f2_lane*BKD_LANE_BITS+:BKD_BLOCK_BITS];
      rxu_f2_tails[f2_lane*32+:32] = rxu_f2_flits[f2_lane*BKD_LANE_BITS+BKD_BLOCK_BITS+:32];
      rxu_f2_lane_mask[f2_lane] = rxu_f2_lanes[f2_lane];
      rxu_f2_pds_mask[f2_lane] = rxu_f2_pds[f2_lane];
    end
  end

  // Raw beats go through as groups of S lanes
  reg                          rxu_valid_u1;
  reg                          rxu_raw_u1;
  reg                          rxu_start_u1;
  reg [    BKD_GROUP_BITS-1:0] rxu_data_u1;
  reg                          rxu_f2_u1;
  reg [   BKD_GROUP_LANES-1:0] rxu_lanes_u1;
  reg [   BKD_GROUP_LANES-1:0] rxu_pds_u1;
  reg                          rxu_resync_u1;
  reg                          rxu_ue_u1;
  reg                          rxu_ue_fill_u1;
  reg                          rxu_ue_held_u1;
  reg                          rxu_ue_fresh_u1;
  reg [                  15:0] rxu_held_hdr_u1;
  reg [BKD_GROUP_LANES*32-1:0] rxu_tails_u1;

  reg [    BKD_GROUP_BITS-1:0] rxu_raw_group;

  always @(*) begin
    rxu_raw_group        = {BKD_GROUP_BITS{1'b0}};
    rxu_raw_group[W-1:0] = rxu_in_data_u0;
  end

  wire rxu_f2_take = rxu_take && rxu_f2_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_valid_u1    <= 1'b0;
      rxu_raw_u1      <= 1'b0;
      rxu_start_u1    <= 1'b0;
      rxu_f2_u1       <= 1'b0;
      rxu_lanes_u1    <= {BKD_GROUP_LANES{1'b0}};
      rxu_pds_u1      <= {BKD_GROUP_LANES{1'b0}};
      rxu_resync_u1   <= 1'b0;
      rxu_ue_u1       <= 1'b0;
      rxu_ue_fill_u1  <= 1'b0;
      rxu_ue_held_u1  <= 1'b0;
      rxu_ue_fresh_u1 <= 1'b0;
    end else begin
      rxu_valid_u1    <= rxu_flit_done || (rxu_take && rxu_raw_q) || (rxu_f2_take && rxu_f2_valid);
      rxu_raw_u1      <= rxu_raw_q;
      rxu_start_u1    <= dp_start;
      rxu_f2_u1       <= rxu_f2_q;
      rxu_lanes_u1    <= rxu_f2_take ? rxu_f2_lane_mask : {BKD_GROUP_LANES{1'b0}};
      rxu_pds_u1      <= rxu_f2_take ? rxu_f2_pds_mask : {BKD_GROUP_LANES{1'b0}};
      rxu_resync_u1   <= rxu_f2_take && rxu_f2_resync;
      rxu_ue_u1       <= rxu_f2_take && rxu_f2_ue;
      rxu_ue_fill_u1  <= rxu_f2_take && rxu_f2_ue_fill;
      rxu_ue_held_u1  <= rxu_f2_take && rxu_f2_ue_held;
      rxu_ue_fresh_u1 <= rxu_f2_take && rxu_f2_ue_fresh;
    end
  end

  // Every Format 2 beat loads the group, valid lanes or not, which keeps the
  // realignment decision off the load enable
  always @(posedge lclk) begin
    if (rxu_flit_done) begin
      rxu_data_u1 <= rxu_span[BKD_GROUP_BITS-1:0];
    end else if (rxu_take && rxu_raw_q) begin
      rxu_data_u1 <= rxu_raw_group;
    end else if (rxu_f2_take) begin
      rxu_data_u1     <= rxu_f2_group;
      rxu_tails_u1    <= rxu_f2_tails;
      rxu_held_hdr_u1 <= rxu_f2_held_hdr;
    end
  end

  // ==========================================================================
  // u2: header of a realignment error
  // ==========================================================================
  // The PDS lane header is kept for an error in its fill, which the
  // unpacker finds in a later beat
  reg     [15:0] rxu_pds_hdr;
  reg     [15:0] rxu_pds_hdr_q;
  integer        pds_lane;

  always @(*) begin
    rxu_pds_hdr = 16'd0;
    for (pds_lane = 0; pds_lane < S; pds_lane = pds_lane + 1) begin
      if (rxu_pds_u1[pds_lane]) begin
        rxu_pds_hdr = rxu_pds_hdr | rxu_data_u1[pds_lane*BKD_BLOCK_BITS+:16];
      end
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_pds_hdr_q <= 16'd0;
    end else if (rxu_pds_u1 != {BKD_GROUP_LANES{1'b0}}) begin
      rxu_pds_hdr_q <= rxu_pds_hdr;
    end
  end

  // A failed fresh candidate is lane 0 of the beat's group
  wire [15:0] rxu_ue_hdr = rxu_ue_fill_u1 ? rxu_pds_hdr_q : rxu_ue_held_u1 ? rxu_held_hdr_u1 :
      rxu_ue_fresh_u1 ? rxu_data_u1[15:0] : rxu_pds_hdr;

  // ==========================================================================
  // u2: CRC check and header
  // ==========================================================================
  // Bytes past each message end are zeroed before the engines: 242..255 for
  // CRC1 of Formats 3 and 4, 126..127 and 254..255 in Formats 5 and 6.
  localparam integer F34_TAIL_BITS = (BKD_FLIT_BLOCKS * BKD_BLOCK_BYTES - BKD_F34_CRC0_OFS) * 8;
  localparam integer F56_TAIL_BITS = 2 * 8;

  wire [BKD_BLOCK_BITS-1:0] rxu_blk0 = rxu_data_u1[0*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
  wire [BKD_BLOCK_BITS-1:0] rxu_blk1 = rxu_data_u1[1*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
  wire [BKD_BLOCK_BITS-1:0] rxu_blk2 = rxu_data_u1[2*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];

  wire [BKD_BLOCK_BITS-1:0] rxu_msg1 = rxu_crc_mid_q ?
      {{F56_TAIL_BITS{1'b0}}, rxu_blk1[BKD_BLOCK_BITS-F56_TAIL_BITS-1:0]} : rxu_blk1;
  wire [BKD_BLOCK_BITS-1:0] rxu_msg3 = rxu_crc_mid_q ?
      {{F56_TAIL_BITS{1'b0}}, rxu_data_u1[3*BKD_BLOCK_BITS+:BKD_BLOCK_BITS-F56_TAIL_BITS]} :
      {{F34_TAIL_BITS{1'b0}}, rxu_data_u1[3*BKD_BLOCK_BITS+:BKD_BLOCK_BITS-F34_TAIL_BITS]};

  wire [15:0] rxu_part0;
  wire [15:0] rxu_part1;
  wire [15:0] rxu_part2;
  wire [15:0] rxu_part3;

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_blk0 (
      .block(rxu_blk0),
      .crc  (rxu_part0)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_blk1 (
      .block(rxu_msg1),
      .crc  (rxu_part1)
  );

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_blk2 (
      .block(rxu_blk2),
      .crc  (rxu_part2)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_blk3 (
      .block(rxu_msg3),
      .crc  (rxu_part3)
  );

  wire [15:0] rxu_sent0 = rxu_crc_mid_q ? rxu_data_u1[BKD_F56_CRC0_OFS*8+:16] :
      rxu_data_u1[BKD_F34_CRC0_OFS*8+:16];
  wire [15:0] rxu_sent1 = rxu_crc_mid_q ? rxu_data_u1[BKD_F56_CRC1_OFS*8+:16] :
      rxu_data_u1[BKD_F34_CRC1_OFS*8+:16];
  wire rxu_crc_good = rxu_raw_u1 ||
      (((rxu_part0 ^ rxu_part1) == rxu_sent0) && ((rxu_part2 ^ rxu_part3) == rxu_sent1));

  // Header {B1, B0}
  wire [15:0] rxu_hdr = rxu_raw_u1 ? 16'd0 : rxu_hdr_end_q ?
      rxu_data_u1[BKD_HDR_OFS_F3*8+:16] : rxu_data_u1[BKD_HDR_OFS_OTHER*8+:16];

  // Format 2 lanes: lanes 0 and 2 reuse the low-half engines above, lanes 1
  // and 3 need their own, and bytes 64 and 65 add a small high-half term
  wire [BKD_GROUP_LANES*16-1:0] rxu_f2_head_crc;
  wire [BKD_GROUP_LANES*16-1:0] rxu_f2_tail_crc;
  reg [BKD_GROUP_LANES-1:0] rxu_f2_crc_good;
  reg [BKD_GROUP_LANES*16-1:0] rxu_f2_hdr;
  reg [BKD_GROUP_BITS-1:0] rxu_f2_payload;

  assign rxu_f2_head_crc[0*16+:16] = rxu_part0;
  assign rxu_f2_head_crc[2*16+:16] = rxu_part2;

  genvar crc_lane;
  generate
    for (crc_lane = 0; crc_lane < BKD_GROUP_LANES; crc_lane = crc_lane + 1) begin : g_f2_crc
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

  integer check_lane;

  always @(*) begin
    for (check_lane = 0; check_lane < BKD_GROUP_LANES; check_lane = check_lane + 1) begin
      rxu_f2_crc_good[check_lane] = rxu_lanes_u1[check_lane] && !rxu_pds_u1[check_lane] &&
          ((rxu_f2_head_crc[check_lane*16+:16] ^ rxu_f2_tail_crc[check_lane*16+:16]) ==
           rxu_tails_u1[check_lane*32+16+:16]);
      rxu_f2_hdr[check_lane*16+:16] = rxu_lanes_u1[check_lane] ?
          rxu_data_u1[check_lane*BKD_BLOCK_BITS+:16] : 16'd0;
      rxu_f2_payload[check_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = {
        rxu_tails_u1[check_lane*32+:16],
        rxu_data_u1[check_lane*BKD_BLOCK_BITS+16+:BKD_BLOCK_BITS-16]
      };
    end
  end

  reg                      rxu_valid_u2;
  reg                      rxu_raw_u2;
  reg                      rxu_start_u2;
  reg                      rxu_crc_ok_u2;
  reg [              15:0] rxu_hdr_u2;
  reg [BKD_GROUP_BITS-1:0] rxu_data_u2;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_valid_u2  <= 1'b0;
      rxu_raw_u2    <= 1'b0;
      rxu_start_u2  <= 1'b0;
      rxu_crc_ok_u2 <= 1'b0;
      rxu_hdr_u2    <= 16'd0;
    end else begin
      rxu_valid_u2  <= rxu_run && rxu_valid_u1;
      rxu_raw_u2    <= rxu_raw_u1;
      rxu_start_u2  <= rxu_start_u1;
      rxu_crc_ok_u2 <= rxu_valid_u1 && rxu_crc_good;
      rxu_hdr_u2    <= rxu_valid_u1 ? rxu_hdr : 16'd0;
    end
  end

  // Format 2 lanes
  reg                          rxu_f2_u2;
  reg [   BKD_GROUP_LANES-1:0] rxu_lanes_u2;
  reg [   BKD_GROUP_LANES-1:0] rxu_pds_u2;
  reg [   BKD_GROUP_LANES-1:0] rxu_lane_crc_u2;
  reg [BKD_GROUP_LANES*16-1:0] rxu_lane_hdr_u2;
  reg                          rxu_resync_u2;
  reg                          rxu_ue_u2;
  reg [                  15:0] rxu_ue_hdr_u2;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_f2_u2       <= 1'b0;
      rxu_lanes_u2    <= {BKD_GROUP_LANES{1'b0}};
      rxu_pds_u2      <= {BKD_GROUP_LANES{1'b0}};
      rxu_lane_crc_u2 <= {BKD_GROUP_LANES{1'b0}};
      rxu_lane_hdr_u2 <= {BKD_GROUP_LANES * 16{1'b0}};
      rxu_resync_u2   <= 1'b0;
      rxu_ue_u2       <= 1'b0;
      rxu_ue_hdr_u2   <= 16'd0;
    end else begin
      rxu_f2_u2       <= rxu_f2_u1;
      rxu_lanes_u2    <= rxu_valid_u1 ? rxu_lanes_u1 : {BKD_GROUP_LANES{1'b0}};
      rxu_pds_u2      <= rxu_valid_u1 ? rxu_pds_u1 : {BKD_GROUP_LANES{1'b0}};
      rxu_lane_crc_u2 <= rxu_valid_u1 ? rxu_f2_crc_good : {BKD_GROUP_LANES{1'b0}};
      rxu_lane_hdr_u2 <= rxu_valid_u1 ? rxu_f2_hdr : {BKD_GROUP_LANES * 16{1'b0}};
      rxu_resync_u2   <= rxu_resync_u1;
      rxu_ue_u2       <= rxu_ue_u1;
      rxu_ue_hdr_u2   <= rxu_ue_u1 ? rxu_ue_hdr : 16'd0;
    end
  end

  always @(posedge lclk) begin
    if (rxu_valid_u1) begin
      rxu_data_u2 <= rxu_f2_u1 ? rxu_f2_payload : rxu_data_u1;
    end
  end

  // ==========================================================================
  // u3: drop of all-zero headers and output group
  // ==========================================================================
  localparam [BKD_GROUP_LANES:0] RAW_ONES = ({(BKD_GROUP_LANES + 1) {1'b1}} << S);
  localparam [BKD_GROUP_LANES-1:0] RAW_LANES = ~RAW_ONES[BKD_GROUP_LANES-1:0];

  // Format 2 drops its all-zero headers in u1, before they reach a lane
  wire rxu_zero_hdr = rxu_valid_u2 && !rxu_raw_u2 && !rxu_f2_u2 && (rxu_hdr_u2 == 16'd0);

  // The PDS flags are cleared with a group that dp_run drops in u2, because
  // a flag may only mark a lane that is presented
  wire rxu_group_u2 = rxu_run && rxu_valid_u2;

  reg rxu_out_valid_u3;
  reg rxu_out_resync_u3;
  reg [BKD_GROUP_LANES-1:0] rxu_out_lanes_u3;
  reg [BKD_GROUP_LANES-1:0] rxu_out_crc_ok_u3;
  reg [BKD_GROUP_LANES*16-1:0] rxu_out_hdr_u3;
  reg [BKD_GROUP_LANES-1:0] rxu_out_pds_u3;
  reg rxu_out_ue_u3;
  reg [15:0] rxu_out_ue_hdr_u3;
  reg [BKD_GROUP_BITS-1:0] rxu_out_data_u3;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_out_valid_u3  <= 1'b0;
      rxu_out_resync_u3 <= 1'b0;
      rxu_out_lanes_u3  <= {BKD_GROUP_LANES{1'b0}};
      rxu_out_crc_ok_u3 <= {BKD_GROUP_LANES{1'b0}};
      rxu_out_hdr_u3    <= {BKD_GROUP_LANES * 16{1'b0}};
      rxu_out_pds_u3    <= {BKD_GROUP_LANES{1'b0}};
      rxu_out_ue_u3     <= 1'b0;
      rxu_out_ue_hdr_u3 <= 16'd0;
    end else if (rxu_f2_u2) begin
      rxu_out_valid_u3  <= rxu_group_u2;
      rxu_out_resync_u3 <= rxu_start_u2 || (rxu_run && rxu_resync_u2);
      rxu_out_lanes_u3  <= rxu_lanes_u2;
      rxu_out_crc_ok_u3 <= rxu_lane_crc_u2;
      rxu_out_hdr_u3    <= rxu_lane_hdr_u2;
      rxu_out_pds_u3    <= rxu_group_u2 ? rxu_pds_u2 : {BKD_GROUP_LANES{1'b0}};
      rxu_out_ue_u3     <= rxu_run && rxu_ue_u2;
      rxu_out_ue_hdr_u3 <= (rxu_run && rxu_ue_u2) ? rxu_ue_hdr_u2 : 16'd0;
    end else begin
      rxu_out_valid_u3  <= rxu_run && rxu_valid_u2 && !rxu_zero_hdr;
      rxu_out_resync_u3 <= rxu_start_u2 || (rxu_run && rxu_zero_hdr);
      rxu_out_lanes_u3  <= rxu_raw_u2 ? RAW_LANES : {BKD_GROUP_LANES{1'b1}};
      rxu_out_crc_ok_u3 <= {BKD_GROUP_LANES{rxu_valid_u2 && rxu_crc_ok_u2}};
      rxu_out_hdr_u3    <= {BKD_GROUP_LANES{rxu_hdr_u2}};
      rxu_out_pds_u3    <= {BKD_GROUP_LANES{1'b0}};
      rxu_out_ue_u3     <= 1'b0;
      rxu_out_ue_hdr_u3 <= 16'd0;
    end
  end

  always @(posedge lclk) begin
    if (rxu_valid_u2) begin
      rxu_out_data_u3 <= rxu_data_u2;
    end
  end

  assign rxu_valid_u3   = rxu_out_valid_u3;
  assign rxu_lanes_u3   = rxu_out_lanes_u3;
  assign rxu_data_u3    = rxu_out_data_u3;
  assign rxu_hdr_u3     = rxu_out_hdr_u3;
  assign rxu_crc_ok_u3  = rxu_out_crc_ok_u3;
  assign rxu_resync_u3  = rxu_out_resync_u3;
  assign rxu_pds_u3     = rxu_out_pds_u3;
  assign rxu_ue_realign = rxu_out_ue_u3;
  assign rxu_ue_hdr_u3  = rxu_out_ue_hdr_u3;

  // Condition 4 of the PDS rule is left to bkd_rxseq
  (* unused *) wire rxu_unused = ^rxs_expect_seq;

endmodule
