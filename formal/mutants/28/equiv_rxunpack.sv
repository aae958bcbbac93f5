// ============================================================================
// equiv_rxunpack.sv : original and mutated bkd_rxunpack from the same inputs
// ============================================================================

module equiv_rxunpack #(
    parameter int RDI_BYTES = 256
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    cfg_retry,
    input logic                    cfg_run,
    input logic                    dp_start,
    input logic [             7:0] rxs_expect_seq,
    input logic                    rdi_pl_valid,
    input logic [ RDI_BYTES*8-1:0] rdi_pl_data,
    input logic [RDI_BYTES/64-1:0] par_rx_mask
);

  `include "bkd_defs.vh"

  localparam int W = RDI_BYTES * 8;

  // Outputs of each copy
  logic                          beat_valid[2];
  logic [                 W-1:0] beat_data [2];
  logic                          valid     [2];
  logic [   BKD_GROUP_LANES-1:0] lanes     [2];
  logic [    BKD_GROUP_BITS-1:0] data      [2];
  logic [16*BKD_GROUP_LANES-1:0] hdr       [2];
  logic [   BKD_GROUP_LANES-1:0] crc_ok    [2];
  logic                          resync    [2];
  logic [   BKD_GROUP_LANES-1:0] pds       [2];
  logic                          ue_realign[2];
  logic [                  15:0] ue_hdr    [2];

  `define EQUIV_RXUNPACK_PORTS(copy) \
      .lclk             (lclk), \
      .rst_n            (rst_n), \
      .cfg_fmt          (cfg_fmt), \
      .cfg_retry        (cfg_retry), \
      .cfg_run          (cfg_run), \
      .dp_start         (dp_start), \
      .rxs_expect_seq   (rxs_expect_seq), \
      .rdi_pl_valid     (rdi_pl_valid), \
      .rdi_pl_data      (rdi_pl_data), \
      .rxu_beat_valid_u0(beat_valid[copy]), \
      .rxu_beat_data_u0 (beat_data[copy]), \
      .par_rx_mask      (par_rx_mask), \
      .rxu_valid_u3     (valid[copy]), \
      .rxu_lanes_u3     (lanes[copy]), \
      .rxu_data_u3      (data[copy]), \
      .rxu_hdr_u3       (hdr[copy]), \
      .rxu_crc_ok_u3    (crc_ok[copy]), \
      .rxu_resync_u3    (resync[copy]), \
      .rxu_pds_u3       (pds[copy]), \
      .rxu_ue_realign   (ue_realign[copy]), \
      .rxu_ue_hdr_u3    (ue_hdr[copy])

  bkd_rxunpack #(.RDI_BYTES(RDI_BYTES)) u_original (`EQUIV_RXUNPACK_PORTS(0));
  bkd_rxunpack_mutant #(.RDI_BYTES(RDI_BYTES)) u_mutant (`EQUIV_RXUNPACK_PORTS(1));

  `undef EQUIV_RXUNPACK_PORTS

  // Reset state at the start
  logic started = 1'b0;
  logic rst_q = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
    rst_q   <= rst_n;
  end

  wire first_after_reset = rst_n && !rst_q;

  // The registers without reset power up alike in both copies. The run
  // enable comes from a register of the LSM that resets to 0, so the first
  // cycle after any reset sees it low.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_original.rxu_in_data_u0 == u_mutant.rxu_in_data_u0);
      assume (u_original.rxu_held_q == u_mutant.rxu_held_q);
      assume (u_original.rxu_data_u1 == u_mutant.rxu_data_u1);
      assume (u_original.rxu_data_u2 == u_mutant.rxu_data_u2);
      assume (u_original.rxu_out_data_u3 == u_mutant.rxu_out_data_u3);
      assume (u_original.rxu_tails_u1 == u_mutant.rxu_tails_u1);
      assume (u_original.rxu_held_hdr_u1 == u_mutant.rxu_held_hdr_u1);
      assume (u_original.u_f2.held_fit_q == u_mutant.u_f2.held_fit_q);
      assume (u_original.u_f2.residue_q == u_mutant.u_f2.residue_q);
      assume (u_original.u_f2.held_crc_q == u_mutant.u_f2.held_crc_q);
    end
    if (first_after_reset) assume (!cfg_run);
  end

  // Outputs match, the data group whenever it is valid. Every register
  // matches, except rxu_valid_u2 in reset and in the first cycle after it,
  // and the output data group until the next valid group replaces it.
  always_comb begin
    assert (beat_valid[0] == beat_valid[1]);
    assert (beat_data[0] == beat_data[1]);
    assert (valid[0] == valid[1]);
    assert (lanes[0] == lanes[1]);
    assert (!valid[0] || (data[0] == data[1]));
    assert (hdr[0] == hdr[1]);
    assert (crc_ok[0] == crc_ok[1]);
    assert (resync[0] == resync[1]);
    assert (pds[0] == pds[1]);
    assert (ue_realign[0] == ue_realign[1]);
    assert (ue_hdr[0] == ue_hdr[1]);

    assert (u_original.rxu_framed_q == u_mutant.rxu_framed_q);
    assert (u_original.rxu_raw_q == u_mutant.rxu_raw_q);
    assert (u_original.rxu_hdr_end_q == u_mutant.rxu_hdr_end_q);
    assert (u_original.rxu_crc_mid_q == u_mutant.rxu_crc_mid_q);
    assert (u_original.rxu_f2_q == u_mutant.rxu_f2_q);
    assert (u_original.rxu_in_valid_u0 == u_mutant.rxu_in_valid_u0);
    assert (u_original.rxu_in_data_u0 == u_mutant.rxu_in_data_u0);
    assert (u_original.rxu_held_count_q == u_mutant.rxu_held_count_q);
    assert (u_original.rxu_held_q == u_mutant.rxu_held_q);
    assert (u_original.rxu_valid_u1 == u_mutant.rxu_valid_u1);
    assert (u_original.rxu_raw_u1 == u_mutant.rxu_raw_u1);
    assert (u_original.rxu_start_u1 == u_mutant.rxu_start_u1);
    assert (u_original.rxu_data_u1 == u_mutant.rxu_data_u1);
    assert (u_original.rxu_f2_u1 == u_mutant.rxu_f2_u1);
    assert (u_original.rxu_lanes_u1 == u_mutant.rxu_lanes_u1);
    assert (u_original.rxu_pds_u1 == u_mutant.rxu_pds_u1);
    assert (u_original.rxu_resync_u1 == u_mutant.rxu_resync_u1);
    assert (u_original.rxu_ue_u1 == u_mutant.rxu_ue_u1);
    assert (u_original.rxu_tails_u1 == u_mutant.rxu_tails_u1);
    assert (u_original.rxu_held_hdr_u1 == u_mutant.rxu_held_hdr_u1);
    assert (u_original.rxu_ue_fill_u1 == u_mutant.rxu_ue_fill_u1);
    assert (u_original.rxu_ue_held_u1 == u_mutant.rxu_ue_held_u1);
    assert (u_original.rxu_ue_fresh_u1 == u_mutant.rxu_ue_fresh_u1);
    assert (u_original.rxu_pds_hdr_q == u_mutant.rxu_pds_hdr_q);
    assert (u_original.u_f2.aligned_q == u_mutant.u_f2.aligned_q);
    assert (u_original.u_f2.held_q == u_mutant.u_f2.held_q);
    assert (u_original.u_f2.residue_q == u_mutant.u_f2.residue_q);
    assert (u_original.u_f2.residue_len_q == u_mutant.u_f2.residue_len_q);
    assert (u_original.u_f2.held_crc_q == u_mutant.u_f2.held_crc_q);
    assert (u_original.u_f2.held_fit_q == u_mutant.u_f2.held_fit_q);
    assert (u_original.u_f2.residue_words_q == u_mutant.u_f2.residue_words_q);
    assert (u_original.u_f2.phase_q == u_mutant.u_f2.phase_q);
    assert (u_original.u_f2.fill_left_q == u_mutant.u_f2.fill_left_q);
    assert (u_original.u_f2.armed_q == u_mutant.u_f2.armed_q);
    assert (!rst_n || first_after_reset || (u_original.rxu_valid_u2 == u_mutant.rxu_valid_u2));
    assert (u_original.rxu_raw_u2 == u_mutant.rxu_raw_u2);
    assert (u_original.rxu_start_u2 == u_mutant.rxu_start_u2);
    assert (u_original.rxu_crc_ok_u2 == u_mutant.rxu_crc_ok_u2);
    assert (u_original.rxu_hdr_u2 == u_mutant.rxu_hdr_u2);
    assert (u_original.rxu_data_u2 == u_mutant.rxu_data_u2);
    assert (u_original.rxu_f2_u2 == u_mutant.rxu_f2_u2);
    assert (u_original.rxu_lanes_u2 == u_mutant.rxu_lanes_u2);
    assert (u_original.rxu_pds_u2 == u_mutant.rxu_pds_u2);
    assert (u_original.rxu_lane_crc_u2 == u_mutant.rxu_lane_crc_u2);
    assert (u_original.rxu_lane_hdr_u2 == u_mutant.rxu_lane_hdr_u2);
    assert (u_original.rxu_resync_u2 == u_mutant.rxu_resync_u2);
    assert (u_original.rxu_ue_u2 == u_mutant.rxu_ue_u2);
    assert (u_original.rxu_ue_hdr_u2 == u_mutant.rxu_ue_hdr_u2);
    assert (u_original.rxu_out_valid_u3 == u_mutant.rxu_out_valid_u3);
    assert (u_original.rxu_out_resync_u3 == u_mutant.rxu_out_resync_u3);
    assert (u_original.rxu_out_lanes_u3 == u_mutant.rxu_out_lanes_u3);
    assert (u_original.rxu_out_crc_ok_u3 == u_mutant.rxu_out_crc_ok_u3);
    assert (u_original.rxu_out_hdr_u3 == u_mutant.rxu_out_hdr_u3);
    assert (u_original.rxu_out_pds_u3 == u_mutant.rxu_out_pds_u3);
    assert (u_original.rxu_out_ue_u3 == u_mutant.rxu_out_ue_u3);
    assert (u_original.rxu_out_ue_hdr_u3 == u_mutant.rxu_out_ue_hdr_u3);
  end

endmodule
