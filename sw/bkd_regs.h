/* ==========================================================================
 * bkd_regs.h : adapter register map for software
 * ========================================================================== */

#ifndef BKD_REGS_H
#define BKD_REGS_H

/* --------------------------------------------------------------------------
 * Offsets
 * -------------------------------------------------------------------------- */
#define BKD_REG_CAP0                0x000u
#define BKD_REG_CAP1                0x004u
#define BKD_REG_CTRL                0x010u
#define BKD_REG_RETRY_CTRL          0x014u
#define BKD_REG_STATUS              0x020u
#define BKD_REG_UE_STATUS           0x030u
#define BKD_REG_UE_MASK             0x034u
#define BKD_REG_UE_LOG              0x038u
#define BKD_REG_CE_STATUS           0x040u
#define BKD_REG_CE_MASK             0x044u
#define BKD_REG_CE_LOG              0x048u
#define BKD_REG_IRQ_STATUS          0x050u
#define BKD_REG_CNT_REPLAY          0x060u
#define BKD_REG_CNT_NAK_TX          0x064u
#define BKD_REG_CNT_NAK_RX          0x068u
#define BKD_REG_CNT_CRC             0x06Cu
#define BKD_REG_CNT_PARITY          0x070u
#define BKD_REG_CNT_PAR_MOD0        0x080u
#define BKD_REG_CNT_PAR_MOD1        0x084u
#define BKD_REG_CNT_PAR_MOD2        0x088u
#define BKD_REG_CNT_PAR_MOD3        0x08Cu
#define BKD_REG_CNT_PAR_MOD(m)      (0x080u + 4u * (unsigned)(m))

/* --------------------------------------------------------------------------
 * CAP0 (RO), RDI_BYTES reads 64, 128, 256 or 512
 * -------------------------------------------------------------------------- */
#define BKD_CAP0_RDI_BYTES_SHIFT    0u
#define BKD_CAP0_RDI_BYTES_MASK     0x000003FFu
#define BKD_CAP0_MODULES_SHIFT      16u
#define BKD_CAP0_MODULES_MASK       0x00070000u
#define BKD_CAP0_STACKS_SHIFT       24u
#define BKD_CAP0_STACKS_MASK        0x03000000u

/* --------------------------------------------------------------------------
 * CAP1 (RO)
 * -------------------------------------------------------------------------- */
#define BKD_CAP1_RETRY_DEPTH_SHIFT  0u
#define BKD_CAP1_RETRY_DEPTH_MASK   0x000000FFu
#define BKD_CAP1_FMT_SUP_SHIFT      16u
#define BKD_CAP1_FMT_SUP_MASK       0x003F0000u
#define BKD_CAP1_MUX_SUP_SHIFT      24u
#define BKD_CAP1_MUX_SUP_MASK       0x01000000u
#define BKD_CAP1_FMT_SUP_VALUE      0x3Fu

/* --------------------------------------------------------------------------
 * CTRL (RW, SW_RETRAIN write 1 to start, reads 0)
 * -------------------------------------------------------------------------- */
#define BKD_CTRL_FMT_EN_SHIFT       0u
#define BKD_CTRL_FMT_EN_MASK        0x0000003Fu
#define BKD_CTRL_FMT_EN(f)          (1u << ((unsigned)(f) - 1u))
#define BKD_CTRL_RETRY_EN_SHIFT     8u
#define BKD_CTRL_RETRY_EN_MASK      0x00000100u
#define BKD_CTRL_MUX_EN_SHIFT       9u
#define BKD_CTRL_MUX_EN_MASK        0x00000200u
#define BKD_CTRL_STACK_HALF_SHIFT   12u
#define BKD_CTRL_STACK_HALF_MASK    0x00003000u
#define BKD_CTRL_HOLDBACK_SHIFT     16u
#define BKD_CTRL_HOLDBACK_MASK      0x00010000u
#define BKD_CTRL_PAR_EN_SHIFT       20u
#define BKD_CTRL_PAR_EN_MASK        0x00100000u
#define BKD_CTRL_PAR_N_SHIFT        24u
#define BKD_CTRL_PAR_N_MASK         0x07000000u
#define BKD_CTRL_SW_RETRAIN_SHIFT   31u
#define BKD_CTRL_SW_RETRAIN_MASK    0x80000000u
#define BKD_CTRL_RW_MASK            0x0711333Fu
#define BKD_CTRL_RESET              0x0100033Fu

/* --------------------------------------------------------------------------
 * RETRY_CTRL (RW)
 * -------------------------------------------------------------------------- */
#define BKD_RETRY_CTRL_REPLAY_LIMIT_SHIFT   0u
#define BKD_RETRY_CTRL_REPLAY_LIMIT_MASK    0x0000000Fu
#define BKD_RETRY_CTRL_RETRAIN_LIMIT_SHIFT  8u
#define BKD_RETRY_CTRL_RETRAIN_LIMIT_MASK   0x00000F00u
#define BKD_RETRY_CTRL_FLIT_TIME_SHIFT      16u
#define BKD_RETRY_CTRL_FLIT_TIME_MASK       0x001F0000u
#define BKD_RETRY_CTRL_RW_MASK              0x001F0F0Fu
#define BKD_RETRY_CTRL_REPLAY_LIMIT_RESET   4u
#define BKD_RETRY_CTRL_RETRAIN_LIMIT_RESET  2u
#define BKD_RETRY_CTRL_RESET_BASE           0x00000204u

