// ============================================================================
// equiv_rxunpack_f2.sv : bkd_rxunpack_f2 against its reference copy
// ============================================================================

`include "bkd_defs.vh"

module equiv_rxunpack_f2 #(
    parameter int RDI_BYTES = 256
) (
    input logic                              lclk,
    input logic                              rst_n,
    input logic                              run,
    input logic                              retry,
    input logic                              take,
    input logic [(RDI_BYTES/64)*BKD_BLOCK_BITS-1:0] blocks,
    input logic [                         2:0] data_count
);

  localparam int S = RDI_BYTES / 64;

  // ==========================================================================
  // Copies, index 0 the reference and 1 the current
  // ==========================================================================
  logic                        valid    [2];
  logic [S*BKD_LANE_BITS-1:0] flits    [2];
  logic [              S-1:0] lanes    [2];
  logic [              S-1:0] pds      [2];
  logic                        resync   [2];
  logic                        ue       [2];
  logic                        ue_fill  [2];
  logic                        ue_held  [2];
  logic                        ue_fresh [2];
  logic [               15:0] held_hdr [2];

  `define RXUNPACK_F2_PORTS(copy) \
      .lclk       (lclk), \
      .rst_n      (rst_n), \
      .run        (run), \
      .retry      (retry), \
      .take       (take), \
      .blocks     (blocks), \
      .data_count (data_count), \
      .f2_valid   (valid[copy]), \
      .f2_flits   (flits[copy]), \
      .f2_lanes   (lanes[copy]), \
      .f2_pds     (pds[copy]), \
      .f2_resync  (resync[copy]), \
      .f2_ue      (ue[copy]), \
      .f2_ue_fill (ue_fill[copy]), \
      .f2_ue_held (ue_held[copy]), \
      .f2_ue_fresh(ue_fresh[copy]), \
      .f2_held_hdr(held_hdr[copy])

  bkd_rxunpack_f2_reference #(.RDI_BYTES(RDI_BYTES)) u_reference (`RXUNPACK_F2_PORTS(0));
  bkd_rxunpack_f2 #(.RDI_BYTES(RDI_BYTES)) u_current (`RXUNPACK_F2_PORTS(1));

  `undef RXUNPACK_F2_PORTS

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  // The residue and held CRC have no reset, so both copies power up with the
  // same values
  logic started = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (u_reference.residue_q == u_current.residue_q);
      assume (u_reference.held_crc_q == u_current.held_crc_q);
    end
  end

  // ==========================================================================
  // Unit ports
  // ==========================================================================
  always_comb begin
    assert (valid[0] == valid[1]);
    assert (flits[0] == flits[1]);
    assert (lanes[0] == lanes[1]);
    assert (pds[0] == pds[1]);
    assert (resync[0] == resync[1]);
    assert (ue[0] == ue[1]);
    assert (ue_fill[0] == ue_fill[1]);
    assert (ue_held[0] == ue_held[1]);
    assert (ue_fresh[0] == ue_fresh[1]);
    assert (held_hdr[0] == held_hdr[1]);
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_comb begin
    assert (u_reference.aligned_q == u_current.aligned_q);
    assert (u_reference.held_q == u_current.held_q);
    assert (u_reference.residue_q == u_current.residue_q);
    assert (u_reference.residue_len_q == u_current.residue_len_q);
    assert (u_reference.residue_words_q == u_current.residue_words_q);
    assert (u_reference.held_crc_q == u_current.held_crc_q);
    assert (u_reference.phase_q == u_current.phase_q);
    assert (u_reference.fill_left_q == u_current.fill_left_q);
    assert (u_reference.armed_q == u_current.armed_q);
  end

endmodule
