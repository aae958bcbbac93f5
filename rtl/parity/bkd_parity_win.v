// ============================================================================
// bkd_parity_win.v : parity window position and accumulation
// ============================================================================

module bkd_parity_win (
    lclk,
    rst_n,
    win_run,
    win_groups,
    win_step,
    win_beat,
    win_mask,
    win_mask_step,
    win_mask_hold,
    win_bits
);

  parameter integer S = 4;
  parameter integer GROUPS = 1;

  `include "bkd_defs.vh"
  `include "bkd_parity.vh"

  localparam integer W = S * BKD_BLOCK_BITS;

  input wire lclk;
  input wire rst_n;
  input wire win_run;
  input wire [2:0] win_groups;
  input wire win_step;
  input wire [W-1:0] win_beat;
  output wire [S-1:0] win_mask;
  output wire [S-1:0] win_mask_step;
  output wire [S-1:0] win_mask_hold;
  output wire [S*BKD_BLOCK_BYTES-1:0] win_bits;

  // ==========================================================================
  // Window geometry
  // ==========================================================================
  // A period is 1024*N data slots followed by N parity slots. Slot q of the
  // period belongs to group q mod N, for data and parity alike, because both
  // 1024*N and 1025*N are multiples of N.
  reg [PAR_POS_W-1:0] win_data_end_cfg;
  reg [PAR_POS_W-1:0] win_period_cfg;
  reg [          1:0] win_group_mask_cfg;

  always @(*) begin
    case (win_groups)
      3'd4: begin
        win_data_end_cfg   = PAR_DATA_END_N4;
        win_period_cfg     = PAR_PERIOD_N4;
        win_group_mask_cfg = 2'd3;
      end
      3'd2: begin
        win_data_end_cfg   = PAR_DATA_END_N2;
        win_period_cfg     = PAR_PERIOD_N2;
        win_group_mask_cfg = 2'd1;
      end
      default: begin
        win_data_end_cfg   = PAR_DATA_END_N1;
        win_period_cfg     = PAR_PERIOD_N1;
        win_group_mask_cfg = 2'd0;
      end
    endcase
  end

  wire [PAR_POS_W-1:0] win_data_end;
  wire [PAR_POS_W-1:0] win_period;
  wire [          1:0] win_group_mask;

  // At S = 8 the geometry is registered, which takes the decode and its
  // fanout off the slot compares. N is settled before parity takes effect.
  generate
    if (S > 4) begin : g_geometry_reg
      reg [PAR_POS_W-1:0] win_period_q;
      reg [          1:0] win_group_mask_q;

      always @(posedge lclk or negedge rst_n) begin
        if (!rst_n) begin
          win_period_q     <= PAR_PERIOD_N1;
          win_group_mask_q <= 2'd0;
        end else begin
          win_period_q     <= win_period_cfg;
          win_group_mask_q <= win_group_mask_cfg;
        end
      end

      assign win_period     = win_period_q;
      assign win_group_mask = win_group_mask_q;

      // The lanes take their own data bounds
      assign win_data_end   = win_data_end_cfg;
      (* unused *) wire data_end_unused = ^win_data_end;
    end else begin : g_geometry_direct
      assign win_data_end   = win_data_end_cfg;
      assign win_period     = win_period_cfg;
      assign win_group_mask = win_group_mask_cfg;
    end
  endgenerate

  reg [             PAR_POS_W-1:0] win_pos_q;
  reg [GROUPS*BKD_BLOCK_BYTES-1:0] win_acc_q;

  // ==========================================================================
  // Lane classes
  // ==========================================================================
  // The classes of the next beat's lanes are worked out from the next
  // position and registered, which keeps the adders off the lane select.
  // Both candidate positions are classed in parallel, so the late step from
  // the packer only picks between two finished results.
  localparam [PAR_POS_W-1:0] S_SIZED = S[PAR_POS_W-1:0];
  wire [PAR_POS_W-1:0] win_pos_sum = win_pos_q + S_SIZED;
  wire [PAR_POS_W-1:0] win_pos_next = (win_pos_sum >= win_period) ? win_pos_sum - win_period :
      win_pos_sum;
  wire [PAR_POS_W-1:0] win_pos_hold = win_run ? win_pos_q : {PAR_POS_W{1'b0}};
  wire [PAR_POS_W-1:0] win_pos_move = win_run ? win_pos_next : {PAR_POS_W{1'b0}};
  wire [PAR_POS_W-1:0] win_pos_load = win_step ? win_pos_move : win_pos_hold;

  wire [S-1:0] win_old_hold;
  wire [S-1:0] win_new_hold;
  wire [S-1:0] win_last_hold;
  wire [2*S-1:0] win_group_hold;
  wire [S-1:0] win_old_step;
  wire [S-1:0] win_new_step;
  wire [S-1:0] win_last_step;
  wire [2*S-1:0] win_group_step;

  wire [S-1:0] win_old_load;
  wire [S-1:0] win_new_load;
  wire [S-1:0] win_last_load;
  wire [2*S-1:0] win_group_load;

  reg [S-1:0] win_old;
  reg [S-1:0] win_new;
  reg [S-1:0] win_last;
  reg [2*S-1:0] win_group;
  reg [S-1:0] win_mask_q;

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_class
      localparam [PAR_POS_W-1:0] LANE_SIZED = lane;
      if (S > 4) begin : g_bound
        // The bounds of each lane are moved down by the lane number and
        // registered, so no add lies between the position and its compares
        reg [PAR_POS_W-1:0] old_below_q;
        reg [PAR_POS_W-1:0] new_from_q;
        reg [PAR_POS_W-1:0] last_at_q;

        always @(posedge lclk or negedge rst_n) begin
          if (!rst_n) begin
            old_below_q <= PAR_DATA_END_N1 - LANE_SIZED;
            new_from_q  <= PAR_PERIOD_N1 - LANE_SIZED;
            last_at_q   <= PAR_PERIOD_N1 - 1'b1 - LANE_SIZED;
          end else begin
            old_below_q <= win_data_end_cfg - LANE_SIZED;
            new_from_q  <= win_period_cfg - LANE_SIZED;
            last_at_q   <= win_period_cfg - 1'b1 - LANE_SIZED;
          end
        end

        wire [1:0] group_hold = win_pos_hold[1:0] + LANE_SIZED[1:0];
        wire [1:0] group_step = win_pos_move[1:0] + LANE_SIZED[1:0];
        assign win_old_hold[lane]        = win_pos_hold < old_below_q;
        assign win_new_hold[lane]        = win_pos_hold >= new_from_q;
        assign win_last_hold[lane]       = win_pos_hold == last_at_q;
        assign win_group_hold[lane*2+:2] = group_hold & win_group_mask;
        assign win_old_step[lane]        = win_pos_move < old_below_q;
        assign win_new_step[lane]        = win_pos_move >= new_from_q;
        assign win_last_step[lane]       = win_pos_move == last_at_q;
        assign win_group_step[lane*2+:2] = group_step & win_group_mask;
      end else begin : g_sum
        wire [PAR_POS_W-1:0] slot_hold = win_pos_hold + LANE_SIZED;
        wire [PAR_POS_W-1:0] slot_step = win_pos_move + LANE_SIZED;
        assign win_old_hold[lane]        = slot_hold < win_data_end;
        assign win_new_hold[lane]        = slot_hold >= win_period;
        assign win_last_hold[lane]       = slot_hold == (win_period - 1'b1);
        assign win_group_hold[lane*2+:2] = slot_hold[1:0] & win_group_mask;
        assign win_old_step[lane]        = slot_step < win_data_end;
        assign win_new_step[lane]        = slot_step >= win_period;
        assign win_last_step[lane]       = slot_step == (win_period - 1'b1);
        assign win_group_step[lane*2+:2] = slot_step[1:0] & win_group_mask;
      end
    end
  endgenerate

  assign win_old_load   = win_step ? win_old_step : win_old_hold;
  assign win_new_load   = win_step ? win_new_step : win_new_hold;
  assign win_last_load  = win_step ? win_last_step : win_last_hold;
  assign win_group_load = win_step ? win_group_step : win_group_hold;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      win_old    <= {S{1'b1}};
      win_new    <= {S{1'b0}};
      win_last   <= {S{1'b0}};
      win_group  <= {2 * S{1'b0}};
      win_mask_q <= {S{1'b0}};
    end else begin
      win_old    <= win_old_load;
      win_new    <= win_new_load;
      win_last   <= win_last_load;
      win_group  <= win_group_load;
      win_mask_q <= win_step ? win_mask_step : win_mask_hold;
    end
  end

  // Both candidates of the next mask, for a packer that keeps its own copy
  assign win_mask_step = ~win_old_step & ~win_new_step;
  assign win_mask_hold = ~win_old_hold & ~win_new_hold;

  // The mask has a register of its own, so the lane selects of the packer
  // and the unpacker stay off the fan-out of the fold below
  assign win_mask      = win_mask_q;

  // ==========================================================================
  // Bit 0 of every byte, folded per group
  // ==========================================================================
  reg     [GROUPS*BKD_BLOCK_BYTES-1:0] win_old_fold;
  reg     [GROUPS*BKD_BLOCK_BYTES-1:0] win_new_fold;
  reg     [       BKD_BLOCK_BYTES-1:0] win_lane_bits;
  integer                              group;
  integer                              fold_lane;
  integer                              byte_index;

  always @(*) begin
    win_old_fold = {GROUPS * BKD_BLOCK_BYTES{1'b0}};
    win_new_fold = {GROUPS * BKD_BLOCK_BYTES{1'b0}};
    for (fold_lane = 0; fold_lane < S; fold_lane = fold_lane + 1) begin
      for (byte_index = 0; byte_index < BKD_BLOCK_BYTES; byte_index = byte_index + 1) begin
        win_lane_bits[byte_index] = win_beat[fold_lane*BKD_BLOCK_BITS+byte_index*8];
      end
      for (group = 0; group < GROUPS; group = group + 1) begin
        if (win_group[fold_lane*2+:2] == group[1:0]) begin
          if (win_old[fold_lane]) begin
            win_old_fold[group*BKD_BLOCK_BYTES+:BKD_BLOCK_BYTES] =
                win_old_fold[group*BKD_BLOCK_BYTES+:BKD_BLOCK_BYTES] ^ win_lane_bits;
          end
          if (win_new[fold_lane]) begin
            win_new_fold[group*BKD_BLOCK_BYTES+:BKD_BLOCK_BYTES] =
                win_new_fold[group*BKD_BLOCK_BYTES+:BKD_BLOCK_BYTES] ^ win_lane_bits;
          end
        end
      end
    end
  end

  // Parity of the window that is ending, including its data earlier in this beat
  wire    [GROUPS*BKD_BLOCK_BYTES-1:0] win_closing = win_acc_q ^ win_old_fold;

  reg     [     S*BKD_BLOCK_BYTES-1:0] win_bits_comb;
  integer                              out_lane;
  integer                              out_group;

  always @(*) begin
    win_bits_comb = {S * BKD_BLOCK_BYTES{1'b0}};
    for (out_lane = 0; out_lane < S; out_lane = out_lane + 1) begin
      for (out_group = 0; out_group < GROUPS; out_group = out_group + 1) begin
        if (win_mask[out_lane] && (win_group[out_lane*2+:2] == out_group[1:0])) begin
          win_bits_comb[out_lane*BKD_BLOCK_BYTES+:BKD_BLOCK_BYTES] =
              win_closing[out_group*BKD_BLOCK_BYTES+:BKD_BLOCK_BYTES];
        end
      end
    end
  end

  assign win_bits = win_bits_comb;

  // ==========================================================================
  // Position and accumulators
  // ==========================================================================
  // The accumulators keep the closed window until its last parity slot goes
  // out, which can be several beats later when N is larger than S.
  wire win_closes = |win_last;
  wire [GROUPS*BKD_BLOCK_BYTES-1:0] win_acc_next = (win_closes ?
      {GROUPS * BKD_BLOCK_BYTES{1'b0}} : win_closing) ^ win_new_fold;

  always @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      win_pos_q <= {PAR_POS_W{1'b0}};
      win_acc_q <= {GROUPS * BKD_BLOCK_BYTES{1'b0}};
    end else if (!win_run) begin
      win_pos_q <= {PAR_POS_W{1'b0}};
      win_acc_q <= {GROUPS * BKD_BLOCK_BYTES{1'b0}};
    end else if (win_step) begin
      win_pos_q <= win_pos_load;
      win_acc_q <= win_acc_next;
    end
  end

endmodule
