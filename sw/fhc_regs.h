// =============================================================================
// fhc_regs.h : register offsets, fields and reset values
// =============================================================================

#ifndef FHC_REGS_H
#define FHC_REGS_H

// =============================================================================
// Sizes
// =============================================================================

#define FHC_NUM_STREAMS             16u
#define FHC_NUM_ERRORS              7u
#define FHC_NUM_STAT                5u

// =============================================================================
// Offsets from the block base
// =============================================================================

#define FHC_ID_OFFSET               0x000u
#define FHC_VERSION_OFFSET          0x004u
#define FHC_CTRL_OFFSET             0x008u
#define FHC_STATUS_OFFSET           0x00Cu
#define FHC_IRQ_ENABLE_OFFSET       0x010u

#define FHC_ERR_INVALID_OFFSET      0x020u
#define FHC_ERR_DISABLED_OFFSET     0x024u
#define FHC_ERR_SHORT_OFFSET        0x028u
#define FHC_ERR_LONG_OFFSET         0x02Cu
#define FHC_ERR_UNMARKED_OFFSET     0x030u
#define FHC_ERR_ORPHAN_DESC_OFFSET  0x034u
#define FHC_ERR_ORPHAN_SEC_OFFSET   0x038u

// Error counter e, in STATUS bit order (e = 0 is ERR_INVALID)
#define FHC_ERR_OFFSET(e)           (0x020u + 4u * (unsigned)(e))

// Stream n, 0 to 15
#define FHC_STREAM_CFG_OFFSET(n)    (0x040u + 4u * (unsigned)(n))

#define FHC_STAT_STRIDE             0x20u
#define FHC_STAT_OFFSET(n, c)       (0x100u + FHC_STAT_STRIDE * (unsigned)(n) + 4u * (unsigned)(c))
#define FHC_STAT_MOD_OFFSET(n)      FHC_STAT_OFFSET((n), FHC_STAT_MOD)
#define FHC_STAT_BFP_OFFSET(n)      FHC_STAT_OFFSET((n), FHC_STAT_BFP)
#define FHC_STAT_MULAW_OFFSET(n)    FHC_STAT_OFFSET((n), FHC_STAT_MULAW)
#define FHC_STAT_PASS_OFFSET(n)     FHC_STAT_OFFSET((n), FHC_STAT_PASS)
#define FHC_STAT_FALLBACK_OFFSET(n) FHC_STAT_OFFSET((n), FHC_STAT_FALLBACK)

// Statistics categories
#define FHC_STAT_MOD                0u
#define FHC_STAT_BFP                1u
#define FHC_STAT_MULAW              2u
#define FHC_STAT_PASS               3u
#define FHC_STAT_FALLBACK           4u

// Addresses from a base address
#define FHC_STREAM_CFG_ADDR(base, n)  ((base) + FHC_STREAM_CFG_OFFSET(n))
#define FHC_STAT_ADDR(base, n, c)     ((base) + FHC_STAT_OFFSET((n), (c)))
#define FHC_ERR_ADDR(base, e)         ((base) + FHC_ERR_OFFSET(e))

// =============================================================================
// Constant registers
// =============================================================================

#define FHC_ID_VALUE                0x46484331u
#define FHC_VERSION_VALUE           0x00010000u

// =============================================================================
// CTRL
// =============================================================================

#define FHC_CTRL_ENABLE_SHIFT        0u
#define FHC_CTRL_ENABLE_MASK         0x00000001u
#define FHC_CTRL_STATS_CLEAR_SHIFT   1u
#define FHC_CTRL_STATS_CLEAR_MASK    0x00000002u
#define FHC_CTRL_FLUSH_TIMEOUT_SHIFT 8u
#define FHC_CTRL_FLUSH_TIMEOUT_MASK  0x0000FF00u
#define FHC_CTRL_RESET               0x00000801u

// =============================================================================
// STATUS and IRQ_ENABLE
// =============================================================================

// IRQ_ENABLE uses the error bit positions of STATUS
#define FHC_STATUS_IDLE_SHIFT        0u
#define FHC_STATUS_IDLE_MASK         0x00000001u
#define FHC_STATUS_INVALID_SHIFT     8u
#define FHC_STATUS_INVALID_MASK      0x00000100u
#define FHC_STATUS_DISABLED_SHIFT    9u
#define FHC_STATUS_DISABLED_MASK     0x00000200u
#define FHC_STATUS_SHORT_SHIFT       10u
#define FHC_STATUS_SHORT_MASK        0x00000400u
#define FHC_STATUS_LONG_SHIFT        11u
#define FHC_STATUS_LONG_MASK         0x00000800u
#define FHC_STATUS_UNMARKED_SHIFT    12u
#define FHC_STATUS_UNMARKED_MASK     0x00001000u
#define FHC_STATUS_ORPHAN_DESC_SHIFT 13u
#define FHC_STATUS_ORPHAN_DESC_MASK  0x00002000u
#define FHC_STATUS_ORPHAN_SEC_SHIFT  14u
#define FHC_STATUS_ORPHAN_SEC_MASK   0x00004000u
#define FHC_STATUS_ERRORS_SHIFT      8u
#define FHC_STATUS_ERRORS_MASK       0x00007F00u
#define FHC_STATUS_RESET             0x00000001u

#define FHC_IRQ_ENABLE_SHIFT         8u
#define FHC_IRQ_ENABLE_MASK          0x00007F00u
#define FHC_IRQ_ENABLE_RESET         0x00000000u

// =============================================================================
// STREAM_CFG
// =============================================================================

#define FHC_STREAM_CFG_ENABLE_SHIFT  0u
#define FHC_STREAM_CFG_ENABLE_MASK   0x00000001u
#define FHC_STREAM_CFG_BUDGET_SHIFT  8u
#define FHC_STREAM_CFG_BUDGET_MASK   0x00001F00u
#define FHC_STREAM_CFG_RESET         0x00000C01u

// =============================================================================
// Counters
// =============================================================================

#define FHC_COUNTER_RESET            0x00000000u

#endif
