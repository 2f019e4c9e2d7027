// =============================================================================
// fhc_bfw_regs.h : applicator register offsets, fields and reset values
// =============================================================================

#ifndef FHC_BFW_REGS_H
#define FHC_BFW_REGS_H

// =============================================================================
// Sizes
// =============================================================================

#define FHC_BFW_COUNTERS                     14u
#define FHC_BFW_COUNTER_STRIDE               0x4u

// =============================================================================
// Offsets from the block base
// =============================================================================

#define FHC_BFW_ID_OFFSET                    0x000u
#define FHC_BFW_VERSION_OFFSET               0x004u
#define FHC_BFW_CTRL_OFFSET                  0x008u
#define FHC_BFW_STATUS_OFFSET                0x00Cu
#define FHC_BFW_IRQ_ENABLE_OFFSET            0x010u
#define FHC_BFW_CONFIG_OFFSET                0x014u
#define FHC_BFW_SECTIONS_OFFSET              0x020u
#define FHC_BFW_PRBS_OFFSET                  0x024u
#define FHC_BFW_BEATS_OFFSET                 0x028u
#define FHC_BFW_SATURATED_OFFSET             0x02Cu
#define FHC_BFW_DROPPED_OFFSET               0x030u
#define FHC_BFW_INVALID_OFFSET               0x034u
#define FHC_BFW_SHORT_OFFSET                 0x038u
#define FHC_BFW_LONG_OFFSET                  0x03Cu
#define FHC_BFW_ORPHAN_DESC_OFFSET           0x040u
#define FHC_BFW_ORPHAN_SEC_OFFSET            0x044u
#define FHC_BFW_UNMARKED_OFFSET              0x048u
#define FHC_BFW_UNLOADED_OFFSET              0x04Cu
#define FHC_BFW_WEIGHTS_WRITTEN_OFFSET       0x050u
#define FHC_BFW_WEIGHTS_DISCARDED_OFFSET     0x054u

// Counter n, 0 to FHC_BFW_COUNTERS - 1, in the order above
#define FHC_BFW_COUNTER_OFFSET(n)            (FHC_BFW_SECTIONS_OFFSET + FHC_BFW_COUNTER_STRIDE * (unsigned)(n))

// Addresses from a base address
#define FHC_BFW_ADDR(base,                   offset)         ((base) + (offset))

// =============================================================================
// Constant registers
// =============================================================================

#define FHC_BFW_ID_VALUE                     0x42465731u
#define FHC_BFW_VERSION_VALUE                0x00010000u

// =============================================================================
// CTRL
// =============================================================================

// CLEAR_BEAMS and STATS_CLEAR act when written with 1 and read as 0
#define FHC_BFW_CTRL_ENABLE_SHIFT            0u
#define FHC_BFW_CTRL_ENABLE_MASK             0x00000001u
#define FHC_BFW_CTRL_CLEAR_BEAMS_SHIFT       1u
#define FHC_BFW_CTRL_CLEAR_BEAMS_MASK        0x00000002u
#define FHC_BFW_CTRL_STATS_CLEAR_SHIFT       2u
#define FHC_BFW_CTRL_STATS_CLEAR_MASK        0x00000004u

// =============================================================================
// STATUS and IRQ_ENABLE
// =============================================================================

// Bits 17:8 are sticky and cleared by writing 1. IRQ_ENABLE uses the same
// bit positions.
#define FHC_BFW_STATUS_IDLE_SHIFT            0u
#define FHC_BFW_STATUS_IDLE_MASK             0x00000001u
#define FHC_BFW_STATUS_DROPPED_SHIFT         8u
#define FHC_BFW_STATUS_DROPPED_MASK          0x00000100u
#define FHC_BFW_STATUS_INVALID_SHIFT         9u
#define FHC_BFW_STATUS_INVALID_MASK          0x00000200u
#define FHC_BFW_STATUS_SHORT_SHIFT           10u
#define FHC_BFW_STATUS_SHORT_MASK            0x00000400u
#define FHC_BFW_STATUS_LONG_SHIFT            11u
#define FHC_BFW_STATUS_LONG_MASK             0x00000800u
#define FHC_BFW_STATUS_UNMARKED_SHIFT        12u
#define FHC_BFW_STATUS_UNMARKED_MASK         0x00001000u
#define FHC_BFW_STATUS_ORPHAN_DESC_SHIFT     13u
#define FHC_BFW_STATUS_ORPHAN_DESC_MASK      0x00002000u
#define FHC_BFW_STATUS_ORPHAN_SEC_SHIFT      14u
#define FHC_BFW_STATUS_ORPHAN_SEC_MASK       0x00004000u
#define FHC_BFW_STATUS_UNLOADED_SHIFT        15u
#define FHC_BFW_STATUS_UNLOADED_MASK         0x00008000u
#define FHC_BFW_STATUS_WEIGHT_DISCARD_SHIFT  16u
#define FHC_BFW_STATUS_WEIGHT_DISCARD_MASK   0x00010000u
#define FHC_BFW_STATUS_SATURATED_SHIFT       17u
#define FHC_BFW_STATUS_SATURATED_MASK        0x00020000u
#define FHC_BFW_STATUS_EVENTS_SHIFT          8u
#define FHC_BFW_STATUS_EVENTS_MASK           0x0003FF00u

#define FHC_BFW_IRQ_ENABLE_SHIFT             8u
#define FHC_BFW_IRQ_ENABLE_MASK              0x0003FF00u

// =============================================================================
// CONFIG
// =============================================================================

#define FHC_BFW_CONFIG_ANTENNAS_SHIFT        0u
#define FHC_BFW_CONFIG_ANTENNAS_MASK         0x000000FFu
#define FHC_BFW_CONFIG_LAYERS_SHIFT          8u
#define FHC_BFW_CONFIG_LAYERS_MASK           0x0000FF00u
#define FHC_BFW_CONFIG_BEAMS_SHIFT           16u
#define FHC_BFW_CONFIG_BEAMS_MASK            0xFFFF0000u

// =============================================================================
// Counters
// =============================================================================

// The shipped build has 32-bit counters. A build with narrower ones reads
// them zero-extended, and they wrap at that width.
#define FHC_BFW_COUNTER_SHIFT                0u
#define FHC_BFW_COUNTER_MASK                 0xFFFFFFFFu

// =============================================================================
// Reset values
// =============================================================================

// The values of the default configuration. A block built with another
// configuration resets CTRL.ENABLE to its enable_reset field and reads its
// own sizes in CONFIG.
#define FHC_BFW_CTRL_RESET                   0x00000001u
#define FHC_BFW_STATUS_RESET                 0x00000001u
#define FHC_BFW_IRQ_ENABLE_RESET             0x00000000u
#define FHC_BFW_CONFIG_RESET                 0x01001040u
#define FHC_BFW_COUNTER_RESET                0x00000000u

#endif
