// ============================================================================
// bkd_lsm_bind.sv : binds the link state machine checker
// ============================================================================

bind bkd_lsm bkd_lsm_chk #(
    .STACKS  (STACKS),
    .LCLK_KHZ(LCLK_KHZ)
) u_chk (.*);
