// =============================================================================
// fhc_ru_regs.h : RU register offsets, fields and reset values
// =============================================================================

#ifndef FHC_RU_REGS_H
#define FHC_RU_REGS_H

// =============================================================================
// Sizes
// =============================================================================

#define FHC_RU_MAX_SOURCES                 4u
#define FHC_RU_METHODS                     8u
#define FHC_RU_DL_COUNTERS                 9u
#define FHC_RU_UL_COUNTERS                 5u
#define FHC_RU_SOURCE_COUNTERS             6u
#define FHC_RU_COUNTER_STRIDE              0x4u
#define FHC_RU_SOURCE_STRIDE               0x20u

// =============================================================================
// Offsets from the block base
// =============================================================================

#define FHC_RU_ID_OFFSET                   0x000u
#define FHC_RU_VERSION_OFFSET              0x004u
#define FHC_RU_CTRL_OFFSET                 0x008u
#define FHC_RU_STATUS_OFFSET               0x00Cu
#define FHC_RU_IRQ_ENABLE_OFFSET           0x010u
#define FHC_RU_CONFIG_OFFSET               0x014u

// Downlink counters
#define FHC_RU_DL_SECTIONS_OFFSET          0x100u
#define FHC_RU_DL_FILL_OFFSET              0x104u
#define FHC_RU_DL_BAD_HEADER_OFFSET        0x108u
#define FHC_RU_DL_BAD_RECORD_OFFSET        0x10Cu
#define FHC_RU_DL_SHORT_OFFSET             0x110u
#define FHC_RU_DL_LONG_OFFSET              0x114u
#define FHC_RU_DL_TKEEP_OFFSET             0x118u
#define FHC_RU_DL_SEQ_GAP_OFFSET           0x11Cu
#define FHC_RU_DL_SATURATED_OFFSET         0x120u
#define FHC_RU_DL_METHOD_BASE              0x140u

// Uplink counters
#define FHC_RU_UL_SECTIONS_OFFSET          0x200u
#define FHC_RU_UL_BEATS_OFFSET             0x204u
#define FHC_RU_UL_INVALID_OFFSET           0x208u
#define FHC_RU_UL_ZERO_SECTIONS_OFFSET     0x20Cu
#define FHC_RU_UL_SATURATED_OFFSET         0x210u
#define FHC_RU_SOURCE_BASE                 0x240u

// Counters of one source, from its base
#define FHC_RU_UL_LOST_INDEX               0u
#define FHC_RU_UL_STALE_INDEX              1u
#define FHC_RU_UL_UNMARKED_INDEX           2u
#define FHC_RU_UL_LATE_INDEX               3u
#define FHC_RU_UL_SHORT_INDEX              4u
#define FHC_RU_UL_LONG_INDEX               5u

// Records of method code m, 0 to FHC_RU_METHODS - 1
#define FHC_RU_DL_METHOD_OFFSET(m)         (FHC_RU_DL_METHOD_BASE + FHC_RU_COUNTER_STRIDE * (unsigned)(m))

// Counter n of source s. Sources at or above CONFIG.SOURCES are unmapped.
#define FHC_RU_SOURCE_OFFSET(s, n)         (FHC_RU_SOURCE_BASE + FHC_RU_SOURCE_STRIDE * (unsigned)(s) \
                                            + FHC_RU_COUNTER_STRIDE * (unsigned)(n))
#define FHC_RU_UL_LOST_OFFSET(s)           FHC_RU_SOURCE_OFFSET(s, FHC_RU_UL_LOST_INDEX)
#define FHC_RU_UL_STALE_OFFSET(s)          FHC_RU_SOURCE_OFFSET(s, FHC_RU_UL_STALE_INDEX)
#define FHC_RU_UL_UNMARKED_OFFSET(s)       FHC_RU_SOURCE_OFFSET(s, FHC_RU_UL_UNMARKED_INDEX)
#define FHC_RU_UL_LATE_OFFSET(s)           FHC_RU_SOURCE_OFFSET(s, FHC_RU_UL_LATE_INDEX)
#define FHC_RU_UL_SHORT_OFFSET(s)          FHC_RU_SOURCE_OFFSET(s, FHC_RU_UL_SHORT_INDEX)
#define FHC_RU_UL_LONG_OFFSET(s)           FHC_RU_SOURCE_OFFSET(s, FHC_RU_UL_LONG_INDEX)

// Addresses from a base address
#define FHC_RU_ADDR(base, offset)          ((base) + (offset))

// =============================================================================
// Constant registers
// =============================================================================

#define FHC_RU_ID_VALUE                    0x52554331u
#define FHC_RU_VERSION_VALUE               0x00010000u

// =============================================================================
// CTRL
// =============================================================================

// STATS_CLEAR acts when written with 1 and reads as 0
#define FHC_RU_CTRL_DL_ENABLE_SHIFT        0u
#define FHC_RU_CTRL_DL_ENABLE_MASK         0x00000001u
#define FHC_RU_CTRL_UL_ENABLE_SHIFT        1u
#define FHC_RU_CTRL_UL_ENABLE_MASK         0x00000002u
#define FHC_RU_CTRL_STATS_CLEAR_SHIFT      2u
#define FHC_RU_CTRL_STATS_CLEAR_MASK       0x00000004u
#define FHC_RU_CTRL_WINDOW_SHIFT           16u
#define FHC_RU_CTRL_WINDOW_MASK            0xFFFF0000u

