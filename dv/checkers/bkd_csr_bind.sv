// ============================================================================
// bkd_csr_bind.sv : binds the register block checker
// ============================================================================

bind bkd_csr bkd_csr_chk #(
    .RDI_BYTES(RDI_BYTES),
    .MODULES  (MODULES)
) u_chk (.*);
