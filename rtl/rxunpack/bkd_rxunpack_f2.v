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
  localparam integer COUNT_W = (S > 4) ? 4 : 3;

  input wire lclk;
  input wire rst_n;
  input wire run;
  input wire retry;
  input wire take;
  input wire [S*BKD_BLOCK_BITS-1:0] blocks;
  input wire [COUNT_W-1:0] data_count;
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

  localparam integer RESIDUE_BITS = 2 * BKD_BLOCK_BITS;
  localparam integer FOLLOW_CHECKS = (S >= 3) ? 3 : S;

  // ==========================================================================
  // Header rules
  // ==========================================================================
  function header_fit;
    input [15:0] header;
    input retry_on;
    begin
      // B1[0] is left free with retry off
      header_fit = !header[BKD_HB0_PDS] &&
          (header[HDR_B1+BKD_HB1_PDSMK_HI:HDR_B1+BKD_HB1_PDSMK_LO] == 2'b00) &&
          (header[HDR_B1+BKD_HB1_CMD_HI:HDR_B1+BKD_HB1_CMD_LO] != BKD_CMD_PDS) && (retry_on || (
          (header[BKD_HB0_SEQHI_HI:BKD_HB0_SEQHI_LO] == 4'd0) &&
          (header[HDR_B1+BKD_HB1_CMD_HI:HDR_B1+BKD_HB1_CMD_LO] == BKD_CMD_EXPLICIT) &&
          (header[HDR_B1+BKD_HB1_SEQLO_HI:HDR_B1+BKD_HB1_SEQLO_LO+1] == 3'd0)));
    end
  endfunction

  function pds_candidate;
    input [15:0] header;
    input retry_on;
    reg cond1;
    reg cond2;
    reg cond3;
    reg cmd_pds;
    begin
      cond1 = header[BKD_HB0_PDS];
      cond2 = header[HDR_B1+BKD_HB1_PDSMK_HI];
      cond3 = header[HDR_B1+BKD_HB1_PDSMK_LO];
      cmd_pds = (header[HDR_B1+BKD_HB1_CMD_HI:HDR_B1+BKD_HB1_CMD_LO] == BKD_CMD_PDS);
      pds_candidate = retry_on ?
          ((cond1 && cond2) || (cond1 && cond3) || (cond2 && cond3) ||
           ((cond1 || cond2 || cond3) && cmd_pds)) :
          (cond1 && cond2);
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  reg                        aligned_q;
  reg                        pending_q;
  reg                        follow_held_q;
  reg                        second_q;
  reg  [   RESIDUE_BITS-1:0] residue_q;
  reg  [                5:0] residue_len_q;
  // Copy of residue_len_q for the flit positions, so that the fanout into the
  // span shifter stays off the stop and residue select path
  reg  [                5:0] residue_words_q;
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
  wire [   RESIDUE_BITS-1:0] cont_residue;
  wire [                5:0] cont_residue_len;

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
  wire [   RESIDUE_BITS-1:0] fresh_residue;
  wire [                5:0] fresh_residue_len;

  bkd_rxunpack_grid #(
      .RDI_BYTES(RDI_BYTES)
  ) u_grid_fresh (
      .retry           (retry),
      .phase           (phase_q),
      .residue         ({RESIDUE_BITS{1'b0}}),
      .residue_len     (6'd0),
      .residue_words   (6'd0),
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

  wire [  RESIDUE_BITS-1:0] fresh_block_pair;

  generate
    if (S > 1) begin : g_second
      assign second_dword     = blocks[BKD_BLOCK_BITS+:32];
      assign fresh_block_pair = blocks[RESIDUE_BITS-1:0];
    end else begin : g_no_second
      assign second_dword     = 32'd0;
      assign fresh_block_pair = {first_block, first_block};
    end
  endgenerate

  wire        first_header_fit = header_fit(first_header, retry);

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
  // Followers
  // ==========================================================================
  // A follower starts at byte 4 of the block after its candidate's first
  // block and ends at byte 7 of the block after that. Check 0 takes the held
  // second block and the first data lane, checks 1 and 2 lie in the beat.
  // Each sums the CRC terms of the 60 head bytes and the 6 tail bytes at
  // their own message offsets, so no engine waits on the grid.
  wire [(FOLLOW_CHECKS+1)*BKD_BLOCK_BITS-1:0] follow_source = {
    blocks[FOLLOW_CHECKS*BKD_BLOCK_BITS-1:0], residue_q[BKD_BLOCK_BITS+:BKD_BLOCK_BITS]
  };
  wire [2:0] follow_ok;

  genvar check;
  generate
    for (check = 0; check < 3; check = check + 1) begin : g_follow
      if (check < FOLLOW_CHECKS) begin : g_used
        wire [BKD_BLOCK_BITS-1:0] head = follow_source[check*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        wire [BKD_BLOCK_BITS-1:0] tail = follow_source[(check+1)*BKD_BLOCK_BITS+:BKD_BLOCK_BITS];
        wire [              15:0] header = head[32+:16];
        wire [              15:0] head_crc;
        wire [              15:0] tail_low_crc;
        wire [              15:0] tail_high_crc;

        bkd_crc16_blk #(
            .HALF(0)
        ) u_crc_head (
            .block({32'd0, head[BKD_BLOCK_BITS-1:32]}),
            .crc  (head_crc)
        );

        bkd_crc16_blk #(
            .HALF(0)
        ) u_crc_tail_low (
            .block({tail[31:0], {BKD_BLOCK_BITS - 32{1'b0}}}),
            .crc  (tail_low_crc)
        );

        bkd_crc16_blk #(
            .HALF(1)
        ) u_crc_tail_high (
            .block({{BKD_BLOCK_BITS - 16{1'b0}}, tail[47:32]}),
            .crc  (tail_high_crc)
        );

        wire crc_good = ((head_crc ^ tail_low_crc ^ tail_high_crc) == tail[63:48]);
        wire rest_zero = (head[BKD_BLOCK_BITS-1:48] == {BKD_BLOCK_BITS - 48{1'b0}}) &&
            (tail[63:0] == 64'd0);
        wire empty_header = (header == 16'd0) || pds_candidate(header, retry);

        assign follow_ok[check] = (header_fit(
            header, retry
        ) && crc_good) || (empty_header && rest_zero);

        (* unused *) wire check_unused = ^{head[31:0], tail[BKD_BLOCK_BITS-1:64]};
      end else begin : g_unused
        assign follow_ok[check] = 1'b0;
      end
    end
  endgenerate

  // ==========================================================================
  // Choice of grid
  // ==========================================================================
  // The choice is made from the beat's data alone. beat, which carries run
  // and reaches several hundred loads, gates only the outputs and the
  // register enables, so it stays off the grid and fill arithmetic.
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] TWO = 2;
  localparam [COUNT_W-1:0] THREE = 3;

  wire beat = take && (data_count != {COUNT_W{1'b0}});
  wire one_lane = (data_count == ONE);
  wire two_lanes = (data_count == TWO);
  wire many_lanes = (data_count >= TWO);

  // The held first block of the last beat, as the pending candidate or as
  // the second candidate behind it
  wire held_pass = held_fit_q && ((held_crc_q ^ first_tail_crc) == first_dword[31:16]);
  wire fresh_pass = many_lanes && first_header_fit &&
      ((first_crc ^ second_tail_crc) == second_dword[31:16]);

  // Pending candidate
  wire stage_one = pending_q && !follow_held_q;
  wire stage_two = pending_q && follow_held_q;
  wire pending_confirm = stage_two ? follow_ok[0] : stage_one && many_lanes && held_pass &&
      follow_ok[1];
  wire pending_advance = stage_one && one_lane && held_pass;
  wire pending_failed = pending_q && !pending_confirm && !pending_advance;

  // Second candidate, which only a beat of one data lane can complete
  wire second_pass = stage_two && second_q && one_lane && held_pass;
  wire promote = pending_failed && second_pass;

  // Candidate at the first data lane, tested once nothing older is left
  wire fresh_open = !aligned_q && (!pending_q || (pending_failed && !second_pass));
  wire fresh_confirm = fresh_open && fresh_pass && (data_count >= THREE) && follow_ok[2];
  wire fresh_wait_full = fresh_open && fresh_pass && two_lanes;
  wire fresh_wait = fresh_open && one_lane && first_header_set;
  wire fresh_checked = fresh_open && many_lanes && first_header_set;
  wire fresh_failed = fresh_checked && !fresh_confirm && !fresh_wait_full;

  wire choose_cont = aligned_q || pending_confirm;
  wire choose_fresh = !choose_cont && fresh_confirm;
  wire choose_any = choose_cont || choose_fresh;
  wire decided = (pending_q && !pending_advance) || (fresh_checked && !fresh_wait_full);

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
  wire header_bad = armed_q && (pending_failed || fresh_failed);

  assign f2_ue       = beat && !retry && (fill_dirty || pds_dirty || header_bad);

  // Sources of the logged header, chosen in u1 in this order. A pending and
  // a fresh candidate can both fail in one beat, and the pending one came
  // first.
  assign f2_ue_fill  = beat && fill_dirty;
  assign f2_ue_held  = beat && armed_q && pending_failed;
  assign f2_ue_fresh = beat && armed_q && fresh_failed;
  assign f2_held_hdr = residue_q[15:0];

  // ==========================================================================
  // State update
  // ==========================================================================
  wire [1:0] phase_next = phase_q + data_count[1:0];

  // Kept apart from the grid's fill counts, which synthesis would otherwise
  // merge with this subtract behind the late choice of grid
  (* keep *)
  wire [2:0] fill_left_down;

  generate
    if (COUNT_W > 3) begin : g_count_wide
      wire [COUNT_W-1:0] fill_left_wide = {1'b0, fill_left_q};
      wire [COUNT_W-1:0] fill_left_less = fill_left_wide - data_count;
      assign fill_left_down = (fill_left_wide > data_count) ? fill_left_less[2:0] : 3'd0;
      (* unused *) wire fill_left_unused = fill_left_less[COUNT_W-1];
    end else begin : g_count_narrow
      assign fill_left_down = (fill_left_q > data_count) ? fill_left_q - data_count : 3'd0;
    end
  endgenerate

  reg                    aligned_next;
  reg                    pending_next;
  reg                    follow_held_next;
  reg                    second_next;
  reg [RESIDUE_BITS-1:0] residue_next;
  reg [             5:0] residue_len_next;
  reg [             2:0] fill_left_next;
  reg                    armed_next;

  always @(*) begin
    aligned_next     = 1'b0;
    pending_next     = 1'b0;
    follow_held_next = 1'b0;
    second_next      = 1'b0;
    residue_next     = {blocks[BKD_BLOCK_BITS-1:0], residue_q[BKD_BLOCK_BITS-1:0]};
    residue_len_next = 6'd0;
    fill_left_next   = fill_left_down;
    armed_next       = armed_q && !decided;
    if (choose_any) begin
      aligned_next     = !pick_stop;
      residue_next     = choose_cont ? cont_residue : fresh_residue;
      residue_len_next = choose_cont ? cont_residue_len : fresh_residue_len;
      fill_left_next   = (pick_pds_stop && !retry) ? pick_fill_left : 3'd0;
      armed_next       = pick_stop;
    end else if (pending_advance || promote) begin
      pending_next     = 1'b1;
      follow_held_next = 1'b1;
      second_next      = 1'b1;
      residue_len_next = 6'd32;
      if (promote) begin
        residue_next = {blocks[BKD_BLOCK_BITS-1:0], residue_q[BKD_BLOCK_BITS+:BKD_BLOCK_BITS]};
      end
    end else if (fresh_wait_full) begin
      pending_next     = 1'b1;
      follow_held_next = 1'b1;
      residue_next     = fresh_block_pair;
      residue_len_next = 6'd32;
    end else if (fresh_wait) begin
      pending_next     = 1'b1;
      residue_next     = {first_block, first_block};
      residue_len_next = 6'd16;
    end
  end

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q       <= 1'b0;
      pending_q       <= 1'b0;
      follow_held_q   <= 1'b0;
      second_q        <= 1'b0;
      residue_len_q   <= 6'd0;
      residue_words_q <= 6'd0;
      phase_q         <= 2'd0;
      fill_left_q     <= 3'd0;
      armed_q         <= 1'b1;
    end else if (!run) begin
      aligned_q       <= 1'b0;
      pending_q       <= 1'b0;
      follow_held_q   <= 1'b0;
      second_q        <= 1'b0;
      residue_len_q   <= 6'd0;
      residue_words_q <= 6'd0;
      phase_q         <= 2'd0;
      fill_left_q     <= 3'd0;
      armed_q         <= 1'b1;
    end else if (beat) begin
      aligned_q       <= aligned_next;
      pending_q       <= pending_next;
      follow_held_q   <= follow_held_next;
      second_q        <= second_next;
      residue_len_q   <= residue_len_next;
      residue_words_q <= residue_len_next;
      phase_q         <= phase_next;
      fill_left_q     <= fill_left_next;
      armed_q         <= armed_next;
    end
  end

  always @(posedge lclk) begin
    if (beat) begin
      residue_q  <= residue_next;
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
