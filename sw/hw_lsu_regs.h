/* =============================================================================
 * hw_lsu_regs.h : Headway-LSU register offsets and fields
 * ============================================================================= */

#ifndef HW_LSU_REGS_H
#define HW_LSU_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */

/* Every register is 64 bits wide and addressed by byte. Bits without a
 * field below read as zero and ignore writes. */
#define HW_LSU_REG_CTRL             0x00u
#define HW_LSU_REG_STATUS           0x08u
#define HW_LSU_REG_CNT_LOADS        0x10u
#define HW_LSU_REG_CNT_STORES       0x18u
#define HW_LSU_REG_CNT_FORWARDS     0x20u
#define HW_LSU_REG_CNT_MISSES       0x28u
#define HW_LSU_REG_CNT_PRED_WAITS   0x30u
#define HW_LSU_REG_CNT_FALSE_WAITS  0x38u
#define HW_LSU_REG_CNT_VIOLATIONS   0x40u
#define HW_LSU_REG_CNT_INV_SQUASH   0x48u
#define HW_LSU_REG_CNT_REPLAY_BASE  0x80u

/* Replay counter of one wait reason, HW_LSU_WAIT_DEP to HW_LSU_WAIT_HEAD */
#define HW_LSU_REG_CNT_REPLAY(reason) (HW_LSU_REG_CNT_REPLAY_BASE + 8u * (unsigned)(reason))

/* =============================================================================
 * CTRL fields
 * ============================================================================= */

#define HW_LSU_CTRL_MODE_SHIFT      0
#define HW_LSU_CTRL_MODE_MASK       (0x3ULL << HW_LSU_CTRL_MODE_SHIFT)
#define HW_LSU_CTRL_PERIOD_SHIFT    32
#define HW_LSU_CTRL_PERIOD_MASK     (0xffffffffULL << HW_LSU_CTRL_PERIOD_SHIFT)

/* Predictor modes, a write of 3 leaves the mode unchanged */
#define HW_LSU_MODE_STORE_SET       0u
#define HW_LSU_MODE_CONSERVATIVE    1u
#define HW_LSU_MODE_SPECULATIVE     2u

/* =============================================================================
 * STATUS fields
 * ============================================================================= */

#define HW_LSU_STATUS_LQ_SHIFT      0
#define HW_LSU_STATUS_LQ_MASK       (0xffULL << HW_LSU_STATUS_LQ_SHIFT)
#define HW_LSU_STATUS_SQ_SHIFT      8
#define HW_LSU_STATUS_SQ_MASK       (0xffULL << HW_LSU_STATUS_SQ_SHIFT)
#define HW_LSU_STATUS_CSB_SHIFT     16
#define HW_LSU_STATUS_CSB_MASK      (0xffULL << HW_LSU_STATUS_CSB_SHIFT)
#define HW_LSU_STATUS_ONLINE_SHIFT  24
#define HW_LSU_STATUS_ONLINE_MASK   (0x1ULL << HW_LSU_STATUS_ONLINE_SHIFT)
#define HW_LSU_STATUS_BUILD_SHIFT   25
#define HW_LSU_STATUS_BUILD_MASK    (0x1ULL << HW_LSU_STATUS_BUILD_SHIFT)

/* Build values */
#define HW_LSU_BUILD_RVWMO          0u
#define HW_LSU_BUILD_RVTSO          1u

/* =============================================================================
 * Wait reasons
 * ============================================================================= */

#define HW_LSU_WAIT_DEP             1u
#define HW_LSU_WAIT_ADDR            2u
#define HW_LSU_WAIT_DATA            3u
#define HW_LSU_WAIT_SQ              4u
#define HW_LSU_WAIT_CSB             5u
#define HW_LSU_WAIT_BARRIER         6u
#define HW_LSU_WAIT_TLB             7u
#define HW_LSU_WAIT_MSHR            8u
#define HW_LSU_WAIT_MISS            9u
#define HW_LSU_WAIT_HEAD            10u

#endif /* HW_LSU_REGS_H */
