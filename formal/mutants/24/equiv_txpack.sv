// ============================================================================
// equiv_txpack.sv : original and mutated bkd_txpack from the same inputs
// ============================================================================

module equiv_txpack #(
    parameter int RDI_BYTES = 256
) (
    input logic                         lclk,
    input logic                         rst_n,
    input logic [                  2:0] cfg_fmt,
    input logic                         cfg_run,
    input logic                         dp_start,
    input logic                         txf_valid_f1,
    input logic [      RDI_BYTES/64-1:0] txf_lanes_f1,
    input logic [RDI_BYTES/64*544-1:0] txf_data_f1,
    input logic                         txf_sof_f1,
    input logic                         txf_eof_f1,
    input logic                         txf_restart_f1,
    input logic                         txf_pds_f1,
    input logic [                 15:0] txf_pds_hdr_f1,
    input logic [      RDI_BYTES/64-1:0] txf_hs_f1,
    input logic [      RDI_BYTES/64-1:0] par_tx_mask,
    input logic                         par_tx_shift,
    input logic [     RDI_BYTES*8-1:0] par_tx_data,
    input logic                         rdi_pl_trdy,
    input logic                         rdi_pl_stallreq
);

  `include "bkd_defs.vh"
  `include "bkd_txpack.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int W = RDI_BYTES * 8;
  localparam int DEPTH = TXP_DEPTH_BEATS * S + BKD_FLIT_BLOCKS;
  localparam int OUT_BITS = 3 + 1 + 1 + 1 + W + 1 + W + 1 + 1;

  logic [OUT_BITS-1:0] original_out;
  logic [OUT_BITS-1:0] mutant_out;

`define EQUIV_TXPACK_PORTS(out) \
      .lclk           (lclk), \
      .rst_n          (rst_n), \
      .cfg_fmt        (cfg_fmt), \
      .cfg_run        (cfg_run), \
      .dp_start       (dp_start), \
      .txf_valid_f1   (txf_valid_f1), \
      .txf_lanes_f1   (txf_lanes_f1), \
      .txf_data_f1    (txf_data_f1), \
      .txf_sof_f1     (txf_sof_f1), \
      .txf_eof_f1     (txf_eof_f1), \
      .txf_restart_f1 (txf_restart_f1), \
      .txf_pds_f1     (txf_pds_f1), \
      .txf_pds_hdr_f1 (txf_pds_hdr_f1), \
      .txf_hs_f1      (txf_hs_f1), \
      .txp_credit     (out[2:0]), \
      .txp_need_fill  (out[3]), \
      .txp_paused     (out[4]), \
      .txp_pause_req  (out[8+2*W]), \
      .par_tx_mask    (par_tx_mask), \
      .par_tx_shift   (par_tx_shift), \
      .txp_load       (out[5]), \
      .txp_next_data  (out[6+:W]), \
      .par_tx_data    (par_tx_data), \
      .rdi_lp_valid   (out[6+W]), \
      .rdi_lp_data    (out[7+W+:W]), \
      .rdi_pl_trdy    (rdi_pl_trdy), \
      .rdi_pl_stallreq(rdi_pl_stallreq), \
      .rdi_lp_stallack(out[7+2*W])

  bkd_txpack #(.RDI_BYTES(RDI_BYTES)) u_original (`EQUIV_TXPACK_PORTS(original_out));
  bkd_txpack_mutant #(.RDI_BYTES(RDI_BYTES)) u_mutant (`EQUIV_TXPACK_PORTS(mutant_out));

`undef EQUIV_TXPACK_PORTS

  // Reset state at the start
  logic started = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Every register of the two copies matches. The tail moves in whole beats
  // and wraps at DEPTH, a multiple of S, which is the reachable-state fact
  // that makes the assertions inductive.
  logic [DEPTH-1:0] blocks_equal;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    assign blocks_equal[entry] =
        (u_original.g_entry[entry].block_q == u_mutant.g_entry[entry].block_q);
  end

  always_comb begin
    assert (original_out == mutant_out);
    assert (&blocks_equal);
    assert (u_original.txp_tail_q % S == 0);
    assert (u_original.txp_tail_q < DEPTH);
    assert (u_original.txp_head_q == u_mutant.txp_head_q);
    assert (u_original.txp_tail_q == u_mutant.txp_tail_q);
    assert (u_original.txp_count_q == u_mutant.txp_count_q);
    assert (u_original.txp_got_q == u_mutant.txp_got_q);
    assert (u_original.txp_rescue_q == u_mutant.txp_rescue_q);
    assert (u_original.txp_resid_d1_q == u_mutant.txp_resid_d1_q);
    assert (u_original.txp_dcount_q == u_mutant.txp_dcount_q);
    assert (u_original.txp_wrapped_q == u_mutant.txp_wrapped_q);
    assert (u_original.txp_credit_q == u_mutant.txp_credit_q);
    assert (u_original.txp_credit_d1_q == u_mutant.txp_credit_d1_q);
    assert (u_original.txp_need_fill_q == u_mutant.txp_need_fill_q);
    assert (u_original.txp_paused_q == u_mutant.txp_paused_q);
    assert (u_original.txp_stall_hold_q == u_mutant.txp_stall_hold_q);
    assert (u_original.txp_stallack_q == u_mutant.txp_stallack_q);
    assert (u_original.txp_valid_p1 == u_mutant.txp_valid_p1);
    assert (u_original.txp_data_p1 == u_mutant.txp_data_p1);
    assert (u_original.txp_framed == u_mutant.txp_framed);
    assert (u_original.txp_raw == u_mutant.txp_raw);
    assert (u_original.txp_f2 == u_mutant.txp_f2);
    assert (u_original.u_f2.f2_head_q == u_mutant.u_f2.f2_head_q);
    assert (u_original.u_f2.f2_tail_q == u_mutant.u_f2.f2_tail_q);
    assert (u_original.u_f2.f2_count_q == u_mutant.u_f2.f2_count_q);
    assert (u_original.u_f2.f2_tag_q == u_mutant.u_f2.f2_tag_q);
    assert (u_original.u_f2.f2_running_q == u_mutant.u_f2.f2_running_q);
    assert (u_original.u_f2.f2_carry_count_q == u_mutant.u_f2.f2_carry_count_q);
    assert (u_original.u_f2.f2_carry_q == u_mutant.u_f2.f2_carry_q);
    assert (u_original.u_f2.f2_fill_q == u_mutant.u_f2.f2_fill_q);
    assert (u_original.u_f2.f2_dmod_q == u_mutant.u_f2.f2_dmod_q);
    assert (u_original.u_f2.f2_credit_q == u_mutant.u_f2.f2_credit_q);
    assert (u_original.u_f2.f2_credit_d1_q == u_mutant.u_f2.f2_credit_d1_q);
    assert (u_original.u_f2.f2_pause_q == u_mutant.u_f2.f2_pause_q);
    assert (u_original.u_f2.f2_paused_q == u_mutant.u_f2.f2_paused_q);
    assert (u_original.u_f2.f2_stallack_q == u_mutant.u_f2.f2_stallack_q);
  end

endmodule
