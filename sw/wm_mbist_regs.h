/* wisent-mbist register map */

#ifndef WM_MBIST_REGS_H
#define WM_MBIST_REGS_H

#include <stdint.h>

/* Global register byte offsets */
#define WM_ID_OFFSET            0x000u
#define WM_BUILD_OFFSET         0x004u
#define WM_RUN_CTRL_OFFSET      0x008u
#define WM_STATUS_OFFSET        0x00Cu
#define WM_RUN_ERR_OFFSET       0x010u
#define WM_IRQ_STATUS_OFFSET    0x014u
#define WM_IRQ_ENABLE_OFFSET    0x018u
#define WM_BUDGET_OFFSET        0x01Cu
#define WM_RUN_SEL0_OFFSET      0x020u
#define WM_RUN_SEL1_OFFSET      0x024u
#define WM_WEIGHT_OFFSET(n)     (0x040u + 4u * (uint32_t)(n))
#define WM_RESULT_OFFSET(n)     (0x060u + 4u * (uint32_t)(n))
#define WM_PROG_OFFSET(n)       (0x080u + 4u * (uint32_t)(n))

/*
 * Repair and fuse registers exist in the Full variant only (BUILD.FULL set).
 * In Lean they answer as unmapped addresses, CFG.REPAIR reads 0 and ignores
 * writes, and the UNREPAIRABLE, FUSE_DONE and FUSE_ERR interrupts stay clear.
 */
#define WM_FUSE_CTRL_OFFSET     0x028u
#define WM_FUSE_STATUS_OFFSET   0x02Cu
#define WM_REPAIR_SEL_OFFSET    0x030u
#define WM_REPAIR_DATA0_OFFSET  0x034u
#define WM_REPAIR_DATA1_OFFSET  0x038u

/*
 * In-field test registers exist only when BUILD.INFIELD is set. Otherwise
 * they answer as unmapped addresses.
 */
#define WM_IFT_CTRL_OFFSET      0x0E0u
#define WM_IFT_PERIOD_OFFSET    0x0E4u
#define WM_IFT_WAIT_OFFSET      0x0E8u
#define WM_IFT_ELIG0_OFFSET     0x0ECu
#define WM_IFT_ELIG1_OFFSET     0x0F0u
#define WM_IFT_FAIL0_OFFSET     0x0F4u
#define WM_IFT_FAIL1_OFFSET     0x0F8u
#define WM_IFT_STATUS_OFFSET    0x0FCu

#define WM_NUM_WEIGHT_REGS      8u
#define WM_NUM_RESULT_REGS      8u
#define WM_NUM_PROG_REGS        24u

/*
 * Controller register byte offsets. The block of a controller that the build
 * lacks (c at or above BUILD.NUM_CLUSTERS) reads 0 and keeps no writes.
 */
#define WM_CTRL_BASE(c)         (0x100u + 0x40u * (uint32_t)(c))
#define WM_CFG_OFFSET(c)          (WM_CTRL_BASE(c) + 0x00u)
#define WM_PAUSE_OFFSET(c)        (WM_CTRL_BASE(c) + 0x04u)
#define WM_DIAG_START_OFFSET(c)   (WM_CTRL_BASE(c) + 0x08u)
#define WM_STOP_AT_OFFSET(c)      (WM_CTRL_BASE(c) + 0x0Cu)
#define WM_DIAG_HEAD_OFFSET(c)    (WM_CTRL_BASE(c) + 0x10u)
#define WM_DIAG_MAP_OFFSET(c)     (WM_CTRL_BASE(c) + 0x14u)
#define WM_DIAG_STATUS_OFFSET(c)  (WM_CTRL_BASE(c) + 0x18u)
#define WM_READOUT_CTRL_OFFSET(c) (WM_CTRL_BASE(c) + 0x1Cu)
#define WM_READOUT_DATA_OFFSET(c) (WM_CTRL_BASE(c) + 0x20u)
#define WM_CTRL_STATUS_OFFSET(c)  (WM_CTRL_BASE(c) + 0x24u)
#define WM_REPAIR_STATUS_OFFSET(c) (WM_CTRL_BASE(c) + 0x28u) /* Full only */

