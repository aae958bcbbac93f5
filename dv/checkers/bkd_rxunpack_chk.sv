// ============================================================================
// bkd_rxunpack_chk.sv : unpacker assertions
// ============================================================================

module bkd_rxunpack_chk #(
    parameter int RDI_BYTES = 256
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    cfg_retry,
    input logic                    cfg_run,
    input logic                    dp_start,
    input logic                    rdi_pl_valid,
    input logic                    rxu_beat_valid_u0,
    input logic [RDI_BYTES/64-1:0] par_rx_mask,
    input logic                    rxu_valid_u3,
    input logic [             3:0] rxu_lanes_u3,
    input logic [            63:0] rxu_hdr_u3,
    input logic [             3:0] rxu_crc_ok_u3,
    input logic                    rxu_resync_u3,
    input logic [             3:0] rxu_pds_u3,
    input logic                    rxu_ue_realign,
    input logic [            15:0] rxu_ue_hdr_u3,
    input logic                    rxu_run,
    input logic                    rxu_framed_q,
    input logic                    rxu_f2_q,
    input logic                    rxu_take,
    input logic [             2:0] rxu_data_count,
    input logic [             1:0] rxu_held_count_q,
    input logic                    rxu_flit_done,
    input logic                    rxu_valid_u2,
    input logic                    rxu_f2_u2,
    input logic [             3:0] rxu_pds_u2
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;

  // Lane masks with every lane from 0 up to a limit
  function automatic bit contiguous(input logic [3:0] lanes);
    return lanes inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};
  endfunction

  function automatic logic [3:0] top_lane(input logic [3:0] lanes);
    return lanes & ~(lanes >> 1);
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
  logic       run_d1;
  logic       rdi_in_d1;
  logic       take_d1;
  logic [2:0] balance_d1;
  logic       start_d1;
  logic       start_d2;
  logic       start_d3;

  always_ff @(posedge lclk or negedge rst_n) begin
    if (!rst_n) begin
      run_d1     <= 1'b0;
      rdi_in_d1  <= 1'b0;
      take_d1    <= 1'b0;
      balance_d1 <= '0;
      start_d1   <= 1'b0;
      start_d2   <= 1'b0;
      start_d3   <= 1'b0;
    end else begin
      run_d1     <= rxu_run;
      rdi_in_d1  <= cfg_run && rdi_pl_valid;
      take_d1    <= rxu_take && rxu_framed_q && rxu_run;
      balance_d1 <= rxu_held_count_q + rxu_data_count - (rxu_flit_done ? 3'd4 : 3'd0);
      start_d1   <= dp_start;
      start_d2   <= start_d1;
      start_d3   <= start_d2;
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================
  a_u0_follows_rdi :
  assert property (@(posedge lclk) disable iff (!rst_n) rxu_beat_valid_u0 |-> rdi_in_d1);

  // ==========================================================================
  // Assembly
  // ==========================================================================
  a_parity_only_framed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_take && !rxu_framed_q && !rxu_f2_q |-> rxu_data_count == S);

  // Blocks in and out balance: held + new = 4 per flit done + held next
  a_block_balance :
  assert property (@(posedge lclk) disable iff (!rst_n)
      take_d1 && rxu_run |-> rxu_held_count_q == balance_d1[1:0]);

  a_held_cleared :
  assert property (@(posedge lclk) disable iff (!rst_n) !run_d1 |-> rxu_held_count_q == 0);

  // ==========================================================================
  // Output group
  // ==========================================================================
  a_group_framed :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt != BKD_FMT_RAW && cfg_fmt != BKD_FMT_68B |->
          rxu_lanes_u3 == 4'b1111 && rxu_hdr_u3[15:0] != 16'd0);

  a_group_raw :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_RAW |-> rxu_lanes_u3 == 4'((1 << S) - 1));

  a_crc_copies :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt != BKD_FMT_68B |->
          rxu_crc_ok_u3 == 4'b0000 || rxu_crc_ok_u3 == 4'b1111);

  a_group_needs_run :
  assert property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 |-> run_d1);

  a_resync_on_start :
  assert property (@(posedge lclk) disable iff (!rst_n) start_d3 |-> rxu_resync_u3);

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
      cfg_fmt != BKD_FMT_68B |-> rxu_pds_u3 == 4'b0000);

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
    end else if (!cfg_run) begin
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
    end else if (!cfg_run || cfg_fmt != BKD_FMT_68B) begin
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
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B |-> (rxu_lanes_u3 >> S) == 4'b0000);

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
      follower_due && cfg_run && rxu_valid_u3 |->
          rxu_pds_u3[0] || (rxu_crc_ok_u3[0] && first_fit));

  a_f2_pds_closes_group :
  assert property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && rxu_pds_u3 != 4'b0000 |->
          rxu_pds_u3 == top_lane(
      rxu_lanes_u3
  ) && rxu_resync_u3);

  a_f2_pds_in_lanes :
  assert property (@(posedge lclk) disable iff (!rst_n)
      (rxu_pds_u3 & ~(rxu_lanes_u3 & {4{rxu_valid_u3}})) == 4'b0000);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_straddle :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_flit_done && rxu_held_count_q != 0);

  c_parity_removed :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_take && par_rx_mask != 0);

  c_crc_bad :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && !rxu_crc_ok_u3[0]);

  c_zero_header :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_resync_u3 && !start_d3);

  c_f2_full_group :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && cfg_fmt == BKD_FMT_68B && rxu_lanes_u3[S-1]);

  c_f2_pds :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && rxu_pds_u3 != 4'b0000);

  // PDS flags dropped with a group at a stop
  c_f2_pds_cut_by_stop :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_f2_u2 && rxu_pds_u2 != 4'b0000 && !(rxu_run && rxu_valid_u2));

  c_f2_follower_pds :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_valid_u3 && realigning && rxu_pds_u3[1]);

  c_f2_follower_zero :
  cover property (@(posedge lclk) disable iff (!rst_n)
      rxu_valid_u3 && realigning && !rxu_lanes_u3[1] && rxu_resync_u3);

  c_f2_follower_next_group :
  cover property (@(posedge lclk) disable iff (!rst_n) follower_due && rxu_valid_u3);

  c_f2_realign_error :
  cover property (@(posedge lclk) disable iff (!rst_n) rxu_ue_realign);

endmodule
