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

  // Group of four lanes, or of eight with two 256-byte flit slots at S = 8
  localparam integer LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;
  localparam integer GROUP_BITS = LANES * BKD_BLOCK_BITS;
  localparam integer SLOTS = LANES / BKD_FLIT_BLOCKS;
  localparam integer COUNT_W = (S > 4) ? 4 : 3;

  // At S = 8 the lane packing and the CRC compare each get a stage of their own
  localparam integer DEEP = (S > 4) ? 1 : 0;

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
  output wire [LANES-1:0] rxu_lanes_u3;
  output wire [GROUP_BITS-1:0] rxu_data_u3;
  output wire [16*LANES-1:0] rxu_hdr_u3;
  output wire [LANES-1:0] rxu_crc_ok_u3;
  output wire rxu_resync_u3;
  output wire [LANES-1:0] rxu_pds_u3;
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

  wire rxu_format = rxu_framed_q || rxu_raw_q || rxu_f2_q;

  // Retry is settled before dp_run rises as well. At S = 8 it is registered,
  // which keeps the port off the Format 2 grid and its fill count.
  wire rxu_retry;

  generate
    if (DEEP != 0) begin : g_retry_reg
      reg rxu_retry_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxu_retry_q <= 1'b0;
        end else begin
          rxu_retry_q <= cfg_retry;
        end
      end

      assign rxu_retry = rxu_retry_q;
    end else begin : g_retry_direct
      assign rxu_retry = cfg_retry;
    end
  endgenerate

  // ==========================================================================
  // u0: RDI input register
  // ==========================================================================
  // A beat is taken while dp_run is high and then drains through every
  // stage. The framing state follows a copy of dp_run that moves with the
  // beats, so it is dropped after the last beat taken and before the first
  // beat of the next Active entry.
  reg         rxu_in_valid_u0;
  reg         rxu_run_u0;
  reg [W-1:0] rxu_in_data_u0;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_in_valid_u0 <= 1'b0;
      rxu_run_u0      <= 1'b0;
    end else begin
      rxu_in_valid_u0 <= cfg_run && rdi_pl_valid;
      rxu_run_u0      <= cfg_run;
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
  // complete at most one flit up to 256 bytes and two at 512 bytes.
  wire                    rxu_take = rxu_format && rxu_in_valid_u0;
  wire    [        S-1:0] rxu_par_lanes = (rxu_framed_q || rxu_f2_q) ? par_rx_mask : {S{1'b0}};

  reg     [COUNT_W*S-1:0] rxu_rank;
  reg     [  COUNT_W-1:0] rxu_data_count;
  integer                 rank_lane;

  always @(*) begin
    rxu_data_count = {COUNT_W{1'b0}};
    for (rank_lane = 0; rank_lane < S; rank_lane = rank_lane + 1) begin
      rxu_rank[rank_lane*COUNT_W+:COUNT_W] = rxu_data_count;
      rxu_data_count = rxu_data_count + {{COUNT_W - 1{1'b0}}, ~rxu_par_lanes[rank_lane]};
    end
  end

  // Data lanes packed toward lane 0
  wire [S*BKD_BLOCK_BITS-1:0] rxu_packed;

  generate
    if (DEEP != 0) begin : g_pack_run
      // The parity lanes of a beat are one run of at most four, so each slot
      // takes its own lane below the run and the lane one run length above
      // it from there on. A one-hot select of five lanes replaces the rank
      // compare, which the mask would otherwise reach through every slot.
      localparam integer RUN_MAX = 4;

      // The run has d lanes when d shifted copies of the mask still meet and
      // d + 1 do not, which needs no count of the mask
      reg     [               S-1:0] run_and;
      reg     [         RUN_MAX+1:1] run_least;
      reg     [           RUN_MAX:0] run_is;
      reg     [               S-1:0] run_below;
      integer                        run_length;
      integer                        below_lane;
      integer                        run_slot;
      integer                        run_shift;
      reg     [S*BKD_BLOCK_BITS-1:0] packed_run;

      always @(*) begin
        run_and      = rxu_par_lanes;
        run_least[1] = |run_and;
        for (run_length = 2; run_length <= RUN_MAX + 1; run_length = run_length + 1) begin
          run_and               = run_and & (rxu_par_lanes >> (run_length - 1));
          run_least[run_length] = |run_and;
        end
        run_is[0] = !run_least[1];
        for (run_length = 1; run_length <= RUN_MAX; run_length = run_length + 1) begin
          run_is[run_length] = run_least[run_length] && !run_least[run_length+1];
        end
        run_below[0] = rxu_par_lanes[0];
        for (below_lane = 1; below_lane < S; below_lane = below_lane + 1) begin
          run_below[below_lane] = run_below[below_lane-1] || rxu_par_lanes[below_lane];
        end
      end

      always @(*) begin
        packed_run = {S * BKD_BLOCK_BITS{1'b0}};
        for (run_slot = 0; run_slot < S; run_slot = run_slot + 1) begin
          for (run_shift = 0; run_shift <= RUN_MAX; run_shift = run_shift + 1) begin
            if ((run_slot + run_shift < S) && ((run_shift == 0) ? !run_below[run_slot] :
                run_below[run_slot] && run_is[run_shift])) begin
              packed_run[run_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
                  packed_run[run_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] |
                  rxu_in_data_u0[(run_slot+run_shift)*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            end
          end
        end
      end

      assign rxu_packed = packed_run;
      (* unused *) wire rank_unused = ^rxu_rank;
    end else begin : g_pack_rank
      // Ranks are three bits wide up to S = 4
      reg     [S*BKD_BLOCK_BITS-1:0] packed_rank;
      integer                        pack_slot;
      integer                        pack_lane;

      always @(*) begin
        packed_rank = {S * BKD_BLOCK_BITS{1'b0}};
        for (pack_slot = 0; pack_slot < S; pack_slot = pack_slot + 1) begin
          for (pack_lane = 0; pack_lane < S; pack_lane = pack_lane + 1) begin
            if (!rxu_par_lanes[pack_lane] && (rxu_rank[pack_lane*3+:3] == pack_slot[2:0])) begin
              packed_rank[pack_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
                  rxu_in_data_u0[pack_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
            end
          end
        end
      end

      assign rxu_packed = packed_rank;
    end
  endgenerate

  // Packed lanes as the assembly takes them
  wire                        rxu_asm_run;
  wire                        rxu_asm_take;
  wire [S*BKD_BLOCK_BITS-1:0] rxu_asm_blocks;
  wire [         COUNT_W-1:0] rxu_asm_count;
  wire                        rxu_asm_start;
  wire [               W-1:0] rxu_asm_raw;

  generate
    if (DEEP != 0) begin : g_pack_stage
      reg                        rxu_pack_valid_q;
      reg                        rxu_pack_run_q;
      reg [         COUNT_W-1:0] rxu_pack_count_q;
      reg                        rxu_pack_start_q;
      reg [S*BKD_BLOCK_BITS-1:0] rxu_pack_blocks_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxu_pack_valid_q <= 1'b0;
          rxu_pack_run_q   <= 1'b0;
          rxu_pack_count_q <= {COUNT_W{1'b0}};
          rxu_pack_start_q <= 1'b0;
        end else begin
          rxu_pack_valid_q <= rxu_take;
          rxu_pack_run_q   <= rxu_run_u0;
          rxu_pack_count_q <= rxu_data_count;
          rxu_pack_start_q <= dp_start;
        end
      end

      always @(posedge lclk) begin
        if (rxu_take) begin
          rxu_pack_blocks_q <= rxu_packed;
        end
      end

      // A raw beat has no parity lanes, so its packed lanes are the beat
      assign rxu_asm_run    = rxu_pack_run_q;
      assign rxu_asm_take   = rxu_pack_valid_q;
      assign rxu_asm_blocks = rxu_pack_blocks_q;
      assign rxu_asm_count  = rxu_pack_count_q;
      assign rxu_asm_start  = rxu_pack_start_q;
      assign rxu_asm_raw    = rxu_pack_blocks_q;
    end else begin : g_pack_direct
      assign rxu_asm_run    = rxu_run_u0;
      assign rxu_asm_take   = rxu_take;
      assign rxu_asm_blocks = rxu_packed;
      assign rxu_asm_count  = rxu_data_count;
      assign rxu_asm_start  = dp_start;
      assign rxu_asm_raw    = rxu_in_data_u0;
    end
  endgenerate

  reg     [                    1:0] rxu_held_count_q;
  reg     [HELD*BKD_BLOCK_BITS-1:0] rxu_held_q;

  // Held blocks followed by the packed data lanes
  reg     [SPAN*BKD_BLOCK_BITS-1:0] rxu_span;
  integer                           span_slot;
  integer                           span_lane;

  always @(*) begin
    rxu_span = {SPAN * BKD_BLOCK_BITS{1'b0}};
    for (span_slot = 0; span_slot < SPAN; span_slot = span_slot + 1) begin
      if (span_slot[COUNT_W-1:0] < {{COUNT_W - 2{1'b0}}, rxu_held_count_q}) begin
        rxu_span[span_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
            rxu_held_q[span_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      end else begin
        for (span_lane = 0; span_lane < S; span_lane = span_lane + 1) begin
          if (span_slot[COUNT_W-1:0] ==
              span_lane[COUNT_W-1:0] + {{COUNT_W - 2{1'b0}}, rxu_held_count_q}) begin
            rxu_span[span_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
                rxu_asm_blocks[span_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
          end
        end
      end
    end
  end

  localparam [COUNT_W-1:0] ONE_FLIT = BKD_FLIT_BLOCKS[COUNT_W-1:0];

  wire [COUNT_W-1:0] rxu_total = {{COUNT_W - 2{1'b0}}, rxu_held_count_q} +
      (rxu_asm_take ? rxu_asm_count : {COUNT_W{1'b0}});
  wire rxu_flit_done = rxu_asm_take && rxu_framed_q && (rxu_total >= ONE_FLIT);
  wire rxu_flit_pair;

  generate
    if (SLOTS > 1) begin : g_pair
      localparam integer TWO_FLIT_BLOCKS = 2 * BKD_FLIT_BLOCKS;
      localparam [COUNT_W-1:0] TWO_FLITS = TWO_FLIT_BLOCKS[COUNT_W-1:0];
      assign rxu_flit_pair = rxu_asm_take && rxu_framed_q && (rxu_total >= TWO_FLITS);
    end else begin : g_single
      assign rxu_flit_pair = 1'b0;
    end
  endgenerate

  // Blocks left over after the completed flits move down by four per flit
  reg     [HELD*BKD_BLOCK_BITS-1:0] rxu_held_next;
  integer                           held_slot;

  always @(*) begin
    rxu_held_next = rxu_held_q;
    for (held_slot = 0; held_slot < HELD; held_slot = held_slot + 1) begin
      if (rxu_flit_done) begin
        if (held_slot + BKD_FLIT_BLOCKS < SPAN) begin
          rxu_held_next[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
              rxu_span[(held_slot+BKD_FLIT_BLOCKS)*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        end
        if (rxu_flit_pair && (held_slot + 2 * BKD_FLIT_BLOCKS < SPAN)) begin
          rxu_held_next[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
              rxu_span[(held_slot+2*BKD_FLIT_BLOCKS)*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        end
      end else if (rxu_asm_take && rxu_framed_q) begin
        rxu_held_next[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
            rxu_span[held_slot*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      end
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_held_count_q <= 2'd0;
    end else if (!rxu_asm_run) begin
      rxu_held_count_q <= 2'd0;
    end else if (rxu_asm_take && rxu_framed_q) begin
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
      .run        (rxu_asm_run && rxu_f2_q),
      .retry      (rxu_retry),
      .take       (rxu_asm_take && rxu_f2_q),
      .blocks     (rxu_asm_blocks),
      .data_count (rxu_asm_count),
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
  reg     [GROUP_BITS-1:0] rxu_f2_group;
  reg     [  LANES*32-1:0] rxu_f2_tails;
  reg     [     LANES-1:0] rxu_f2_lane_mask;
  reg     [     LANES-1:0] rxu_f2_pds_mask;
  integer                  f2_lane;

  always @(*) begin
    rxu_f2_group     = {GROUP_BITS{1'b0}};
    rxu_f2_tails     = {LANES * 32{1'b0}};
    rxu_f2_lane_mask = {LANES{1'b0}};
    rxu_f2_pds_mask  = {LANES{1'b0}};
    for (f2_lane = 0; f2_lane < S; f2_lane = f2_lane + 1) begin
      rxu_f2_group[f2_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] =
          rxu_f2_flits[f2_lane*BKD_LANE_BITS+:BKD_BLOCK_BITS];
      rxu_f2_tails[f2_lane*32+:32] = rxu_f2_flits[f2_lane*BKD_LANE_BITS+BKD_BLOCK_BITS+:32];
      rxu_f2_lane_mask[f2_lane] = rxu_f2_lanes[f2_lane];
      rxu_f2_pds_mask[f2_lane] = rxu_f2_pds[f2_lane];
    end
  end

  // Raw beats go through as groups of S lanes
  reg                  rxu_valid_u1;
  reg                  rxu_raw_u1;
  reg                  rxu_start_u1;
  reg                  rxu_pair_u1;
  reg [GROUP_BITS-1:0] rxu_data_u1;
  reg                  rxu_f2_u1;
  reg [     LANES-1:0] rxu_lanes_u1;
  reg [     LANES-1:0] rxu_pds_u1;
  reg                  rxu_resync_u1;
  reg                  rxu_ue_u1;
  reg                  rxu_ue_fill_u1;
  reg                  rxu_ue_held_u1;
  reg                  rxu_ue_fresh_u1;
  reg [          15:0] rxu_held_hdr_u1;
  reg [  LANES*32-1:0] rxu_tails_u1;

  reg [GROUP_BITS-1:0] rxu_raw_group;

  always @(*) begin
    rxu_raw_group        = {GROUP_BITS{1'b0}};
    rxu_raw_group[W-1:0] = rxu_asm_raw;
  end

  wire rxu_f2_take = rxu_asm_take && rxu_f2_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_valid_u1    <= 1'b0;
      rxu_raw_u1      <= 1'b0;
      rxu_start_u1    <= 1'b0;
      rxu_pair_u1     <= 1'b0;
      rxu_f2_u1       <= 1'b0;
      rxu_lanes_u1    <= {LANES{1'b0}};
      rxu_pds_u1      <= {LANES{1'b0}};
      rxu_resync_u1   <= 1'b0;
      rxu_ue_u1       <= 1'b0;
      rxu_ue_fill_u1  <= 1'b0;
      rxu_ue_held_u1  <= 1'b0;
      rxu_ue_fresh_u1 <= 1'b0;
    end else begin
      rxu_valid_u1 <= rxu_flit_done || (rxu_asm_take && rxu_raw_q) || (rxu_f2_take && rxu_f2_valid);
      rxu_raw_u1 <= rxu_raw_q;
      rxu_start_u1 <= rxu_asm_start;
      rxu_pair_u1 <= rxu_flit_pair;
      rxu_f2_u1 <= rxu_f2_q;
      rxu_lanes_u1 <= rxu_f2_take ? rxu_f2_lane_mask : {LANES{1'b0}};
      rxu_pds_u1 <= rxu_f2_take ? rxu_f2_pds_mask : {LANES{1'b0}};
      rxu_resync_u1 <= rxu_f2_take && rxu_f2_resync;
      rxu_ue_u1 <= rxu_f2_take && rxu_f2_ue;
      rxu_ue_fill_u1 <= rxu_f2_take && rxu_f2_ue_fill;
      rxu_ue_held_u1 <= rxu_f2_take && rxu_f2_ue_held;
      rxu_ue_fresh_u1 <= rxu_f2_take && rxu_f2_ue_fresh;
    end
  end

  // Every Format 2 beat loads the group, valid lanes or not, which keeps the
  // realignment decision off the load enable
  always @(posedge lclk) begin
    if (rxu_flit_done) begin
      rxu_data_u1 <= rxu_span[GROUP_BITS-1:0];
    end else if (rxu_asm_take && rxu_raw_q) begin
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
    end else if (rxu_pds_u1 != {LANES{1'b0}}) begin
      rxu_pds_hdr_q <= rxu_pds_hdr;
    end
  end

  // A failed fresh candidate is lane 0 of the beat's group
  wire [15:0] rxu_ue_hdr = rxu_ue_fill_u1 ? rxu_pds_hdr_q : rxu_ue_held_u1 ? rxu_held_hdr_u1 :
      rxu_ue_fresh_u1 ? rxu_data_u1[15:0] : rxu_pds_hdr;

  // ==========================================================================
  // u2: CRC check and header
  // ==========================================================================
  wire rxu_valid_c;
  wire rxu_raw_c;
  wire rxu_start_c;
  wire rxu_pair_c;
  wire rxu_f2_c;
  wire [LANES-1:0] rxu_lanes_c;
  wire [LANES-1:0] rxu_pds_c;
  wire rxu_resync_c;
  wire rxu_ue_c;
  wire [15:0] rxu_ue_hdr_c;
  wire [SLOTS*16-1:0] rxu_hdr_c;
  wire [LANES*16-1:0] rxu_f2_hdr_c;
  wire [GROUP_BITS-1:0] rxu_data_c;
  wire [SLOTS-1:0] rxu_crc_good;
  wire [LANES-1:0] rxu_f2_crc_good;

  bkd_rxunpack_crc #(
      .RDI_BYTES(RDI_BYTES)
  ) u_crc (
      .lclk           (lclk),
      .rst_n          (rst_n),
      .rxu_crc_mid_q  (rxu_crc_mid_q),
      .rxu_hdr_end_q  (rxu_hdr_end_q),
      .rxu_valid_u1   (rxu_valid_u1),
      .rxu_raw_u1     (rxu_raw_u1),
      .rxu_start_u1   (rxu_start_u1),
      .rxu_pair_u1    (rxu_pair_u1),
      .rxu_f2_u1      (rxu_f2_u1),
      .rxu_lanes_u1   (rxu_lanes_u1),
      .rxu_pds_u1     (rxu_pds_u1),
      .rxu_resync_u1  (rxu_resync_u1),
      .rxu_ue_u1      (rxu_ue_u1),
      .rxu_ue_hdr     (rxu_ue_hdr),
      .rxu_data_u1    (rxu_data_u1),
      .rxu_tails_u1   (rxu_tails_u1),
      .rxu_valid_c    (rxu_valid_c),
      .rxu_raw_c      (rxu_raw_c),
      .rxu_start_c    (rxu_start_c),
      .rxu_pair_c     (rxu_pair_c),
      .rxu_f2_c       (rxu_f2_c),
      .rxu_lanes_c    (rxu_lanes_c),
      .rxu_pds_c      (rxu_pds_c),
      .rxu_resync_c   (rxu_resync_c),
      .rxu_ue_c       (rxu_ue_c),
      .rxu_ue_hdr_c   (rxu_ue_hdr_c),
      .rxu_hdr_c      (rxu_hdr_c),
      .rxu_f2_hdr_c   (rxu_f2_hdr_c),
      .rxu_data_c     (rxu_data_c),
      .rxu_crc_good   (rxu_crc_good),
      .rxu_f2_crc_good(rxu_f2_crc_good)
  );

  reg                  rxu_valid_u2;
  reg                  rxu_raw_u2;
  reg                  rxu_start_u2;
  reg                  rxu_pair_u2;
  reg [     SLOTS-1:0] rxu_crc_ok_u2;
  reg [  SLOTS*16-1:0] rxu_hdr_u2;
  reg [GROUP_BITS-1:0] rxu_data_u2;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_valid_u2  <= 1'b0;
      rxu_raw_u2    <= 1'b0;
      rxu_start_u2  <= 1'b0;
      rxu_pair_u2   <= 1'b0;
      rxu_crc_ok_u2 <= {SLOTS{1'b0}};
      rxu_hdr_u2    <= {SLOTS * 16{1'b0}};
    end else begin
      rxu_valid_u2  <= rxu_valid_c;
      rxu_raw_u2    <= rxu_raw_c;
      rxu_start_u2  <= rxu_start_c;
      rxu_pair_u2   <= rxu_valid_c && rxu_pair_c;
      rxu_crc_ok_u2 <= {SLOTS{rxu_valid_c}} & rxu_crc_good;
      rxu_hdr_u2    <= rxu_valid_c ? rxu_hdr_c : {SLOTS * 16{1'b0}};
    end
  end

  // Format 2 lanes
  reg                rxu_f2_u2;
  reg [   LANES-1:0] rxu_lanes_u2;
  reg [   LANES-1:0] rxu_pds_u2;
  reg [   LANES-1:0] rxu_lane_crc_u2;
  reg [LANES*16-1:0] rxu_lane_hdr_u2;
  reg                rxu_resync_u2;
  reg                rxu_ue_u2;
  reg [        15:0] rxu_ue_hdr_u2;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_f2_u2       <= 1'b0;
      rxu_lanes_u2    <= {LANES{1'b0}};
      rxu_pds_u2      <= {LANES{1'b0}};
      rxu_lane_crc_u2 <= {LANES{1'b0}};
      rxu_lane_hdr_u2 <= {LANES * 16{1'b0}};
      rxu_resync_u2   <= 1'b0;
      rxu_ue_u2       <= 1'b0;
      rxu_ue_hdr_u2   <= 16'd0;
    end else begin
      rxu_f2_u2       <= rxu_f2_c;
      rxu_lanes_u2    <= rxu_valid_c ? rxu_lanes_c : {LANES{1'b0}};
      rxu_pds_u2      <= rxu_valid_c ? rxu_pds_c : {LANES{1'b0}};
      rxu_lane_crc_u2 <= rxu_valid_c ? rxu_f2_crc_good : {LANES{1'b0}};
      rxu_lane_hdr_u2 <= rxu_valid_c ? rxu_f2_hdr_c : {LANES * 16{1'b0}};
      rxu_resync_u2   <= rxu_resync_c;
      rxu_ue_u2       <= rxu_ue_c;
      rxu_ue_hdr_u2   <= rxu_ue_c ? rxu_ue_hdr_c : 16'd0;
    end
  end

  always @(posedge lclk) begin
    if (rxu_valid_c) begin
      rxu_data_u2 <= rxu_data_c;
    end
  end

  // ==========================================================================
  // u3: drop of all-zero headers and output group
  // ==========================================================================
  localparam [LANES:0] RAW_ONES = ({(LANES + 1) {1'b1}} << S);
  localparam [LANES-1:0] RAW_LANES = ~RAW_ONES[LANES-1:0];

  // Group of the framed formats and of raw beats. Format 2 drops its all-zero
  // flits in u1, before they reach a lane. A zero header is an all-zero
  // flit only with a good CRC, and a CRC-bad flit is presented with it.
  wire                  rxu_fr_valid;
  wire                  rxu_fr_resync;
  wire [     LANES-1:0] rxu_fr_lanes;
  wire [     LANES-1:0] rxu_fr_crc_ok;
  wire [  LANES*16-1:0] rxu_fr_hdr;
  wire [GROUP_BITS-1:0] rxu_fr_data;

  generate
    if (SLOTS > 1) begin : g_out_pair
      // Each flit keeps its slot, and a dropped flit in either slot gives a
      // resync that bkd_rxseq takes between the two slots, where the dropped
      // flit lay in the stream
      wire [15:0] hdr0 = rxu_hdr_u2[15:0];
      wire [15:0] hdr1 = rxu_hdr_u2[31:16];
      wire        framed = rxu_valid_u2 && !rxu_raw_u2 && !rxu_f2_u2;
      wire        empty0 = (hdr0 == 16'd0) && rxu_crc_ok_u2[0];
      wire        empty1 = (hdr1 == 16'd0) && rxu_crc_ok_u2[1];
      wire        zero0 = framed && empty0;
      wire        zero1 = framed && rxu_pair_u2 && empty1;
      wire        keep0 = rxu_raw_u2 || (rxu_valid_u2 && !empty0);
      wire        keep1 = rxu_raw_u2 || (rxu_pair_u2 && !empty1);

      assign rxu_fr_valid = rxu_valid_u2 && (keep0 || keep1);
      assign rxu_fr_resync = rxu_start_u2 || zero0 || zero1;
      assign rxu_fr_lanes = rxu_raw_u2 ? RAW_LANES :
          {{BKD_FLIT_BLOCKS{keep1}}, {BKD_FLIT_BLOCKS{keep0}}};
      assign rxu_fr_crc_ok = {
        {BKD_FLIT_BLOCKS{keep1 && rxu_crc_ok_u2[1]}}, {BKD_FLIT_BLOCKS{keep0 && rxu_crc_ok_u2[0]}}
      };
      assign rxu_fr_hdr = {
        {BKD_FLIT_BLOCKS{keep1 ? hdr1 : 16'd0}}, {BKD_FLIT_BLOCKS{keep0 ? hdr0 : 16'd0}}
      };
      assign rxu_fr_data = rxu_data_u2;
    end else begin : g_out_single
      wire zero = rxu_valid_u2 && !rxu_raw_u2 && !rxu_f2_u2 && (rxu_hdr_u2 == 16'd0) &&
          rxu_crc_ok_u2[0];

      assign rxu_fr_valid  = rxu_valid_u2 && !zero;
      assign rxu_fr_resync = rxu_start_u2 || zero;
      assign rxu_fr_lanes  = rxu_raw_u2 ? RAW_LANES : {LANES{1'b1}};
      assign rxu_fr_crc_ok = {LANES{rxu_valid_u2 && rxu_crc_ok_u2[0]}};
      assign rxu_fr_hdr    = {LANES{rxu_hdr_u2}};
      assign rxu_fr_data   = rxu_data_u2;
      (* unused *) wire pair_unused = rxu_pair_u2;
    end
  endgenerate

  reg                  rxu_out_valid_u3;
  reg                  rxu_out_resync_u3;
  reg [     LANES-1:0] rxu_out_lanes_u3;
  reg [     LANES-1:0] rxu_out_crc_ok_u3;
  reg [  LANES*16-1:0] rxu_out_hdr_u3;
  reg [     LANES-1:0] rxu_out_pds_u3;
  reg                  rxu_out_ue_u3;
  reg [          15:0] rxu_out_ue_hdr_u3;
  reg [GROUP_BITS-1:0] rxu_out_data_u3;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_out_valid_u3  <= 1'b0;
      rxu_out_resync_u3 <= 1'b0;
      rxu_out_lanes_u3  <= {LANES{1'b0}};
      rxu_out_crc_ok_u3 <= {LANES{1'b0}};
      rxu_out_hdr_u3    <= {LANES * 16{1'b0}};
      rxu_out_pds_u3    <= {LANES{1'b0}};
      rxu_out_ue_u3     <= 1'b0;
      rxu_out_ue_hdr_u3 <= 16'd0;
    end else if (rxu_f2_u2) begin
      rxu_out_valid_u3  <= rxu_valid_u2;
      rxu_out_resync_u3 <= rxu_start_u2 || rxu_resync_u2;
      rxu_out_lanes_u3  <= rxu_lanes_u2;
      rxu_out_crc_ok_u3 <= rxu_lane_crc_u2;
      rxu_out_hdr_u3    <= rxu_lane_hdr_u2;
      rxu_out_pds_u3    <= rxu_pds_u2;
      rxu_out_ue_u3     <= rxu_ue_u2;
      rxu_out_ue_hdr_u3 <= rxu_ue_hdr_u2;
    end else begin
      rxu_out_valid_u3  <= rxu_fr_valid;
      rxu_out_resync_u3 <= rxu_fr_resync;
      rxu_out_lanes_u3  <= rxu_fr_lanes;
      rxu_out_crc_ok_u3 <= rxu_fr_crc_ok;
      rxu_out_hdr_u3    <= rxu_fr_hdr;
      rxu_out_pds_u3    <= {LANES{1'b0}};
      rxu_out_ue_u3     <= 1'b0;
      rxu_out_ue_hdr_u3 <= 16'd0;
    end
  end

  always @(posedge lclk) begin
    if (rxu_valid_u2) begin
      rxu_out_data_u3 <= rxu_f2_u2 ? rxu_data_u2 : rxu_fr_data;
    end
  end

  // Groups still draining when the RDI enters Reset are dropped once the
  // format is cleared, because that entry clears all receive state and the
  // checks downstream read the resolved format. A group at u0 at the clear
  // leaves u3 DRAIN cycles later, and the format can be set again sooner, so
  // the outputs stay masked for DRAIN cycles after the clear ends. The first
  // beat of the next run reaches u3 later than that.
  localparam [2:0] DRAIN = (DEEP != 0) ? 3'd5 : 3'd3;

  reg [2:0] rxu_drain_q;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxu_drain_q <= DRAIN;
    end else if (cfg_fmt == BKD_FMT_NONE) begin
      rxu_drain_q <= DRAIN;
    end else if (rxu_drain_q != 3'd0) begin
      rxu_drain_q <= rxu_drain_q - 3'd1;
    end
  end

  wire rxu_out_keep = (cfg_fmt != BKD_FMT_NONE) && (rxu_drain_q == 3'd0);

  assign rxu_valid_u3   = rxu_out_valid_u3 && rxu_out_keep;
  assign rxu_lanes_u3   = rxu_out_lanes_u3;
  assign rxu_data_u3    = rxu_out_data_u3;
  assign rxu_hdr_u3     = rxu_out_hdr_u3;
  assign rxu_crc_ok_u3  = rxu_out_crc_ok_u3;
  assign rxu_resync_u3  = rxu_out_resync_u3 && rxu_out_keep;
  assign rxu_pds_u3     = rxu_out_keep ? rxu_out_pds_u3 : {LANES{1'b0}};
  assign rxu_ue_realign = rxu_out_ue_u3 && rxu_out_keep;
  assign rxu_ue_hdr_u3  = rxu_out_keep ? rxu_out_ue_hdr_u3 : 16'd0;

  // Condition 4 of the PDS rule is left to bkd_rxseq
  (* unused *) wire rxu_unused = ^rxs_expect_seq;

endmodule
