// ============================================================================
// bkd_rxunpack_f2.v : Format 2 extraction and realignment
// ============================================================================

module bkd_rxunpack_f2 (
    lclk,
    rst_n,
    run,
    retry,
    take,
    blocks,
    data_count,
    f2_valid,
    f2_flits,
    f2_lanes,
    f2_pds,
    f2_resync,
    f2_ue,
    f2_ue_fill,
    f2_ue_held,
    f2_ue_fresh,
    f2_held_hdr
);

  parameter integer RDI_BYTES = 256;

  `include "bkd_defs.vh"

  localparam integer S = RDI_BYTES / 64;
  localparam integer HDR_B1 = 8;

  input wire lclk;
  input wire rst_n;
  input wire run;
  input wire retry;
  input wire take;
  input wire [S*BKD_BLOCK_BITS-1:0] blocks;
  input wire [2:0] data_count;
  output wire f2_valid;
  output wire [S*BKD_LANE_BITS-1:0] f2_flits;
  output wire [S-1:0] f2_lanes;
  output wire [S-1:0] f2_pds;
  output wire f2_resync;
  output wire f2_ue;
  output wire f2_ue_fill;
  output wire f2_ue_held;
  output wire f2_ue_fresh;
  output wire [15:0] f2_held_hdr;

  // ==========================================================================
  // State
  // ==========================================================================
  reg                        aligned_q;
  reg                        held_q;
  reg  [ BKD_BLOCK_BITS-1:0] residue_q;
  reg  [                4:0] residue_len_q;
  // Copy of residue_len_q for the flit positions, so that the fanout into the
  // span shifter stays off the stop and residue select path
  reg  [                4:0] residue_words_q;
  reg  [               15:0] held_crc_q;
  reg                        held_fit_q;
  reg  [                1:0] phase_q;
  reg  [                2:0] fill_left_q;
  reg                        armed_q;

  // ==========================================================================
  // Grid continued from the residue, and grid started at this beat
  // ==========================================================================
  wire [S*BKD_LANE_BITS-1:0] cont_flits;
  wire [              S-1:0] cont_lanes;
  wire [              S-1:0] cont_pds;
  wire                       cont_stop;
  wire                       cont_pds_stop;
  wire                       cont_fill_clean;
  wire [                2:0] cont_fill_left;
  wire [ BKD_BLOCK_BITS-1:0] cont_residue;
  wire [                4:0] cont_residue_len;

  bkd_rxunpack_grid #(
      .RDI_BYTES(RDI_BYTES)
  ) u_grid_cont (
      .retry           (retry),
      .phase           (phase_q),
      .residue         (residue_q),
      .residue_len     (residue_len_q),
      .residue_words   (residue_words_q),
      .blocks          (blocks),
      .data_count      (data_count),
      .flits           (cont_flits),
      .lanes           (cont_lanes),
      .pds             (cont_pds),
      .stop            (cont_stop),
      .pds_stop        (cont_pds_stop),
      .fill_clean      (cont_fill_clean),
      .fill_left       (cont_fill_left),
      .residue_next    (cont_residue),
      .residue_len_next(cont_residue_len)
  );

  wire [S*BKD_LANE_BITS-1:0] fresh_flits;
  wire [              S-1:0] fresh_lanes;
  wire [              S-1:0] fresh_pds;
  wire                       fresh_stop;
  wire                       fresh_pds_stop;
  wire                       fresh_fill_clean;
  wire [                2:0] fresh_fill_left;
  wire [ BKD_BLOCK_BITS-1:0] fresh_residue;
  wire [                4:0] fresh_residue_len;

  bkd_rxunpack_grid #(
      .RDI_BYTES(RDI_BYTES)
  ) u_grid_fresh (
      .retry           (retry),
      .phase           (phase_q),
      .residue         ({BKD_BLOCK_BITS{1'b0}}),
      .residue_len     (5'd0),
      .residue_words   (5'd0),
      .blocks          (blocks),
      .data_count      (data_count),
      .flits           (fresh_flits),
      .lanes           (fresh_lanes),
      .pds             (fresh_pds),
      .stop            (fresh_stop),
      .pds_stop        (fresh_pds_stop),
      .fill_clean      (fresh_fill_clean),
      .fill_left       (fresh_fill_left),
      .residue_next    (fresh_residue),
      .residue_len_next(fresh_residue_len)
  );

  // ==========================================================================
  // Realignment candidates
  // ==========================================================================
  // The flit at the first data lane is checked here, ahead of the u2 CRC, so
  // the grid can restart at the beat that carries it. Its bytes 64 to 67 are
  // the first dword of the next data lane, in this beat or in the next.
  wire [BKD_BLOCK_BITS-1:0] first_block = blocks[BKD_BLOCK_BITS-1:0];
  wire [              15:0] first_header = first_block[15:0];
  wire                      first_header_set = (first_header != 16'd0);
  wire [              31:0] first_dword = first_block[31:0];
  wire [              31:0] second_dword;

  generate
    if (S > 1) begin : g_second
      assign second_dword = blocks[BKD_BLOCK_BITS+:32];
    end else begin : g_no_second
      assign second_dword = 32'd0;
    end
  endgenerate

  // Header rule of a first flit, off the CRC path
  wire [1:0] first_mark = first_header[HDR_B1+BKD_HB1_PDSMK_HI:HDR_B1+BKD_HB1_PDSMK_LO];
  wire [1:0] first_cmd = first_header[HDR_B1+BKD_HB1_CMD_HI:HDR_B1+BKD_HB1_CMD_LO];
  wire [3:0] first_seq_high = first_header[BKD_HB0_SEQHI_HI:BKD_HB0_SEQHI_LO];
  wire [2:0] first_seq_low = first_header[HDR_B1+BKD_HB1_SEQLO_HI:HDR_B1+BKD_HB1_SEQLO_LO+1];
  wire first_flit_hdr = !first_header[BKD_HB0_PDS] && (first_mark == 2'b00) &&
      (first_cmd != BKD_CMD_PDS);
  // B1[0] is left free with retry off
  wire first_plain_hdr = (first_seq_high == 4'd0) && (first_cmd == BKD_CMD_EXPLICIT) &&
      (first_seq_low == 3'd0);
  wire first_header_fit = first_flit_hdr && (retry || first_plain_hdr);

  wire [15:0] first_crc;
  wire [15:0] second_tail_crc;
  wire [15:0] first_tail_crc;

  bkd_crc16_blk #(
      .HALF(0)
  ) u_crc_first (
      .block(first_block),
      .crc  (first_crc)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_second_tail (
      .block({{BKD_BLOCK_BITS - 16{1'b0}}, second_dword[15:0]}),
      .crc  (second_tail_crc)
  );

  bkd_crc16_blk #(
      .HALF(1)
  ) u_crc_first_tail (
      .block({{BKD_BLOCK_BITS - 16{1'b0}}, first_dword[15:0]}),
      .crc  (first_tail_crc)
  );

  // ==========================================================================
  // Choice of grid
  // ==========================================================================
  // The choice is made from the beat's data alone. beat, which carries run
  // and reaches several hundred loads, gates only the outputs and the
  // register enables, so it stays off the grid and fill arithmetic.
  wire beat = take && (data_count != 3'd0);
  wire held_good = held_q && held_fit_q && ((held_crc_q ^ first_tail_crc) == first_dword[31:16]);
  wire fresh_good = (data_count >= 3'd2) && first_header_fit &&
      ((first_crc ^ second_tail_crc) == second_dword[31:16]);

  wire choose_cont = aligned_q || held_good;
  wire choose_fresh = !choose_cont && fresh_good;
  wire choose_any = choose_cont || choose_fresh;
  wire fresh_checked = !choose_cont && (data_count >= 3'd2) && first_header_set;
  wire held_failed = held_q && !held_good;
  wire fresh_failed = fresh_checked && !fresh_good;
  wire hold_next = !choose_cont && (data_count == 3'd1) && first_header_set;
  wire decided = held_q || fresh_checked;

  wire [S-1:0] pick_lanes = choose_cont ? cont_lanes : choose_fresh ? fresh_lanes : {S{1'b0}};
  wire [S-1:0] pick_pds = choose_cont ? cont_pds : choose_fresh ? fresh_pds : {S{1'b0}};
  wire pick_stop = choose_cont ? cont_stop : choose_fresh && fresh_stop;
  wire pick_pds_stop = choose_cont ? cont_pds_stop : choose_fresh && fresh_pds_stop;
  wire pick_fill_clean = choose_cont ? cont_fill_clean : !choose_fresh || fresh_fill_clean;
  wire [2:0] pick_fill_left = choose_cont ? cont_fill_left : fresh_fill_left;

  // ==========================================================================
  // Realignment errors, retry off
  // ==========================================================================
  wire fill_dirty = (fill_left_q != 3'd0) && (|blocks);
  wire pds_dirty = pick_pds_stop && !pick_fill_clean;
  wire header_bad = armed_q && (held_failed || fresh_failed);

  assign f2_ue       = beat && !retry && (fill_dirty || pds_dirty || header_bad);

  // Sources of the logged header, chosen in u1 in this order. A held and a
  // fresh candidate can both fail in one beat, and the held one came first.
  assign f2_ue_fill  = beat && fill_dirty;
  assign f2_ue_held  = beat && armed_q && held_failed;
  assign f2_ue_fresh = beat && armed_q && fresh_failed;
  assign f2_held_hdr = residue_q[15:0];

  // ==========================================================================
  // State update
  // ==========================================================================
  wire [1:0] phase_next = phase_q + data_count[1:0];

  // Kept apart from the grid's fill counts, which synthesis would otherwise
  // merge with this subtract behind the late choice of grid
  (* keep *)
  wire [2:0] fill_left_down = (fill_left_q > data_count) ? fill_left_q - data_count : 3'd0;
  reg        aligned_next;
  reg        held_next;
  reg  [4:0] residue_len_next;
  reg  [2:0] fill_left_next;
  reg        armed_next;

  always @(*) begin
    if (choose_any) begin
      aligned_next     = !pick_stop;
      held_next        = 1'b0;
      residue_len_next = choose_cont ? cont_residue_len : fresh_residue_len;
      fill_left_next   = (pick_pds_stop && !retry) ? pick_fill_left : 3'd0;
      armed_next       = pick_stop;
    end else begin
      aligned_next     = 1'b0;
      held_next        = hold_next;
      residue_len_next = hold_next ? 5'd16 : 5'd0;
      fill_left_next   = fill_left_down;
      armed_next       = armed_q && !decided;
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q       <= 1'b0;
      held_q          <= 1'b0;
      residue_len_q   <= 5'd0;
      residue_words_q <= 5'd0;
      phase_q         <= 2'd0;
      fill_left_q     <= 3'd0;
      armed_q         <= 1'b1;
    end else if (!run) begin
      aligned_q       <= 1'b0;
      held_q          <= 1'b0;
      residue_len_q   <= 5'd0;
      residue_words_q <= 5'd0;
      phase_q         <= 2'd0;
      fill_left_q     <= 3'd0;
      armed_q         <= 1'b1;
    end else if (beat) begin
      aligned_q       <= aligned_next;
      held_q          <= held_next;
      residue_len_q   <= residue_len_next;
      residue_words_q <= residue_len_next;
      phase_q         <= phase_next;
      fill_left_q     <= fill_left_next;
      armed_q         <= armed_next;
    end
  end

  // A beat of one data lane leaves that block as the fresh residue, which is
  // the held candidate, so the data select waits for choose_cont alone
  always @(posedge lclk) begin
    if (beat) begin
      residue_q  <= choose_cont ? cont_residue : fresh_residue;
      held_crc_q <= first_crc;
      held_fit_q <= first_header_fit;
    end
  end

  // ==========================================================================
  // Group for u1
  // ==========================================================================
  assign f2_valid  = beat && (|pick_lanes);
  assign f2_flits  = (beat && choose_cont) ? cont_flits : fresh_flits;
  assign f2_lanes  = {S{beat}} & pick_lanes;
  assign f2_pds    = {S{beat}} & pick_pds;
  assign f2_resync = beat && pick_stop;

endmodule
