/* Hacksaw-FTL register map */
#ifndef HSW_REGS_H
#define HSW_REGS_H

#include <stdint.h>

/* Register offsets */
#define HSW_ID_OFFSET              0x000u
#define HSW_BUILD_OFFSET           0x004u
#define HSW_CTRL_OFFSET            0x008u
#define HSW_STATUS_OFFSET          0x00Cu
#define HSW_GEO_CH_DIE_OFFSET      0x010u
#define HSW_GEO_BLOCKS_OFFSET      0x014u
#define HSW_GEO_PAGES_OFFSET       0x018u
#define HSW_LBA_COUNT_OFFSET       0x01Cu
#define HSW_MAP_BASE_LO_OFFSET     0x020u
#define HSW_MAP_BASE_HI_OFFSET     0x024u
#define HSW_BITMAP_BASE_LO_OFFSET  0x028u
#define HSW_BITMAP_BASE_HI_OFFSET  0x02Cu
#define HSW_BBT_BASE_LO_OFFSET     0x030u
#define HSW_BBT_BASE_HI_OFFSET     0x034u
#define HSW_GC_BUF_BASE_OFFSET     0x038u
#define HSW_GC_BUF_COUNT_OFFSET    0x03Cu
#define HSW_WM_START_OFFSET        0x040u
#define HSW_WM_URGENT_OFFSET       0x044u
#define HSW_WM_RESERVE_OFFSET      0x048u
#define HSW_FREE_COUNT_OFFSET      0x04Cu
#define HSW_SEQ_LO_OFFSET          0x050u
#define HSW_SEQ_HI_OFFSET          0x054u
#define HSW_HOST_DURABLE_LO_OFFSET 0x058u
#define HSW_HOST_DURABLE_HI_OFFSET 0x05Cu
#define HSW_EXC_STATUS_OFFSET      0x060u
#define HSW_EXC_DATA_OFFSET        0x064u
#define HSW_EXC_POP_OFFSET         0x068u
#define HSW_WEAR_CTRL_OFFSET       0x0E0u
#define HSW_REFRESH_READS_OFFSET   0x0E4u
#define HSW_ERASE_COUNT_OFFSET     0x0E8u

/* Statistics counters: LO at base + stride * i, HI four bytes above; reading LO latches HI */
#define HSW_STAT_BASE_OFFSET       0x100u
#define HSW_STAT_STRIDE            0x8u
#define HSW_STAT_LO_OFFSET(i)      (HSW_STAT_BASE_OFFSET + HSW_STAT_STRIDE * (uint32_t)(i))
#define HSW_STAT_HI_OFFSET(i)      (HSW_STAT_LO_OFFSET(i) + 0x4u)
#define HSW_STAT_COUNT             32u

/* Reset values */
#define HSW_ID_RESET               0x48535701u
#define HSW_CTRL_RESET             0x00000000u
#define HSW_STATUS_RESET           0x00000000u
#define HSW_GEO_CH_DIE_RESET       0x00000088u
#define HSW_GEO_BLOCKS_RESET       0x00001000u
#define HSW_GEO_PAGES_RESET        0x00000400u
#define HSW_LBA_COUNT_RESET        0x00000000u
#define HSW_MAP_BASE_LO_RESET      0x00000000u
#define HSW_MAP_BASE_HI_RESET      0x00000000u
#define HSW_BITMAP_BASE_LO_RESET   0x00000000u
#define HSW_BITMAP_BASE_HI_RESET   0x00000000u
#define HSW_BBT_BASE_LO_RESET      0x00000000u
#define HSW_BBT_BASE_HI_RESET      0x00000000u
#define HSW_GC_BUF_BASE_RESET      0x00000000u
#define HSW_GC_BUF_COUNT_RESET     0x00000080u
#define HSW_WM_START_RESET         0x000C0008u
#define HSW_WM_URGENT_RESET        0x00060004u
#define HSW_WM_RESERVE_RESET       0x00000002u
#define HSW_FREE_COUNT_RESET       0x00000000u
#define HSW_EXC_STATUS_RESET       0x00000000u
#define HSW_EXC_DATA_RESET         0x00000000u
#define HSW_WEAR_CTRL_RESET        0x00000400u
#define HSW_REFRESH_READS_RESET    0x00000000u
#define HSW_ERASE_COUNT_RESET      0x00000000u

/* BUILD */
#define HSW_BUILD_HOT_COLD_SHIFT   0u
#define HSW_BUILD_HOT_COLD_MASK    0x00000001u
#define HSW_BUILD_WEAR_LEVEL_SHIFT 1u
#define HSW_BUILD_WEAR_LEVEL_MASK  0x00000002u
#define HSW_BUILD_REFRESH_SHIFT    2u
#define HSW_BUILD_REFRESH_MASK     0x00000004u

