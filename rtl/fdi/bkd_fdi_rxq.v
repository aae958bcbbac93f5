// ============================================================================
// bkd_fdi_rxq.v : FDI receive FIFO of blocks
// ============================================================================

module bkd_fdi_rxq (
    lclk,
    rst_n,
    lsm_flush,
    rxq_wr,
    rxq_lanes,
    rxq_data,
    rxq_protid,
    rxq_room,
    fdi_pl_valid,
    fdi_pl_lanes,
    fdi_pl_data,
    fdi_pl_protid,
    fdi_lp_ready
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer W = RDI_BYTES * 8;
  localparam integer WIDE = (S > BKD_GROUP_LANES) ? 1 : 0;
  localparam integer GROUP = (WIDE != 0) ? S : BKD_GROUP_LANES;
  localparam integer GROUP_BITS = GROUP * BKD_BLOCK_BITS;
  localparam integer QUEUE = (WIDE != 0) ? BKD_RXQ_BLOCKS_W512 : BKD_RXQ_BLOCKS;
  localparam integer BANKS = GROUP;
  localparam integer ROWS = QUEUE / BANKS;
  localparam integer PTR_W = (WIDE != 0) ? 6 : 5;
  localparam integer BANK_W = (WIDE != 0) ? 3 : 2;
  localparam integer ROW_W = PTR_W - BANK_W;
  localparam integer CNT_W = PTR_W + 1;
  localparam integer OFFER_W = BANK_W + 1;
  localparam integer ONE_GROUP = GROUP;
  localparam integer TWO_GROUPS = 2 * GROUP;
  localparam [CNT_W-1:0] QUEUE_CNT = QUEUE[CNT_W-1:0];
  localparam [CNT_W-1:0] ONE_GROUP_CNT = ONE_GROUP[CNT_W-1:0];
  localparam [CNT_W-1:0] TWO_GROUPS_CNT = TWO_GROUPS[CNT_W-1:0];
  localparam [CNT_W-1:0] BEAT_CNT = S[CNT_W-1:0];
  localparam [OFFER_W-1:0] BEAT_OFFER = S[OFFER_W-1:0];

  input wire lclk;
  input wire rst_n;
  input wire lsm_flush;
  input wire rxq_wr;
  input wire [GROUP-1:0] rxq_lanes;
  input wire [GROUP_BITS-1:0] rxq_data;
  input wire [2*GROUP-1:0] rxq_protid;
  output wire rxq_room;
  output wire fdi_pl_valid;
  output wire [S-1:0] fdi_pl_lanes;
  output reg [W-1:0] fdi_pl_data;
  output reg [2*S-1:0] fdi_pl_protid;
  input wire fdi_lp_ready;

  // Lane of the n-th set bit of a group mask
  function [BANK_W-1:0] nth_lane;
    input [GROUP-1:0] mask;
    input [BANK_W-1:0] rank;
    integer            bit_index;
    reg     [BANK_W:0] seen;
    begin
      nth_lane = {BANK_W{1'b0}};
      seen     = {(BANK_W + 1) {1'b0}};
      for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
        if (mask[bit_index]) begin
          if (seen == {1'b0, rank}) begin
            nth_lane = bit_index[BANK_W-1:0];
          end
          seen = seen + 1'b1;
        end
      end
    end
  endfunction

  // Number of set bits of a group mask below a lane
  function [BANK_W-1:0] lanes_below;
    input [GROUP-1:0] mask;
    input integer position;
    integer bit_index;
    begin
      lanes_below = {BANK_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
        if (bit_index < position) begin
          lanes_below = lanes_below + {{(BANK_W - 1) {1'b0}}, mask[bit_index]};
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Pointers and occupancy
  // --------------------------------------------------------------------------
  reg  [  PTR_W-1:0] fdi_rx_wr_ptr;
  reg  [  PTR_W-1:0] fdi_rx_rd_ptr;
  reg  [  CNT_W-1:0] fdi_rx_count;
  reg  [OFFER_W-1:0] fdi_rx_offer;
  reg                fdi_rx_valid;
  reg                fdi_rx_room_one;
  reg                fdi_rx_room_two;

  wire [OFFER_W-1:0] fdi_rx_wr_blocks;

  generate
    if (WIDE != 0) begin : g_wr_wide
      wire [2:0] fdi_rx_wr_low;
      wire [2:0] fdi_rx_wr_high;

      bkd_popcount #(
          .WIDTH(GROUP / 2)
      ) u_wr_low (
          .bits (rxq_lanes[GROUP/2-1:0]),
          .count(fdi_rx_wr_low)
      );

      bkd_popcount #(
          .WIDTH(GROUP / 2)
      ) u_wr_high (
          .bits (rxq_lanes[GROUP-1:GROUP/2]),
          .count(fdi_rx_wr_high)
      );

      assign fdi_rx_wr_blocks = {1'b0, fdi_rx_wr_low} + {1'b0, fdi_rx_wr_high};
    end else begin : g_wr_narrow
      bkd_popcount #(
          .WIDTH(GROUP)
      ) u_wr_blocks (
          .bits (rxq_lanes),
          .count(fdi_rx_wr_blocks)
      );
    end
  endgenerate

  assign fdi_pl_valid = fdi_rx_valid & ~lsm_flush;

  wire fdi_rx_read = fdi_pl_valid & fdi_lp_ready;
  wire [CNT_W-1:0] fdi_rx_pop_n = fdi_rx_read ? {{(CNT_W - OFFER_W) {1'b0}}, fdi_rx_offer} :
      {CNT_W{1'b0}};
  wire [PTR_W-1:0] fdi_rx_rd_next = fdi_rx_rd_ptr + fdi_rx_pop_n[PTR_W-1:0];

  // The offer is held until it is taken. The 256-byte formats and Format 1
  // write whole beats, so their offer is always S blocks, or one flit in
  // slot 0 at 512 bytes.
  wire fdi_rx_hold = fdi_rx_valid & ~fdi_rx_read;

  // A write is never refused here, because rxseq writes only while room is
  // reported. The guard keeps the pointers sane should that ever fail.
  wire fdi_rx_push;
  wire [CNT_W-1:0] fdi_rx_push_n;
  wire [CNT_W-1:0] fdi_rx_count_next;
  wire [OFFER_W-1:0] fdi_rx_offer_free;
  wire fdi_rx_room_one_next;
  wire fdi_rx_room_two_next;

  genvar blocks;
  generate
    if (WIDE != 0) begin : g_count_wide
      // The next offer and room are computed for every block count that a
      // group can add, with and without a transfer, and picked by the
      // group's count and the transfer last, which keeps the adders off the
      // paths from rxq_lanes and fdi_lp_ready. Room reported for a group
      // means that a whole group fits by the write, so the guard compares
      // the count alone.
      localparam [31:0] FIT_WORD = QUEUE - GROUP;
      localparam [31:0] ONE_WORD = QUEUE - ONE_GROUP;
      localparam [31:0] TWO_WORD = QUEUE - TWO_GROUPS;
      localparam [CNT_W-1:0] FIT_LIMIT = FIT_WORD[CNT_W-1:0];
      localparam [CNT_W-1:0] ONE_LIMIT = ONE_WORD[CNT_W-1:0];
      localparam [CNT_W-1:0] TWO_LIMIT = TWO_WORD[CNT_W-1:0];

      wire [CNT_W-1:0] fdi_rx_after_read = fdi_rx_count -
          {{(CNT_W - OFFER_W) {1'b0}}, fdi_rx_offer};
      wire [GROUP:0] fdi_rx_one_stay;
      wire [GROUP:0] fdi_rx_one_read;
      wire [GROUP:0] fdi_rx_two_stay;
      wire [GROUP:0] fdi_rx_two_read;
      wire [OFFER_W-1:0] fdi_rx_offer_stay[0:GROUP];
      wire [OFFER_W-1:0] fdi_rx_offer_read[0:GROUP];

      for (blocks = 0; blocks <= GROUP; blocks = blocks + 1) begin : g_by_blocks
        localparam [CNT_W-1:0] BLOCKS = blocks;
        wire [CNT_W-1:0] fdi_rx_sum_stay = fdi_rx_count + BLOCKS;
        wire [CNT_W-1:0] fdi_rx_sum_read = fdi_rx_after_read + BLOCKS;
        assign fdi_rx_one_stay[blocks] = (fdi_rx_sum_stay <= ONE_LIMIT);
        assign fdi_rx_one_read[blocks] = (fdi_rx_sum_read <= ONE_LIMIT);
        assign fdi_rx_two_stay[blocks] = (fdi_rx_sum_stay <= TWO_LIMIT);
        assign fdi_rx_two_read[blocks] = (fdi_rx_sum_read <= TWO_LIMIT);
        assign fdi_rx_offer_stay[blocks] = (fdi_rx_sum_stay >= BEAT_CNT) ? BEAT_OFFER :
            fdi_rx_sum_stay[OFFER_W-1:0];
        assign fdi_rx_offer_read[blocks] = (fdi_rx_sum_read >= BEAT_CNT) ? BEAT_OFFER :
            fdi_rx_sum_read[OFFER_W-1:0];
      end

      (* unused *)wire fdi_rx_pop_unused = fdi_rx_pop_n[CNT_W-1];
      wire fdi_rx_fits = (fdi_rx_count <= FIT_LIMIT);
      assign fdi_rx_push = rxq_wr & fdi_rx_fits;
      assign fdi_rx_push_n = fdi_rx_push ? {{(CNT_W - OFFER_W) {1'b0}}, fdi_rx_wr_blocks} :
          {CNT_W{1'b0}};

      wire [OFFER_W-1:0] fdi_rx_added = fdi_rx_push ? fdi_rx_wr_blocks : {OFFER_W{1'b0}};
      assign fdi_rx_count_next = (fdi_rx_read ? fdi_rx_after_read : fdi_rx_count) + fdi_rx_push_n;

      // Two counts of four add up to eight at most, so the top bit of the
      // count is set for a whole group alone and picks the last entry. The
      // low bits then never index past the tables.
      wire               fdi_rx_added_all = fdi_rx_added[BANK_W];
      wire [OFFER_W-1:0] fdi_rx_added_part = {1'b0, fdi_rx_added[BANK_W-1:0]};

      assign fdi_rx_offer_free = fdi_rx_added_all ?
          (fdi_rx_read ? fdi_rx_offer_read[GROUP] : fdi_rx_offer_stay[GROUP]) :
          (fdi_rx_read ? fdi_rx_offer_read[fdi_rx_added_part] :
          fdi_rx_offer_stay[fdi_rx_added_part]);
      assign fdi_rx_room_one_next = fdi_rx_added_all ?
          (fdi_rx_read ? fdi_rx_one_read[GROUP] : fdi_rx_one_stay[GROUP]) :
          (fdi_rx_read ? fdi_rx_one_read[fdi_rx_added_part] : fdi_rx_one_stay[fdi_rx_added_part]);
      assign fdi_rx_room_two_next = fdi_rx_added_all ?
          (fdi_rx_read ? fdi_rx_two_read[GROUP] : fdi_rx_two_stay[GROUP]) :
          (fdi_rx_read ? fdi_rx_two_read[fdi_rx_added_part] : fdi_rx_two_stay[fdi_rx_added_part]);
    end else begin : g_count_narrow
      wire fdi_rx_fits = ({1'b0, fdi_rx_count} + {{(CNT_W + 1 - OFFER_W) {1'b0}}, fdi_rx_wr_blocks})
          <= {1'b0, QUEUE_CNT};
      assign fdi_rx_push = rxq_wr & fdi_rx_fits;
      assign fdi_rx_push_n = fdi_rx_push ? {{(CNT_W - OFFER_W) {1'b0}}, fdi_rx_wr_blocks} :
          {CNT_W{1'b0}};
      assign fdi_rx_count_next = fdi_rx_count + fdi_rx_push_n - fdi_rx_pop_n;
      assign fdi_rx_offer_free = (fdi_rx_count_next >= BEAT_CNT) ? BEAT_OFFER :
          fdi_rx_count_next[OFFER_W-1:0];
      assign fdi_rx_room_one_next = (QUEUE_CNT - fdi_rx_count_next) >= ONE_GROUP_CNT;
      assign fdi_rx_room_two_next = (QUEUE_CNT - fdi_rx_count_next) >= TWO_GROUPS_CNT;
    end
  endgenerate

  wire [OFFER_W-1:0] fdi_rx_offer_next = fdi_rx_hold ? fdi_rx_offer : fdi_rx_offer_free;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_rx_wr_ptr   <= {PTR_W{1'b0}};
      fdi_rx_rd_ptr   <= {PTR_W{1'b0}};
      fdi_rx_count    <= {CNT_W{1'b0}};
      fdi_rx_offer    <= {OFFER_W{1'b0}};
      fdi_rx_valid    <= 1'b0;
      fdi_rx_room_one <= 1'b0;
      fdi_rx_room_two <= 1'b0;
    end else if (lsm_flush) begin
      fdi_rx_wr_ptr   <= {PTR_W{1'b0}};
      fdi_rx_rd_ptr   <= {PTR_W{1'b0}};
      fdi_rx_count    <= {CNT_W{1'b0}};
      fdi_rx_offer    <= {OFFER_W{1'b0}};
      fdi_rx_valid    <= 1'b0;
      fdi_rx_room_one <= 1'b1;
      fdi_rx_room_two <= 1'b1;
    end else begin
      fdi_rx_wr_ptr   <= fdi_rx_wr_ptr + fdi_rx_push_n[PTR_W-1:0];
      fdi_rx_rd_ptr   <= fdi_rx_rd_next;
      fdi_rx_count    <= fdi_rx_count_next;
      fdi_rx_offer    <= fdi_rx_offer_next;
      fdi_rx_valid    <= (fdi_rx_offer_next != {OFFER_W{1'b0}});
      fdi_rx_room_one <= fdi_rx_room_one_next;
      fdi_rx_room_two <= fdi_rx_room_two_next;
    end
  end

  // A group let in now is written one edge after the write in flight, which
  // the count does not hold yet. Room for one group is therefore enough while
  // rxq_wr is low. rxq_wr comes straight from a register in bkd_rxseq, so the
  // report stays one gate behind registers.
  assign rxq_room = fdi_rx_room_two | (fdi_rx_room_one & ~rxq_wr);

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  // Block b of the FIFO sits in bank b mod BANKS (4, or 8 at 512 bytes). A
  // group's marked lanes are packed in lane order and rotated to the write
  // pointer, so bank k takes the marked lane of rank (k - pointer) mod BANKS.
  wire [BKD_BLOCK_BITS-1:0] fdi_rx_bank_data[0:BANKS-1];
  wire [               1:0] fdi_rx_bank_pid [0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = bank;
      wire [        BANK_W-1:0] fdi_rx_rank = BANK - fdi_rx_wr_ptr[BANK_W-1:0];
      wire [BKD_BLOCK_BITS-1:0] fdi_rx_wr_data;
      wire [               1:0] fdi_rx_wr_pid;
      wire                      fdi_rx_wr_here;

      if (WIDE != 0) begin : g_pick_wide
        // The source lane is picked one-hot, each lane comparing the marked
        // lanes below it with the bank's rank, and the bank is written when
        // one lane matches
        wire [GROUP-1:0] fdi_rx_hit;
        genvar source;

        for (source = 0; source < GROUP; source = source + 1) begin : g_source
          assign fdi_rx_hit[source] = rxq_lanes[source] & (lanes_below(
              rxq_lanes, source
          ) == fdi_rx_rank);
        end

        reg     [BKD_BLOCK_BITS-1:0] fdi_rx_pick;
        reg     [               1:0] fdi_rx_pick_pid;
        integer                      pick_lane;

        always @(*) begin
          fdi_rx_pick     = {BKD_BLOCK_BITS{1'b0}};
          fdi_rx_pick_pid = 2'b00;
          for (pick_lane = 0; pick_lane < GROUP; pick_lane = pick_lane + 1) begin
            fdi_rx_pick = fdi_rx_pick | ({BKD_BLOCK_BITS{fdi_rx_hit[pick_lane]}} &
                rxq_data[pick_lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS]);
            fdi_rx_pick_pid = fdi_rx_pick_pid |
                ({2{fdi_rx_hit[pick_lane]}} & rxq_protid[2*pick_lane+:2]);
          end
        end

        assign fdi_rx_wr_here = fdi_rx_push & (|fdi_rx_hit);
        assign fdi_rx_wr_data = fdi_rx_pick;
        assign fdi_rx_wr_pid  = fdi_rx_pick_pid;
      end else begin : g_pick_narrow
        wire [BANK_W-1:0] fdi_rx_src = nth_lane(rxq_lanes, fdi_rx_rank);
        assign fdi_rx_wr_here = fdi_rx_push & ({1'b0, fdi_rx_rank} < fdi_rx_wr_blocks);
        assign fdi_rx_wr_data = rxq_data[{fdi_rx_src, 9'd0}+:BKD_BLOCK_BITS];
        assign fdi_rx_wr_pid  = rxq_protid[{fdi_rx_src, 1'b0}+:2];
      end
      wire [BANK_W-1:0] fdi_rx_rd_rank = BANK - fdi_rx_rd_next[BANK_W-1:0];
      wire [ ROW_W-1:0] fdi_rx_wr_row;
      wire [ ROW_W-1:0] fdi_rx_rd_row_next;
      reg  [ ROW_W-1:0] fdi_rx_rd_row;
      wire [BANK_W-1:0] fdi_rx_wr_unused;
      wire [BANK_W-1:0] fdi_rx_rd_unused;

      // The low bits of a bank's block address are the bank itself
      assign {fdi_rx_wr_row, fdi_rx_wr_unused} = fdi_rx_wr_ptr +
          {{(PTR_W - BANK_W) {1'b0}}, fdi_rx_rank};
      assign {fdi_rx_rd_row_next, fdi_rx_rd_unused} = fdi_rx_rd_next +
          {{(PTR_W - BANK_W) {1'b0}}, fdi_rx_rd_rank};

      // Each bank keeps its own read row, so no add sits on the FDI output
      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          fdi_rx_rd_row <= {ROW_W{1'b0}};
        end else if (lsm_flush) begin
          fdi_rx_rd_row <= {ROW_W{1'b0}};
        end else begin
          fdi_rx_rd_row <= fdi_rx_rd_row_next;
        end
      end
      reg [BKD_BLOCK_BITS-1:0] fdi_rx_store    [0:ROWS-1];
      reg [               1:0] fdi_rx_store_pid[0:ROWS-1];

      always @(posedge lclk) begin
        if (fdi_rx_wr_here) begin
          fdi_rx_store[fdi_rx_wr_row]     <= fdi_rx_wr_data;
          fdi_rx_store_pid[fdi_rx_wr_row] <= fdi_rx_wr_pid;
        end
      end

      assign fdi_rx_bank_data[bank] = fdi_rx_store[fdi_rx_rd_row];
      assign fdi_rx_bank_pid[bank]  = fdi_rx_store_pid[fdi_rx_rd_row];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  // The head is read straight from the banks, so a group written at one edge
  // is offered on the FDI in the next cycle.
  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_out
      localparam [BANK_W-1:0] LANE_OFS = lane;
      wire [BANK_W-1:0] fdi_rx_bank = fdi_rx_rd_ptr[BANK_W-1:0] + LANE_OFS;
      assign fdi_pl_lanes[lane] = (fdi_rx_offer > lane);
      always @(*) begin
        fdi_pl_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = fdi_rx_bank_data[fdi_rx_bank];
        fdi_pl_protid[2*lane+:2]                         = fdi_rx_bank_pid[fdi_rx_bank];
      end
    end
  endgenerate

endmodule