#define WM_MAX_CLUSTERS         4u
#define WM_MAX_MEMS             64u

/* TAP IDCODE of each variant */
#define WM_IDCODE_FULL          0x1574D001u
#define WM_IDCODE_LEAN          0x1574E001u

/* Reset values */
#define WM_ID_VALUE             0x574D0100u
#define WM_STATUS_RESET         0x00000100u
#define WM_RUN_ERR_RESET        0x00000000u
#define WM_IRQ_STATUS_RESET     0x00000000u
#define WM_IRQ_ENABLE_RESET     0x00000000u
#define WM_BUDGET_RESET         0x000003FFu
#define WM_RUN_SEL_RESET        0x00000000u
#define WM_WEIGHT_RESET         0x11111111u
#define WM_RESULT_RESET         0x00000000u
#define WM_PROG_RESET           0x00000000u
#define WM_CFG_RESET            0x00000000u
#define WM_PAUSE_RESET          0x00000100u
#define WM_DIAG_START_RESET     0x00000000u
#define WM_STOP_AT_RESET        0x00000000u
#define WM_DIAG_HEAD_RESET      0x00000000u
#define WM_DIAG_MAP_RESET       0x00000000u
#define WM_DIAG_STATUS_RESET    0x00000000u
#define WM_READOUT_CTRL_RESET   0x00000000u
#define WM_READOUT_DATA_RESET   0x00000000u
#define WM_CTRL_STATUS_RESET    0x00000000u
#define WM_FUSE_STATUS_RESET    0x00000000u
#define WM_REPAIR_SEL_RESET     0x00000000u
#define WM_REPAIR_DATA_RESET    0x00000000u
#define WM_REPAIR_STATUS_RESET  0x00000000u
#define WM_IFT_CTRL_RESET       0x00000000u
#define WM_IFT_PERIOD_RESET     0x00000000u
#define WM_IFT_WAIT_RESET       0x00001000u
#define WM_IFT_ELIG_RESET       0x00000000u
#define WM_IFT_FAIL_RESET       0x00000000u
#define WM_IFT_STATUS_RESET     0x00000000u

/* BUILD fields */
#define WM_BUILD_NUM_CLUSTERS_SHIFT 0u
#define WM_BUILD_NUM_CLUSTERS_MASK  0x00000007u
#define WM_BUILD_NUM_MEMS_SHIFT     4u
#define WM_BUILD_NUM_MEMS_MASK      0x000007F0u
#define WM_BUILD_FULL               0x00010000u
#define WM_BUILD_INFIELD            0x00020000u
#define WM_BUILD_SHAPES_SHIFT       18u
#define WM_BUILD_SHAPES_MASK        0x03FC0000u
#define WM_BUILD_SHAPE(build, c)    (((uint32_t)(build) >> (18u + 2u * (uint32_t)(c))) & 0x3u)

/* Shape codes in BUILD */
#define WM_SHAPE_S72            0u
#define WM_SHAPE_T128           1u
#define WM_SHAPE_S32            2u
#define WM_SHAPE_R32            3u

/* RUN_CTRL fields */
#define WM_RUN_CTRL_START       0x00000001u
#define WM_RUN_CTRL_ABORT_ALL   0x00000002u
#define WM_RUN_CTRL_ABORT_SHIFT 4u
#define WM_RUN_CTRL_ABORT_MASK  0x000000F0u
#define WM_RUN_CTRL_ABORT(c)    (0x10u << (c))

