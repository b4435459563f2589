/* ============================================================================
 * cghn_regs.h : register offsets and fields of the home node
 * ============================================================================
 */

#ifndef CGHN_REGS_H
#define CGHN_REGS_H

/* ============================================================================
 * Offsets
 * ============================================================================
 */

#define CGHN_ID_OFFSET             0x000u
#define CGHN_PARAM_OFFSET          0x004u
#define CGHN_CTRL_OFFSET           0x008u
#define CGHN_SCRUB_INTERVAL_OFFSET 0x00Cu
#define CGHN_TIMEOUT_OFFSET        0x010u
#define CGHN_STATUS_OFFSET         0x014u
#define CGHN_COH_STATE0_OFFSET     0x018u
#define CGHN_COH_STATE1_OFFSET     0x01Cu
#define CGHN_UNFENCE_OFFSET        0x020u
#define CGHN_IRQ_STATUS_OFFSET     0x024u
#define CGHN_IRQ_ENABLE_OFFSET     0x028u
#define CGHN_SYND0_OFFSET          0x030u
#define CGHN_SYND1_OFFSET          0x034u
#define CGHN_SYND_POP_OFFSET       0x038u
#define CGHN_CNT_ERRORS_OFFSET     0x040u
#define CGHN_CNT_FENCES_OFFSET     0x044u
#define CGHN_CNT_BACKINV_OFFSET    0x048u
#define CGHN_CNT_PROBES_OFFSET     0x04Cu
#define CGHN_CNT_CLEARS_OFFSET     0x050u
#define CGHN_CNT_DEFERRED_OFFSET   0x054u
#define CGHN_CNT_SYND_DROPS_OFFSET 0x058u

#define CGHN_LOST_STATUS_OFFSET    0x060u
#define CGHN_LOST_SELECT_OFFSET    0x064u
#define CGHN_LOST_INFO_OFFSET      0x068u
#define CGHN_LOST_LINE_OFFSET      0x06Cu
#define CGHN_LOST_CLEAR_OFFSET     0x070u

/* ============================================================================
 * Reset values
 * ============================================================================
 */

#define CGHN_ID_VALUE              0x43474E01u
#define CGHN_SCRUB_INTERVAL_RESET  16u
#define CGHN_TIMEOUT_RESET         1024u

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* PARAM */
#define CGHN_PARAM_CLUSTERS_SHIFT  0u
#define CGHN_PARAM_CLUSTERS_MASK   0x0000001Fu
#define CGHN_PARAM_WAYS_SHIFT      8u
#define CGHN_PARAM_WAYS_MASK       0x00001F00u
#define CGHN_PARAM_SETS_LOG2_SHIFT 16u
#define CGHN_PARAM_SETS_LOG2_MASK  0x000F0000u
#define CGHN_PARAM_TRK_LOG2_SHIFT  20u
#define CGHN_PARAM_TRK_LOG2_MASK   0x00F00000u
#define CGHN_PARAM_INSTANCE_SHIFT  24u
#define CGHN_PARAM_INSTANCE_MASK   0x03000000u

/* CTRL */
#define CGHN_CTRL_SCRUB_ENABLE     0x00000001u

/* SCRUB_INTERVAL and TIMEOUT */
#define CGHN_SCRUB_INTERVAL_MASK   0x0000FFFFu
#define CGHN_TIMEOUT_MASK          0x0000FFFFu

/* STATUS */
#define CGHN_STATUS_INIT_DONE      0x00000001u
#define CGHN_STATUS_WALK_BUSY      0x00000002u
#define CGHN_STATUS_SYND_VALID     0x00000004u
#define CGHN_STATUS_SYND_OVERFLOW  0x00000008u

/* COH_STATE0 holds clusters 0 to 7, COH_STATE1 clusters 8 to 15 */
#define CGHN_COH_STATE_BITS        4u
#define CGHN_COH_STATE_MASK        0x7u
#define CGHN_COH_STATE_SHIFT(c)    (((c) % 8u) * CGHN_COH_STATE_BITS)
#define CGHN_COH_RESET_FENCED      0u
#define CGHN_COH_IDLE              1u
#define CGHN_COH_JOINED            2u
#define CGHN_COH_LEAVING           3u
#define CGHN_COH_FENCED            4u

