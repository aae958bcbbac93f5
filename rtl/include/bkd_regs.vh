// ============================================================================
// bkd_regs.vh : register offsets, fields and reset values
// ============================================================================

// The formatter cannot align localparams outside a module body, so the
// columns below are kept by hand.
// verilog_format: off

// ---------------------------------------------------------------------------
// Access types
// ---------------------------------------------------------------------------
localparam [2:0] BKD_ACC_RO  = 3'd0;
localparam [2:0] BKD_ACC_RW  = 3'd1;
localparam [2:0] BKD_ACC_W1C = 3'd2;
localparam [2:0] BKD_ACC_WC  = 3'd3;
localparam [2:0] BKD_ACC_W1S = 3'd4;

// ---------------------------------------------------------------------------
// Offsets
// ---------------------------------------------------------------------------
localparam integer BKD_REG_ADDR_W = 12;

localparam [11:0] BKD_REG_CAP0         = 12'h000;
localparam [11:0] BKD_REG_CAP1         = 12'h004;
localparam [11:0] BKD_REG_CTRL         = 12'h010;
localparam [11:0] BKD_REG_RETRY_CTRL   = 12'h014;
localparam [11:0] BKD_REG_STATUS       = 12'h020;
localparam [11:0] BKD_REG_UE_STATUS    = 12'h030;
localparam [11:0] BKD_REG_UE_MASK      = 12'h034;
localparam [11:0] BKD_REG_UE_LOG       = 12'h038;
localparam [11:0] BKD_REG_CE_STATUS    = 12'h040;
localparam [11:0] BKD_REG_CE_MASK      = 12'h044;
localparam [11:0] BKD_REG_CE_LOG       = 12'h048;
localparam [11:0] BKD_REG_IRQ_STATUS   = 12'h050;
localparam [11:0] BKD_REG_CNT_REPLAY   = 12'h060;
localparam [11:0] BKD_REG_CNT_NAK_TX   = 12'h064;
localparam [11:0] BKD_REG_CNT_NAK_RX   = 12'h068;
localparam [11:0] BKD_REG_CNT_CRC      = 12'h06C;
localparam [11:0] BKD_REG_CNT_PARITY   = 12'h070;
localparam [11:0] BKD_REG_CNT_PAR_MOD0 = 12'h080;
localparam [11:0] BKD_REG_CNT_PAR_MOD1 = 12'h084;
localparam [11:0] BKD_REG_CNT_PAR_MOD2 = 12'h088;
localparam [11:0] BKD_REG_CNT_PAR_MOD3 = 12'h08C;

// Counter offsets in BKD_CNT_* order, module counters at 4-byte steps
localparam [11:0]  BKD_REG_CNT_BASE     = 12'h060;
localparam [11:0]  BKD_REG_CNT_MOD_BASE = 12'h080;
localparam integer BKD_CNT_MODULES      = 4;
localparam integer BKD_CNT_W            = 32;

// ---------------------------------------------------------------------------
// CAP0 (RO): build parameters
// ---------------------------------------------------------------------------
localparam [2:0]   BKD_CAP0_ACCESS        = BKD_ACC_RO;
localparam integer BKD_CAP0_RDI_BYTES_LSB = 0;
localparam integer BKD_CAP0_RDI_BYTES_W   = 10;
localparam integer BKD_CAP0_MODULES_LSB   = 16;
localparam integer BKD_CAP0_MODULES_W     = 3;
localparam integer BKD_CAP0_STACKS_LSB    = 24;
localparam integer BKD_CAP0_STACKS_W      = 2;

// ---------------------------------------------------------------------------
// CAP1 (RO): retry depth and supported features
// ---------------------------------------------------------------------------
localparam [2:0]   BKD_CAP1_ACCESS          = BKD_ACC_RO;
localparam integer BKD_CAP1_RETRY_DEPTH_LSB = 0;
localparam integer BKD_CAP1_RETRY_DEPTH_W   = 8;
localparam integer BKD_CAP1_FMT_SUP_LSB     = 16;
localparam integer BKD_CAP1_FMT_SUP_W       = 6;
localparam integer BKD_CAP1_MUX_SUP_BIT     = 24;
localparam [5:0]   BKD_CAP1_FMT_SUP_VALUE   = 6'h3F;

// ---------------------------------------------------------------------------
// CTRL (RW): link parameters, taken at the next exchange
// ---------------------------------------------------------------------------
localparam [2:0]   BKD_CTRL_ACCESS            = BKD_ACC_RW;
localparam integer BKD_CTRL_FMT_EN_LSB        = 0;
localparam integer BKD_CTRL_FMT_EN_W          = 6;
localparam integer BKD_CTRL_RETRY_EN_BIT      = 8;
localparam integer BKD_CTRL_MUX_EN_BIT        = 9;
localparam integer BKD_CTRL_STACK_HALF_LSB    = 12;
localparam integer BKD_CTRL_STACK_HALF_W      = 2;
localparam integer BKD_CTRL_HOLDBACK_BIT      = 16;
localparam integer BKD_CTRL_PAR_EN_BIT        = 20;
localparam integer BKD_CTRL_PAR_N_LSB         = 24;
localparam integer BKD_CTRL_PAR_N_W           = 3;
localparam integer BKD_CTRL_SW_RETRAIN_BIT    = 31;
localparam [2:0]   BKD_CTRL_SW_RETRAIN_ACCESS = BKD_ACC_W1S;

// Writable bits, the retrain bit excluded because it always reads 0
localparam [31:0] BKD_CTRL_RW_MASK = 32'h0711_333F;
localparam [31:0] BKD_CTRL_RESET   = 32'h0100_033F;

