// ============================================================================
// bkd_fdi_bind.sv : binds the FDI checker
// ============================================================================

bind bkd_fdi bkd_fdi_chk #(
    .RDI_BYTES(RDI_BYTES)
) u_chk (
    .lclk         (lclk),
    .rst_n        (rst_n),
    .cfg_fmt      (cfg_fmt),
    .lsm_tx_en    (lsm_tx_en),
    .lsm_flush    (lsm_flush),
    .lsm_clear    (lsm_clear),
    .fdi_lp_valid (fdi_lp_valid),
    .fdi_lp_lanes (fdi_lp_lanes),
    .fdi_lp_data  (fdi_lp_data),
    .fdi_lp_protid(fdi_lp_protid),
    .fdi_pl_ready (fdi_pl_ready),
    .fdi_pl_valid (fdi_pl_valid),
    .fdi_pl_lanes (fdi_pl_lanes),
    .fdi_pl_data  (fdi_pl_data),
    .fdi_pl_protid(fdi_pl_protid),
    .fdi_lp_ready (fdi_lp_ready),
    .fdi_pl_error (fdi_pl_error),
    .txq_count    (txq_count),
    .txq_data     (txq_data),
    .txq_protid   (txq_protid),
    .txq_pop      (txq_pop),
    .rxq_wr       (rxq_wr),
    .rxq_lanes    (rxq_lanes),
    .rxq_data     (rxq_data),
    .rxq_protid   (rxq_protid),
    .rxq_room     (rxq_room),
    .fdi_ue_tx_hdr(fdi_ue_tx_hdr),
    .fdi_ue_hdr   (fdi_ue_hdr),
    .tx_vis       (u_txq.fdi_tx_vis),
    .tx_part      (u_txq.fdi_tx_part),
    .tx_rd_idx    (u_txq.fdi_tx_rd_idx),
    .tx_wr_idx    (u_txq.fdi_tx_wr_idx),
    .tx_cm_idx    (u_txq.fdi_tx_cm_idx),
    .rx_count     (u_rxq.fdi_rx_count),
    .rx_wr_blocks (u_rxq.fdi_rx_wr_blocks)
);
