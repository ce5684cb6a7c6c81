/* =============================================================================
 * akb_regs.h
 * Arkabutla-BPU APB register map
 * ========================================================================== */

#ifndef AKB_REGS_H
#define AKB_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Byte offsets
 * -------------------------------------------------------------------------- */
#define AKB_REG_ID                0x000u
#define AKB_REG_CTRL              0x004u
#define AKB_REG_STATUS            0x008u
#define AKB_REG_KEY0              0x00Cu
#define AKB_REG_KEY1              0x010u
#define AKB_REG_THRESHOLD         0x014u
#define AKB_REG_DROPPED           0x018u
#define AKB_REG_SC_THRESH         0x01Cu

/* -----------------------------------------------------------------------------
 * ID
 * -------------------------------------------------------------------------- */
#define AKB_ID_VALUE              0x414B4201u

/* -----------------------------------------------------------------------------
 * CTRL
 * -------------------------------------------------------------------------- */
#define AKB_CTRL_LEVEL_SHIFT      0u
#define AKB_CTRL_LEVEL_MASK       0x00000003u
#define AKB_CTRL_TWO_HART_SHIFT   4u
#define AKB_CTRL_TWO_HART_MASK    0x00000010u
#define AKB_CTRL_KEYED_SHIFT      8u
#define AKB_CTRL_KEYED_MASK       0x00000100u
#define AKB_CTRL_SC_EN_SHIFT      12u
#define AKB_CTRL_SC_EN_MASK       0x00001000u
#define AKB_CTRL_REINIT_SHIFT     16u
#define AKB_CTRL_REINIT_MASK      0x00010000u
#define AKB_CTRL_MASK             0x00011113u
#define AKB_CTRL_RESET            0x00001002u

#define AKB_LEVEL_BASE            0u
#define AKB_LEVEL_NEURAL          1u
#define AKB_LEVEL_LOOP            2u
#define AKB_LEVEL_RESERVED        3u

/* -----------------------------------------------------------------------------
 * STATUS
 * -------------------------------------------------------------------------- */
#define AKB_STATUS_DRAIN_MASK     0x00000001u
#define AKB_STATUS_SWEEP_MASK     0x00000002u
#define AKB_STATUS_LEVEL_SHIFT    2u
#define AKB_STATUS_LEVEL_MASK     0x0000000Cu
#define AKB_STATUS_TWO_HART_MASK  0x00000010u
#define AKB_STATUS_KEYED_MASK     0x00000020u
#define AKB_STATUS_SC_EN_MASK     0x00000040u
#define AKB_STATUS_READY_MASK     0x00000100u
#define AKB_STATUS_MASK           0x0000017Fu
#define AKB_STATUS_RESET          0x0000004Au

/* -----------------------------------------------------------------------------
 * KEY0, KEY1, THRESHOLD, DROPPED, SC_THRESH
 * -------------------------------------------------------------------------- */
#define AKB_KEY_RESET             0x00000000u
#define AKB_THRESHOLD_SHIFT       0u
#define AKB_THRESHOLD_MASK        0x000000FFu
#define AKB_THRESHOLD_RESET       0x00000069u
#define AKB_DROPPED_RESET         0x00000000u
#define AKB_SC_THRESH_SHIFT       0u
#define AKB_SC_THRESH_MASK        0x000000FFu
#define AKB_SC_THRESH_RESET       0x00000020u

/* -----------------------------------------------------------------------------
 * Field helpers
 * -------------------------------------------------------------------------- */
#define AKB_CTRL_LEVEL(v)         (((uint32_t)(v) << AKB_CTRL_LEVEL_SHIFT) & AKB_CTRL_LEVEL_MASK)
#define AKB_STATUS_LEVEL(r)       (((uint32_t)(r) & AKB_STATUS_LEVEL_MASK) >> AKB_STATUS_LEVEL_SHIFT)
#define AKB_THRESHOLD(r)          (((uint32_t)(r) & AKB_THRESHOLD_MASK) >> AKB_THRESHOLD_SHIFT)
#define AKB_SC_THRESH(r)          (((uint32_t)(r) & AKB_SC_THRESH_MASK) >> AKB_SC_THRESH_SHIFT)

#endif /* AKB_REGS_H */