/* STATUS fields */
#define WM_STATUS_BUSY_SHIFT    0u
#define WM_STATUS_BUSY_MASK     0x0000000Fu
#define WM_STATUS_DONE_SHIFT    4u
#define WM_STATUS_DONE_MASK     0x000000F0u
#define WM_STATUS_BUSY(c)       (0x1u << (c))
#define WM_STATUS_DONE(c)       (0x10u << (c))
#define WM_STATUS_REPAIR_READY  0x00000100u
#define WM_STATUS_FUSE_BUSY     0x00000200u
#define WM_STATUS_ABORTED       0x00000400u

/* RUN_ERR codes */
#define WM_RUN_ERR_MASK         0x00000007u
#define WM_RUN_ERR_NONE         0u
#define WM_RUN_ERR_ACTIVE       1u
#define WM_RUN_ERR_NOT_READY    2u
#define WM_RUN_ERR_FUSE         3u
#define WM_RUN_ERR_ALGO         4u
#define WM_RUN_ERR_HELD         5u
#define WM_RUN_ERR_INFIELD      6u

/* IRQ_STATUS and IRQ_ENABLE fields */
#define WM_IRQ_DONE_SHIFT       0u
#define WM_IRQ_DONE_MASK        0x0000000Fu
#define WM_IRQ_DONE(c)          (0x1u << (c))
#define WM_IRQ_FAIL             0x00000010u
#define WM_IRQ_UNREPAIRABLE     0x00000020u
#define WM_IRQ_OVERFLOW         0x00000040u
#define WM_IRQ_FUSE_DONE        0x00000080u
#define WM_IRQ_FUSE_ERR         0x00000100u
#define WM_IRQ_ABORT            0x00000200u
#define WM_IRQ_IFT_FAIL         0x00000400u
#define WM_IRQ_IFT_OTHER        0x00000800u
#define WM_IRQ_MASK             0x00000FFFu

/* BUDGET field */
#define WM_BUDGET_MASK          0x000003FFu

/* WEIGHT and RESULT nibbles of memory m */
#define WM_WEIGHT_REG(m)        ((uint32_t)(m) / 8u)
#define WM_RESULT_REG(m)        ((uint32_t)(m) / 8u)
#define WM_NIBBLE_SHIFT(m)      (4u * ((uint32_t)(m) % 8u))
#define WM_NIBBLE_MASK          0xFu

/* Memory result codes */
#define WM_RESULT_NOT_RUN       0u
#define WM_RESULT_PASS          1u
#define WM_RESULT_FAIL          2u
#define WM_RESULT_REPAIRED      3u
#define WM_RESULT_UNREPAIRABLE  4u
#define WM_RESULT_ABORTED       5u
#define WM_RESULT_QUEUED        6u
#define WM_RESULT_TESTING       7u
#define WM_RESULT_FAIL_NOT_REPRODUCED 10u
#define WM_RESULT_NOT_REPRODUCED 0x8u

/* PROG element fields */
#define WM_PROG_MASK            0x000FFFFFu
#define WM_ELEM_PAUSE           0x00080000u
#define WM_ELEM_LAST            0x00040000u
#define WM_ELEM_DOWN            0x00020000u
#define WM_ELEM_NOPS_SHIFT      14u
#define WM_ELEM_NOPS_MASK       0x0001C000u
#define WM_ELEM_COUNT_MASK      0x0000FFFFu
#define WM_ELEM_OP_SHIFT(j)     (2u * (uint32_t)(j))
#define WM_ELEM_OP_INVERT       0x1u
#define WM_ELEM_OP_WRITE        0x2u

/* CFG fields */
#define WM_CFG_ALGO_SHIFT       0u
#define WM_CFG_ALGO_MASK        0x0000003Fu
#define WM_CFG_ORDER_SHIFT      6u
#define WM_CFG_ORDER_MASK       0x000000C0u
#define WM_CFG_BG_SHIFT         8u
#define WM_CFG_BG_MASK          0x00000300u
#define WM_CFG_STOP_ON_FAIL     0x00000400u
#define WM_CFG_STOP_AT_EN       0x00000800u
#define WM_CFG_PAUSE_SHIFT_SHIFT 12u
#define WM_CFG_PAUSE_SHIFT_MASK 0x0000F000u
#define WM_CFG_REPAIR           0x00010000u /* Full, clusters with spares */

