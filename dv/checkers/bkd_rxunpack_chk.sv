// ============================================================================
// bkd_rxunpack_chk.sv : unpacker assertions
// ============================================================================

module bkd_rxunpack_chk #(
    parameter int RDI_BYTES = 256,
    parameter int S         = RDI_BYTES / 64,
    parameter int LANES     = (S > 4) ? S : 4,
    parameter int COUNT_W   = (S > 4) ? 4 : 3
) (
    input logic                lclk,
    input logic                rst_n,
    input logic [         2:0] cfg_fmt,
    input logic                cfg_retry,
    input logic                cfg_run,
    input logic                dp_start,
    input logic                rdi_pl_valid,
    input logic                rxu_beat_valid_u0,
    input logic [       S-1:0] par_rx_mask,
    input logic                rxu_valid_u3,
    input logic [   LANES-1:0] rxu_lanes_u3,
    input logic [16*LANES-1:0] rxu_hdr_u3,
    input logic [   LANES-1:0] rxu_crc_ok_u3,
    input logic                rxu_resync_u3,
    input logic [   LANES-1:0] rxu_pds_u3,
    input logic                rxu_ue_realign,
    input logic [        15:0] rxu_ue_hdr_u3,
    input logic                rxu_asm_run,
    input logic                rxu_framed_q,
    input logic                rxu_f2_q,
    input logic                rxu_take,
    input logic [ COUNT_W-1:0] rxu_data_count,
    input logic                rxu_asm_take,
    input logic [ COUNT_W-1:0] rxu_asm_count,
    input logic [         1:0] rxu_held_count_q,
    input logic                rxu_flit_done,
    input logic                rxu_flit_pair
);

  `include "bkd_defs.vh"

  // Cycles from dp_start, and from a beat in u0, to the output register: u0
  // to u3, u0 to u5 at S = 8
  localparam int DEPTH = (S > 4) ? 5 : 3;
  localparam logic [LANES-1:0] SLOT0 = LANES'(4'b1111);
  localparam logic [LANES-1:0] ALL = '1;

  // Lane masks with every lane from 0 up to a limit
  function automatic bit contiguous(input logic [LANES-1:0] lanes);
    return (lanes != '0) && ((lanes & (lanes + 1'b1)) == '0);
  endfunction

  function automatic logic [LANES-1:0] top_lane(input logic [LANES-1:0] lanes);
    return lanes & ~(lanes >> 1);
  endfunction

  // Every lane of a 256-byte slot carries the same value
  function automatic bit slot_copies(input logic [LANES-1:0] bits);
    for (int slot = 0; slot < LANES / 4; slot++) begin
      if (!(bits[slot*4+:4] inside {4'b0000, 4'b1111})) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A zero header is presented only with a bad CRC
  function automatic bit slot_headers(input logic [16*LANES-1:0] headers,
                                      input logic [LANES-1:0] lanes,
                                      input logic [LANES-1:0] crc_ok);
    for (int slot = 0; slot < LANES / 4; slot++) begin
      if (lanes[slot*4] && crc_ok[slot*4] && headers[slot*64+:16] == 16'd0) return 1'b0;
      for (int lane = 1; lane < 4; lane++) begin
        if (headers[(slot*4+lane)*16+:16] != headers[slot*64+:16]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Format 2 lanes with a zero header and a good CRC
  function automatic logic [LANES-1:0] zero_good(input logic [16*LANES-1:0] headers,
                                                 input logic [LANES-1:0] lanes,
                                                 input logic [LANES-1:0] crc_ok);
    logic [LANES-1:0] found;
    for (int lane = 0; lane < LANES; lane++) begin
      found[lane] = lanes[lane] && crc_ok[lane] && (headers[lane*16+:16] == 16'd0);
    end
    return found;
  endfunction

  // Realignment header rule of section 8.2 of the interface specification
  function automatic bit header_fit(input logic [15:0] header, input logic retry_on);
    bit fit;
    fit = !header[4] && (header[15:14] == 2'b00) && (header[13:12] != 2'b00);
    if (!retry_on) begin
      fit = fit && (header[3:0] == 4'h0) && (header[13:12] == 2'b01) && (header[11:9] == 3'b000);
    end
    return fit;
  endfunction

  // Previous cycle, sampled once for the properties below
  logic               run_d1;
  logic               rdi_in_d1;
  logic               take_d1;
  logic [COUNT_W-1:0] balance_d1;
  logic [  DEPTH-1:0] start_d;
  logic               start_out;
  logic [  DEPTH-1:0] beat_d;
  logic               cleared;

  assign cleared = (cfg_fmt == BKD_FMT_NONE);

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_d1     <= 1'b0;
      rdi_in_d1  <= 1'b0;
      take_d1    <= 1'b0;
      balance_d1 <= '0;
      start_d    <= '0;
      beat_d     <= '0;
    end else begin
      run_d1 <= rxu_asm_run;
      rdi_in_d1 <= cfg_run && rdi_pl_valid;
      take_d1 <= rxu_asm_take && rxu_framed_q && rxu_asm_run;
      balance_d1 <= COUNT_W'(rxu_held_count_q) + rxu_asm_count -
          (rxu_flit_pair ? COUNT_W'(8) : rxu_flit_done ? COUNT_W'(4) : COUNT_W'(0));
      // Starts and beats still in the stages at a format clear are dropped
      start_d <= cleared ? '0 : {start_d[DEPTH-2:0], dp_start};
      beat_d <= cleared ? '0 : {beat_d[DEPTH-2:0], rxu_beat_valid_u0};
    end
  end

  assign start_out = start_d[DEPTH-1];

  // ==========================================================================
  // Input register
  // ==========================================================================
  a_u0_follows_rdi :
  assert property (@(posedge lclk) disable iff (!rst_n) rxu_beat_valid_u0 |-> rdi_in_d1);

  // ==========================================================================
  // Assembly
  // ==========================================================================
  // At S = 8 the lanes are packed by the length of one run of parity lanes,
  // which a window of 1024*N data slots guarantees
  function automatic bit one_run(input logic [S-1:0] mask);
    logic [S:0] edges;
    edges = {1'b0, mask} ^ {mask, 1'b0};
    return ($countones(edges) <= 2) && ($countones(mask) <= 4);
  endfunction

  a_parity_one_run :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_take && (rxu_framed_q || rxu_f2_q) && S > 4 |-> one_run(
      par_rx_mask
  ));

  a_parity_only_framed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_take && !rxu_framed_q && !rxu_f2_q |-> rxu_data_count == S);

  // Blocks in and out balance: held + new = 4 per flit done + held next
  a_block_balance :
  assert property (@(posedge lclk) disable iff (!rst_n)
      take_d1 |-> rxu_held_count_q == balance_d1[1:0]);

  a_held_cleared :
  assert property (@(posedge lclk) disable iff (!rst_n) !run_d1 |-> rxu_held_count_q == 0);

  // ==========================================================================
  // Output group
  // ==========================================================================
  // One 256-byte flit, or at S = 8 one in either slot or two, each header
  // non-zero or its CRC bad, and copied to the four lanes of its slot
  a_group_framed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt != BKD_FMT_RAW && cfg_fmt != BKD_FMT_68B |->
          (S > 4 ? (rxu_lanes_u3 inside {SLOT0, ~SLOT0, ALL}) : (rxu_lanes_u3 == ALL)) &&
          slot_headers(
      rxu_hdr_u3, rxu_lanes_u3, rxu_crc_ok_u3
  ));

  c_slot1_alone :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt != BKD_FMT_RAW && cfg_fmt != BKD_FMT_68B && S > 4 &&
          rxu_lanes_u3 == ~SLOT0);

  a_group_raw :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_RAW |-> rxu_lanes_u3 == LANES'((1 << S) - 1));

  a_crc_copies :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt != BKD_FMT_68B |-> slot_copies(
      rxu_crc_ok_u3
  ));

  a_pair_blocks :
  assert property (@(posedge lclk) disable iff (!rst_n) rxu_flit_pair |-> rxu_flit_done);

  // Every group comes from a beat taken into u0 since the format was last
  // cleared, also after dp_run has fallen
  a_group_needs_beat :
  assert property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 |-> beat_d[DEPTH-1]);

  c_group_drained :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && !cfg_run);

  a_resync_on_start :
  assert property (@(posedge lclk) disable iff (!rst_n) start_out && !cleared |-> rxu_resync_u3);

  // Entry to RDI Reset clears the format, and with it every group, start and
  // realignment error still in the stages
  a_cleared_quiet :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cleared |-> !rxu_valid_u3 && !rxu_resync_u3 && rxu_pds_u3 == '0 && !rxu_ue_realign &&
          rxu_ue_hdr_u3 == 16'd0);

  c_group_dropped :
  cover property (@(posedge lclk) disable iff (!rst_n) cleared && beat_d != '0);

  c_start_dropped :
  cover property (@(posedge lclk) disable iff (!rst_n) cleared && start_d != '0);

  a_realign_error_f2 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_ue_realign |-> cfg_fmt == BKD_FMT_68B && !cfg_retry);

  // A logged header is never zero, because a retry-off PDS candidate has
  // B0[4] and B1[7] set and a realignment candidate needs a non-zero header
  a_realign_header :
  assert property (@(posedge lclk) disable iff (!rst_n) rxu_ue_realign |-> rxu_ue_hdr_u3 != 16'd0);

  a_realign_header_idle :
  assert property (@(posedge lclk) disable iff (!rst_n) !rxu_ue_realign |-> rxu_ue_hdr_u3 == 16'd0);

  a_pds_only_f2 :
  assert property (@(posedge lclk) disable iff (!rst_n)
      cfg_fmt != BKD_FMT_68B |-> rxu_pds_u3 == '0);

  // ==========================================================================
  // Format 2 lanes
  // ==========================================================================
  // Realigning from a resync until the next group. The first group after it
  // starts with the flit that ended the realignment, so its lane 0 carries a
  // good CRC and a header that meets the realignment header rule.
  logic realigning;
  logic first_fit;
  logic second_fit;
  logic follower_due;

  always_comb begin
    first_fit  = header_fit(rxu_hdr_u3[15:0], cfg_retry);
    second_fit = header_fit(rxu_hdr_u3[31:16], cfg_retry);
  end

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      realigning <= 1'b1;
    end else if (rxu_resync_u3) begin
      realigning <= 1'b1;
    end else if (rxu_valid_u3) begin
      realigning <= 1'b0;
    end
  end

  // The follower of the flit that ended a realignment is still to come when
  // the first group holds one lane and no stop
  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      follower_due <= 1'b0;
    end else if (cfg_fmt != BKD_FMT_68B) begin
      follower_due <= 1'b0;
    end else if (rxu_valid_u3 && realigning) begin
      follower_due <= !rxu_lanes_u3[1] && !rxu_resync_u3;
    end else if (rxu_valid_u3 || rxu_resync_u3) begin
      follower_due <= 1'b0;
    end
  end

  a_f2_lanes_contiguous :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B |-> contiguous(
      rxu_lanes_u3
  ));

  a_f2_lanes_per_beat :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B |-> (rxu_lanes_u3 >> S) == '0);

  a_f2_no_lane_realigning :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B && realigning |->
          rxu_crc_ok_u3[0] && !rxu_pds_u3[0] && first_fit);

  // No lane leaves u3 from a candidate that its follower did not confirm.
  // The follower is a flit that meets the header rule with a good CRC, a PDS
  // lane, or an all-zero header that stops the grid without a lane.
  a_f2_follower_in_group :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B && realigning && rxu_lanes_u3[0] |->
          rxu_lanes_u3[1] ? (rxu_pds_u3[1] || (rxu_crc_ok_u3[1] && second_fit)) :
          (rxu_resync_u3 || S == 1));

  a_f2_follower_next_group :
  assert property (@(posedge lclk) disable iff (!rst_n)
      follower_due && rxu_valid_u3 |->
          rxu_pds_u3[0] || (rxu_crc_ok_u3[0] && first_fit));

  a_f2_pds_closes_group :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && rxu_pds_u3 != '0 |->
          rxu_pds_u3 == top_lane(
      rxu_lanes_u3
  ) && rxu_resync_u3);

  // An all-zero flit ends the grid without a lane, so a zero header is
  // presented only with a bad CRC
  a_f2_zero_header :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B |->
          zero_good(
      rxu_hdr_u3, rxu_lanes_u3, rxu_crc_ok_u3
  ) == '0);

  a_f2_pds_in_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (rxu_pds_u3 & ~(rxu_lanes_u3 & {LANES{rxu_valid_u3}})) == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_pair :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_flit_pair);

  c_straddle :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_flit_done && rxu_held_count_q != 0);

  c_parity_removed :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_take && par_rx_mask != 0);

  c_crc_bad :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && !rxu_crc_ok_u3[0]);

  c_zero_header :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_resync_u3 && !start_out);

  c_f2_full_group :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B && rxu_lanes_u3[S-1]);

  c_f2_pds :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && rxu_pds_u3 != '0);

  c_f2_follower_pds :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && realigning && rxu_pds_u3[1]);

  c_f2_follower_zero :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && realigning && !rxu_lanes_u3[1] && rxu_resync_u3);

  c_f2_zero_header_bad :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B &&
          zero_good(
      rxu_hdr_u3, rxu_lanes_u3, ~rxu_crc_ok_u3
  ) != '0);

  c_f2_follower_next_group :
  cover property (@(posedge lclk) disable iff (!rst_n) follower_due && rxu_valid_u3);

  c_f2_realign_error :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_ue_realign);

endmodule
