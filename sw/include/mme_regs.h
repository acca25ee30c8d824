/* ============================================================================
 * mme_regs.h : Moab-ME registers and memory layouts
 * ============================================================================ */

#ifndef MME_REGS_H
#define MME_REGS_H

#include <stdint.h>

/* ==========================================================================
 * Block
 * ========================================================================== */

#define MME_NUM_SESSIONS        32u
#define MME_NUM_WINDOWS         4u
#define MME_COST_ENTRIES        16u
#define MME_NUM_PARTS           85u
#define MME_NUM_PARTS_RECT      169u
#define MME_QUANTUM_MAX         8u

#define MME_ID_VALUE            0x4D4D4531u
#define MME_VERSION_VALUE       0x00010000u

/* ==========================================================================
 * Address map
 * ========================================================================== */

#define MME_GLOBAL_BASE         0x0000u
#define MME_SESSION_BASE0       0x1000u
#define MME_SESSION_STRIDE      0x0100u
#define MME_SESSION_BASE(s)     (MME_SESSION_BASE0 + MME_SESSION_STRIDE * (uint32_t)(s))
#define MME_SESSION_REG(s, off) (MME_SESSION_BASE(s) + (uint32_t)(off))

/* ==========================================================================
 * Global registers
 * ========================================================================== */

#define MME_ID                  0x00u
#define MME_VERSION             0x04u
#define MME_CTRL                0x08u
#define MME_STATUS              0x0Cu
#define MME_OUT_MIN             0x10u
#define MME_IRQ_STATUS          0x14u
#define MME_PERF_SB             0x18u
#define MME_PERF_CYCLES         0x1Cu

/* CTRL */
#define MME_CTRL_ENABLE_SHIFT   0u
#define MME_CTRL_ENABLE_MASK    0x00000001u
#define MME_CTRL_QUIESCE_SHIFT  1u
#define MME_CTRL_QUIESCE_MASK   0x00000002u

/* STATUS */
#define MME_STATUS_IDLE_SHIFT   0u
#define MME_STATUS_IDLE_MASK    0x00000001u

/* OUT_MIN */
#define MME_OUT_MIN_SHIFT       0u
#define MME_OUT_MIN_MASK        0x0000007Fu
#define MME_OUT_MIN_RESET       32u

/* ==========================================================================
 * Session registers, offsets within a session block
 * ========================================================================== */

#define MME_S_SCHED             0x00u
#define MME_S_LIVE_CAP          0x04u
#define MME_S_BW_RATE           0x08u
#define MME_S_BW_DEPTH          0x0Cu
#define MME_S_OUT_LIMIT         0x10u
#define MME_S_DESC_BASE_LO      0x20u
#define MME_S_DESC_BASE_HI      0x24u
#define MME_S_CPL_BASE_LO       0x28u
#define MME_S_CPL_BASE_HI       0x2Cu
#define MME_S_RING_LOG2         0x30u
#define MME_S_DOORBELL          0x34u
#define MME_S_HEAD              0x38u
#define MME_S_CPL_COUNT         0x3Cu
#define MME_S_WIN_BASE_LO(n)    (0x40u + 0x10u * (uint32_t)(n))
#define MME_S_WIN_BASE_HI(n)    (0x44u + 0x10u * (uint32_t)(n))
#define MME_S_WIN_LIMIT_LO(n)   (0x48u + 0x10u * (uint32_t)(n))
#define MME_S_WIN_LIMIT_HI(n)   (0x4Cu + 0x10u * (uint32_t)(n))
#define MME_S_COST(m)           (0x80u + 0x04u * (uint32_t)(m))
#define MME_S_CMD               0xC0u
#define MME_S_STATUS            0xC4u
#define MME_S_IRQ_ENABLE        0xC8u
#define MME_S_IRQ_PENDING       0xCCu

/* SCHED */
#define MME_SCHED_CLASS_SHIFT       0u
#define MME_SCHED_CLASS_MASK        0x00000001u
#define MME_SCHED_PRIORITY_SHIFT    4u
#define MME_SCHED_PRIORITY_MASK     0x000000F0u
#define MME_SCHED_WEIGHT_SHIFT      8u
#define MME_SCHED_WEIGHT_MASK       0x0000FF00u
#define MME_SCHED_RESET             0x00000100u

