// ============================================================================
// bkd_prop_bind.sv : binds the proof properties for simulation
// ============================================================================

bind bkd_lsm bkd_prop_lsm #(
    .STACKS(STACKS)
) u_prop_lsm (
    .lclk          (lclk),
    .rst_n         (rst_n),
    .lsm_state     (lsm_state),
    .lsm_rdi_sts   (lsm_rdi_sts),
    .lsm_rdi_active(lsm_rdi_active),
    .lsm_tx_en     (lsm_tx_en)
);

bind bkd_arb bkd_prop_throttle #(
    .RDI_BYTES(RDI_BYTES)
) u_prop_throttle (
    .lclk        (lclk),
    .rst_n       (rst_n),
    .cfg_fmt     (cfg_fmt),
    .cfg_run     (cfg_run),
    .cfg_throttle(cfg_throttle),
    .arb_valid_a1(arb_valid_a1),
    .arb_lanes_a1(arb_lanes_a1),
    .arb_kind_a1 (arb_kind_a1),
    .arb_stack_a1(arb_stack_a1),
    .arb_sof_a1  (arb_sof_a1)
);

bind bkd_txfmt bkd_prop_crc #(
    .RDI_BYTES(RDI_BYTES)
) u_prop_crc (
    .lclk        (lclk),
    .rst_n       (rst_n),
    .cfg_fmt     (cfg_fmt),
    .txf_valid_f1(txf_valid_f1),
    .txf_lanes_f1(txf_lanes_f1),
    .txf_data_f1 (txf_data_f1)
);

// The replay bound spans the receive path, the retry buffer and the arbiter,
// so it is bound to the top and reads the wires between the units
bind bkd_adapter bkd_prop_replay #(
    .RDI_BYTES(RDI_BYTES)
) u_prop_replay (
    .lclk             (lclk),
    .rst_n            (rst_n),
    .cfg_fmt          (cfg_fmt),
    .cfg_run          (dp_tx_run),
    .cfg_throttle     (cfg_throttle),
    .cfg_par_tx       (cfg_par_tx),
    .cfg_par_n        (cfg_par_n),
    .rxs_ack_valid    (rxs_ack_valid),
    .rtx_decide       (u_retx.rtx_decide),
    .rtx_replay       (rtx_replay),
    .rtx_empty        (rtx_empty),
    .rtx_rp_valid     (rtx_rp_valid),
    .rtx_rp_first     (rtx_rp_first),
    .rtx_rp_sof       (rtx_rp_sof),
    .arb_rp_take      (arb_rp_take),
    .rdi_lp_valid     (rdi_lp_valid),
    .rdi_pl_trdy      (rdi_pl_trdy),
    .rdi_pl_stallreq  (rdi_pl_stallreq),
    .arb_valid_a1     (arb_valid_a1),
    .arb_lanes_a1     (arb_lanes_a1),
    .arb_sof_a1       (arb_sof_a1),
    .arb_kind_a1      (arb_kind_a1),
    .arb_restart_a1   (arb_restart_a1),
    .txf_valid_f1     (txf_valid_f1),
    .txf_restart_f1   (txf_restart_f1),
    .txf_data_f1      (txf_data_f1),
    .txp_count        (u_txpack.u_f2.f2_count_q),
    .txp_restart_close(u_txpack.u_f2.f2_restart_close),
    .txp_taken        (u_txpack.u_f2.f2_taken),
    .txp_load         (txp_load),
    .txp_next_data    (txp_next_data)
);

// Each stack's delivered stream is compared with what the other side sent
bind bkd_tb_top bkd_prop_stream #(
    .RDI_BYTES(RDI_BYTES),
    .STACKS   (STACKS)
) u_prop_stream (
    .clk             (clk),
    .rst_n           (adapter_rst_n),
    .fdi_lp_valid    (fdi_lp_valid),
    .fdi_lp_data     (fdi_lp_data),
    .fdi_lp_lanes    (fdi_lp_lanes),
    .fdi_pl_ready    (fdi_pl_ready),
    .fdi_pl_valid    (fdi_pl_valid),
    .fdi_pl_data     (fdi_pl_data),
    .fdi_pl_lanes    (fdi_pl_lanes),
    .fdi_lp_ready    (fdi_lp_ready),
    .fdi_pl_state_sts(fdi_pl_state_sts),
    .fdi_pl_format   (fdi_pl_format),
    .rdi_lp_linkerror(rdi_lp_linkerror)
);