// =============================================================================
// STATUS and IRQ_ENABLE
// =============================================================================

// Bits 1:0 follow the paths. Bits 24:16 and 14:8 are sticky and cleared by
// writing 1, and bit 15 reads as 0.
#define FHC_RU_STATUS_DL_IDLE_SHIFT        0u
#define FHC_RU_STATUS_DL_IDLE_MASK         0x00000001u
#define FHC_RU_STATUS_UL_IDLE_SHIFT        1u
#define FHC_RU_STATUS_UL_IDLE_MASK         0x00000002u
#define FHC_RU_STATUS_BAD_HEADER_SHIFT     8u
#define FHC_RU_STATUS_BAD_HEADER_MASK      0x00000100u
#define FHC_RU_STATUS_BAD_RECORD_SHIFT     9u
#define FHC_RU_STATUS_BAD_RECORD_MASK      0x00000200u
#define FHC_RU_STATUS_DL_SHORT_SHIFT       10u
#define FHC_RU_STATUS_DL_SHORT_MASK        0x00000400u
#define FHC_RU_STATUS_DL_LONG_SHIFT        11u
#define FHC_RU_STATUS_DL_LONG_MASK         0x00000800u
#define FHC_RU_STATUS_TKEEP_SHIFT          12u
#define FHC_RU_STATUS_TKEEP_MASK           0x00001000u
#define FHC_RU_STATUS_SEQ_GAP_SHIFT        13u
#define FHC_RU_STATUS_SEQ_GAP_MASK         0x00002000u
#define FHC_RU_STATUS_DL_SATURATED_SHIFT   14u
#define FHC_RU_STATUS_DL_SATURATED_MASK    0x00004000u
#define FHC_RU_STATUS_UL_INVALID_SHIFT     16u
#define FHC_RU_STATUS_UL_INVALID_MASK      0x00010000u
#define FHC_RU_STATUS_LOST_SHIFT           17u
#define FHC_RU_STATUS_LOST_MASK            0x00020000u
#define FHC_RU_STATUS_STALE_SHIFT          18u
#define FHC_RU_STATUS_STALE_MASK           0x00040000u
#define FHC_RU_STATUS_UNMARKED_SHIFT       19u
#define FHC_RU_STATUS_UNMARKED_MASK        0x00080000u
#define FHC_RU_STATUS_LATE_SHIFT           20u
#define FHC_RU_STATUS_LATE_MASK            0x00100000u
#define FHC_RU_STATUS_UL_SHORT_SHIFT       21u
#define FHC_RU_STATUS_UL_SHORT_MASK        0x00200000u
#define FHC_RU_STATUS_UL_LONG_SHIFT        22u
#define FHC_RU_STATUS_UL_LONG_MASK         0x00400000u
#define FHC_RU_STATUS_ZERO_SECTION_SHIFT   23u
#define FHC_RU_STATUS_ZERO_SECTION_MASK    0x00800000u
#define FHC_RU_STATUS_UL_SATURATED_SHIFT   24u
#define FHC_RU_STATUS_UL_SATURATED_MASK    0x01000000u
#define FHC_RU_STATUS_EVENTS_SHIFT         8u
#define FHC_RU_STATUS_EVENTS_MASK          0x01FF7F00u

#define FHC_RU_IRQ_ENABLE_SHIFT            8u
#define FHC_RU_IRQ_ENABLE_MASK             0x01FFFF00u

// =============================================================================
// CONFIG
// =============================================================================

#define FHC_RU_CONFIG_SOURCES_SHIFT        0u
#define FHC_RU_CONFIG_SOURCES_MASK         0x0000000Fu
#define FHC_RU_CONFIG_FIFO_DEPTH_SHIFT     4u
#define FHC_RU_CONFIG_FIFO_DEPTH_MASK      0x0000FFF0u
#define FHC_RU_CONFIG_DESC_DEPTH_SHIFT     16u
#define FHC_RU_CONFIG_DESC_DEPTH_MASK      0x00FF0000u

// =============================================================================
// Counters
// =============================================================================

// The shipped build has 32-bit counters. A build with narrower ones reads
// them zero-extended, and they wrap at that width.
#define FHC_RU_COUNTER_SHIFT               0u
#define FHC_RU_COUNTER_MASK                0xFFFFFFFFu

// =============================================================================
// Reset values
// =============================================================================

// The values of the default configuration. A block built with another
// configuration resets CTRL to its enable and window fields and reads its
// own sizes in CONFIG.
#define FHC_RU_CTRL_RESET                  0x02000003u
#define FHC_RU_STATUS_RESET                0x00000003u
#define FHC_RU_IRQ_ENABLE_RESET            0x00000000u
#define FHC_RU_CONFIG_RESET                0x00080804u
#define FHC_RU_COUNTER_RESET               0x00000000u

#endif
