// ============================================================================
// bkd_pex_bind.sv : binds the parameter exchange checker
// ============================================================================

bind bkd_pex bkd_pex_chk #(
    .STACKS  (STACKS),
    .MODULES (MODULES),
    .LCLK_KHZ(LCLK_KHZ)
) u_chk (.*);