#define MME_CLASS_VOD               0u
#define MME_CLASS_LIVE              1u

/* LIVE_CAP */
#define MME_LIVE_CAP_CAP_SHIFT      0u
#define MME_LIVE_CAP_CAP_MASK       0x000000FFu
#define MME_LIVE_CAP_DEPTH_SHIFT    8u
#define MME_LIVE_CAP_DEPTH_MASK     0x00000F00u
#define MME_LIVE_CAP_RESET          0x00000840u

/* BW_RATE is 4.12 fixed point in beats per cycle */
#define MME_BW_RATE_SHIFT           0u
#define MME_BW_RATE_MASK            0x0000FFFFu
#define MME_BW_RATE_FRAC_BITS       12u
#define MME_BW_DEPTH_SHIFT          0u
#define MME_BW_DEPTH_MASK           0x000FFFFFu
#define MME_BW_DEPTH_RESET          0x000FFFFFu

/* beats charged at grant */
#define MME_BW_BEATS_PER_SB         968u
#define MME_BW_BEATS_REFILL         2016u

/* OUT_LIMIT */
#define MME_OUT_LIMIT_SHIFT         0u
#define MME_OUT_LIMIT_MASK          0x0000007Fu
#define MME_OUT_LIMIT_RESET         64u

/* ring bases */
#define MME_DESC_BASE_LO_MASK       0xFFFFFFC0u
#define MME_CPL_BASE_LO_MASK        0xFFFFFFE0u
#define MME_BASE_HI_MASK            0x000000FFu

/* RING_LOG2 */
#define MME_RING_LOG2_SHIFT         0u
#define MME_RING_LOG2_MASK          0x0000000Fu
#define MME_RING_LOG2_MIN           1u
#define MME_RING_LOG2_MAX           10u

/* DOORBELL, HEAD, CPL_COUNT */
#define MME_RING_COUNT_MASK         0x0000FFFFu

/* WINn_BASE_HI and WINn_LIMIT_HI */
#define MME_WIN_LO_MASK             0xFFFFFFC0u
#define MME_WIN_HI_ADDR_SHIFT       0u
#define MME_WIN_HI_ADDR_MASK        0x000000FFu
#define MME_WIN_HI_READ_EN_SHIFT    8u
#define MME_WIN_HI_READ_EN_MASK     0x00000100u
#define MME_WIN_HI_WRITE_EN_SHIFT   9u
#define MME_WIN_HI_WRITE_EN_MASK    0x00000200u
#define MME_WIN_BLOCK_BYTES         64u

/* cost table entry i lives in COST(i / 4) */
#define MME_COST_REG(i)             ((uint32_t)(i) >> 2)
#define MME_COST_SHIFT(i)           (8u * ((uint32_t)(i) & 3u))
#define MME_COST_MASK(i)            (0xFFu << MME_COST_SHIFT(i))

/* CMD, one bit per write */
#define MME_CMD_ABORT               0x00000001u
#define MME_CMD_RESET               0x00000002u
#define MME_CMD_RESUME              0x00000004u

/* session STATUS */
#define MME_S_STATUS_STATE_SHIFT    0u
#define MME_S_STATUS_STATE_MASK     0x00000003u
#define MME_S_STATUS_ERROR_SHIFT    8u
#define MME_S_STATUS_ERROR_MASK     0x00000F00u

#define MME_STATE_IDLE              0u
#define MME_STATE_RUNNING           1u
#define MME_STATE_HALTED            2u
#define MME_STATE_RESETTING         3u

/* IRQ_ENABLE and IRQ_PENDING */
#define MME_IRQ_COMPLETION          0x00000001u
#define MME_IRQ_ERROR               0x00000002u

/* ==========================================================================
 * Error codes
 * ========================================================================== */

#define MME_ERR_OK                  0u
#define MME_ERR_BAD_DESCRIPTOR      1u
#define MME_ERR_WINDOW_FAULT        2u
#define MME_ERR_READ_ERROR          3u
#define MME_ERR_WRITE_ERROR         4u
#define MME_ERR_ABORTED             5u
#define MME_ERR_FLUSHED             6u

