// ============================================================================
// bkd_txpack.vh : packer sizing
// ============================================================================

// Residue buffer holds TXP_DEPTH_BEATS beats plus one flit of blocks. Credit
// reaches the packer's input two cycles after it is given, and a started flit
// runs to its end, so a grant needs room for a flit plus two beats. Three more
// beats keep a withheld credit from emptying the buffer under a partial beat.
localparam integer TXP_DEPTH_BEATS = 5;
localparam integer TXP_CREDIT_LAG = 2;
localparam integer TXP_PTR_W = 5;

// Data block count modulo the parity window quantum, and how many blocks
// before a possible window end the stream must not pause
localparam integer TXP_DCOUNT_W = 10;
localparam integer TXP_WINDOW_QUANTUM = 1024;
localparam integer TXP_FILL_AHEAD = 16;
