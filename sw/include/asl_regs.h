/* ============================================================================
 * asl_regs.h : Asansol-LB register map for software
 * ============================================================================
 */

#ifndef ASL_REGS_H
#define ASL_REGS_H

#include <stdint.h>

#define ASL_APB_ADDR_W              12u

/* ---------------------------------------------------------------- identity and control */
#define ASL_REG_ID                  0x000u
#define ASL_REG_BUILD               0x004u
#define ASL_REG_CTRL                0x008u
#define ASL_REG_CMD                 0x00Cu
#define ASL_REG_STATUS              0x010u
#define ASL_REG_LEAF_ID             0x014u
#define ASL_REG_SEED0               0x018u
#define ASL_REG_SEED1               0x01Cu
#define ASL_REG_CLK_PERIOD          0x020u
#define ASL_REG_QUANTUM             0x024u
#define ASL_REG_GAP                 0x028u
#define ASL_REG_ADMIN_LO            0x02Cu
#define ASL_REG_ADMIN_HI            0x030u
#define ASL_REG_DRE_CFG             0x034u
#define ASL_REG_DRE_THR0            0x038u
#define ASL_REG_DRE_THR(i)          (ASL_REG_DRE_THR0 + 4u * (uint32_t)(i))
#define ASL_DRE_THR_COUNT           7u
#define ASL_REG_SPEED0              0x054u
#define ASL_REG_SPEED(i)            (ASL_REG_SPEED0 + 4u * (uint32_t)(i))
#define ASL_SPEED_COUNT             4u
#define ASL_REG_AGE_PERIOD          0x064u
#define ASL_REG_WIN_ADDR            0x068u
#define ASL_REG_WIN_DATA            0x06Cu
#define ASL_REG_COMMIT              0x070u
#define ASL_REG_COMMIT_STAT         0x074u
#define ASL_REG_VERSION             0x078u
#define ASL_REG_GROUP_VALID0        0x080u
#define ASL_REG_GROUP_VALID(i)      (ASL_REG_GROUP_VALID0 + 4u * (uint32_t)(i))
#define ASL_GROUP_VALID_COUNT       8u
#define ASL_REG_IRQ_STATUS          0x0A0u
#define ASL_REG_IRQ_ENABLE          0x0A4u
#define ASL_REG_WEIGHT0             0x0C0u
#define ASL_REG_WEIGHT(i)           (ASL_REG_WEIGHT0 + 4u * (uint32_t)(i))
#define ASL_WEIGHT_COUNT            8u

/* ---------------------------------------------------------------- adaptive gap */
#define ASL_REG_STAMP_SHIFT         0x200u
#define ASL_REG_STAMP_EVERY         0x204u
#define ASL_REG_SKEW_WINDOW         0x208u
#define ASL_REG_SKEW_CLASSES        0x20Cu
#define ASL_REG_SKEW_AGE            0x210u
#define ASL_REG_GAP_MIN             0x214u
#define ASL_REG_GAP_MARGIN          0x218u
#define ASL_REG_SKEW_LEAF           0x21Cu
#define ASL_REG_SKEW_INFO           0x220u
#define ASL_REG_PATH_CLASS0         0x240u
#define ASL_REG_PATH_CLASS(i)       (ASL_REG_PATH_CLASS0 + 4u * (uint32_t)(i))
#define ASL_PATH_CLASS_COUNT        8u