// ---------------------------------------------------------------------------
// RETRY_CTRL (RW): escalation limits and flit time
// ---------------------------------------------------------------------------
localparam [2:0]   BKD_RETRY_CTRL_ACCESS            = BKD_ACC_RW;
localparam integer BKD_RETRY_CTRL_REPLAY_LIMIT_LSB  = 0;
localparam integer BKD_RETRY_CTRL_REPLAY_LIMIT_W    = 4;
localparam integer BKD_RETRY_CTRL_RETRAIN_LIMIT_LSB = 8;
localparam integer BKD_RETRY_CTRL_RETRAIN_LIMIT_W   = 4;
localparam integer BKD_RETRY_CTRL_FLIT_TIME_LSB     = 16;
localparam integer BKD_RETRY_CTRL_FLIT_TIME_W       = 5;
localparam [31:0]  BKD_RETRY_CTRL_RW_MASK           = 32'h001F_0F0F;

// The flit time field counts half-lclk and resets to 512 / RDI_BYTES, which
// the includer adds
localparam [3:0]   BKD_RETRY_CTRL_REPLAY_LIMIT_RESET  = 4'd4;
localparam [3:0]   BKD_RETRY_CTRL_RETRAIN_LIMIT_RESET = 4'd2;
localparam integer BKD_RETRY_CTRL_FLIT_TIME_BYTES     = 512;
localparam [31:0]  BKD_RETRY_CTRL_RESET_BASE          = 32'h0000_0204;

// ---------------------------------------------------------------------------
// STATUS (RO): link state and resolved configuration
// ---------------------------------------------------------------------------
localparam [2:0]   BKD_STATUS_ACCESS       = BKD_ACC_RO;
localparam integer BKD_STATUS_RDI_STS_LSB  = 0;
localparam integer BKD_STATUS_RDI_STS_W    = 4;
localparam integer BKD_STATUS_LSM0_LSB     = 4;
localparam integer BKD_STATUS_LSM1_LSB     = 8;
localparam integer BKD_STATUS_LSM_W        = 4;
localparam integer BKD_STATUS_PEX_DONE_BIT = 12;
localparam integer BKD_STATUS_FMT_LSB      = 16;
localparam integer BKD_STATUS_FMT_W        = 3;
localparam integer BKD_STATUS_RETRY_BIT    = 19;
localparam integer BKD_STATUS_STACK_EN_LSB = 20;
localparam integer BKD_STATUS_STACK_EN_W   = 2;
localparam integer BKD_STATUS_THROTTLE_LSB = 22;
localparam integer BKD_STATUS_THROTTLE_W   = 2;
localparam integer BKD_STATUS_PAR_TX_BIT   = 24;
localparam integer BKD_STATUS_PAR_RX_BIT   = 25;

// ---------------------------------------------------------------------------
// UE_STATUS (W1C), UE_MASK (RW), UE_LOG (RO)
// ---------------------------------------------------------------------------
// Status and mask bits sit at the BKD_UE_* positions of bkd_defs.vh.
localparam [2:0]  BKD_UE_STATUS_ACCESS = BKD_ACC_W1C;
localparam [2:0]  BKD_UE_MASK_ACCESS   = BKD_ACC_RW;
localparam [2:0]  BKD_UE_LOG_ACCESS    = BKD_ACC_RO;
localparam [31:0] BKD_UE_STATUS_RESET  = 32'h0000_0000;
localparam [31:0] BKD_UE_MASK_RESET    = 32'h0000_0000;
localparam [31:0] BKD_UE_LOG_RESET     = 32'h0000_0000;

// Errors that log a flit header; the others log a header of zero
localparam [7:0] BKD_UE_HDR_EVENTS = 8'b1101_1000;

// ---------------------------------------------------------------------------
// CE_STATUS (W1C), CE_MASK (RW), CE_LOG (RO)
// ---------------------------------------------------------------------------
// Status and mask bits sit at the BKD_CE_* positions of bkd_defs.vh.
localparam [2:0]  BKD_CE_STATUS_ACCESS = BKD_ACC_W1C;
localparam [2:0]  BKD_CE_MASK_ACCESS   = BKD_ACC_RW;
localparam [2:0]  BKD_CE_LOG_ACCESS    = BKD_ACC_RO;
localparam [31:0] BKD_CE_STATUS_RESET  = 32'h0000_0000;
localparam [31:0] BKD_CE_MASK_RESET    = 32'h0000_003F;
localparam [31:0] BKD_CE_LOG_RESET     = 32'h0000_0000;

localparam [5:0] BKD_CE_HDR_EVENTS = 6'b00_0101;

// ---------------------------------------------------------------------------
// First-error log layout, shared by UE_LOG and CE_LOG
// ---------------------------------------------------------------------------
localparam integer BKD_LOG_HDR_LSB   = 0;
localparam integer BKD_LOG_HDR_W     = 16;
localparam integer BKD_LOG_ERR_LSB   = 16;
localparam integer BKD_LOG_ERR_W     = 3;
localparam integer BKD_LOG_VALID_BIT = 31;

// ---------------------------------------------------------------------------
// IRQ_STATUS (RO)
// ---------------------------------------------------------------------------
localparam [2:0]   BKD_IRQ_STATUS_ACCESS = BKD_ACC_RO;
localparam integer BKD_IRQ_STATUS_UE_BIT = 0;
localparam integer BKD_IRQ_STATUS_CE_BIT = 1;

// ---------------------------------------------------------------------------
// Counters (WC): saturating, any write clears
// ---------------------------------------------------------------------------
localparam [2:0]  BKD_CNT_ACCESS = BKD_ACC_WC;
localparam [31:0] BKD_CNT_RESET  = 32'h0000_0000;
localparam [31:0] BKD_CNT_MAX    = 32'hFFFF_FFFF;

// verilog_format: on