/* CFG.ALGO values */
#define WM_ALGO_MATS_PLUS       0u
#define WM_ALGO_MARCH_CM        1u
#define WM_ALGO_MARCH_SS        2u
#define WM_ALGO_MARCH_SSR       3u
#define WM_ALGO_ROM_READ        4u /* the only valid value on an R32 controller */
#define WM_ALGO_STORE(k)        (32u + (uint32_t)(k))

/* CFG.ORDER values */
#define WM_ORDER_FAST_ROW       0u
#define WM_ORDER_FAST_COL       1u
#define WM_ORDER_COMPLEMENT     2u

/* CFG.BACKGROUND values */
#define WM_BG_SOLID             0u
#define WM_BG_CHECKER           1u
#define WM_BG_ROW_STRIPE        2u
#define WM_BG_COL_STRIPE        3u

/* PAUSE and DIAG_START fields */
#define WM_PAUSE_MASK           0x0000FFFFu
#define WM_DIAG_START_MASK      0x0000FFFFu

/* STOP_AT and DIAG_HEAD fields */
#define WM_DIAG_ADDR_SHIFT      0u
#define WM_DIAG_ADDR_MASK       0x000007FFu
#define WM_DIAG_ELEM_SHIFT      11u
#define WM_DIAG_ELEM_MASK       0x0000F800u
#define WM_DIAG_OP_SHIFT        16u
#define WM_DIAG_OP_MASK         0x00070000u
#define WM_DIAG_HEAD_VALID      0x80000000u

/* DIAG_MAP field */
#define WM_DIAG_MAP_MASK        0x0000FFFFu

/* DIAG_STATUS fields */
#define WM_DSTAT_COUNT_SHIFT    0u
#define WM_DSTAT_COUNT_MASK     0x00000007u
#define WM_DSTAT_OVERFLOW       0x00000008u
#define WM_DSTAT_STOPPED        0x00000010u
#define WM_DSTAT_FILLED         0x00000020u
#define WM_DSTAT_DROPPED_SHIFT  16u
#define WM_DSTAT_DROPPED_MASK   0xFFFF0000u

/* READOUT_CTRL fields */
#define WM_ROUT_COLLAR_SHIFT    0u
#define WM_ROUT_COLLAR_MASK     0x0000000Fu
#define WM_ROUT_WINDOW_SHIFT    4u
#define WM_ROUT_WINDOW_MASK     0x00000030u
#define WM_ROUT_GO              0x00000100u

/* CTRL_STATUS fields */
#define WM_CSTAT_STATE_SHIFT    0u
#define WM_CSTAT_STATE_MASK     0x00000007u
#define WM_CSTAT_ELEM_SHIFT     3u
#define WM_CSTAT_ELEM_MASK      0x000000F8u
#define WM_CSTAT_BUSY           0x00000100u
#define WM_CSTAT_WRAPPER_ABORT  0x00000200u

/* CTRL_STATUS.STATE values */
#define WM_STATE_IDLE           0u
#define WM_STATE_ADMIT          1u
#define WM_STATE_SETUP          2u
#define WM_STATE_RUN            3u
#define WM_STATE_PAUSE          4u
#define WM_STATE_DRAIN          5u
#define WM_STATE_STOPPED        6u
#define WM_STATE_REPAIR         7u

/* FUSE_CTRL and FUSE_STATUS fields */
#define WM_FUSE_CTRL_PROGRAM    0x00000001u
#define WM_FSTAT_USED_SHIFT     0u
#define WM_FSTAT_USED_MASK      0x00000FFFu
#define WM_FSTAT_NO_ROOM        0x00010000u
#define WM_FSTAT_VERIFY_ERR     0x00020000u
#define WM_FSTAT_BAD_INDEX      0x00040000u
#define WM_FSTAT_SKIPPED        0x00080000u

