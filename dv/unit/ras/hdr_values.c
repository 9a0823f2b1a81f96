/* Values from the software register header, in the order the bench lists them. */
#include "pvh_regs.h"

static const unsigned hdr_table[] = {
    PVH_REG_ID,
    PVH_REG_CTRL,
    PVH_REG_STATUS,
    PVH_REG_DIR_BASE_LO,
    PVH_REG_DIR_BASE_HI,
    PVH_REG_DIR_BLOCKS,
    PVH_REG_RESERVE,
    PVH_REG_AGE_LIMIT,
    PVH_REG_TIMEOUT,
    PVH_REG_SLICE,
    PVH_REG_HASH0_LO,
    PVH_REG_HASH0_HI,
    PVH_REG_HASH1_LO,
    PVH_REG_HASH1_HI,
    PVH_REG_HASH2_LO,
    PVH_REG_HASH2_HI,
    PVH_REG_ERR_STATUS,
    PVH_REG_ERR_IRQ_EN,
    PVH_REG_ERR_FIRST,
    PVH_REG_ERR_ADDR_LO,
    PVH_REG_ERR_ADDR_HI,
    PVH_REG_ERR_INFO,
    PVH_REG_ERR_LOST,
    PVH_REG_ERR_COUNT0,
    PVH_REG_MAINT_CMD,
    PVH_REG_MAINT_ADDR_LO,
    PVH_REG_MAINT_ADDR_HI,
    PVH_REG_MAINT_END_LO,
    PVH_REG_MAINT_END_HI,
    PVH_REG_SCRUB_RATE,
    PVH_ID_VALUE,
    PVH_CTRL_ENABLE,
    PVH_CTRL_SWEEP,
    PVH_CTRL_SCRUB_EN,
    PVH_ERR_CORRECTED,
    PVH_ERR_UNCORR,
    PVH_ERR_FATAL,
    PVH_ERR_POISON,
    PVH_ERR_MEMORY,
    PVH_ERR_PROTOCOL,
    PVH_ERR_TIMEOUT,
    PVH_ERR_TYPES,
    PVH_REG_ERR_COUNT(6),
    PVH_RESERVE_RESET,
    PVH_AGE_LIMIT_RESET,
    PVH_SCRUB_RATE_RESET,
    PVH_ERR_FIRST_VALID,
    PVH_ERR_FIRST_OVERFLOW,
    PVH_MAINT_GO,
    PVH_MAINT_RANGE,
    PVH_MAINT_OP_INVAL,
    PVH_STATUS_SWEEP_BUSY,
    PVH_STATUS_SWEEP_DONE,
    PVH_STATUS_ENABLED,
    PVH_STATUS_MAINT_BUSY,
    PVH_ERR_LOST_MAX,
    PVH_REG_STASH_CTRL,
    PVH_REG_STASH_MASK,
    PVH_REG_STASH_KEPT,
    PVH_REG_STASH_DROPPED,
    PVH_STASH_CTRL_ENABLE,
    PVH_STASH_MASK_MASK,
    PVH_STASH_MASK_RESET,
    PVH_STASH_COUNT_MAX,
    PVH_REG_STASH_MASK_HI,
    PVH_STASH_MASK_REG(5),
    PVH_STASH_MASK_REG(40),
    PVH_STASH_MASK_BIT(40),
};

#ifdef __cplusplus
extern "C" {
#endif

unsigned hdr_count(void) { return sizeof(hdr_table) / sizeof(hdr_table[0]); }

unsigned hdr_value(unsigned which) { return which < hdr_count() ? hdr_table[which] : 0xFFFFFFFFu; }

#ifdef __cplusplus
}
#endif
