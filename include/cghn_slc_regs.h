/* ============================================================================
 * cghn_slc_regs.h : register offsets and fields of the system cache slice
 * ============================================================================
 */

#ifndef CGHN_SLC_REGS_H
#define CGHN_SLC_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================
 */

#define CGHN_SLC_ID_OFFSET            0x000u
#define CGHN_SLC_PARAM0_OFFSET        0x004u
#define CGHN_SLC_PARAM1_OFFSET        0x008u
#define CGHN_SLC_PARAM2_OFFSET        0x00Cu
#define CGHN_SLC_CTRL_OFFSET          0x010u
#define CGHN_SLC_STATUS_OFFSET        0x014u
#define CGHN_SLC_MAINT_CMD_OFFSET     0x018u
#define CGHN_SLC_MAINT_STATUS_OFFSET  0x01Cu
#define CGHN_SLC_IRQ_STATUS_OFFSET    0x020u
#define CGHN_SLC_IRQ_ENABLE_OFFSET    0x024u

#define CGHN_SLC_LOG_STATUS_OFFSET    0x030u
#define CGHN_SLC_LOG_POP_OFFSET       0x034u
#define CGHN_SLC_LOG_ADDR_LO_OFFSET   0x038u
#define CGHN_SLC_LOG_ADDR_HI_OFFSET   0x03Cu
#define CGHN_SLC_LOG_INFO_OFFSET      0x040u

/* Partition registers */
#define CGHN_SLC_PART_BASE            0x100u
#define CGHN_SLC_PART_STRIDE          0x020u
#define CGHN_SLC_PART_CFG_REG         0x000u
#define CGHN_SLC_PART_WAYS_REG        0x004u
#define CGHN_SLC_PART_LIMIT_REG       0x008u
#define CGHN_SLC_PART_OCC_REG         0x00Cu
#define CGHN_SLC_PART_HITS_REG        0x010u
#define CGHN_SLC_PART_MISSES_REG      0x014u

#define CGHN_SLC_PART_OFFSET(p, reg) \
  (CGHN_SLC_PART_BASE + (p) * CGHN_SLC_PART_STRIDE + (reg))
#define CGHN_SLC_PART_CFG_OFFSET(p)    CGHN_SLC_PART_OFFSET(p, CGHN_SLC_PART_CFG_REG)
#define CGHN_SLC_PART_WAYS_OFFSET(p)   CGHN_SLC_PART_OFFSET(p, CGHN_SLC_PART_WAYS_REG)
#define CGHN_SLC_PART_LIMIT_OFFSET(p)  CGHN_SLC_PART_OFFSET(p, CGHN_SLC_PART_LIMIT_REG)
#define CGHN_SLC_PART_OCC_OFFSET(p)    CGHN_SLC_PART_OFFSET(p, CGHN_SLC_PART_OCC_REG)
#define CGHN_SLC_PART_HITS_OFFSET(p)   CGHN_SLC_PART_OFFSET(p, CGHN_SLC_PART_HITS_REG)
#define CGHN_SLC_PART_MISSES_OFFSET(p) CGHN_SLC_PART_OFFSET(p, CGHN_SLC_PART_MISSES_REG)

/* ============================================================================
 * Reset values
 * ============================================================================
 */

#define CGHN_SLC_ID_VALUE             0x534C0100u
#define CGHN_SLC_PARAM2_VALUE         0x08021008u

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* PARAM0 */
#define CGHN_SLC_PARAM0_SETS_SHIFT        0u
#define CGHN_SLC_PARAM0_SETS_MASK         0x0000FFFFu
#define CGHN_SLC_PARAM0_WAYS_SHIFT        16u
#define CGHN_SLC_PARAM0_WAYS_MASK         0x00FF0000u

/* PARAM1 */
#define CGHN_SLC_PARAM1_TRK_DEPTH_SHIFT   0u
#define CGHN_SLC_PARAM1_TRK_DEPTH_MASK    0x0000FFFFu
#define CGHN_SLC_PARAM1_PARTITIONS_SHIFT  16u
#define CGHN_SLC_PARAM1_PARTITIONS_MASK   0x00FF0000u

