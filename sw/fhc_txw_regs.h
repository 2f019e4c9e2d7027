// =============================================================================
// fhc_txw_regs.h : scheduler register offsets, fields and reset values
// =============================================================================

#ifndef FHC_TXW_REGS_H
#define FHC_TXW_REGS_H

// =============================================================================
// Sizes
// =============================================================================

// Class registers exist for classes 0 to INFO.CLASSES - 1 only
#define FHC_TXW_MAX_CLASSES                4u
#define FHC_TXW_CLASS_STRIDE               0x20u

// =============================================================================
// Offsets from the block base
// =============================================================================

#define FHC_TXW_ID_OFFSET                  0x000u
#define FHC_TXW_VERSION_OFFSET             0x004u
#define FHC_TXW_CTRL_OFFSET                0x008u
#define FHC_TXW_STATUS_OFFSET              0x00Cu
#define FHC_TXW_IRQ_ENABLE_OFFSET          0x010u
#define FHC_TXW_PPS_DELAY_OFFSET           0x014u
#define FHC_TXW_FRAME_OFFSET_OFFSET        0x018u
#define FHC_TXW_PPS_TOLERANCE_OFFSET       0x01Cu
#define FHC_TXW_PPS_ERROR_OFFSET           0x020u
#define FHC_TXW_TIME_LO_OFFSET             0x024u
#define FHC_TXW_TIME_HI_OFFSET             0x028u
#define FHC_TXW_INFO_OFFSET                0x02Cu
#define FHC_TXW_DROP_INVALID_OFFSET        0x030u
#define FHC_TXW_DROP_ORDER_OFFSET          0x034u
#define FHC_TXW_DROP_UNLOCKED_OFFSET       0x038u

// Registers within the block of one class
#define FHC_TXW_CLASS_BASE                 0x100u
#define FHC_TXW_OPEN_ADVANCE               0x00u
#define FHC_TXW_CLOSE_ADVANCE              0x04u
#define FHC_TXW_CLASS_CFG                  0x08u
#define FHC_TXW_LEVEL                      0x0Cu
#define FHC_TXW_RELEASED                   0x10u
#define FHC_TXW_RELEASED_LATE              0x14u
#define FHC_TXW_DROPPED_LATE               0x18u
#define FHC_TXW_FLUSHED                    0x1Cu

// Class n, 0 to INFO.CLASSES - 1
#define FHC_TXW_CLASS_OFFSET(n, r)         (FHC_TXW_CLASS_BASE + FHC_TXW_CLASS_STRIDE * (unsigned)(n) + (unsigned)(r))
#define FHC_TXW_OPEN_ADVANCE_OFFSET(n)     FHC_TXW_CLASS_OFFSET((n), FHC_TXW_OPEN_ADVANCE)
#define FHC_TXW_CLOSE_ADVANCE_OFFSET(n)    FHC_TXW_CLASS_OFFSET((n), FHC_TXW_CLOSE_ADVANCE)
#define FHC_TXW_CLASS_CFG_OFFSET(n)        FHC_TXW_CLASS_OFFSET((n), FHC_TXW_CLASS_CFG)
#define FHC_TXW_LEVEL_OFFSET(n)            FHC_TXW_CLASS_OFFSET((n), FHC_TXW_LEVEL)
#define FHC_TXW_RELEASED_OFFSET(n)         FHC_TXW_CLASS_OFFSET((n), FHC_TXW_RELEASED)
#define FHC_TXW_RELEASED_LATE_OFFSET(n)    FHC_TXW_CLASS_OFFSET((n), FHC_TXW_RELEASED_LATE)
#define FHC_TXW_DROPPED_LATE_OFFSET(n)     FHC_TXW_CLASS_OFFSET((n), FHC_TXW_DROPPED_LATE)
#define FHC_TXW_FLUSHED_OFFSET(n)          FHC_TXW_CLASS_OFFSET((n), FHC_TXW_FLUSHED)

// Addresses from a base address
#define FHC_TXW_ADDR(base, offset)         ((base) + (offset))
#define FHC_TXW_CLASS_ADDR(base, n, r)     ((base) + FHC_TXW_CLASS_OFFSET((n), (r)))

// =============================================================================
// Constant registers
// =============================================================================

#define FHC_TXW_ID_VALUE                   0x54585731u
#define FHC_TXW_VERSION_VALUE              0x00010000u

// =============================================================================
// CTRL
// =============================================================================

// RESYNC, FLUSH and STATS_CLEAR act when written with 1 and read as 0
#define FHC_TXW_CTRL_ENABLE_SHIFT          0u
#define FHC_TXW_CTRL_ENABLE_MASK           0x00000001u
#define FHC_TXW_CTRL_RESYNC_SHIFT          1u
#define FHC_TXW_CTRL_RESYNC_MASK           0x00000002u
#define FHC_TXW_CTRL_FLUSH_SHIFT           2u
#define FHC_TXW_CTRL_FLUSH_MASK            0x00000004u
#define FHC_TXW_CTRL_STATS_CLEAR_SHIFT     3u
#define FHC_TXW_CTRL_STATS_CLEAR_MASK      0x00000008u

// =============================================================================
// STATUS and IRQ_ENABLE
// =============================================================================