/* ---------------------------------------------------------------- counters */
#define ASL_REG_CNT_DECISIONS0      0x100u
#define ASL_REG_CNT_DECISIONS(lane) (ASL_REG_CNT_DECISIONS0 + 4u * (uint32_t)(lane))
#define ASL_REG_CNT_BYTES0          0x110u
#define ASL_REG_CNT_BYTES(lane)     (ASL_REG_CNT_BYTES0 + 4u * (uint32_t)(lane))
#define ASL_REG_CNT_STARTS          0x120u
#define ASL_REG_CNT_HITS            0x124u
#define ASL_REG_CNT_COLLISIONS      0x128u
#define ASL_REG_CNT_INHERITED       0x12Cu
#define ASL_REG_CNT_TILE_OVF        0x130u
#define ASL_REG_CNT_NOPATH          0x134u
#define ASL_REG_CNT_FLT_PERR        0x138u
#define ASL_REG_CNT_WB_DROP         0x13Cu
#define ASL_REG_CNT_SWEEP_OVR       0x140u
#define ASL_REG_CNT_COMMITS         0x144u
#define ASL_REG_CNT_CONG            0x148u
#define ASL_REG_CNT_REMAPS          0x14Cu
#define ASL_REG_CNT_CTB_PERR        0x150u
#define ASL_REG_CNT_CTB_DROP        0x154u
#define ASL_REG_CNT_SHIM_BAD        0x158u
#define ASL_REG_CNT_SCRUB_OVR       0x15Cu
#define ASL_REG_CNT_ROW_READS       0x160u
#define ASL_REG_CNT_FLT_WRITES      0x164u
#define ASL_REG_CNT_TILE_USE        0x168u
#define ASL_REG_CNT_ARRIVALS        0x16Cu
#define ASL_REG_CNT_PICKS           0x170u
#define ASL_REG_CNT_PICK_CHANGED    0x174u
#define ASL_REG_CNT_PICK_REFRESH    0x178u
#define ASL_REG_CNT_TL_PERR         0x17Cu
#define ASL_REG_CNT_TL_DROP         0x180u
#define ASL_REG_CNT_COMMIT_WAIT     0x184u
#define ASL_REG_CNT_TILE_RSV        0x188u
#define ASL_REG_CNT_SKEW_SAMPLES    0x18Cu
#define ASL_REG_CNT_SKEW_SKIP       0x190u
#define ASL_REG_CNT_SKEW_RESULTS    0x194u
#define ASL_REG_CNT_SKEW_LOST       0x198u
#define ASL_REG_CNT_STAMPS_SENT     0x19Cu
#define ASL_REG_CNT_REPORTS_SENT    0x1A0u
#define ASL_REG_CNT_REPORTS_RECV    0x1A4u
#define ASL_REG_CNT_GAP_DROP        0x1A8u
#define ASL_REG_CNT_SKEW_PERR       0x1ACu
#define ASL_REG_CNT_LAST            0x1ACu

/* ---------------------------------------------------------------- ID, VERSION and BUILD */
#define ASL_ID_VALUE                0x41534C01u
#define ASL_VERSION_VALUE           0x00010002u
#define ASL_VERSION_MAJOR_SHIFT     16u
#define ASL_VERSION_MAJOR_MASK      0xFFFF0000u
#define ASL_VERSION_MINOR_SHIFT     0u
#define ASL_VERSION_MINOR_MASK      0x0000FFFFu
#define ASL_BUILD_CONG_SHIFT        0u
#define ASL_BUILD_CONG_MASK         0x00000001u
#define ASL_BUILD_FLOWLET_SHIFT     1u
#define ASL_BUILD_FLOWLET_MASK      0x00000002u

/* ---------------------------------------------------------------- CTRL and CMD */
#define ASL_CTRL_CONG_EN_SHIFT      0u
#define ASL_CTRL_CONG_EN_MASK       0x00000001u
#define ASL_CTRL_SKEW_EN_SHIFT      1u
#define ASL_CTRL_SKEW_EN_MASK       0x00000002u
#define ASL_CTRL_ADAPT_EN_SHIFT     2u
#define ASL_CTRL_ADAPT_EN_MASK      0x00000004u
#define ASL_CMD_FLUSH_SHIFT         0u
#define ASL_CMD_FLUSH_MASK          0x00000001u
#define ASL_CMD_CLEAR_CNT_SHIFT     1u
#define ASL_CMD_CLEAR_CNT_MASK      0x00000002u

/* ---------------------------------------------------------------- STATUS */
#define ASL_STATUS_INIT_BUSY_SHIFT   0u
#define ASL_STATUS_INIT_BUSY_MASK    0x00000001u
#define ASL_STATUS_COMMIT_BUSY_SHIFT 1u
#define ASL_STATUS_COMMIT_BUSY_MASK  0x00000002u
#define ASL_STATUS_WINDOW_SHIFT      2u
#define ASL_STATUS_WINDOW_MASK       0x00000004u