/* CTRL */
#define HSW_CTRL_ENABLE_SHIFT       0u
#define HSW_CTRL_ENABLE_MASK        0x00000001u
#define HSW_CTRL_FORMAT_SHIFT       1u
#define HSW_CTRL_FORMAT_MASK        0x00000002u
#define HSW_CTRL_REBUILD_SHIFT      2u
#define HSW_CTRL_REBUILD_MASK       0x00000004u
#define HSW_CTRL_CHECKPOINT_SHIFT   3u
#define HSW_CTRL_CHECKPOINT_MASK    0x00000008u
#define HSW_CTRL_COST_BENEFIT_SHIFT 4u
#define HSW_CTRL_COST_BENEFIT_MASK  0x00000010u
/* Bits that hold their value; FORMAT, REBUILD and CHECKPOINT read 0 */
#define HSW_CTRL_RW_MASK            (HSW_CTRL_ENABLE_MASK | HSW_CTRL_COST_BENEFIT_MASK)

/* STATUS */
#define HSW_STATUS_READY_SHIFT       0u
#define HSW_STATUS_READY_MASK        0x00000001u
#define HSW_STATUS_FORMAT_BUSY_SHIFT 1u
#define HSW_STATUS_FORMAT_BUSY_MASK  0x00000002u
#define HSW_STATUS_GC_ACTIVE_SHIFT   2u
#define HSW_STATUS_GC_ACTIVE_MASK    0x00000004u
#define HSW_STATUS_GC_URGENT_SHIFT   3u
#define HSW_STATUS_GC_URGENT_MASK    0x00000008u
#define HSW_STATUS_THROTTLE_SHIFT    4u
#define HSW_STATUS_THROTTLE_MASK     0x00000010u

/* GEO_CH_DIE */
#define HSW_GEO_CHANNELS_SHIFT 0u
#define HSW_GEO_CHANNELS_MASK  0x0000000Fu
#define HSW_GEO_DIES_SHIFT     4u
#define HSW_GEO_DIES_MASK      0x000000F0u

/* GEO_BLOCKS, GEO_PAGES */
#define HSW_GEO_BLOCKS_SHIFT 0u
#define HSW_GEO_BLOCKS_MASK  0x00001FFFu
#define HSW_GEO_PAGES_SHIFT  0u
#define HSW_GEO_PAGES_MASK   0x000007FFu

/* LBA_COUNT, DRAM bases and the GC buffer pool */
#define HSW_LBA_COUNT_MASK    0xFFFFFFFFu
#define HSW_BASE_LO_MASK      0xFFFFFFFFu
#define HSW_BASE_HI_MASK      0x000000FFu
#define HSW_GC_BUF_BASE_MASK  0xFFFFFFFFu
#define HSW_GC_BUF_COUNT_MASK 0x000001FFu

/* Watermarks: WM_START and WM_URGENT hold an on and an off threshold */
#define HSW_WM_ON_SHIFT      0u
#define HSW_WM_ON_MASK       0x00001FFFu
#define HSW_WM_OFF_SHIFT     16u
#define HSW_WM_OFF_MASK      0x1FFF0000u
#define HSW_WM_RESERVE_MASK  0x00001FFFu

/* FREE_COUNT */
#define HSW_FREE_COUNT_NOW_SHIFT 0u
#define HSW_FREE_COUNT_NOW_MASK  0x00001FFFu
#define HSW_FREE_COUNT_MIN_SHIFT 16u
#define HSW_FREE_COUNT_MIN_MASK  0x1FFF0000u

/* Exception queue */
#define HSW_EXC_QUEUE_DEPTH          16u
#define HSW_EXC_STATUS_COUNT_SHIFT   0u
#define HSW_EXC_STATUS_COUNT_MASK    0x000000FFu
#define HSW_EXC_STATUS_OVERFLOW_SHIFT 31u
#define HSW_EXC_STATUS_OVERFLOW_MASK 0x80000000u
#define HSW_EXC_DATA_CODE_SHIFT      28u
#define HSW_EXC_DATA_CODE_MASK       0xF0000000u
#define HSW_EXC_DATA_INFO_SHIFT      0u
#define HSW_EXC_DATA_INFO_MASK       0x0FFFFFFFu

