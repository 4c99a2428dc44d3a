#ifndef MEL_REGS_H
#define MEL_REGS_H

#include <stdint.h>

/* global registers */
#define MEL_REG_ID                 0x000u
#define MEL_REG_CONFIG             0x004u
#define MEL_REG_CTRL               0x008u
#define MEL_REG_STATUS             0x00Cu
#define MEL_REG_CTX_BASE_LO        0x010u
#define MEL_REG_CTX_BASE_HI        0x014u
#define MEL_REG_WATCHDOG           0x018u
#define MEL_REG_PERF_CYCLES        0x020u
#define MEL_REG_PERF_ARRAY_BUSY    0x024u
#define MEL_REG_PERF_R_BEATS       0x028u
#define MEL_REG_PERF_W_BEATS       0x02Cu
#define MEL_REG_PERF_CTRL          0x030u

#define MEL_ID_VALUE               0x4D454C31u
#define MEL_WATCHDOG_RESET         0x00100000u

#define MEL_CONFIG_CONTEXTS_MASK   0x0000FFFFu
#define MEL_CONFIG_CONTEXTS_SHIFT  0
#define MEL_CONFIG_PAGES_MASK      0x00FF0000u
#define MEL_CONFIG_PAGES_SHIFT     16
#define MEL_CONFIG_JOBS_MASK       0xFF000000u
#define MEL_CONFIG_JOBS_SHIFT      24

#define MEL_CTRL_ENABLE            (1u << 0)
#define MEL_CTRL_QUIESCE           (1u << 1)

#define MEL_STATUS_IDLE            (1u << 0)
#define MEL_STATUS_FATAL           (1u << 1)
#define MEL_STATUS_RD_IDLE         (1u << 2)
#define MEL_STATUS_WR_IDLE         (1u << 3)

#define MEL_BASE_LO_MASK           0xFFFFFFC0u
#define MEL_PERF_CTRL_CLEAR        (1u << 0)

/* submission ring n = 0..3 */
#define MEL_NUM_SQ                 4u
#define MEL_SQ(n)                  (0x100u + 0x20u * (uint32_t)(n))
#define MEL_SQ_BASE_LO(n)          (MEL_SQ(n) + 0x00u)
#define MEL_SQ_BASE_HI(n)          (MEL_SQ(n) + 0x04u)
#define MEL_SQ_SIZE(n)             (MEL_SQ(n) + 0x08u)
#define MEL_SQ_TAIL(n)             (MEL_SQ(n) + 0x0Cu)
#define MEL_SQ_HEAD(n)             (MEL_SQ(n) + 0x10u)
#define MEL_SQ_WEIGHT(n)           (MEL_SQ(n) + 0x14u)
#define MEL_SQ_CTRL(n)             (MEL_SQ(n) + 0x18u)
#define MEL_SQ_STATUS(n)           (MEL_SQ(n) + 0x1Cu)

#define MEL_RING_SIZE_MASK         0x0000000Fu
#define MEL_RING_INDEX_MASK        0x00000FFFu
#define MEL_SQ_WEIGHT_MASK         0x000000FFu
#define MEL_SQ_CTRL_ENABLE         (1u << 0)
#define MEL_SQ_CTRL_RESTART        (1u << 1)
#define MEL_SQ_STATUS_HALTED       (1u << 0)
#define MEL_SQ_STATUS_ENTRIES_MASK 0x0000FF00u
#define MEL_SQ_STATUS_ENTRIES_SHIFT 8

/* completion ring n = 0..3, 16-byte records */
#define MEL_NUM_CQ                 4u
#define MEL_CQ(n)                  (0x200u + 0x20u * (uint32_t)(n))
#define MEL_CQ_BASE_LO(n)          (MEL_CQ(n) + 0x00u)
#define MEL_CQ_BASE_HI(n)          (MEL_CQ(n) + 0x04u)
#define MEL_CQ_SIZE(n)             (MEL_CQ(n) + 0x08u)
#define MEL_CQ_TAIL(n)             (MEL_CQ(n) + 0x0Cu)
#define MEL_CQ_HEAD(n)             (MEL_CQ(n) + 0x10u)
#define MEL_CQ_IRQ_COUNT(n)        (MEL_CQ(n) + 0x14u)
#define MEL_CQ_IRQ_TIMER(n)        (MEL_CQ(n) + 0x18u)
#define MEL_CQ_STATUS(n)           (MEL_CQ(n) + 0x1Cu)

#define MEL_CQ_IRQ_COUNT_MASK      0x00000FFFu
#define MEL_CQ_IRQ_TIMER_MASK      0x00FFFFFFu
#define MEL_CQ_IRQ_ENABLE          (1u << 31)
#define MEL_CQ_STATUS_FAULTED      (1u << 0)
#define MEL_CQ_STATUS_DROPPED_MASK 0xFFFF0000u
#define MEL_CQ_STATUS_DROPPED_SHIFT 16

/* context commands */
#define MEL_REG_CMD_CTX            0x300u
#define MEL_REG_CMD_AREA_A_LO      0x304u
#define MEL_REG_CMD_AREA_A_HI      0x308u
#define MEL_REG_CMD_AREA_B_LO      0x30Cu
#define MEL_REG_CMD_AREA_B_HI      0x310u
#define MEL_REG_CMD_CONFIG         0x314u
#define MEL_REG_CMD_TAG            0x318u
#define MEL_REG_CMD_POST           0x31Cu
#define MEL_REG_CMD_STATUS         0x320u

