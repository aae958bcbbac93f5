// ============================================================================
// bkd_rxseq_bind.sv : binds the receive sequence checker
// ============================================================================

bind bkd_rxseq bkd_rxseq_chk #(
    .STACKS   (STACKS),
    .RDI_BYTES(RDI_BYTES)
) u_chk (.*);
