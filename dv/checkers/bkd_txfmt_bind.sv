// ============================================================================
// bkd_txfmt_bind.sv : binds the flit formatter checker
// ============================================================================

bind bkd_txfmt bkd_txfmt_chk #(
    .RDI_BYTES(RDI_BYTES)
) u_chk (
    .lclk            (lclk),
    .rst_n           (rst_n),
    .cfg_fmt         (cfg_fmt),
    .cfg_retry       (cfg_retry),
    .lsm_session     (lsm_session),
    .cfg_run         (cfg_run),
    .dp_start        (dp_start),
    .arb_valid_a1    (arb_valid_a1),
    .arb_lanes_a1    (arb_lanes_a1),
    .arb_data_a1     (arb_data_a1),
    .arb_kind_a1     (arb_kind_a1),
    .arb_stack_a1    (arb_stack_a1),
    .arb_protid_a1   (arb_protid_a1),
    .arb_seq_a1      (arb_seq_a1),
    .arb_explicit_a1 (arb_explicit_a1),
    .arb_hs_a1       (arb_hs_a1),
    .arb_pds_a1      (arb_pds_a1),
    .arb_pds_seq_a1  (arb_pds_seq_a1),
    .arb_restart_a1  (arb_restart_a1),
    .rxs_good_seq    (rxs_good_seq),
    .arb_sof_a1      (arb_sof_a1),
    .arb_eof_a1      (arb_eof_a1),
    .rxs_nak_sched   (rxs_nak_sched),
    .txf_ack_sent    (txf_ack_sent),
    .txf_nak_sent_cnt(txf_nak_sent_cnt),
    .txf_valid_f1    (txf_valid_f1),
    .txf_data_f1     (txf_data_f1),
    .txf_sof_f1      (txf_sof_f1),
    .txf_eof_f1      (txf_eof_f1),
    .txf_restart_f1  (txf_restart_f1),
    .txf_pds_f1      (txf_pds_f1),
    .txf_pds_hdr_f1  (txf_pds_hdr_f1),
    .txf_lanes_f1    (txf_lanes_f1),
    .txf_hs_f1       (txf_hs_f1),
    .txf_next_beat   (txf_next_beat)
);
