// ============================================================================
// bkd_defs.vh : shared definitions of the adapter
// ============================================================================

// verilog_format: off  // the formatter does not align file-scope localparams

// ---------------------------------------------------------------------------
// Data organization
// ---------------------------------------------------------------------------
localparam integer BKD_BLOCK_BYTES  = 64;
localparam integer BKD_BLOCK_BITS   = 512;
localparam integer BKD_F2_BYTES     = 68;
localparam integer BKD_LANE_BITS    = 544;
localparam integer BKD_FLIT_BLOCKS  = 4;
localparam integer BKD_GROUP_LANES  = 4;
localparam integer BKD_GROUP_BITS   = 2048;

// ---------------------------------------------------------------------------
// Flit formats
// ---------------------------------------------------------------------------
localparam [2:0] BKD_FMT_NONE      = 3'd0;
localparam [2:0] BKD_FMT_RAW       = 3'd1;
localparam [2:0] BKD_FMT_68B       = 3'd2;
localparam [2:0] BKD_FMT_STD_END   = 3'd3;
localparam [2:0] BKD_FMT_STD_START = 3'd4;
localparam [2:0] BKD_FMT_LAT_OPT   = 3'd5;
localparam [2:0] BKD_FMT_LAT_FULL  = 3'd6;

// Header byte offsets within a flit
localparam integer BKD_HDR_OFS_F3      = 236;
localparam integer BKD_HDR_OFS_OTHER   = 0;

// CRC byte offsets (CRC0 low byte first) and message lengths
localparam integer BKD_F2_CRC_OFS      = 66;
localparam integer BKD_F2_MSG_BYTES    = 66;
localparam integer BKD_F34_CRC0_OFS    = 242;
localparam integer BKD_F34_CRC1_OFS    = 244;
localparam integer BKD_F34_MSG0_BYTES  = 128;
localparam integer BKD_F34_MSG1_BYTES  = 114;
localparam integer BKD_F56_CRC0_OFS    = 126;
localparam integer BKD_F56_CRC1_OFS    = 254;
localparam integer BKD_F56_MSG0_BYTES  = 126;
localparam integer BKD_F56_MSG1_BYTES  = 126;

// ---------------------------------------------------------------------------
// Flit header, bit positions within the 16-bit header {B1, B0}
// ---------------------------------------------------------------------------
localparam integer BKD_HB0_PROTID_HI = 7;
localparam integer BKD_HB0_PROTID_LO = 6;
localparam integer BKD_HB0_STACK     = 5;
localparam integer BKD_HB0_PDS       = 4;
localparam integer BKD_HB0_SEQHI_HI  = 3;
localparam integer BKD_HB0_SEQHI_LO  = 0;
localparam integer BKD_HB1_PDSMK_HI  = 7;
localparam integer BKD_HB1_PDSMK_LO  = 6;
localparam integer BKD_HB1_CMD_HI    = 5;
localparam integer BKD_HB1_CMD_LO    = 4;
localparam integer BKD_HB1_SEQLO_HI  = 3;
localparam integer BKD_HB1_SEQLO_LO  = 0;
localparam integer BKD_HB1_SESSION   = 0;

localparam [1:0] BKD_PROTID_ADAPTER = 2'b00;

localparam [1:0] BKD_CMD_PDS        = 2'b00;
localparam [1:0] BKD_CMD_EXPLICIT   = 2'b01;
localparam [1:0] BKD_CMD_ACK        = 2'b10;
localparam [1:0] BKD_CMD_NAK        = 2'b11;

// ---------------------------------------------------------------------------
// Sequence numbers and retry
// ---------------------------------------------------------------------------
localparam [7:0] BKD_SEQ_FIRST       = 8'd1;
localparam [7:0] BKD_SEQ_LAST        = 8'd255;
localparam integer BKD_SEQ_DUP_SPAN  = 127;
localparam integer BKD_MAX_UNACKED   = 254;
localparam [8:0] BKD_REPLAY_TIMEOUT  = 9'd375;
localparam integer BKD_HS_NOP_GAP    = 4;
localparam integer BKD_HS_TIMEOUT    = 128;

// Kind of a flit lane between the arbiter and the formatter
localparam [1:0] BKD_KIND_NONE   = 2'b00;
localparam [1:0] BKD_KIND_NEW    = 2'b01;
localparam [1:0] BKD_KIND_REPLAY = 2'b10;
localparam [1:0] BKD_KIND_NOP    = 2'b11;

// ---------------------------------------------------------------------------
// Link states (RDI status, FDI status and Adapter LSM)
// ---------------------------------------------------------------------------
localparam [3:0] BKD_ST_RESET     = 4'b0000;
localparam [3:0] BKD_ST_ACTIVE    = 4'b0001;
localparam [3:0] BKD_ST_PMNAK     = 4'b0011;
localparam [3:0] BKD_ST_L1        = 4'b0100;
localparam [3:0] BKD_ST_L2        = 4'b1000;
localparam [3:0] BKD_ST_LINKRESET = 4'b1001;
localparam [3:0] BKD_ST_LINKERROR = 4'b1010;
localparam [3:0] BKD_ST_RETRAIN   = 4'b1011;
localparam [3:0] BKD_ST_DISABLED  = 4'b1100;

