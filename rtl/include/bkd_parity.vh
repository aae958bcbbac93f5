// ============================================================================
// bkd_parity.vh : parity window constants
// ============================================================================

// Slot position within one period of 1024*N data slots and N parity slots
localparam integer PAR_POS_W = 13;

localparam [PAR_POS_W-1:0] PAR_DATA_END_N1 = 13'd1024;
localparam [PAR_POS_W-1:0] PAR_DATA_END_N2 = 13'd2048;
localparam [PAR_POS_W-1:0] PAR_DATA_END_N4 = 13'd4096;
localparam [PAR_POS_W-1:0] PAR_PERIOD_N1 = 13'd1025;
localparam [PAR_POS_W-1:0] PAR_PERIOD_N2 = 13'd2050;
localparam [PAR_POS_W-1:0] PAR_PERIOD_N4 = 13'd4100;
