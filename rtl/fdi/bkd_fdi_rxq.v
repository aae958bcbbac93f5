// ============================================================================
// bkd_fdi_rxq.v : FDI receive FIFO of block groups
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
  localparam integer ROWS = BKD_RXQ_BLOCKS / BKD_GROUP_LANES;
  localparam integer ROW_W = 3;
  localparam integer CNT_W = 4;
  localparam integer SUB_W = 2;
  localparam integer ROOM_ROWS = 2;
  localparam [CNT_W-1:0] ROWS_CNT = ROWS[CNT_W-1:0];
  localparam [CNT_W-1:0] ROOM_CNT = ROOM_ROWS[CNT_W-1:0];
  localparam [SUB_W:0] BEAT_STEP = S[SUB_W:0];

  input wire lclk;
  input wire rst_n;
  input wire lsm_flush;
  input wire rxq_wr;
  input wire [BKD_GROUP_LANES-1:0] rxq_lanes;
  input wire [BKD_GROUP_BITS-1:0] rxq_data;
  input wire [2*BKD_GROUP_LANES-1:0] rxq_protid;
  output wire rxq_room;
  output wire fdi_pl_valid;
  output reg [S-1:0] fdi_pl_lanes;
  output reg [W-1:0] fdi_pl_data;
  output reg [2*S-1:0] fdi_pl_protid;
  input wire fdi_lp_ready;

  // --------------------------------------------------------------------------
  // Storage, one group a row
  // --------------------------------------------------------------------------
  wire [BKD_GROUP_BITS-1:0] fdi_rx_mem[0:ROWS-1];
  wire [2*BKD_GROUP_LANES-1:0] fdi_rx_pid[0:ROWS-1];
  reg [BKD_GROUP_LANES-1:0] fdi_rx_lanes[0:ROWS-1];

  reg [ROW_W-1:0] fdi_rx_wr_row;
  reg [ROW_W-1:0] fdi_rx_rd_row;
  reg [SUB_W-1:0] fdi_rx_rd_sub;
  reg [CNT_W-1:0] fdi_rx_count;
  reg fdi_rx_valid;
  reg fdi_rx_room;

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  // The head row is read straight from storage, so a group written at one
  // edge is offered on the FDI in the next cycle.
  wire [BKD_GROUP_BITS-1:0] fdi_rx_row_data = fdi_rx_mem[fdi_rx_rd_row];
  wire [2*BKD_GROUP_LANES-1:0] fdi_rx_row_pid = fdi_rx_pid[fdi_rx_rd_row];
  wire [BKD_GROUP_LANES-1:0] fdi_rx_row_lanes = fdi_rx_lanes[fdi_rx_rd_row];

  wire [SUB_W:0] fdi_rx_next_sub = {1'b0, fdi_rx_rd_sub} + BEAT_STEP;
  wire fdi_rx_row_last = fdi_rx_next_sub[SUB_W] | ~fdi_rx_row_lanes[fdi_rx_next_sub[SUB_W-1:0]];

  assign fdi_pl_valid = fdi_rx_valid & ~lsm_flush;

  wire                      fdi_rx_read = fdi_pl_valid & fdi_lp_ready;
  wire                      fdi_rx_pop = fdi_rx_read & fdi_rx_row_last;

  wire [BKD_BLOCK_BITS-1:0] fdi_rx_row_block                           [0:BKD_GROUP_LANES-1];
  wire [               1:0] fdi_rx_row_block_pid                       [0:BKD_GROUP_LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < BKD_GROUP_LANES; lane = lane + 1) begin : g_row
      assign fdi_rx_row_block[lane]     = fdi_rx_row_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
      assign fdi_rx_row_block_pid[lane] = fdi_rx_row_pid[2*lane+:2];
    end

    for (lane = 0; lane < S; lane = lane + 1) begin : g_out
      localparam [SUB_W-1:0] LANE_OFS = lane;
      wire [SUB_W-1:0] fdi_rx_blk = fdi_rx_rd_sub + LANE_OFS;
      always @(*) begin
        fdi_pl_data[lane*BKD_BLOCK_BITS+:BKD_BLOCK_BITS] = fdi_rx_row_block[fdi_rx_blk];
        fdi_pl_protid[2*lane+:2]                         = fdi_rx_row_block_pid[fdi_rx_blk];
        fdi_pl_lanes[lane]                               = fdi_rx_row_lanes[fdi_rx_blk];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Write side and occupancy
  // --------------------------------------------------------------------------
  wire fdi_rx_push = rxq_wr & (fdi_rx_count != ROWS_CNT);
  wire [CNT_W-1:0] fdi_rx_count_next = fdi_rx_count + {{(CNT_W - 1) {1'b0}}, fdi_rx_push} -
      {{(CNT_W - 1) {1'b0}}, fdi_rx_pop};

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      fdi_rx_wr_row <= {ROW_W{1'b0}};
      fdi_rx_rd_row <= {ROW_W{1'b0}};
      fdi_rx_rd_sub <= {SUB_W{1'b0}};
      fdi_rx_count  <= {CNT_W{1'b0}};
      fdi_rx_valid  <= 1'b0;
      fdi_rx_room   <= 1'b0;
    end else if (lsm_flush) begin
      fdi_rx_wr_row <= {ROW_W{1'b0}};
      fdi_rx_rd_row <= {ROW_W{1'b0}};
      fdi_rx_rd_sub <= {SUB_W{1'b0}};
      fdi_rx_count  <= {CNT_W{1'b0}};
      fdi_rx_valid  <= 1'b0;
      fdi_rx_room   <= 1'b1;
    end else begin
      if (fdi_rx_push) begin
        fdi_rx_wr_row <= fdi_rx_wr_row + 1'b1;
      end
      if (fdi_rx_pop) begin
        fdi_rx_rd_row <= fdi_rx_rd_row + 1'b1;
        fdi_rx_rd_sub <= {SUB_W{1'b0}};
      end else if (fdi_rx_read) begin
        fdi_rx_rd_sub <= fdi_rx_next_sub[SUB_W-1:0];
      end
      fdi_rx_count <= fdi_rx_count_next;
      fdi_rx_valid <= (fdi_rx_count_next != {CNT_W{1'b0}});
      fdi_rx_room  <= (ROWS_CNT - fdi_rx_count_next) >= ROOM_CNT;
    end
  end

  assign rxq_room = fdi_rx_room;

  // Rows are flops, written one group at a time
  genvar row_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row_store
      localparam [ROW_W-1:0] ROW = row_index;
      reg [   BKD_GROUP_BITS-1:0] fdi_rx_store;
      reg [2*BKD_GROUP_LANES-1:0] fdi_rx_store_pid;

      always @(posedge lclk) begin
        if (fdi_rx_push && (fdi_rx_wr_row == ROW)) begin
          fdi_rx_store     <= rxq_data;
          fdi_rx_store_pid <= rxq_protid;
        end
      end

      assign fdi_rx_mem[row_index] = fdi_rx_store;
      assign fdi_rx_pid[row_index] = fdi_rx_store_pid;
    end
  endgenerate

  integer row;
  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        fdi_rx_lanes[row] <= {BKD_GROUP_LANES{1'b0}};
      end
    end else if (fdi_rx_push) begin
      fdi_rx_lanes[fdi_rx_wr_row] <= rxq_lanes;
    end
  end

endmodule