/* ==========================================================================
 * Descriptor
 * ========================================================================== */

#define MME_DESC_BYTES              64u
#define MME_DESC_MAGIC              0x4Du

struct mme_desc {
    uint32_t control;          /* word 0 */
    uint32_t size;             /* word 1 */
    uint32_t range;            /* word 2 */
    uint32_t stride;           /* word 3 */
    uint32_t avg_stride;       /* word 4 */
    uint32_t addr_hi;          /* word 5 */
    uint32_t src_addr_lo;      /* word 6 */
    uint32_t ref_addr_lo;      /* word 7 */
    uint32_t src_avg_addr_lo;  /* word 8 */
    uint32_t ref_avg_addr_lo;  /* word 9 */
    uint32_t record_addr_lo;   /* word 10 */
    uint32_t record_addr_hi;   /* word 11 */
    uint32_t reserved[3];      /* words 12 to 14 */
    uint32_t tag;              /* word 15 */
};

/* word 0 */
#define MME_DESC_SEARCH_EN_SHIFT        0u
#define MME_DESC_SEARCH_EN_MASK         0x00000001u
#define MME_DESC_AVG_WRITEBACK_SHIFT    1u
#define MME_DESC_AVG_WRITEBACK_MASK     0x00000002u
#define MME_DESC_QUARTER_STOP_SHIFT     2u
#define MME_DESC_QUARTER_STOP_MASK      0x00000004u
#define MME_DESC_FAMILY_SHIFT           3u
#define MME_DESC_FAMILY_MASK            0x00000018u
#define MME_DESC_BD10_SHIFT             5u
#define MME_DESC_BD10_MASK              0x00000020u
#define MME_DESC_RECT_SHIFT             6u
#define MME_DESC_RECT_MASK              0x00000040u
#define MME_DESC_CONTROL_RSVD_MASK      0x00FFFF80u
#define MME_DESC_MAGIC_SHIFT            24u
#define MME_DESC_MAGIC_MASK             0xFF000000u

#define MME_FAMILY_REGULAR              0u
#define MME_FAMILY_SHARP                1u
#define MME_FAMILY_SMOOTH               2u
#define MME_FAMILY_BILINEAR             3u

/* word 1 */
#define MME_DESC_WIDTH_SHIFT            0u
#define MME_DESC_WIDTH_MASK             0x0000FFFFu
#define MME_DESC_HEIGHT_SHIFT           16u
#define MME_DESC_HEIGHT_MASK            0xFFFF0000u

/* word 2 */
#define MME_DESC_RANGE_X_SHIFT          0u
#define MME_DESC_RANGE_X_MASK           0x000000FFu
#define MME_DESC_RANGE_Y_SHIFT          8u
#define MME_DESC_RANGE_Y_MASK           0x0000FF00u
#define MME_DESC_LAMBDA_SHIFT           16u
#define MME_DESC_LAMBDA_MASK            0xFFFF0000u

/* word 3 */
#define MME_DESC_SRC_STRIDE_SHIFT       0u
#define MME_DESC_SRC_STRIDE_MASK        0x0000FFFFu
#define MME_DESC_REF_STRIDE_SHIFT       16u
#define MME_DESC_REF_STRIDE_MASK        0xFFFF0000u

/* word 4 */
#define MME_DESC_AVG_STRIDE_SHIFT       0u
#define MME_DESC_AVG_STRIDE_MASK        0x0000FFFFu
#define MME_DESC_AVG_STRIDE_RSVD_MASK   0xFFFF0000u

/* word 5, address bits [39:32] */
#define MME_DESC_SRC_ADDR_HI_SHIFT      0u
#define MME_DESC_SRC_ADDR_HI_MASK       0x000000FFu
#define MME_DESC_REF_ADDR_HI_SHIFT      8u
#define MME_DESC_REF_ADDR_HI_MASK       0x0000FF00u
#define MME_DESC_SRC_AVG_ADDR_HI_SHIFT  16u
#define MME_DESC_SRC_AVG_ADDR_HI_MASK   0x00FF0000u
#define MME_DESC_REF_AVG_ADDR_HI_SHIFT  24u
#define MME_DESC_REF_AVG_ADDR_HI_MASK   0xFF000000u

