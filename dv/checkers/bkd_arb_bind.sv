// ============================================================================
// bkd_arb_bind.sv : binds the transmit arbiter checker
// ============================================================================

bind bkd_arb bkd_arb_chk #(
    .RDI_BYTES(RDI_BYTES),
    .STACKS   (STACKS)
) u_chk (
    .lclk              (lclk),
    .rst_n             (rst_n),
    .cfg_fmt           (cfg_fmt),
    .cfg_run           (cfg_run),
    .cfg_stack_en      (cfg_stack_en),
    .cfg_throttle      (cfg_throttle),
    .lsm_tx_en         (lsm_tx_en),
    .txq_count         (txq_count),
    .txq_pop           (txq_pop),
    .rtx_room          (rtx_room),
    .rtx_replay        (rtx_replay),
    .rtx_hs            (rtx_hs),
    .rtx_rp_valid      (rtx_rp_valid),
    .rtx_rp_first      (rtx_rp_first),
    .arb_rp_take       (arb_rp_take),
    .txp_credit        (txp_credit),
    .txp_level         (txp_level),
    .txp_need_fill     (txp_need_fill),
    .txp_pause_req     (txp_pause_req),
    .rtx_next_seq      (rtx_next_seq),
    .arb_lanes_a1      (arb_lanes_a1),
    .arb_kind_a1       (arb_kind_a1),
    .arb_stack_a1      (arb_stack_a1),
    .arb_seq_a1        (arb_seq_a1),
    .arb_explicit_a1   (arb_explicit_a1),
    .arb_hs_a1         (arb_hs_a1),
    .arb_pds_a1        (arb_pds_a1),
    .arb_pds_seq_a1    (arb_pds_seq_a1),
    .arb_restart_a1    (arb_restart_a1),
    .arb_valid_a1      (arb_valid_a1),
    .arb_data_a1       (arb_data_a1),
    .arb_kind_lane0    (arb_kind_a1[1:0]),
    .arb_stack_lane0   (arb_stack_a1[0]),
    .arb_seq_lane0     (arb_seq_a1[7:0]),
    .arb_sof_a1        (arb_sof_a1),
    .arb_eof_a1        (arb_eof_a1),
    .arb_explicit_lane0(arb_explicit_a1[0]),
    .arb_hs_lane0      (arb_hs_a1[0]),
    .arb_busy          (arb_busy),
    .arb_cut           (arb_cut)
);
