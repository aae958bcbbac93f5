// ============================================================================
// bkd_txpack.vh : packer sizing
// ============================================================================

// Both packer modules include the whole file and each uses part of it
// verilog_format: off  // the formatter drops the arguments of a pragma
// verilator lint_off UNUSEDPARAM
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
// verilog_format: on

// Residue buffer holds TXP_DEPTH_BEATS beats plus one flit of blocks. Credit
// reaches the packer's input two cycles after it is given, and a started flit
// runs to its end, so a grant needs room for a flit plus two beats. Three more
// beats keep a withheld credit from emptying the buffer under a partial beat.
localparam integer TXP_DEPTH_BEATS = 5;
localparam integer TXP_CREDIT_LAG = 2;
localparam integer TXP_PTR_W = 5;

// At 512 bytes a beat holds two flits, the residue needs a sixth pointer bit,
// and a beat reaches the output one stage after it is written into the
// residue, so no f1 lane goes straight to the output register
localparam integer TXP_PTR_W_WIDE = 6;
localparam integer TXP_LANE_W_WIDE = 4;

// Data block count modulo the parity window quantum, and the least number of
// blocks ahead of a possible window end at which the packer asks for fill
localparam integer TXP_DCOUNT_W = 10;
localparam integer TXP_WINDOW_QUANTUM = 1024;
localparam integer TXP_FILL_AHEAD = 16;
localparam integer TXP_FILL_AHEAD_BEATS = 4;

// Format 2 word grid
// Flits, PDS headers and fill all start on 4-byte boundaries, so the
// rotator works on 32-bit words.
localparam integer TXP_WORD_BITS = 32;
localparam integer TXP_BLOCK_WORDS = 16;
localparam integer TXP_FLIT_WORDS = 17;
localparam integer TXP_CARRY_WORDS = 15;

// Format 2 credit
// A beat of k flits adds at most k + 2 residue entries (one for the partial
// block it closes and one for a restart or PDS block), and three beats can
// be on their way when credit is given.
localparam integer TXP_F2_CLOSE_SLACK = 2;
localparam integer TXP_F2_RESERVE = TXP_F2_CLOSE_SLACK * (TXP_CREDIT_LAG + 1);

// Format 2 entry tags, the whole zero blocks owed after the entry
localparam [1:0] TXP_TAG_DATA = 2'd0;
localparam [1:0] TXP_TAG_ZERO = 2'd1;
localparam [1:0] TXP_TAG_CLOSE = 2'd2;

// verilog_format: off
`pragma diagnostic pop
// verilator lint_on UNUSEDPARAM
// verilog_format: on
