// ============================================================================
// bkd_prop_front_bind.sv : binds the transmit proof properties
// ============================================================================

// The front testbench holds the arbiter and the formatter without the top,
// so it binds only the properties of those two units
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