/* UNFENCE */
#define CGHN_UNFENCE_CLUSTER_MASK  0x0000000Fu

/* IRQ_STATUS and IRQ_ENABLE */
#define CGHN_IRQ_FENCE             0x00000001u
#define CGHN_IRQ_SYND              0x00000002u
#define CGHN_IRQ_MEM_WRITE         0x00000004u

/* SYND0 */
#define CGHN_SYND0_SRC_SHIFT       28u
#define CGHN_SYND0_SRC_MASK        0xF0000000u
#define CGHN_SYND0_ERR_SHIFT       24u
#define CGHN_SYND0_ERR_MASK        0x0F000000u
#define CGHN_SYND0_CLUSTER_SHIFT   20u
#define CGHN_SYND0_CLUSTER_MASK    0x00F00000u
#define CGHN_SYND0_IDENT_SHIFT     8u
#define CGHN_SYND0_IDENT_MASK      0x000FFF00u

/* Identifier bits of ingress entries */
#define CGHN_SYND_IDENT_RESP_LOST  0x400u
#define CGHN_SYND_IDENT_SYND_LOST  0x800u

/* Gap after which an entry of an ingress or snoop engine slot is never lost at
 * the slot, and idle time after which the log and CNT_SYND_DROPS hold every
 * entry made, both in cycles */
#define CGHN_SYND_SLOT_GAP(clusters)            (15u * (clusters))
#define CGHN_SYND_SETTLE(trk_depth, clusters)   (5u * ((trk_depth) + 3u * (clusters)) + 64u)

/* Identifier bits of fence entries and the timeout entries before them */
#define CGHN_SYND_IDENT_SNOOP      0x001u
#define CGHN_SYND_IDENT_WDAT_ACK   0x002u
#define CGHN_SYND_IDENT_CREDIT     0x004u
#define CGHN_SYND_IDENT_LEAVE_UD   0x008u

/* Syndrome sources */
#define CGHN_SYN_INGRESS           0u
#define CGHN_SYN_ILLEGAL           1u
#define CGHN_SYN_SET_FULL          2u
#define CGHN_SYN_BAD_SRSP          3u
#define CGHN_SYN_BAD_WDAT          4u
#define CGHN_SYN_BAD_COMP_ACK      5u
#define CGHN_SYN_TIMEOUT           6u
#define CGHN_SYN_FENCE             7u
#define CGHN_SYN_POISON            8u
#define CGHN_SYN_MEM_READ          9u
#define CGHN_SYN_MEM_WRITE         10u

/* Error codes */
#define CGHN_ERR_NONE              0u
#define CGHN_ERR_PARITY            1u
#define CGHN_ERR_OPCODE            2u
#define CGHN_ERR_FIELD             3u
#define CGHN_ERR_QUARTER           4u
#define CGHN_ERR_DUP_ID            5u
#define CGHN_ERR_NO_CREDIT         6u
#define CGHN_ERR_ILLEGAL           7u
#define CGHN_ERR_POISON            8u
#define CGHN_ERR_MEMORY            9u
#define CGHN_ERR_SET_FULL          10u

/* LOST_STATUS */
#define CGHN_LOST_STATUS_COUNT_SHIFT   0u
#define CGHN_LOST_STATUS_COUNT_MASK    0x0000003Fu
#define CGHN_LOST_STATUS_FULL          0x00000100u
#define CGHN_LOST_STATUS_FILTER        0x00000200u
#define CGHN_LOST_STATUS_ENTRIES_SHIFT 16u
#define CGHN_LOST_STATUS_ENTRIES_MASK  0x003F0000u

/* LOST_SELECT and LOST_INFO */
#define CGHN_LOST_SELECT_INDEX_MASK    0x0000001Fu
#define CGHN_LOST_INFO_VALID           0x00000001u
#define CGHN_LOST_INFO_CLUSTER_SHIFT   4u
#define CGHN_LOST_INFO_CLUSTER_MASK    0x000000F0u

#endif /* CGHN_REGS_H */
