/* Sandpoint-HN register map, APB offsets in bytes */
#ifndef SPH_REGS_H
#define SPH_REGS_H

/* Offsets */
#define SPH_ID                  0x000u
#define SPH_CONFIG0             0x004u
#define SPH_CONFIG1             0x008u
#define SPH_CTRL                0x010u
#define SPH_STATUS              0x014u
#define SPH_INT_ENABLE          0x018u
#define SPH_INT_STATUS          0x01Cu
#define SPH_ERR_LOG_STATUS      0x020u
#define SPH_ERR_LOG_CTRL        0x024u
#define SPH_ERR_REC0            0x028u
#define SPH_ERR_REC1            0x02Cu
#define SPH_ERR_REC2            0x030u
#define SPH_SF_SINGLE_COUNT     0x040u
#define SPH_INJECT_CTRL         0x050u
#define SPH_INJECT_TAG_MASK0    0x054u
#define SPH_INJECT_TAG_MASK1    0x058u
#define SPH_INJECT_DIR_MASK0    0x05Cu
#define SPH_INJECT_DIR_MASK1    0x060u
#define SPH_CNT_REQUESTS        0x080u
#define SPH_CNT_RETRIES         0x084u
#define SPH_CNT_SNOOPS          0x088u
#define SPH_CNT_MEM_READS       0x08Cu
#define SPH_CNT_SPEC_DROPPED    0x090u
#define SPH_CNT_MEM_WRITES      0x094u
#define SPH_CNT_EVICTIONS       0x098u
#define SPH_CNT_BACK_INVAL      0x09Cu
#define SPH_CNT_STASH_ACCEPTED  0x0A0u
#define SPH_CNT_STASH_DECLINED  0x0A4u
#define SPH_CNT_STASH_DROPPED   0x0A8u

/* Event counter n of SPH_CNT_COUNT, in the order above */
#define SPH_CNT_COUNT           11u
#define SPH_CNT(n)              (SPH_CNT_REQUESTS + 4u * (n))

/* Reset values */
#define SPH_ID_RESET            0x53480100u
#define SPH_CTRL_RESET          0x00000005u
#define SPH_INT_ENABLE_RESET    0x0000017Eu
#define SPH_CONFIG0_LARGE       0x04104020u
#define SPH_CONFIG0_SMALL       0x12081008u
#define SPH_CONFIG1_LARGE       0x20921000u
#define SPH_CONFIG1_SMALL       0x10811000u

/* ID */
#define SPH_ID_MINOR_SHIFT      0
#define SPH_ID_MINOR_MASK       0x000000FFu
#define SPH_ID_MAJOR_SHIFT      8
#define SPH_ID_MAJOR_MASK       0x0000FF00u
#define SPH_ID_BLOCK_SHIFT      16
#define SPH_ID_BLOCK_MASK       0xFFFF0000u

/* CONFIG0 */
#define SPH_CONFIG0_AGENTS_SHIFT      0
#define SPH_CONFIG0_AGENTS_MASK       0x000000FFu
#define SPH_CONFIG0_TRACKERS_SHIFT    8
#define SPH_CONFIG0_TRACKERS_MASK     0x0000FF00u
#define SPH_CONFIG0_SF_WAYS_SHIFT     16
#define SPH_CONFIG0_SF_WAYS_MASK      0x00FF0000u
#define SPH_CONFIG0_SF_BANKS_SHIFT    24
#define SPH_CONFIG0_SF_BANKS_MASK     0x0F000000u
#define SPH_CONFIG0_BUILD_SHIFT       28
#define SPH_CONFIG0_BUILD_MASK        0xF0000000u

/* CONFIG1 */
#define SPH_CONFIG1_SF_SETS_SHIFT       0
#define SPH_CONFIG1_SF_SETS_MASK        0x0000FFFFu
#define SPH_CONFIG1_SLICE_BITS_SHIFT    16
#define SPH_CONFIG1_SLICE_BITS_MASK     0x000F0000u
#define SPH_CONFIG1_POINTER_MODE        0x00100000u
#define SPH_CONFIG1_BI_SLOTS_SHIFT      21
#define SPH_CONFIG1_BI_SLOTS_MASK       0x00E00000u
#define SPH_CONFIG1_WB_ENTRIES_SHIFT    24
#define SPH_CONFIG1_WB_ENTRIES_MASK     0xFF000000u

/* CTRL */
#define SPH_CTRL_SPEC_READ_EN     0x00000001u
#define SPH_CTRL_COUNTER_CLEAR    0x00000002u
#define SPH_CTRL_STASH_EN         0x00000004u

/* STATUS */
#define SPH_STATUS_INIT_DONE            0x00000001u
#define SPH_STATUS_RETIRED_WAYS_SHIFT   16
#define SPH_STATUS_RETIRED_WAYS_MASK    0xFFFF0000u

/* INT_ENABLE and INT_STATUS */
#define SPH_INT_ERR_CLASS(n)      (1u << (n))
#define SPH_INT_ERR_CLASS_MASK    0x0000007Fu
#define SPH_INT_LOG_OVERFLOW      0x00000100u

/* Error classes */
#define SPH_ERR_SF_SINGLE         0u
#define SPH_ERR_SF_DIR_DOUBLE     1u
#define SPH_ERR_SF_TAG_DOUBLE     2u
#define SPH_ERR_PROTOCOL          3u
#define SPH_ERR_AXI_READ          4u
#define SPH_ERR_AXI_WRITE         5u
#define SPH_ERR_IO_UNSUPPORTED    6u

/* ERR_LOG_STATUS and ERR_LOG_CTRL */
#define SPH_ERR_LOG_DEPTH                 8u
#define SPH_ERR_LOG_STATUS_LEVEL_SHIFT    0
#define SPH_ERR_LOG_STATUS_LEVEL_MASK     0x0000000Fu
#define SPH_ERR_LOG_STATUS_OVERFLOW_SHIFT 16
#define SPH_ERR_LOG_STATUS_OVERFLOW_MASK  0xFFFF0000u
#define SPH_ERR_LOG_CTRL_POP              0x00000001u
#define SPH_ERR_LOG_CTRL_CLEAR_OVERFLOW   0x00000002u

/* ERR_REC0 to ERR_REC2 */
#define SPH_ERR_REC0_CLASS_SHIFT    0
#define SPH_ERR_REC0_CLASS_MASK     0x0000000Fu
#define SPH_ERR_REC0_SET_SHIFT      4
#define SPH_ERR_REC0_SET_MASK       0x0000FFF0u
#define SPH_ERR_REC0_WAY_SHIFT      16
#define SPH_ERR_REC0_WAY_MASK       0x000F0000u
#define SPH_ERR_REC0_AGENT_SHIFT    20
#define SPH_ERR_REC0_AGENT_MASK     0x01F00000u
#define SPH_ERR_REC0_VALID          0x80000000u
#define SPH_ERR_REC2_LINE_HI_MASK   0x000003FFu

/* INJECT_CTRL and masks */
#define SPH_INJECT_CTRL_ARM         0x00000001u
#define SPH_INJECT_CTRL_SET_SHIFT   4
#define SPH_INJECT_CTRL_SET_MASK    0x0000FFF0u
#define SPH_INJECT_CTRL_WAY_SHIFT   16
#define SPH_INJECT_CTRL_WAY_MASK    0x000F0000u
#define SPH_INJECT_MASK1_MASK       0x0000007Fu
#define SPH_INJECT_MASK_BITS        39u

#endif /* SPH_REGS_H */
