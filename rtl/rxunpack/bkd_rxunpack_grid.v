// ============================================================================
// bkd_rxunpack_grid.v : Format 2 flits cut from one beat
// ============================================================================

module bkd_rxunpack_grid (
    retry,
    phase,
    residue,
    residue_len,
    residue_words,
    blocks,
    data_count,
    flits,
    lanes,
    pds,
    stop,
    pds_stop,
    fill_clean,
    fill_left,
    residue_next,
    residue_len_next
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer DW = 32;
  localparam integer BLOCK_DW = BKD_BLOCK_BITS / DW;
  localparam integer FLIT_DW = BKD_LANE_BITS / DW;
  localparam integer RESIDUE_DW = 2 * BLOCK_DW;
  localparam integer RESIDUE_BITS = RESIDUE_DW * DW;
  localparam integer SPAN_DW = BLOCK_DW * (S + 2);
  localparam integer SPAN_BITS = SPAN_DW * DW;
  localparam integer COUNT_W = (S > 4) ? 4 : 3;
  localparam integer LEN_W = (S > 4) ? 8 : 7;

  // Fill blocks after a PDS header, by the data block phase of the header
  localparam [COUNT_W-1:0] FILL_PHASE0 = 3;
  localparam [COUNT_W-1:0] FILL_PHASE1 = 2;
  localparam [COUNT_W-1:0] FILL_PHASE2 = 5;
  localparam [COUNT_W-1:0] FILL_PHASE3 = 4;

  input wire retry;
  input wire [1:0] phase;
  input wire [RESIDUE_BITS-1:0] residue;
  input wire [5:0] residue_len;
  input wire [5:0] residue_words;
  input wire [S*BKD_BLOCK_BITS-1:0] blocks;
  input wire [COUNT_W-1:0] data_count;
  output reg [S*BKD_LANE_BITS-1:0] flits;
  output reg [S-1:0] lanes;
  output reg [S-1:0] pds;
  output reg stop;
  output reg pds_stop;
  output reg fill_clean;
  output reg [2:0] fill_left;
  output reg [RESIDUE_BITS-1:0] residue_next;
  output reg [5:0] residue_len_next;

  // ==========================================================================
  // Span: residue then the data blocks
  // ==========================================================================
  reg     [RESIDUE_BITS-1:0] residue_kept;
  integer                    keep_dw;

  always @(*) begin
    for (keep_dw = 0; keep_dw < RESIDUE_DW; keep_dw = keep_dw + 1) begin
      residue_kept[keep_dw*DW+:DW] = (keep_dw[5:0] < residue_len) ?
          residue[keep_dw*DW+:DW] : {DW{1'b0}};
    end
  end

  wire [10:0] shift_bits = {residue_len, 5'b00000};
  wire [SPAN_BITS-1:0] span_data = {{RESIDUE_BITS{1'b0}}, blocks};
  wire [SPAN_BITS-1:0] span = (span_data << shift_bits) |
      {{S * BKD_BLOCK_BITS{1'b0}}, residue_kept};
  wire [LEN_W-1:0] span_len = {{LEN_W - 6{1'b0}}, residue_words} + {data_count, 4'b0000};

  // Dwords holding any set bit, for the fill check
  reg [SPAN_DW-1:0] dword_set;
  integer set_dw;

  always @(*) begin
    for (set_dw = 0; set_dw < SPAN_DW; set_dw = set_dw + 1) begin
      dword_set[set_dw] = |span[set_dw*DW+:DW];
    end
  end

  // ==========================================================================
  // Flit positions
  // ==========================================================================
  wire [    S:0] stop_before;
  wire [  S-1:0] complete;
  wire [  S-1:0] live;
  wire [  S-1:0] pds_here;
  wire [  S-1:0] clean_here;
  wire [3*S-1:0] fill_here;
  wire [  S-1:0] zero_here;

  assign stop_before[0] = 1'b0;

  genvar flit;
  generate
    for (flit = 0; flit < S; flit = flit + 1) begin : g_flit
      localparam integer FLIT_START_DW = FLIT_DW * flit;
      localparam [LEN_W-1:0] FLIT_START = FLIT_START_DW[LEN_W-1:0];
      localparam integer FLIT_END_DW = FLIT_DW * (flit + 1);
      localparam [LEN_W-1:0] FLIT_END = FLIT_END_DW[LEN_W-1:0];
      localparam integer FLIT_BACK_DW = FLIT_START_DW + BLOCK_DW;
      localparam [LEN_W-1:0] FLIT_BACK = FLIT_BACK_DW[LEN_W-1:0];
      localparam [SPAN_DW-1:0] AFTER_HEADER = {SPAN_DW{1'b1}} << (FLIT_DW * flit + 1);

      wire [15:0] header = span[flit*BKD_LANE_BITS+:16];
      wire cond1 = header[BKD_HB0_PDS];
      wire cond2 = header[8+BKD_HB1_PDSMK_HI];
      wire cond3 = header[8+BKD_HB1_PDSMK_LO];
      wire cmd_pds = (header[8+BKD_HB1_CMD_HI:8+BKD_HB1_CMD_LO] == BKD_CMD_PDS);
      wire candidate = retry ?
          ((cond1 && cond2) || (cond1 && cond3) || (cond2 && cond3) ||
           ((cond1 || cond2 || cond3) && cmd_pds)) :
          (cond1 && cond2);
      // A zero header ends the grid only when the whole flit is zero, which
      // stands in for the CRC of u2 and agrees with it for any error of up
      // to three bits. A zero header with other bits set goes on as a flit.
      wire all_zero = !(|dword_set[FLIT_START_DW+:FLIT_DW]);

      assign complete[flit] = (span_len >= FLIT_END);
      assign live[flit] = complete[flit] && !stop_before[flit];
      assign stop_before[flit+1] = stop_before[flit] || (live[flit] && (all_zero || candidate));
      assign pds_here[flit] = live[flit] && candidate;
      assign zero_here[flit] = all_zero;

      // Fill runs from the header to the end of the span
      assign clean_here[flit] = (span[flit*BKD_LANE_BITS+16+:16] == 16'd0) &&
          !(|(dword_set & AFTER_HEADER));

      // Blocks of fill still to come after this beat. A header held from
      // two blocks back is only met while realigned flits are backlogged.
      wire in_residue = (FLIT_START < {{LEN_W - 6{1'b0}}, residue_words});
      wire two_back = (FLIT_BACK < {{LEN_W - 6{1'b0}}, residue_words});
      wire [LEN_W-1:0] offset = FLIT_START - {{LEN_W - 6{1'b0}}, residue_words};
      wire [COUNT_W-1:0] header_block = offset[COUNT_W+3:4];
      wire [1:0] header_phase = two_back ? phase - 2'd2 : in_residue ? phase - 2'd1 :
          phase + header_block[1:0];
      wire [COUNT_W-1:0] blocks_after = two_back ? data_count + 1'b1 : in_residue ? data_count :
          data_count - 1'b1 - header_block;
      reg [COUNT_W-1:0] fill_blocks;

      always @(*) begin
        case (header_phase)
          2'd0:    fill_blocks = FILL_PHASE0;
          2'd1:    fill_blocks = FILL_PHASE1;
          2'd2:    fill_blocks = FILL_PHASE2;
          default: fill_blocks = FILL_PHASE3;
        endcase
      end

      // Kept as a net of its own so that synthesis cannot share one subtract
      // among the flits behind the late PDS select
      (* keep *)
      wire [COUNT_W-1:0] fill_count = (fill_blocks > blocks_after) ? fill_blocks - blocks_after :
          {COUNT_W{1'b0}};

      assign fill_here[flit*3+:3] = fill_count[2:0];

      // A fill count never exceeds five blocks
      if (COUNT_W > 3) begin : g_fill_top
        (* unused *) wire fill_top_unused = fill_count[COUNT_W-1];
      end
      (* unused *) wire flit_unused = ^offset[3:0];
    end
  endgenerate

  // ==========================================================================
  // Lanes and the stop
  // ==========================================================================
  integer lane;

  always @(*) begin
    flits      = span[S*BKD_LANE_BITS-1:0];
    lanes      = {S{1'b0}};
    pds        = {S{1'b0}};
    fill_clean = 1'b1;
    fill_left  = 3'd0;
    for (lane = 0; lane < S; lane = lane + 1) begin
      if (live[lane]) begin
        lanes[lane] = !zero_here[lane];
        pds[lane]   = pds_here[lane];
      end
      if (pds_here[lane]) begin
        fill_clean = clean_here[lane];
        fill_left  = fill_here[lane*3+:3];
      end
    end
    stop     = stop_before[S];
    pds_stop = |pds_here;
  end

  // ==========================================================================
  // Residue for the next beat
  // ==========================================================================
  // The complete positions run from 0 without a gap, so the residue starts
  // after the last of them, or after position S-1 when more are complete. A
  // one-hot select keeps the count out of the path, and a stop clears only
  // the length.
  localparam integer PAD_BITS = SPAN_BITS + S * DW;

  wire [PAD_BITS-1:0] span_padded = {{S * DW{1'b0}}, span};
  wire [         S:0] residue_at;

  assign residue_at[0] = !complete[0];
  assign residue_at[S] = complete[S-1];

  genvar boundary;
  generate
    for (boundary = 1; boundary < S; boundary = boundary + 1) begin : g_boundary
      assign residue_at[boundary] = complete[boundary-1] && !complete[boundary];
    end
  endgenerate

  reg     [RESIDUE_BITS-1:0] residue_pick;
  reg     [       LEN_W-1:0] residue_len_pick;
  integer                    done;

  always @(*) begin
    residue_pick     = {RESIDUE_BITS{1'b0}};
    residue_len_pick = {LEN_W{1'b0}};
    for (done = 0; done <= S; done = done + 1) begin
      if (residue_at[done]) begin
        residue_pick     = residue_pick | span_padded[done*BKD_LANE_BITS+:RESIDUE_BITS];
        residue_len_pick = residue_len_pick | (span_len - done[LEN_W-1:0] * FLIT_DW[LEN_W-1:0]);
      end
    end
  end

  always @(*) begin
    residue_next     = residue_pick;
    residue_len_next = stop_before[S] ? 6'd0 : residue_len_pick[5:0];
  end

  (* unused *) wire residue_len_unused = ^residue_len_pick[LEN_W-1:6];

endmodule
