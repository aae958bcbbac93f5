// ============================================================================
// equiv_fdi_txq.sv : original and mutated bkd_fdi_txq from the same inputs
// ============================================================================

module equiv_fdi_txq #(
    parameter int RDI_BYTES = 64
) (
    input logic                    lclk,
    input logic                    rst_n,
    input logic [             2:0] cfg_fmt,
    input logic                    lsm_tx_en,
    input logic                    lsm_flush,
    input logic                    lsm_clear,
    input logic                    fdi_lp_valid,
    input logic [RDI_BYTES/64-1:0] fdi_lp_lanes,
    input logic [ RDI_BYTES*8-1:0] fdi_lp_data,
    input logic [RDI_BYTES/32-1:0] fdi_lp_protid,
    input logic [             3:0] txq_pop
);

  `include "bkd_defs.vh"

  localparam int S = RDI_BYTES / 64;
  localparam int OUT_BITS = 1 + 5 + S * 512 + 2 * S + 1 + 16;

  logic [OUT_BITS-1:0] original_out;
  logic [OUT_BITS-1:0] mutant_out;

  `define EQUIV_FDI_TXQ_PORTS(out) \
      .lclk         (lclk), \
      .rst_n        (rst_n), \
      .cfg_fmt      (cfg_fmt), \
      .lsm_tx_en    (lsm_tx_en), \
      .lsm_flush    (lsm_flush), \
      .lsm_clear    (lsm_clear), \
      .fdi_lp_valid (fdi_lp_valid), \
      .fdi_lp_lanes (fdi_lp_lanes), \
      .fdi_lp_data  (fdi_lp_data), \
      .fdi_lp_protid(fdi_lp_protid), \
      .fdi_pl_ready (out[0]), \
      .txq_count    (out[5:1]), \
      .txq_data     (out[6+:S*512]), \
      .txq_protid   (out[6+S*512+:2*S]), \
      .txq_pop      (txq_pop), \
      .fdi_ue_tx_hdr(out[6+S*512+2*S]), \
      .fdi_ue_hdr   (out[7+S*512+2*S+:16])

  bkd_fdi_txq #(.RDI_BYTES(RDI_BYTES)) u_original (`EQUIV_FDI_TXQ_PORTS(original_out));
  bkd_fdi_txq_mutant #(.RDI_BYTES(RDI_BYTES)) u_mutant (`EQUIV_FDI_TXQ_PORTS(mutant_out));

  `undef EQUIV_FDI_TXQ_PORTS

  // Reset state at the start
  logic started = 1'b0;
  logic flush_q = 1'b0;

  always_ff @(posedge lclk) begin
    started <= 1'b1;
    flush_q <= rst_n && lsm_flush;
  end

  // The LSM leaves the flush states only through a cycle in which it sends
  // LM Rsp Active and the receive FIFO is already open, so the stack is never
  // Active in the first cycle after a flush.
  always_comb begin
    if (!started) assume (!rst_n);
    if (flush_q && !lsm_flush) assume (!lsm_tx_en);
  end

  // Every register of the two copies matches, except fdi_tx_room in the
  // first cycle after a flush, which makes the assertions inductive
  logic [BKD_TXQ_BLOCKS-1:0] blocks_equal;

  for (genvar entry = 0; entry < BKD_TXQ_BLOCKS; entry++) begin : g_entry
    assign blocks_equal[entry] =
        (u_original.g_entry[entry].fdi_tx_block == u_mutant.g_entry[entry].fdi_tx_block) &&
        (u_original.g_entry[entry].fdi_tx_block_pid == u_mutant.g_entry[entry].fdi_tx_block_pid);
  end

  always_comb begin
    assert (original_out == mutant_out);
    assert (&blocks_equal);
    assert (u_original.fdi_tx_rd_idx == u_mutant.fdi_tx_rd_idx);
    assert (u_original.fdi_tx_wr_idx == u_mutant.fdi_tx_wr_idx);
    assert (u_original.fdi_tx_cm_idx == u_mutant.fdi_tx_cm_idx);
    assert (u_original.fdi_tx_vis == u_mutant.fdi_tx_vis);
    assert (u_original.fdi_tx_part == u_mutant.fdi_tx_part);
    assert (u_original.fdi_tx_hdr_first == u_mutant.fdi_tx_hdr_first);
    assert (u_original.fdi_tx_ue == u_mutant.fdi_tx_ue);
    assert (u_original.fdi_tx_ue_hdr == u_mutant.fdi_tx_ue_hdr);
    assert (u_original.fdi_tx_fmt_flit == u_mutant.fdi_tx_fmt_flit);
    assert (u_original.fdi_tx_fmt_raw == u_mutant.fdi_tx_fmt_raw);
    assert (u_original.fdi_tx_fmt_f3 == u_mutant.fdi_tx_fmt_f3);
    assert (u_original.fdi_tx_fmt_lane == u_mutant.fdi_tx_fmt_lane);
    assert (flush_q || (u_original.fdi_tx_room == u_mutant.fdi_tx_room));
  end

  // Below 256 bytes the skip count of a flushed started flit matches as well
  if (S < 4) begin : g_gap_equal
    always_comb assert (u_original.g_gap.fdi_tx_gap == u_mutant.g_gap.fdi_tx_gap);
  end

endmodule