#define MEL_CMD_CTX_MASK           0x0000FFFFu
#define MEL_CMD_AREA_LO_MASK       0xFFFFF000u
#define MEL_CMD_CONFIG_HEADS_MASK  0x0000003Fu
#define MEL_CMD_CONFIG_DIM128      (1u << 8)
#define MEL_CMD_CONFIG_NEW_AREAS   (1u << 9)
#define MEL_CMD_CONFIG_RING_MASK   0x0000F000u
#define MEL_CMD_CONFIG_RING_SHIFT  12
#define MEL_CMD_CONFIG_HEAD0_MASK  0x001F0000u
#define MEL_CMD_CONFIG_HEAD0_SHIFT 16
#define MEL_CMD_CONFIG_POSITIONS_MASK  0x0F000000u
#define MEL_CMD_CONFIG_POSITIONS_SHIFT 24
#define MEL_CMD_POST_OP_MASK       0x0000000Fu
#define MEL_CMD_POST_CQ_MASK       0x00000030u
#define MEL_CMD_POST_CQ_SHIFT      4
#define MEL_CMD_POST_ALL           (1u << 8)
#define MEL_CMD_STATUS_FREE_MASK   0x00000007u

#define MEL_CMD_RESET              1u
#define MEL_CMD_DELETE             2u
#define MEL_CMD_SUSPEND            3u
#define MEL_CMD_RESUME             4u
#define MEL_CMD_MIGRATE            5u
#define MEL_CMD_INVALIDATE         6u
#define MEL_CMD_ROLLBACK           7u

/* rings of state areas */
#define MEL_RING_AREAS_MIN         3u
#define MEL_RING_AREAS_MAX         10u
#define MEL_ROLLBACK_MAX           8u

/* descriptor word 3 (byte 0x0C), 0 for a job; a command descriptor carries CMD_CONFIG in word 1 */
#define MEL_DESC_OPCODE_MASK       0x0000000Fu
#define MEL_DESC_ALL               (1u << 8)
#define MEL_DESC_EXT               (1u << 4)

/* extension slot of a job with E4M3 tensors, the ring slot after its descriptor */
#define MEL_DESC_OPCODE_EXT        15u
#define MEL_EXT_Q_SCALE            0x10u
#define MEL_EXT_K_SCALE            0x18u
#define MEL_EXT_V_SCALE            0x20u
#define MEL_EXT_O_SCALE            0x28u
#define MEL_EXT_FP8_HEAD_STRIDE    0x30u
#define MEL_EXT_FP8_TOKEN_STRIDE   0x34u
#define MEL_SQ_PAIR_MIN_SLOTS      4u

/* completion code of a refused ROLLBACK */
#define MEL_CODE_ROLLBACK_RANGE    0x0Du

/* profiles */
#define MEL_NUM_PROF_SLOTS         8u
#define MEL_REG_PROF_SLOT          0x400u
#define MEL_REG_PROF_PARAM0        0x404u
#define MEL_REG_PROF_EPS           0x408u
#define MEL_REG_PROF_TABLE_INDEX   0x40Cu
#define MEL_REG_PROF_TABLE_DATA    0x410u
#define MEL_REG_PROF_COMMIT        0x414u
#define MEL_REG_PROF_STATUS(slot)  (0x440u + 4u * (uint32_t)(slot))

#define MEL_PROF_SLOT_MASK         0x00000007u
#define MEL_PROF_PARAM0_DIM128     (1u << 0)
#define MEL_PROF_PARAM0_FMAP_MASK  0x0000000Cu
#define MEL_PROF_PARAM0_FMAP_SHIFT 2
#define MEL_PROF_PARAM0_GATE_MASK  0x00000030u
#define MEL_PROF_PARAM0_GATE_SHIFT 4
#define MEL_PROF_PARAM0_NORMALIZE  (1u << 6)
#define MEL_PROF_PARAM0_ROUND_TZ   (1u << 7)
#define MEL_PROF_PARAM0_FP8_IN     (1u << 8)
#define MEL_PROF_PARAM0_FP8_OUT    (1u << 9)

/* E4M3 (E4M3FN) */
#define MEL_E4M3_MAX_FINITE        0x7Eu
#define MEL_E4M3_NAN               0x7Fu
#define MEL_PROF_TABLE_INDEX_MASK  0x000000FFu
#define MEL_PROF_TABLE_WORDS       192u

#define MEL_FMAP_IDENTITY          0u
#define MEL_FMAP_RELU              1u
#define MEL_FMAP_ELU1              2u
#define MEL_FMAP_QUAD              3u
#define MEL_GATE_NONE              0u
#define MEL_GATE_SCALAR            1u
#define MEL_GATE_VECTOR            2u

#define MEL_PROF_STATUS_VERSION_MASK    0x0000FFFFu
#define MEL_PROF_STATUS_PENDING         (1u << 16)
#define MEL_PROF_STATUS_SUPERSEDED_MASK 0x00F00000u
#define MEL_PROF_STATUS_SUPERSEDED_SHIFT 20
#define MEL_PROF_STATUS_OLD_COUNT_MASK  0xFF000000u
#define MEL_PROF_STATUS_OLD_COUNT_SHIFT 24

#endif