/* word 11 */
#define MME_DESC_RECORD_ADDR_HI_SHIFT   0u
#define MME_DESC_RECORD_ADDR_HI_MASK    0x000000FFu
#define MME_DESC_RECORD_HI_RSVD_MASK    0xFFFFFF00u

/* validation limits */
#define MME_DESC_DIM_MIN                16u
#define MME_DESC_WIDTH_MAX              4096u
#define MME_DESC_HEIGHT_MAX             2304u
#define MME_DESC_RANGE_X_MAX            64u
#define MME_DESC_RANGE_Y_MAX            32u
#define MME_DESC_ALIGN_MASK             0x1Fu

/* ==========================================================================
 * SB record
 * ========================================================================== */

#define MME_SB_SIZE                 64u
#define MME_RECORD_BYTES            768u
#define MME_RECORD_RECT_BYTES       1408u
#define MME_RECORD_PART_OFFSET      32u

/* record of a job with RECT clear */
struct mme_sb_record {
    uint16_t sb_x;
    uint16_t sb_y;
    uint32_t tag;
    uint8_t  reserved0[24];
    uint64_t part[MME_NUM_PARTS];
    uint8_t  reserved1[56];
};

/* record of a job with RECT set, squares first, then rectangles */
struct mme_sb_record_rect {
    uint16_t sb_x;
    uint16_t sb_y;
    uint32_t tag;
    uint8_t  reserved0[24];
    uint64_t part[MME_NUM_PARTS_RECT];
    uint8_t  reserved1[24];
};

/* partition entry */
#define MME_PART_MV_X_SHIFT         0u
#define MME_PART_MV_X_MASK          0x000000000000FFFFull
#define MME_PART_MV_Y_SHIFT         16u
#define MME_PART_MV_Y_MASK          0x00000000FFFF0000ull
#define MME_PART_SAD_SHIFT          32u
#define MME_PART_SAD_MASK           0x003FFFFF00000000ull
#define MME_PART_VALID_SHIFT        63u
#define MME_PART_VALID_MASK         0x8000000000000000ull

#define MME_PART_MV_X(e)            ((int16_t)(uint16_t)((e) & MME_PART_MV_X_MASK))
#define MME_PART_MV_Y(e)            ((int16_t)(uint16_t)(((e) & MME_PART_MV_Y_MASK) >> MME_PART_MV_Y_SHIFT))
#define MME_PART_SAD(e)             ((uint32_t)(((e) & MME_PART_SAD_MASK) >> MME_PART_SAD_SHIFT))
#define MME_PART_VALID(e)           ((unsigned)(((e) & MME_PART_VALID_MASK) >> MME_PART_VALID_SHIFT))

/* first partition index of each size, raster order within a size */
#define MME_PART_64X64              0u
#define MME_PART_32X32              1u
#define MME_PART_16X16              5u
#define MME_PART_8X8                21u
#define MME_PART_64X32              85u
#define MME_PART_32X64              87u
#define MME_PART_32X16              89u
#define MME_PART_16X32              97u
#define MME_PART_16X8               105u
#define MME_PART_8X16               137u

/* ==========================================================================
 * Completion record
 * ========================================================================== */

#define MME_CPL_BYTES               32u

struct mme_completion {
    uint8_t  status;
    uint8_t  reserved0[3];
    uint32_t records;
    uint32_t tag;
    uint16_t index;
    uint8_t  reserved1[18];
};

/* ==========================================================================
 * Layout checks
 * ========================================================================== */

/* The structs match memory only on a little-endian host. */
typedef char mme_desc_size_check[(sizeof(struct mme_desc) == MME_DESC_BYTES) ? 1 : -1];
typedef char mme_record_size_check[(sizeof(struct mme_sb_record) == MME_RECORD_BYTES) ? 1 : -1];
typedef char mme_record_rect_size_check[(sizeof(struct mme_sb_record_rect) == MME_RECORD_RECT_BYTES) ? 1 : -1];
typedef char mme_completion_size_check[(sizeof(struct mme_completion) == MME_CPL_BYTES) ? 1 : -1];

#endif /* MME_REGS_H */