/* ---------------------------------------------------------------- configuration fields */
#define ASL_LEAF_ID_MASK            0x000003FFu
#define ASL_CLK_PERIOD_MASK         0x00FFFFFFu
#define ASL_CLK_PERIOD_FRAC_BITS    16u
#define ASL_CLK_PERIOD_RESET        0x00032000u
#define ASL_QUANTUM_MASK            0x0000000Fu
#define ASL_QUANTUM_MIN             6u
#define ASL_QUANTUM_MAX             12u
#define ASL_GAP_MASK                0x00000FFFu
#define ASL_GAP_MIN                 1u
#define ASL_GAP_MAX                 3072u
#define ASL_GAP_RESET               16u
#define ASL_DRE_CFG_SHIFT_MASK      0x0000000Fu
#define ASL_DRE_THR_MASK            0x0FFFFFFFu
#define ASL_SPEED_BITS              2u
#define ASL_SPEED_800G              0u
#define ASL_SPEED_400G              1u
#define ASL_SPEED_200G              2u
#define ASL_SPEED_100G              3u
#define ASL_AGE_PERIOD_MASK         0x0000FFFFu
#define ASL_AGE_PERIOD_RESET        100u
#define ASL_AGE_PERIOD_MIN          2u

/* ---------------------------------------------------------------- adaptive gap fields
 * Every leaf of a fabric must program the same QUANTUM, STAMP_SHIFT and
 * PATH_CLASS values. To change them, clear CTRL.ADAPT_EN on every leaf,
 * change them, and set ADAPT_EN again SKEW_AGE + 2 windows after the last
 * leaf changed. Path tag p has its class in PATH_CLASS(p / 8), bits
 * 4(p % 8)+2 to 4(p % 8).
 */
#define ASL_STAMP_SHIFT_MASK        0x00000007u
#define ASL_STAMP_SHIFT_RESET       0u
#define ASL_STAMP_EVERY_MASK        0x0000001Fu
#define ASL_STAMP_EVERY_RESET       8u
#define ASL_SKEW_WINDOW_MASK        0x0000FFFFu
#define ASL_SKEW_WINDOW_RESET       64u
#define ASL_SKEW_CLASSES_MASK       0x0000000Fu
#define ASL_SKEW_CLASSES_MIN        1u
#define ASL_SKEW_CLASSES_MAX        8u
#define ASL_SKEW_CLASSES_RESET      2u
#define ASL_SKEW_AGE_MASK           0x00000007u
#define ASL_SKEW_AGE_RESET          3u
#define ASL_GAP_MIN_MASK            0x00000FFFu
#define ASL_GAP_MIN_RESET           16u
#define ASL_GAP_MARGIN_MASK         0x00000FFFu
#define ASL_GAP_MARGIN_MAX          3072u
#define ASL_GAP_MARGIN_RESET        8u
#define ASL_SKEW_LEAF_MASK          0x000003FFu
#define ASL_SKEW_INFO_REPORT_SHIFT  0u
#define ASL_SKEW_INFO_REPORT_MASK   0x000000FFu
#define ASL_SKEW_INFO_AGE_SHIFT     8u
#define ASL_SKEW_INFO_AGE_MASK      0x00000700u
#define ASL_SKEW_INFO_GAP_SHIFT     12u
#define ASL_SKEW_INFO_GAP_MASK      0x00FFF000u
#define ASL_PATH_CLASS_BITS         4u
#define ASL_PATH_CLASS_FIELD_MASK   0x7u
#define ASL_PATH_CLASS_PER_REG      8u
#define ASL_PATH_CLASS_RESET        0x76543210u

/* ---------------------------------------------------------------- uplink weights
 * Uplink p has its weight in WEIGHT(p / 8), bits 4(p % 8)+3 to 4(p % 8). A
 * field written as 0 is stored as 1. The remap of a down slot member spreads
 * by weight on its own, but the slot path does not: give member m of a group
 * about 256 * w[m] / (sum of the members' weights) of the group's slots.
 */
#define ASL_WEIGHT_BITS             4u
#define ASL_WEIGHT_FIELD_MASK       0xFu
#define ASL_WEIGHT_PER_REG          8u
#define ASL_WEIGHT_MIN              1u
#define ASL_WEIGHT_MAX              15u
#define ASL_WEIGHT_RESET            0x11111111u

