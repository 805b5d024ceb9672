#ifndef EUF_REGS_H
#define EUF_REGS_H

#include <stdint.h>

/* CENTRAL REGISTERS, byte offsets from the block base */
#define EUF_ID            0x0000u
#define EUF_CTRL          0x0004u
#define EUF_START_TS_LO   0x0008u
#define EUF_START_TS_HI   0x000Cu
#define EUF_DRAIN         0x0010u
#define EUF_LTO           0x0014u
#define EUF_CMD           0x0018u
#define EUF_STATUS        0x001Cu
#define EUF_IRQ_STATUS    0x0020u
#define EUF_IRQ_ENABLE    0x0024u
#define EUF_ROUNDS        0x0028u
#define EUF_SKIPS         0x002Cu
#define EUF_PTR_TS_LO     0x0030u
#define EUF_PTR_TS_HI     0x0034u
#define EUF_PTR_GROUP     0x0038u
#define EUF_ACTIVE        0x003Cu
#define EUF_BF_SEL        0x0040u
#define EUF_BF_RANGE      0x0044u
#define EUF_BF_SEL_ACT    0x0048u
#define EUF_BF_RANGE_ACT  0x004Cu

#define EUF_ID_VALUE      0x45554612u  /* "EUF", release 1.2 */

/* CTRL AND ACTIVE */
#define EUF_CTRL_RUN_SHIFT   0u
#define EUF_CTRL_RUN_MASK    (0x1u << EUF_CTRL_RUN_SHIFT)
#define EUF_CTRL_FMT_SHIFT   1u
#define EUF_CTRL_FMT_MASK    (0x1u << EUF_CTRL_FMT_SHIFT)
#define EUF_CTRL_SRC_SHIFT   2u
#define EUF_CTRL_SRC_MASK    (0x3u << EUF_CTRL_SRC_SHIFT)
#define EUF_CTRL_EGR_SHIFT   4u
#define EUF_CTRL_EGR_MASK    (0x1u << EUF_CTRL_EGR_SHIFT)
#define EUF_CTRL_RQ_SHIFT    5u
#define EUF_CTRL_RQ_MASK     (0x1u << EUF_CTRL_RQ_SHIFT)
#define EUF_CTRL_DETECT_SHIFT 6u
#define EUF_CTRL_DETECT_MASK (0x1u << EUF_CTRL_DETECT_SHIFT)
#define EUF_CTRL_ZERO_SHIFT  7u
#define EUF_CTRL_ZERO_MASK   (0x1u << EUF_CTRL_ZERO_SHIFT)
#define EUF_CTRL_CBLK_SHIFT  8u
#define EUF_CTRL_CBLK_MASK   (0x1Fu << EUF_CTRL_CBLK_SHIFT)
#define EUF_CTRL_RESET       0x00000200u

#define EUF_FMT_8B           0u
#define EUF_FMT_4B           1u
#define EUF_SRC_FULL         0u
#define EUF_SRC_HALF         1u
#define EUF_SRC_QUARTER      2u
#define EUF_EGR_FULL         0u
#define EUF_EGR_HALF         1u
#define EUF_CBLK_MIN         2u
#define EUF_CBLK_MAX         16u
#define EUF_CHANNELS_PER_CBLK 512u

/* BF_SEL AND BF_SEL_ACT, channel c is selected when c % (32 << stride) == offset */
#define EUF_BF_EN            (0x1u << 0)
#define EUF_BF_STRIDE_SHIFT  1u
#define EUF_BF_STRIDE_MASK   (0x3u << EUF_BF_STRIDE_SHIFT)
#define EUF_BF_OFFSET_SHIFT  8u
#define EUF_BF_OFFSET_MASK   (0xFFu << EUF_BF_OFFSET_SHIFT)
#define EUF_BF_SEL_RESET     0x00000000u
#define EUF_BF_SPACING(s)    (32u << (s))

/* BF_RANGE AND BF_RANGE_ACT, channels BF_LO to BF_HI */
#define EUF_BF_LO_SHIFT      0u
#define EUF_BF_LO_MASK       (0x1FFFu << EUF_BF_LO_SHIFT)
#define EUF_BF_HI_SHIFT      16u
#define EUF_BF_HI_MASK       (0x1FFFu << EUF_BF_HI_SHIFT)
#define EUF_BF_RANGE_RESET   0x1FFF0000u

