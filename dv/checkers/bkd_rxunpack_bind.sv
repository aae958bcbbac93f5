// ============================================================================
// bkd_rxunpack_bind.sv : binds the unpacker checker
// ============================================================================

bind bkd_rxunpack bkd_rxunpack_chk #(.RDI_BYTES(RDI_BYTES)) u_chk (.*);
