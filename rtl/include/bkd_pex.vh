// ============================================================================
// bkd_pex.vh : parameter exchange private definitions
// ============================================================================

// Formats this build may advertise, bit f-1 for Format f
localparam [5:0] PEX_FMT_BUILT = 6'b111111;

// Parity N codes of csr_par_n and cfg_par_n
localparam [2:0] PEX_PAR_N1 = 3'd1;
localparam [2:0] PEX_PAR_N2 = 3'd2;
localparam [2:0] PEX_PAR_N4 = 3'd4;