/* DRAIN AND LINK TIMEOUT, 16-bit cycle counts */
#define EUF_DRAIN_MASK       0x0000FFFFu
#define EUF_DRAIN_RESET      96u
#define EUF_LTO_MASK         0x0000FFFFu
#define EUF_LTO_RESET        8192u

/* CMD */
#define EUF_CMD_COMMIT       (0x1u << 0)
#define EUF_CMD_HALT         (0x1u << 1)

/* STATUS */
#define EUF_STATUS_PENDING   (0x1u << 0)
#define EUF_STATUS_HALTED    (0x1u << 1)
#define EUF_STATUS_RUNNING   (0x1u << 2)
#define EUF_STATUS_REFUSED   (0x1u << 3)
#define EUF_STATUS_APPLIED   (0x1u << 4)

/* IRQ_STATUS AND IRQ_ENABLE */
#define EUF_IRQ_APPLIED      (0x1u << 0)
#define EUF_IRQ_REFUSED      (0x1u << 1)
#define EUF_IRQ_HALTED       (0x1u << 2)
#define EUF_IRQ_LATE         (0x1u << 3)
#define EUF_IRQ_OVERFLOW     (0x1u << 4)
#define EUF_IRQ_MASKED       (0x1u << 5)
#define EUF_IRQ_HDR_ERR      (0x1u << 6)
#define EUF_IRQ_LINK_DOWN    (0x1u << 7)
#define EUF_IRQ_RFI          (0x1u << 8)
#define EUF_IRQ_BF_DROP      (0x1u << 9)
#define EUF_IRQ_ALL          0x000003FFu

/* PTR_GROUP */
#define EUF_PTR_GROUP_MASK   0x000001FFu

/* TILE WINDOWS */
#define EUF_TILE_BASE        0x1000u
#define EUF_TILE_STRIDE      0x0100u
#define EUF_TILE(t)          (EUF_TILE_BASE + (uint32_t)(t) * EUF_TILE_STRIDE)

#define EUF_T_CELLS_SENT     0x00u
#define EUF_T_CELLS_RECV     0x04u
#define EUF_T_BYPASS         0x08u
#define EUF_T_HOPS           0x0Cu
#define EUF_T_LATE           0x10u
#define EUF_T_OVERFLOW       0x14u
#define EUF_T_MASKED         0x18u
#define EUF_T_GAP            0x1Cu
#define EUF_T_DUP            0x20u
#define EUF_T_HDR_ERR        0x24u
#define EUF_T_LINK_DOWN      0x28u
#define EUF_T_LATE_CELL      0x2Cu
#define EUF_T_LEN_ERR        0x30u
#define EUF_T_DETECTED       0x34u
#define EUF_T_FORCED         0x38u
#define EUF_T_SATURATED      0x3Cu
#define EUF_T_SCHED(k)       (0x40u + (uint32_t)(k) * 4u)
#define EUF_T_SCHED_ACT(k)   (0x80u + (uint32_t)(k) * 4u)
#define EUF_T_SCHED_MASK     0x0000000Fu
#define EUF_SCHED_SLOTS      16u
#define EUF_T_RFI_INDEX      0xC0u
#define EUF_T_RFI_ENTRY      0xC4u
#define EUF_T_FORKS          0xC8u
#define EUF_T_BF_BLOCKS      0xCCu  /* BF_TILE only, zero at the other tiles */
#define EUF_T_BF_DROPPED     0xD0u  /* BF_TILE only */
#define EUF_T_BF_MASKED      0xD4u  /* BF_TILE only */

/* CHANNEL TABLE ENTRY, one per channel c at entry c / (P / 2) */
#define EUF_RFI_GAIN_SHIFT   0u
#define EUF_RFI_GAIN_MASK    (0xFFFFu << EUF_RFI_GAIN_SHIFT)  /* unsigned 4.12 */
#define EUF_RFI_THR_SHIFT    16u
#define EUF_RFI_THR_MASK     (0x7FFFu << EUF_RFI_THR_SHIFT)
#define EUF_RFI_FORCE        (0x1u << 31)
#define EUF_RFI_DEFAULT      0x00001000u  /* unity gain, no threshold, no force */
#define EUF_RFI_GAIN_UNITY   0x1000u
#define EUF_RFI_THR_UNIT     64u  /* power units per threshold step and valid source */
#define EUF_RFI_ENTRIES(p)   (16384u / (uint32_t)(p))

#endif