// State requests (RDI lp_state_req, FDI lp_state_req)
localparam [3:0] BKD_REQ_NOP       = 4'b0000;
localparam [3:0] BKD_REQ_ACTIVE    = 4'b0001;
localparam [3:0] BKD_REQ_L1        = 4'b0100;
localparam [3:0] BKD_REQ_L2        = 4'b1000;
localparam [3:0] BKD_REQ_LINKRESET = 4'b1001;
localparam [3:0] BKD_REQ_RETRAIN   = 4'b1011;
localparam [3:0] BKD_REQ_DISABLED  = 4'b1100;

// ---------------------------------------------------------------------------
// Sideband message word {code[31:24], sub[23:16], data[15:0]}
// ---------------------------------------------------------------------------
localparam integer BKD_SB_BITS = 32;

localparam [7:0] BKD_SB_ADVCAP      = 8'h01;
localparam [7:0] BKD_SB_LM_REQ_S0   = 8'h10;
localparam [7:0] BKD_SB_LM_REQ_S1   = 8'h11;
localparam [7:0] BKD_SB_LM_RSP_S0   = 8'h12;
localparam [7:0] BKD_SB_LM_RSP_S1   = 8'h13;
localparam [7:0] BKD_SB_PARITY      = 8'h20;
localparam [7:0] BKD_SB_RX_RUN      = 8'h30;

// AdvCap sub-codes
localparam [7:0] BKD_SB_SUB_CAP     = 8'h00;
localparam [7:0] BKD_SB_SUB_STALL   = 8'h01;

// LinkMgmt sub-code: the requested or reported state (BKD_ST_*), and stall
localparam [7:0] BKD_SB_SUB_LM_STALL = 8'hFF;

// RxRun sub-code; its data holds the sender's Active entry count
localparam [7:0] BKD_SB_SUB_RX_RUN  = 8'h00;

// ParityFeature sub-codes
localparam [7:0] BKD_SB_SUB_PAR_REQ = 8'h01;
localparam [7:0] BKD_SB_SUB_PAR_ACK = 8'h02;
localparam [7:0] BKD_SB_SUB_PAR_NAK = 8'h03;

// Capability bits in the AdvCap data field
localparam integer BKD_CAP_FMT1       = 0;
localparam integer BKD_CAP_FMT2       = 1;
localparam integer BKD_CAP_FMT3       = 2;
localparam integer BKD_CAP_FMT4       = 3;
localparam integer BKD_CAP_FMT5       = 4;
localparam integer BKD_CAP_FMT6       = 5;
localparam integer BKD_CAP_RETRY      = 6;
localparam integer BKD_CAP_ENH_MUX    = 7;
localparam integer BKD_CAP_S0_HALF    = 8;
localparam integer BKD_CAP_S1_HALF    = 9;

// ---------------------------------------------------------------------------
// Error events
// ---------------------------------------------------------------------------
localparam integer BKD_UE_W            = 8;
localparam integer BKD_UE_PEX_TIMEOUT  = 0;
localparam integer BKD_UE_LSM_TIMEOUT  = 1;
localparam integer BKD_UE_NO_FORMAT    = 2;
localparam integer BKD_UE_CRC          = 3;
localparam integer BKD_UE_OVERFLOW     = 4;
localparam integer BKD_UE_RETRAIN_LIM  = 5;
localparam integer BKD_UE_TX_HDR       = 6;
localparam integer BKD_UE_REALIGN      = 7;

localparam integer BKD_CE_W            = 6;
localparam integer BKD_CE_CRC          = 0;
localparam integer BKD_CE_REPLAY       = 1;
localparam integer BKD_CE_OVERFLOW     = 2;
localparam integer BKD_CE_PARITY       = 3;
localparam integer BKD_CE_PARITY_NAK   = 4;
localparam integer BKD_CE_SB_UNEXP     = 5;

// Event counters, each with a 4-bit increment per clock
localparam integer BKD_CNT_NUM         = 5;
localparam integer BKD_CNT_INC_W       = 4;
localparam integer BKD_CNT_REPLAY      = 0;
localparam integer BKD_CNT_NAK_TX      = 1;
localparam integer BKD_CNT_NAK_RX      = 2;
localparam integer BKD_CNT_CRC         = 3;
localparam integer BKD_CNT_PARITY      = 4;

// ---------------------------------------------------------------------------
// Buffers
// ---------------------------------------------------------------------------
// Queue sizes in blocks. At RDI_BYTES = 512 the transmit queue holds three
// beats, because fdi_pl_ready is registered and asks for a whole beat of room
// after the pop, and pops of seven lanes follow each parity slot.
localparam integer BKD_TXQ_BLOCKS      = 8;
localparam integer BKD_RXQ_BLOCKS      = 32;
localparam integer BKD_TXQ_BLOCKS_W512 = 24;
localparam integer BKD_RXQ_BLOCKS_W512 = 64;

// ---------------------------------------------------------------------------
// Timers (counts of microseconds, turned into lclk from LCLK_KHZ)
// ---------------------------------------------------------------------------
// The 8 ms timeout is counted as 10 ms, the middle of its -0%/+50% window, so
// a fast clock or an early compare still expires it after 8 ms.
localparam integer BKD_TIMEOUT_US      = 10000;
localparam integer BKD_STALL_US        = 4000;

// verilog_format: on