/* Exception codes */
#define HSW_EXC_NONE           0u
#define HSW_EXC_CONFIG         1u
#define HSW_EXC_PROGRAM_FAIL   2u
#define HSW_EXC_ERASE_FAIL     3u
#define HSW_EXC_UNCORRECTABLE  4u
#define HSW_EXC_RESERVE_USED   5u
#define HSW_EXC_REBUILD_FAIL   6u
#define HSW_EXC_GC_UNCORRECT   7u
#define HSW_EXC_DRAM_ERROR     8u

/* ExcProgramFail and ExcEraseFail info: {die[5:0], block[11:0], page[9:0]} */
#define HSW_EXC_INFO_DIE_SHIFT   22u
#define HSW_EXC_INFO_DIE_MASK    0x0FC00000u
#define HSW_EXC_INFO_BLOCK_SHIFT 10u
#define HSW_EXC_INFO_BLOCK_MASK  0x003FFC00u
#define HSW_EXC_INFO_PAGE_SHIFT  0u
#define HSW_EXC_INFO_PAGE_MASK   0x000003FFu

/* ExcDramError info: {write, resp[1:0], AXI id[7:0]}; the id's top three bits name the client */
#define HSW_EXC_INFO_DRAM_WRITE_SHIFT 10u
#define HSW_EXC_INFO_DRAM_WRITE_MASK  0x00000400u
#define HSW_EXC_INFO_DRAM_RESP_SHIFT  8u
#define HSW_EXC_INFO_DRAM_RESP_MASK   0x00000300u
#define HSW_EXC_INFO_DRAM_ID_SHIFT    0u
#define HSW_EXC_INFO_DRAM_ID_MASK     0x000000FFu

/* WEAR_CTRL: the spread field reads 0 in a build without wear leveling; 0 turns it off */
#define HSW_WEAR_SPREAD_SHIFT   0u
#define HSW_WEAR_SPREAD_MASK    0x0000003Fu
#define HSW_FORCE_GAP_SHIFT     8u
#define HSW_FORCE_GAP_MASK      0x0000FF00u

/* REFRESH_READS reads 0 in a build without refresh; 0 turns it off */
#define HSW_REFRESH_READS_MASK  0x00FFFFFFu

/* ERASE_COUNT */
#define HSW_ERASE_COUNT_MIN_SHIFT 0u
#define HSW_ERASE_COUNT_MIN_MASK  0x0000FFFFu
#define HSW_ERASE_COUNT_MAX_SHIFT 16u
#define HSW_ERASE_COUNT_MAX_MASK  0xFFFF0000u

/* Statistics counter indices */
#define HSW_STAT_HOST_WRITES      0u
#define HSW_STAT_HOST_READS       1u
#define HSW_STAT_HOST_TRIMS       2u
#define HSW_STAT_HOST_FLUSHES     3u
#define HSW_STAT_BUFFER_HITS      4u
#define HSW_STAT_MAP_HITS         5u
#define HSW_STAT_MAP_MISSES       6u
#define HSW_STAT_RELOC_LANDED     7u
#define HSW_STAT_RELOC_DISCARDED  8u
#define HSW_STAT_HOST_UNITS_PROG  9u
#define HSW_STAT_GC_UNITS_PROG    10u
#define HSW_STAT_PAD_UNITS_PROG   11u
#define HSW_STAT_ERASES           12u
#define HSW_STAT_VICTIMS          13u
#define HSW_STAT_UNCORRECTABLE    14u
#define HSW_STAT_THROTTLE_CYCLES  15u
#define HSW_STAT_COLD_UNITS_PROG  16u
#define HSW_STAT_SYS_UNITS_PROG   17u
#define HSW_STAT_FOOTER_UNITS     18u
#define HSW_STAT_VICTIM_GREEDY    19u
#define HSW_STAT_VICTIM_COST_BEN  20u
#define HSW_STAT_VICTIM_WEAR      21u
#define HSW_STAT_VICTIM_REFRESH   22u
#define HSW_STAT_RETIREMENTS      23u
#define HSW_STAT_PROGRAM_FAILS    24u
#define HSW_STAT_ERASE_FAILS      25u
#define HSW_STAT_DRAM_ERRORS      26u
#define HSW_STAT_GC_UNCORRECT     27u

/* Legal geometry for CTRL.FORMAT */
#define HSW_CHANNELS_MIN     1u
#define HSW_CHANNELS_MAX     8u
#define HSW_DIES_MIN         1u
#define HSW_DIES_MAX         8u
#define HSW_BLOCKS_MIN       2u
#define HSW_BLOCKS_MAX       4096u
#define HSW_PAGES_MIN        4u
#define HSW_PAGES_MAX        1024u
#define HSW_GC_BUF_COUNT_MIN 16u

#endif /* HSW_REGS_H */