/* ---------------------------------------------------------------- shadow window and commit */
#define ASL_WIN_ADDR_QUAD_SHIFT     0u
#define ASL_WIN_ADDR_QUAD_MASK      0x0000003Fu
#define ASL_WIN_ADDR_GROUP_SHIFT    8u
#define ASL_WIN_ADDR_GROUP_MASK     0x0000FF00u
#define ASL_WIN_DATA_SLOT_MASK      0x3Fu
#define ASL_COMMIT_GROUP_SHIFT      0u
#define ASL_COMMIT_GROUP_MASK       0x000000FFu
#define ASL_COMMIT_OP_SHIFT         8u
#define ASL_COMMIT_OP_MASK          0x00000300u
#define ASL_COMMIT_OP_COMMIT        1u
#define ASL_COMMIT_OP_DISABLE       2u
#define ASL_COMMIT_STAT_BUSY_MASK   0x00000001u
#define ASL_COMMIT_STAT_GROUP_SHIFT 8u
#define ASL_COMMIT_STAT_GROUP_MASK  0x0000FF00u

/* ---------------------------------------------------------------- interrupt bits */
#define ASL_IRQ_WB_DROP_SHIFT       0u
#define ASL_IRQ_SWEEP_OVR_SHIFT     1u
#define ASL_IRQ_FLT_PERR_SHIFT      2u
#define ASL_IRQ_CTB_PERR_SHIFT      3u
#define ASL_IRQ_CTB_DROP_SHIFT      4u
#define ASL_IRQ_SHIM_BAD_SHIFT      5u
#define ASL_IRQ_INIT_DONE_SHIFT     6u
#define ASL_IRQ_COMMIT_DONE_SHIFT   7u
#define ASL_IRQ_SCRUB_OVR_SHIFT     8u
#define ASL_IRQ_TL_PERR_SHIFT       9u
#define ASL_IRQ_TL_DROP_SHIFT       10u
#define ASL_IRQ_GAP_DROP_SHIFT      11u
#define ASL_IRQ_SKEW_PERR_SHIFT     12u
#define ASL_IRQ_SKEW_LOST_SHIFT     13u
#define ASL_IRQ_W                   14u

#define ASL_IRQ_WB_DROP             (1u << ASL_IRQ_WB_DROP_SHIFT)
#define ASL_IRQ_SWEEP_OVR           (1u << ASL_IRQ_SWEEP_OVR_SHIFT)
#define ASL_IRQ_FLT_PERR            (1u << ASL_IRQ_FLT_PERR_SHIFT)
#define ASL_IRQ_CTB_PERR            (1u << ASL_IRQ_CTB_PERR_SHIFT)
#define ASL_IRQ_CTB_DROP            (1u << ASL_IRQ_CTB_DROP_SHIFT)
#define ASL_IRQ_SHIM_BAD            (1u << ASL_IRQ_SHIM_BAD_SHIFT)
#define ASL_IRQ_INIT_DONE           (1u << ASL_IRQ_INIT_DONE_SHIFT)
#define ASL_IRQ_COMMIT_DONE         (1u << ASL_IRQ_COMMIT_DONE_SHIFT)
#define ASL_IRQ_SCRUB_OVR           (1u << ASL_IRQ_SCRUB_OVR_SHIFT)
#define ASL_IRQ_TL_PERR             (1u << ASL_IRQ_TL_PERR_SHIFT)
#define ASL_IRQ_TL_DROP             (1u << ASL_IRQ_TL_DROP_SHIFT)
#define ASL_IRQ_GAP_DROP            (1u << ASL_IRQ_GAP_DROP_SHIFT)
#define ASL_IRQ_SKEW_PERR           (1u << ASL_IRQ_SKEW_PERR_SHIFT)
#define ASL_IRQ_SKEW_LOST           (1u << ASL_IRQ_SKEW_LOST_SHIFT)
#define ASL_IRQ_ALL                 ((1u << ASL_IRQ_W) - 1u)

#endif /* ASL_REGS_H */