// Bits 13:8 are sticky and cleared by writing 1. IRQ_ENABLE uses the same
// bit positions.
#define FHC_TXW_STATUS_LOCKED_SHIFT        0u
#define FHC_TXW_STATUS_LOCKED_MASK         0x00000001u
#define FHC_TXW_STATUS_HOLDOVER_SHIFT      1u
#define FHC_TXW_STATUS_HOLDOVER_MASK       0x00000002u
#define FHC_TXW_STATUS_IDLE_SHIFT          2u
#define FHC_TXW_STATUS_IDLE_MASK           0x00000004u
#define FHC_TXW_STATUS_INVALID_SHIFT       8u
#define FHC_TXW_STATUS_INVALID_MASK        0x00000100u
#define FHC_TXW_STATUS_ORDER_SHIFT         9u
#define FHC_TXW_STATUS_ORDER_MASK          0x00000200u
#define FHC_TXW_STATUS_UNLOCKED_SHIFT      10u
#define FHC_TXW_STATUS_UNLOCKED_MASK       0x00000400u
#define FHC_TXW_STATUS_LATE_SHIFT          11u
#define FHC_TXW_STATUS_LATE_MASK           0x00000800u
#define FHC_TXW_STATUS_TIME_JUMP_SHIFT     12u
#define FHC_TXW_STATUS_TIME_JUMP_MASK      0x00001000u
#define FHC_TXW_STATUS_MISSING_PPS_SHIFT   13u
#define FHC_TXW_STATUS_MISSING_PPS_MASK    0x00002000u
#define FHC_TXW_STATUS_EVENTS_SHIFT        8u
#define FHC_TXW_STATUS_EVENTS_MASK         0x00003F00u

#define FHC_TXW_IRQ_ENABLE_SHIFT           8u
#define FHC_TXW_IRQ_ENABLE_MASK            0x00003F00u

// =============================================================================
// Timing registers
// =============================================================================

#define FHC_TXW_PPS_DELAY_SHIFT            0u
#define FHC_TXW_PPS_DELAY_MASK             0xFFFFFFFFu
#define FHC_TXW_FRAME_OFFSET_SHIFT         0u
#define FHC_TXW_FRAME_OFFSET_MASK          0x000003FFu
#define FHC_TXW_PPS_TOLERANCE_SHIFT        0u
#define FHC_TXW_PPS_TOLERANCE_MASK         0xFFFFFFFFu

// Two's complement cycles
#define FHC_TXW_PPS_ERROR_SHIFT            0u
#define FHC_TXW_PPS_ERROR_MASK             0xFFFFFFFFu

// =============================================================================
// Time snapshot
// =============================================================================

// A read of TIME_LO captures both words, TIME_HI holds the linear time
#define FHC_TXW_TIME_LO_FRAME_SHIFT        0u
#define FHC_TXW_TIME_LO_FRAME_MASK         0x000003FFu
#define FHC_TXW_TIME_LO_SUBFRAME_SHIFT     10u
#define FHC_TXW_TIME_LO_SUBFRAME_MASK      0x00003C00u
#define FHC_TXW_TIME_LO_SLOT_SHIFT         14u
#define FHC_TXW_TIME_LO_SLOT_MASK          0x00004000u
#define FHC_TXW_TIME_LO_SYMBOL_SHIFT       16u
#define FHC_TXW_TIME_LO_SYMBOL_MASK        0x000F0000u
#define FHC_TXW_TIME_LO_LOCKED_SHIFT       31u
#define FHC_TXW_TIME_LO_LOCKED_MASK        0x80000000u

// =============================================================================
// INFO
// =============================================================================

#define FHC_TXW_INFO_CLASSES_SHIFT         0u
#define FHC_TXW_INFO_CLASSES_MASK          0x000000FFu
#define FHC_TXW_INFO_DEPTH_SHIFT           8u
#define FHC_TXW_INFO_DEPTH_MASK            0x00FFFF00u

// =============================================================================
// Class registers
// =============================================================================

// Advances must stay below half the SFN period
#define FHC_TXW_ADVANCE_SHIFT              0u
#define FHC_TXW_ADVANCE_MASK               0xFFFFFFFFu

#define FHC_TXW_CLASS_CFG_ENABLE_SHIFT     0u
#define FHC_TXW_CLASS_CFG_ENABLE_MASK      0x00000001u
#define FHC_TXW_CLASS_CFG_LATE_SEND_SHIFT  1u
#define FHC_TXW_CLASS_CFG_LATE_SEND_MASK   0x00000002u

#define FHC_TXW_LEVEL_SHIFT                0u
#define FHC_TXW_LEVEL_MASK                 0x0000FFFFu

// =============================================================================
// Reset values
// =============================================================================

// The values of the default configuration. A block built with another
// configuration resets CTRL.ENABLE, the timing registers, the advances and
// CLASS_CFG.ENABLE to that configuration's fields.
#define FHC_TXW_CTRL_RESET                 0x00000001u
#define FHC_TXW_STATUS_RESET               0x00000004u
#define FHC_TXW_IRQ_ENABLE_RESET           0x00000000u
#define FHC_TXW_PPS_DELAY_RESET            0x00000000u
#define FHC_TXW_FRAME_OFFSET_RESET         0x00000000u
#define FHC_TXW_PPS_TOLERANCE_RESET        0x00000001u
#define FHC_TXW_PPS_ERROR_RESET            0x00000000u
#define FHC_TXW_TIME_HI_RESET              0x00000000u
#define FHC_TXW_INFO_RESET                 0x00004004u
#define FHC_TXW_OPEN_ADVANCE_RESET         0x00000000u
#define FHC_TXW_CLOSE_ADVANCE_RESET        0x00000000u
#define FHC_TXW_CLASS_CFG_RESET            0x00000001u
#define FHC_TXW_LEVEL_RESET                0x00000000u
#define FHC_TXW_COUNTER_RESET              0x00000000u

#endif