/* Reset value for a build of rdi_bytes (64, 128, 256 or 512) */
#define BKD_RETRY_CTRL_RESET(rdi_bytes) \
  (BKD_RETRY_CTRL_RESET_BASE | ((512u / (unsigned)(rdi_bytes)) << 16))

/* --------------------------------------------------------------------------
 * STATUS (RO)
 * -------------------------------------------------------------------------- */
#define BKD_STATUS_RDI_STS_SHIFT    0u
#define BKD_STATUS_RDI_STS_MASK     0x0000000Fu
#define BKD_STATUS_LSM0_SHIFT       4u
#define BKD_STATUS_LSM0_MASK        0x000000F0u
#define BKD_STATUS_LSM1_SHIFT       8u
#define BKD_STATUS_LSM1_MASK        0x00000F00u
#define BKD_STATUS_PEX_DONE_SHIFT   12u
#define BKD_STATUS_PEX_DONE_MASK    0x00001000u
#define BKD_STATUS_FMT_SHIFT        16u
#define BKD_STATUS_FMT_MASK         0x00070000u
#define BKD_STATUS_RETRY_SHIFT      19u
#define BKD_STATUS_RETRY_MASK       0x00080000u
#define BKD_STATUS_STACK_EN_SHIFT   20u
#define BKD_STATUS_STACK_EN_MASK    0x00300000u
#define BKD_STATUS_THROTTLE_SHIFT   22u
#define BKD_STATUS_THROTTLE_MASK    0x00C00000u
#define BKD_STATUS_PAR_TX_SHIFT     24u
#define BKD_STATUS_PAR_TX_MASK      0x01000000u
#define BKD_STATUS_PAR_RX_SHIFT     25u
#define BKD_STATUS_PAR_RX_MASK      0x02000000u

/* Format numbers in FMT, 0 before resolution */
#define BKD_FMT_NONE                0x0u
#define BKD_FMT_RAW                 0x1u
#define BKD_FMT_68B                 0x2u
#define BKD_FMT_STD_END             0x3u
#define BKD_FMT_STD_START           0x4u
#define BKD_FMT_LAT_OPT             0x5u
#define BKD_FMT_LAT_FULL            0x6u

/* Link state codes in RDI_STS, LSM0 and LSM1 */
#define BKD_ST_RESET                0x0u
#define BKD_ST_ACTIVE               0x1u
#define BKD_ST_PMNAK                0x3u
#define BKD_ST_L1                   0x4u
#define BKD_ST_L2                   0x8u
#define BKD_ST_LINKRESET            0x9u
#define BKD_ST_LINKERROR            0xAu
#define BKD_ST_RETRAIN              0xBu
#define BKD_ST_DISABLED             0xCu

/* --------------------------------------------------------------------------
 * UE_STATUS (W1C), UE_MASK (RW), UE_LOG (RO)
 * -------------------------------------------------------------------------- */
#define BKD_UE_PEX_TIMEOUT          0x01u
#define BKD_UE_LSM_TIMEOUT          0x02u
#define BKD_UE_NO_FORMAT            0x04u
#define BKD_UE_CRC                  0x08u
#define BKD_UE_OVERFLOW             0x10u
#define BKD_UE_RETRAIN_LIM          0x20u
#define BKD_UE_TX_HDR               0x40u
#define BKD_UE_REALIGN              0x80u
#define BKD_UE_ALL                  0xFFu
#define BKD_UE_HDR_EVENTS           0xD8u
#define BKD_UE_STATUS_RESET         0x00000000u
#define BKD_UE_MASK_RESET           0x00000000u
#define BKD_UE_LOG_RESET            0x00000000u

/* --------------------------------------------------------------------------
 * CE_STATUS (W1C), CE_MASK (RW), CE_LOG (RO)
 * -------------------------------------------------------------------------- */
#define BKD_CE_CRC                  0x01u
#define BKD_CE_REPLAY               0x02u
#define BKD_CE_OVERFLOW             0x04u
#define BKD_CE_PARITY               0x08u
#define BKD_CE_PARITY_NAK           0x10u
#define BKD_CE_SB_UNEXP             0x20u
#define BKD_CE_ALL                  0x3Fu
#define BKD_CE_HDR_EVENTS           0x05u
#define BKD_CE_STATUS_RESET         0x00000000u
#define BKD_CE_MASK_RESET           0x0000003Fu
#define BKD_CE_LOG_RESET            0x00000000u

/* First-error log layout, UE_LOG and CE_LOG */
#define BKD_LOG_HDR_SHIFT           0u
#define BKD_LOG_HDR_MASK            0x0000FFFFu
#define BKD_LOG_ERR_SHIFT           16u
#define BKD_LOG_ERR_MASK            0x00070000u
#define BKD_LOG_VALID_SHIFT         31u
#define BKD_LOG_VALID_MASK          0x80000000u

/* --------------------------------------------------------------------------
 * IRQ_STATUS (RO)
 * -------------------------------------------------------------------------- */
#define BKD_IRQ_STATUS_UE_SHIFT     0u
#define BKD_IRQ_STATUS_UE_MASK      0x00000001u
#define BKD_IRQ_STATUS_CE_SHIFT     1u
#define BKD_IRQ_STATUS_CE_MASK      0x00000002u

/* --------------------------------------------------------------------------
 * Counters (saturating, any write clears, up to eight events a clock)
 * -------------------------------------------------------------------------- */
#define BKD_CNT_RESET               0x00000000u
#define BKD_CNT_MAX                 0xFFFFFFFFu

#endif /* BKD_REGS_H */
