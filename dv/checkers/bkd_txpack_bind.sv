// ============================================================================
// bkd_txpack_bind.sv : binds the packer checker
// ============================================================================

bind bkd_txpack bkd_txpack_chk #(.RDI_BYTES(RDI_BYTES)) u_chk (.*);