/* REPAIR_SEL fields */
#define WM_RSEL_MEM_SHIFT       0u
#define WM_RSEL_MEM_MASK        0x0000003Fu
#define WM_RSEL_GO              0x00000100u

/* REPAIR_DATA0 and REPAIR_DATA1 spare fields, spare k of the register */
#define WM_RDATA_SHIFT(k)       (16u * (uint32_t)(k))
#define WM_RDATA_ADDR_MASK      0x01FFu
#define WM_RDATA_VALID          0x1000u
#define WM_RDATA_PENDING        0x2000u
#define WM_RDATA_TEST           0x4000u

/* REPAIR_STATUS fields */
#define WM_RSTAT_MEM_SHIFT      0u
#define WM_RSTAT_MEM_MASK       0x0000000Fu
#define WM_RSTAT_OUTCOME_SHIFT  4u
#define WM_RSTAT_OUTCOME_MASK   0x00000070u
#define WM_RSTAT_NEW_SHIFT      8u
#define WM_RSTAT_NEW_MASK       0x00000F00u
#define WM_RSTAT_BAD_SHIFT      12u
#define WM_RSTAT_BAD_MASK       0x0000F000u
#define WM_RSTAT_SUPERSEDED_SHIFT 16u
#define WM_RSTAT_SUPERSEDED_MASK 0x000F0000u

/* REPAIR_STATUS.OUTCOME values */
#define WM_OUTCOME_NONE         0u
#define WM_OUTCOME_REPAIRED     1u
#define WM_OUTCOME_OVERFLOW     2u
#define WM_OUTCOME_NO_COVER     3u
#define WM_OUTCOME_VERIFY_FAIL  4u
#define WM_OUTCOME_NOT_REPRODUCED 5u
#define WM_OUTCOME_ABORTED      6u

/* IFT_CTRL fields */
#define WM_IFT_CTRL_ENABLE      0x00000001u
#define WM_IFT_CTRL_KICK        0x00000002u
#define WM_IFT_CTRL_LOSS_ACK    0x00000004u

/* IFT_PERIOD and IFT_WAIT fields */
#define WM_IFT_PERIOD_MASK      0x0000FFFFu
#define WM_IFT_PERIOD_UNIT      16384u /* cycles per PERIOD step */
#define WM_IFT_WAIT_MASK        0x000FFFFFu

/* IFT_ELIG and IFT_FAIL bit of memory m */
#define WM_IFT_MASK_REG(m)      ((uint32_t)(m) / 32u)
#define WM_IFT_MASK_BIT(m)      (1u << ((uint32_t)(m) % 32u))

/* IFT_STATUS fields */
#define WM_IFT_STAT_BUSY        0x00000001u
#define WM_IFT_STAT_LOST        0x00000002u
#define WM_IFT_STAT_OUTCOME_SHIFT 4u
#define WM_IFT_STAT_OUTCOME_MASK 0x00000070u
#define WM_IFT_STAT_MEMORY_SHIFT 8u
#define WM_IFT_STAT_MEMORY_MASK 0x00003F00u
#define WM_IFT_STAT_COUNT_SHIFT 16u
#define WM_IFT_STAT_COUNT_MASK  0xFFFF0000u

/* IFT_STATUS.OUTCOME values */
#define WM_IFT_NONE             0u
#define WM_IFT_PASS             1u
#define WM_IFT_FAIL             2u
#define WM_IFT_NOT_GRANTED      3u
#define WM_IFT_PREEMPTED        4u
#define WM_IFT_ABORTED          5u
#define WM_IFT_LOST             6u
#define WM_IFT_NOT_RUN          7u

#endif /* WM_MBIST_REGS_H */
