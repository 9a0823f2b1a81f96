/* Pavlodar-HN home node registers, byte offsets on APB. */
#ifndef PVH_REGS_H
#define PVH_REGS_H

/* Register offsets */
#define PVH_REG_ID            0x000u
#define PVH_REG_CTRL          0x004u
#define PVH_REG_STATUS        0x008u
#define PVH_REG_DIR_BASE_LO   0x00Cu
#define PVH_REG_DIR_BASE_HI   0x010u
#define PVH_REG_DIR_BLOCKS    0x014u
#define PVH_REG_RESERVE       0x018u
#define PVH_REG_AGE_LIMIT     0x01Cu
#define PVH_REG_TIMEOUT       0x020u
#define PVH_REG_SLICE         0x024u
#define PVH_REG_HASH0_LO      0x028u
#define PVH_REG_HASH0_HI      0x02Cu
#define PVH_REG_HASH1_LO      0x030u
#define PVH_REG_HASH1_HI      0x034u
#define PVH_REG_HASH2_LO      0x038u
#define PVH_REG_HASH2_HI      0x03Cu
#define PVH_REG_ERR_STATUS    0x040u
#define PVH_REG_ERR_IRQ_EN    0x044u
#define PVH_REG_ERR_FIRST     0x048u
#define PVH_REG_ERR_ADDR_LO   0x04Cu
#define PVH_REG_ERR_ADDR_HI   0x050u
#define PVH_REG_ERR_INFO      0x054u
#define PVH_REG_ERR_LOST      0x058u
#define PVH_REG_ERR_COUNT0    0x060u
#define PVH_REG_ERR_COUNT(t)  (PVH_REG_ERR_COUNT0 + 4u * (unsigned)(t))
#define PVH_REG_MAINT_CMD     0x080u
#define PVH_REG_MAINT_ADDR_LO 0x084u
#define PVH_REG_MAINT_ADDR_HI 0x088u
#define PVH_REG_MAINT_END_LO  0x08Cu
#define PVH_REG_MAINT_END_HI  0x090u
#define PVH_REG_SCRUB_RATE    0x094u
#define PVH_REG_STASH_CTRL    0x0A0u
#define PVH_REG_STASH_MASK    0x0A4u /* agents 0 to 31 */
#define PVH_REG_STASH_MASK_HI 0x0A8u /* agents 32 to 63 */
#define PVH_REG_STASH_KEPT    0x0B0u
#define PVH_REG_STASH_DROPPED 0x0B4u

#define PVH_ID_VALUE 0x50480100u

/* CTRL */
#define PVH_CTRL_ENABLE   (1u << 0)
#define PVH_CTRL_SWEEP    (1u << 1) /* write 1 starts the sweep, reads 0 */
#define PVH_CTRL_SCRUB_EN (1u << 2)

/* STATUS, read only */
#define PVH_STATUS_SWEEP_BUSY (1u << 0)
#define PVH_STATUS_SWEEP_DONE (1u << 1) /* sticky until the next sweep */
#define PVH_STATUS_ENABLED    (1u << 2)
#define PVH_STATUS_MAINT_BUSY (1u << 3)

/* DIR_BASE_LO holds byte address bits 31:6, DIR_BASE_HI bits 47:32 */
#define PVH_DIR_BASE_LO_MASK 0xFFFFFFC0u
#define PVH_DIR_BASE_HI_MASK 0x0000FFFFu

/* RESERVE, trackers held back per pool */
#define PVH_RESERVE_WB_SHIFT 0
#define PVH_RESERVE_WB_MASK  (0xFu << PVH_RESERVE_WB_SHIFT)
#define PVH_RESERVE_C1_SHIFT 8
#define PVH_RESERVE_C1_MASK  (0xFu << PVH_RESERVE_C1_SHIFT)
#define PVH_RESERVE_C2_SHIFT 16
#define PVH_RESERVE_C2_MASK  (0xFu << PVH_RESERVE_C2_SHIFT)
#define PVH_RESERVE_RESET    0x00010102u

/* AGE_LIMIT, TIMEOUT (prescaled cycles, 0 is off) and SCRUB_RATE */
#define PVH_AGE_LIMIT_MASK   0x0000FFFFu
#define PVH_AGE_LIMIT_RESET  256u
#define PVH_TIMEOUT_MASK     0x0000FFFFu
#define PVH_SCRUB_RATE_MASK  0x0000FFFFu
#define PVH_SCRUB_RATE_RESET 1024u

/* SLICE and the slice hash masks over the line index PA[47:9] */
#define PVH_SLICE_MASK   0x7u
#define PVH_HASH_HI_MASK 0x7Fu

/* ERR_STATUS, ERR_IRQ_EN and the type field of ERR_FIRST */
#define PVH_ERR_CORRECTED 0u
#define PVH_ERR_UNCORR    1u
#define PVH_ERR_FATAL     2u
#define PVH_ERR_POISON    3u
#define PVH_ERR_MEMORY    4u
#define PVH_ERR_PROTOCOL  5u
#define PVH_ERR_TIMEOUT   6u
#define PVH_ERR_TYPES     7u
#define PVH_ERR_BIT(t)    (1u << (t))
#define PVH_ERR_ALL_MASK  0x7Fu

/* ERR_FIRST; writing 1 to VALID clears VALID and OVERFLOW */
#define PVH_ERR_FIRST_TYPE_MASK 0x7u
#define PVH_ERR_FIRST_VALID     (1u << 8)
#define PVH_ERR_FIRST_OVERFLOW  (1u << 9)

/* ERR_ADDR_LO/HI hold a line address (PA[47:6]) or an AXI address over 64 */
#define PVH_ERR_ADDR_HI_MASK 0x3FFu
#define PVH_ERR_INFO_MASK    0xFFFFu

/* ERR_LOST, events not recorded in ERR_FIRST; saturates, any write clears it */
#define PVH_ERR_LOST_MAX 0xFFFFFFFFu

/* MAINT_CMD */
#define PVH_MAINT_OP_FLUSH 0u
#define PVH_MAINT_OP_INVAL (1u << 0)
#define PVH_MAINT_RANGE    (1u << 1)
#define PVH_MAINT_GO       (1u << 31) /* write 1 starts, reads busy */

/* MAINT_ADDR and MAINT_END hold line addresses PA[47:6], END inclusive */
#define PVH_MAINT_ADDR_HI_MASK 0x3FFu

/* STASH_CTRL, and the stash mask with one bit per agent. A build of up to
 * 16 agents keeps STASH_MASK[15:0] and reads STASH_MASK_HI as zero. */
#define PVH_STASH_CTRL_ENABLE  (1u << 0)
#define PVH_STASH_MASK_MASK    0x0000FFFFu
#define PVH_STASH_MASK_RESET   0x0000FFFFu
#define PVH_STASH_MASK_REG(a)  ((unsigned)(a) < 32u ? PVH_REG_STASH_MASK : PVH_REG_STASH_MASK_HI)
#define PVH_STASH_MASK_BIT(a)  (1u << ((unsigned)(a) & 31u))

/* STASH_KEPT and STASH_DROPPED saturate, any write clears them */
#define PVH_STASH_COUNT_MAX 0xFFFFFFFFu

#endif
