// ============================================================================
// bkd_rxseq_demux.v : receive payload masking and stack demultiplexing
// ============================================================================

module bkd_rxseq_demux (
    lclk,
    rst_n,
    lsm_clear,
    rxs_raw_keep,
    rxs_raw_room,
    rxs_fmt_f2_q,
    rxs_fmt_f3_q,
    rxs_fmt_f4_q,
    rxs_fmt_f56_q,
    rxs_fmt_raw,
    rxu_valid_u3,
    rxs_group,
    rxu_lanes_u3,
    rxu_data_u3,
    rxs_stack_of,
    rxs_protid_of,
    rxs_deliver_of,
    rxq_wr_q,
    rxq_lanes_q,
    rxq_data_q,
    rxq_protid_q,
    rxs_raw_overflow_q
);

  parameter integer STACKS = 2;
  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / BKD_BLOCK_BYTES;
  localparam integer LANES = (S > BKD_GROUP_LANES) ? S : BKD_GROUP_LANES;
  localparam integer GROUP_BITS = LANES * BKD_BLOCK_BITS;
  localparam integer FLIT_BYTES = BKD_FLIT_BLOCKS * BKD_BLOCK_BYTES;

  input wire lclk;
  input wire rst_n;
  input wire lsm_clear;
  input wire rxs_raw_keep;
  input wire rxs_raw_room;
  input wire rxs_fmt_f2_q;
  input wire rxs_fmt_f3_q;
  input wire rxs_fmt_f4_q;
  input wire rxs_fmt_f56_q;
  input wire rxs_fmt_raw;
  input wire rxu_valid_u3;
  input wire rxs_group;
  input wire [LANES-1:0] rxu_lanes_u3;
  input wire [GROUP_BITS-1:0] rxu_data_u3;
  input wire [LANES-1:0] rxs_stack_of;
  input wire [2*LANES-1:0] rxs_protid_of;
  input wire [LANES-1:0] rxs_deliver_of;
  output reg [STACKS-1:0] rxq_wr_q;
  output reg [STACKS*LANES-1:0] rxq_lanes_q;
  output reg [GROUP_BITS-1:0] rxq_data_q;
  output reg [2*LANES-1:0] rxq_protid_q;
  output reg rxs_raw_overflow_q;

  genvar lane;

  // ==========================================================================
  // Delivery
  // ==========================================================================
  // Adapter bytes are cleared for the protocol layer: header, CRC and the
  // reserved tail of Formats 3 and 4. Header byte 0 keeps its protocol
  // identifier bits. Format 2 lanes hold the payload only.
  wire [GROUP_BITS-1:0] rxs_mask_std_end;
  wire [GROUP_BITS-1:0] rxs_mask_std_start;
  wire [GROUP_BITS-1:0] rxs_mask_lat;
  wire [GROUP_BITS-1:0] rxs_byte_mask;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < GROUP_BITS / 8; byte_index = byte_index + 1) begin : g_mask
      assign rxs_mask_std_end[byte_index*8+:8]   = mask_std_end(byte_index % FLIT_BYTES);
      assign rxs_mask_std_start[byte_index*8+:8] = mask_std_start(byte_index % FLIT_BYTES);
      assign rxs_mask_lat[byte_index*8+:8]       = mask_lat(byte_index % FLIT_BYTES);
    end
  endgenerate

  assign rxs_byte_mask = rxs_fmt_f3_q ? rxs_mask_std_end :
                         rxs_fmt_f4_q ? rxs_mask_std_start :
                         rxs_fmt_f56_q ? rxs_mask_lat : {GROUP_BITS{1'b1}};

  wire                    rxs_raw;
  wire                    rxs_raw_overflow;
  wire                    rxs_raw_write;
  wire [  GROUP_BITS-1:0] rxs_data_out;
  reg  [STACKS*LANES-1:0] rxs_lanes_out;
  reg  [     2*LANES-1:0] rxs_protid_out;

  assign rxs_raw          = rxu_valid_u3 && !lsm_clear && rxs_fmt_raw && rxs_raw_keep;
  assign rxs_raw_overflow = rxs_raw && !rxs_raw_room;
  assign rxs_raw_write    = rxs_raw && rxs_raw_room;
  assign rxs_data_out     = rxu_data_u3 & rxs_byte_mask;

  // One lane mask per stack. A 256-byte flit fills the four lanes of its
  // slot, and a Format 2 lane goes to the stack its header names.
  wire [STACKS*LANES-1:0] rxs_lanes_f2;
  wire [STACKS*LANES-1:0] rxs_lanes_flit;
  wire [STACKS*LANES-1:0] rxs_lanes_raw;

  genvar stack;
  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_stack
      localparam STACK_ID = stack;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_of
        localparam integer HEAD = lane - lane % BKD_FLIT_BLOCKS;
        assign rxs_lanes_f2[LANES*stack+lane] = rxs_deliver_of[lane] &&
            ((STACKS == 1) || (rxs_stack_of[lane] == STACK_ID[0]));
        assign rxs_lanes_flit[LANES*stack+lane] = rxs_deliver_of[HEAD] &&
            ((STACKS == 1) || (rxs_stack_of[HEAD] == STACK_ID[0]));
        assign rxs_lanes_raw[LANES*stack+lane] = (stack == 0) && rxs_raw_write &&
            rxu_lanes_u3[lane];
      end
    end
  endgenerate

  wire [2*LANES-1:0] rxs_protid_flit;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_protid
      localparam integer HEAD = lane - lane % BKD_FLIT_BLOCKS;
      assign rxs_protid_flit[2*lane+:2] = rxs_protid_of[2*HEAD+:2];
    end
  endgenerate

  always @(*) begin
    rxs_lanes_out  = rxs_lanes_raw;
    rxs_protid_out = rxs_protid_flit;
    if (!lsm_clear && rxs_fmt_f2_q) begin
      rxs_lanes_out  = rxs_lanes_f2 & {STACKS * LANES{rxs_group}};
      rxs_protid_out = rxs_protid_of;
    end else if (!lsm_clear && !rxs_fmt_raw) begin
      rxs_lanes_out = rxs_lanes_flit & {STACKS * LANES{rxs_group}};
    end
  end

  wire [STACKS-1:0] rxs_write_stack;

  generate
    for (stack = 0; stack < STACKS; stack = stack + 1) begin : g_write
      assign rxs_write_stack[stack] = |rxs_lanes_out[LANES*stack+:LANES];
    end
  endgenerate

  generate
    if (LANES > BKD_GROUP_LANES) begin : g_wide_write
      // The lane masks load every cycle at 512 bytes, so a stack is written
      // exactly when its mask holds a lane, and the OR is taken behind the
      // register
      wire    rxs_unused_write;
      integer index;

      assign rxs_unused_write = ^rxs_write_stack;

      always @(*) begin
        for (index = 0; index < STACKS; index = index + 1) begin
          rxq_wr_q[index] = |rxq_lanes_q[LANES*index+:LANES];
        end
      end
    end else begin : g_quad_write
      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          rxq_wr_q <= {STACKS{1'b0}};
        end else begin
          rxq_wr_q <= rxs_write_stack;
        end
      end
    end
  endgenerate

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_lanes_q        <= {STACKS * LANES{1'b0}};
      rxq_protid_q       <= {2 * LANES{1'b0}};
      rxs_raw_overflow_q <= 1'b0;
    end else begin
      rxs_raw_overflow_q <= rxs_raw_overflow;
      // At 512 bytes the masks load every cycle, because the OR of sixteen
      // lane bits as an enable does not fit behind the eight-lane chain. They
      // are read only with rxq_wr.
      if ((LANES > BKD_GROUP_LANES) || (|rxs_write_stack)) begin
        rxq_lanes_q <= rxs_lanes_out;
      end

      // Loaded with every group, as the data, to keep the sequence decision
      // off its enables. It is read only with rxq_wr.
      if (rxu_valid_u3) begin
        rxq_protid_q <= rxs_protid_out;
      end
    end
  end

  // The data register loads with every group, to keep the sequence decision
  // off its enables. It is read only with rxq_wr.
  always @(posedge lclk) begin
    if (rxu_valid_u3) begin
      rxq_data_q <= rxs_data_out;
    end
  end

  // ==========================================================================
  // Byte masks of a delivered 256-byte flit
  // ==========================================================================
  localparam [7:0] RXS_KEEP_ALL = 8'hFF;
  localparam [7:0] RXS_KEEP_PROTID = 8'hC0;
  localparam [7:0] RXS_KEEP_NONE = 8'h00;

  // Format 3: header at 236, CRCs at 242..245, zero tail to 255
  function automatic [7:0] mask_std_end;
    input integer offset;
    begin
      if (offset == BKD_HDR_OFS_F3) mask_std_end = RXS_KEEP_PROTID;
      else if (offset == BKD_HDR_OFS_F3 + 1) mask_std_end = RXS_KEEP_NONE;
      else if (offset >= BKD_F34_CRC0_OFS) mask_std_end = RXS_KEEP_NONE;
      else mask_std_end = RXS_KEEP_ALL;
    end
  endfunction

  // Format 4: header at 0, CRCs at 242..245, zero tail to 255
  function automatic [7:0] mask_std_start;
    input integer offset;
    begin
      if (offset == BKD_HDR_OFS_OTHER) mask_std_start = RXS_KEEP_PROTID;
      else if (offset == BKD_HDR_OFS_OTHER + 1) mask_std_start = RXS_KEEP_NONE;
      else if (offset >= BKD_F34_CRC0_OFS) mask_std_start = RXS_KEEP_NONE;
      else mask_std_start = RXS_KEEP_ALL;
    end
  endfunction

  // Formats 5 and 6: header at 0, CRCs at 126..127 and 254..255
  function automatic [7:0] mask_lat;
    input integer offset;
    begin
      if (offset == BKD_HDR_OFS_OTHER) mask_lat = RXS_KEEP_PROTID;
      else if (offset == BKD_HDR_OFS_OTHER + 1) mask_lat = RXS_KEEP_NONE;
      else if ((offset == BKD_F56_CRC0_OFS) || (offset == BKD_F56_CRC0_OFS + 1))
        mask_lat = RXS_KEEP_NONE;
      else if (offset >= BKD_F56_CRC1_OFS) mask_lat = RXS_KEEP_NONE;
      else mask_lat = RXS_KEEP_ALL;
    end
  endfunction

endmodule