/* PARAM2 */
#define CGHN_SLC_PARAM2_WB_DEPTH_SHIFT    0u
#define CGHN_SLC_PARAM2_WB_DEPTH_MASK     0x000000FFu
#define CGHN_SLC_PARAM2_OWT_DEPTH_SHIFT   8u
#define CGHN_SLC_PARAM2_OWT_DEPTH_MASK    0x0000FF00u
#define CGHN_SLC_PARAM2_WALK_DEPTH_SHIFT  16u
#define CGHN_SLC_PARAM2_WALK_DEPTH_MASK   0x00FF0000u
#define CGHN_SLC_PARAM2_LOG_DEPTH_SHIFT   24u
#define CGHN_SLC_PARAM2_LOG_DEPTH_MASK    0xFF000000u

/* CTRL */
#define CGHN_SLC_CTRL_ENABLE              0x00000001u

/* STATUS */
#define CGHN_SLC_STATUS_INIT_DONE         0x00000001u
#define CGHN_SLC_STATUS_WALK_BUSY         0x00000002u

/* MAINT_CMD */
#define CGHN_SLC_MAINT_CMD_KIND_SHIFT     0u
#define CGHN_SLC_MAINT_CMD_KIND_MASK      0x00000003u
#define CGHN_SLC_MAINT_CMD_PART_ONLY      0x00000100u
#define CGHN_SLC_MAINT_CMD_PART_SHIFT     16u
#define CGHN_SLC_MAINT_CMD_PART_MASK      0x001F0000u

/* Walk kinds, in MAINT_CMD.KIND and MAINT_STATUS.KIND */
#define CGHN_SLC_WALK_NONE                0u
#define CGHN_SLC_WALK_CLEAN               1u
#define CGHN_SLC_WALK_CLEAN_INVAL         2u
#define CGHN_SLC_WALK_INVAL               3u

/* MAINT_STATUS */
#define CGHN_SLC_MAINT_STATUS_BUSY        0x00000001u
#define CGHN_SLC_MAINT_STATUS_DONE        0x00000002u
#define CGHN_SLC_MAINT_STATUS_KIND_SHIFT  2u
#define CGHN_SLC_MAINT_STATUS_KIND_MASK   0x0000000Cu

/* IRQ_STATUS and IRQ_ENABLE */
#define CGHN_SLC_IRQ_WALK_DONE            0x00000001u
#define CGHN_SLC_IRQ_LOGGED               0x00000002u
#define CGHN_SLC_IRQ_LOST                 0x00000004u

/* LOG_STATUS */
#define CGHN_SLC_LOG_STATUS_COUNT_SHIFT   0u
#define CGHN_SLC_LOG_STATUS_COUNT_MASK    0x0000000Fu
#define CGHN_SLC_LOG_STATUS_LOST_SHIFT    16u
#define CGHN_SLC_LOG_STATUS_LOST_MASK     0xFFFF0000u

/* LOG_POP */
#define CGHN_SLC_LOG_POP_POP              0x00000001u
#define CGHN_SLC_LOG_POP_CLEAR_LOST       0x00000002u

/* LOG_ADDR_HI */
#define CGHN_SLC_LOG_ADDR_HI_MASK         0x000000FFu

/* LOG_INFO */
#define CGHN_SLC_LOG_INFO_ID_SHIFT        0u
#define CGHN_SLC_LOG_INFO_ID_MASK         0x000000FFu
#define CGHN_SLC_LOG_INFO_USER_SHIFT      8u
#define CGHN_SLC_LOG_INFO_USER_MASK       0x00001F00u
#define CGHN_SLC_LOG_INFO_CAUSE_SHIFT     16u
#define CGHN_SLC_LOG_INFO_CAUSE_MASK      0x00070000u

/* Log causes */
#define CGHN_SLC_CAUSE_FORM               1u
#define CGHN_SLC_CAUSE_ADDRESS            2u
#define CGHN_SLC_CAUSE_READ               3u
#define CGHN_SLC_CAUSE_WRITE              4u
#define CGHN_SLC_CAUSE_WRITEBACK          5u

/* PART_CFG */
#define CGHN_SLC_PART_CFG_ENABLE          0x00000001u
#define CGHN_SLC_PART_CFG_READ_ALLOC      0x00000002u
#define CGHN_SLC_PART_CFG_WRITE_ALLOC     0x00000004u

/* PART_WAYS is WAYS bits wide, PART_LIMIT and PART_OCC OCC_W bits (17 at most) */
#define CGHN_SLC_PART_WAYS_MASK(ways)     ((1u << (ways)) - 1u)
#define CGHN_SLC_PART_LIMIT_MASK          0x0001FFFFu
#define CGHN_SLC_PART_OCC_MASK            0x0001FFFFu

#endif /* CGHN_SLC_REGS_H */
