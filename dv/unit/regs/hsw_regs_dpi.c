/* Register map from the software header, handed to the register testbench through DPI-C */
#include <stdint.h>
#include <string.h>

#include "../../../include/hsw_regs.h"

/* Some simulators build this file as C++, so keep the DPI names unmangled */
#ifdef __cplusplus
extern "C" {
#endif

enum { KIND_RW = 0, KIND_RO = 1, KIND_LIVE = 2, KIND_WO = 3 };

typedef struct {
  uint32_t offset;
  uint32_t reset;
  uint32_t rw_mask;
  int kind;
} reg_desc_t;

/* Every register outside the statistics block; LIVE registers read inputs, so their reset value holds with inputs at 0 */
static const reg_desc_t regs[] = {
    {HSW_ID_OFFSET, HSW_ID_RESET, 0u, KIND_RO},
    {HSW_BUILD_OFFSET, HSW_BUILD_HOT_COLD_MASK | HSW_BUILD_WEAR_LEVEL_MASK | HSW_BUILD_REFRESH_MASK, 0u, KIND_RO},
    {HSW_CTRL_OFFSET, HSW_CTRL_RESET, HSW_CTRL_RW_MASK, KIND_RW},
    {HSW_STATUS_OFFSET, HSW_STATUS_RESET, 0u, KIND_LIVE},
    {HSW_GEO_CH_DIE_OFFSET, HSW_GEO_CH_DIE_RESET, HSW_GEO_CHANNELS_MASK | HSW_GEO_DIES_MASK, KIND_RW},
    {HSW_GEO_BLOCKS_OFFSET, HSW_GEO_BLOCKS_RESET, HSW_GEO_BLOCKS_MASK, KIND_RW},
    {HSW_GEO_PAGES_OFFSET, HSW_GEO_PAGES_RESET, HSW_GEO_PAGES_MASK, KIND_RW},
    {HSW_LBA_COUNT_OFFSET, HSW_LBA_COUNT_RESET, HSW_LBA_COUNT_MASK, KIND_RW},
    {HSW_MAP_BASE_LO_OFFSET, HSW_MAP_BASE_LO_RESET, HSW_BASE_LO_MASK, KIND_RW},
    {HSW_MAP_BASE_HI_OFFSET, HSW_MAP_BASE_HI_RESET, HSW_BASE_HI_MASK, KIND_RW},
    {HSW_BITMAP_BASE_LO_OFFSET, HSW_BITMAP_BASE_LO_RESET, HSW_BASE_LO_MASK, KIND_RW},
    {HSW_BITMAP_BASE_HI_OFFSET, HSW_BITMAP_BASE_HI_RESET, HSW_BASE_HI_MASK, KIND_RW},
    {HSW_BBT_BASE_LO_OFFSET, HSW_BBT_BASE_LO_RESET, HSW_BASE_LO_MASK, KIND_RW},
    {HSW_BBT_BASE_HI_OFFSET, HSW_BBT_BASE_HI_RESET, HSW_BASE_HI_MASK, KIND_RW},
    {HSW_GC_BUF_BASE_OFFSET, HSW_GC_BUF_BASE_RESET, HSW_GC_BUF_BASE_MASK, KIND_RW},
    {HSW_GC_BUF_COUNT_OFFSET, HSW_GC_BUF_COUNT_RESET, HSW_GC_BUF_COUNT_MASK, KIND_RW},
    {HSW_WM_START_OFFSET, HSW_WM_START_RESET, HSW_WM_ON_MASK | HSW_WM_OFF_MASK, KIND_RW},
    {HSW_WM_URGENT_OFFSET, HSW_WM_URGENT_RESET, HSW_WM_ON_MASK | HSW_WM_OFF_MASK, KIND_RW},
    {HSW_WM_RESERVE_OFFSET, HSW_WM_RESERVE_RESET, HSW_WM_RESERVE_MASK, KIND_RW},
    {HSW_FREE_COUNT_OFFSET, HSW_FREE_COUNT_RESET, 0u, KIND_LIVE},
    {HSW_SEQ_LO_OFFSET, 0u, 0u, KIND_LIVE},
    {HSW_SEQ_HI_OFFSET, 0u, 0u, KIND_LIVE},
    {HSW_HOST_DURABLE_LO_OFFSET, 0u, 0u, KIND_LIVE},
    {HSW_HOST_DURABLE_HI_OFFSET, 0u, 0u, KIND_LIVE},
    {HSW_EXC_STATUS_OFFSET, HSW_EXC_STATUS_RESET, 0u, KIND_LIVE},
    {HSW_EXC_DATA_OFFSET, HSW_EXC_DATA_RESET, 0u, KIND_LIVE},
    {HSW_EXC_POP_OFFSET, 0u, 0u, KIND_WO},
};

#define REG_COUNT ((int)(sizeof(regs) / sizeof(regs[0])))

int hsw_dpi_reg_count(void) { return REG_COUNT; }

int hsw_dpi_reg_offset(int i) { return (i >= 0 && i < REG_COUNT) ? (int)regs[i].offset : -1; }

int hsw_dpi_reg_reset(int i) { return (i >= 0 && i < REG_COUNT) ? (int)regs[i].reset : 0; }

int hsw_dpi_reg_rw_mask(int i) { return (i >= 0 && i < REG_COUNT) ? (int)regs[i].rw_mask : 0; }

int hsw_dpi_reg_kind(int i) { return (i >= 0 && i < REG_COUNT) ? regs[i].kind : -1; }

typedef struct {
  const char *name;
  uint32_t value;
} named_t;

static const named_t constants[] = {
    {"CTRL_OFFSET", HSW_CTRL_OFFSET},
    {"STATUS_OFFSET", HSW_STATUS_OFFSET},
    {"GEO_CH_DIE_OFFSET", HSW_GEO_CH_DIE_OFFSET},
    {"GEO_BLOCKS_OFFSET", HSW_GEO_BLOCKS_OFFSET},
    {"GEO_PAGES_OFFSET", HSW_GEO_PAGES_OFFSET},
    {"GC_BUF_COUNT_OFFSET", HSW_GC_BUF_COUNT_OFFSET},
    {"FREE_COUNT_OFFSET", HSW_FREE_COUNT_OFFSET},
    {"SEQ_LO_OFFSET", HSW_SEQ_LO_OFFSET},
    {"SEQ_HI_OFFSET", HSW_SEQ_HI_OFFSET},
    {"HOST_DURABLE_LO_OFFSET", HSW_HOST_DURABLE_LO_OFFSET},
    {"HOST_DURABLE_HI_OFFSET", HSW_HOST_DURABLE_HI_OFFSET},
    {"EXC_STATUS_OFFSET", HSW_EXC_STATUS_OFFSET},
    {"EXC_DATA_OFFSET", HSW_EXC_DATA_OFFSET},
    {"EXC_POP_OFFSET", HSW_EXC_POP_OFFSET},
    {"STAT_BASE_OFFSET", HSW_STAT_BASE_OFFSET},
    {"STAT_STRIDE", HSW_STAT_STRIDE},
    {"STAT_COUNT", HSW_STAT_COUNT},
    {"CTRL_ENABLE_MASK", HSW_CTRL_ENABLE_MASK},
    {"CTRL_FORMAT_MASK", HSW_CTRL_FORMAT_MASK},
    {"CTRL_COST_BENEFIT_MASK", HSW_CTRL_COST_BENEFIT_MASK},
    {"STATUS_READY_MASK", HSW_STATUS_READY_MASK},
    {"STATUS_FORMAT_BUSY_MASK", HSW_STATUS_FORMAT_BUSY_MASK},
    {"STATUS_GC_ACTIVE_MASK", HSW_STATUS_GC_ACTIVE_MASK},
    {"STATUS_GC_URGENT_MASK", HSW_STATUS_GC_URGENT_MASK},
    {"STATUS_THROTTLE_MASK", HSW_STATUS_THROTTLE_MASK},
    {"GEO_CHANNELS_SHIFT", HSW_GEO_CHANNELS_SHIFT},
    {"GEO_DIES_SHIFT", HSW_GEO_DIES_SHIFT},
    {"FREE_COUNT_MIN_SHIFT", HSW_FREE_COUNT_MIN_SHIFT},
    {"EXC_QUEUE_DEPTH", HSW_EXC_QUEUE_DEPTH},
    {"EXC_STATUS_COUNT_MASK", HSW_EXC_STATUS_COUNT_MASK},
    {"EXC_STATUS_OVERFLOW_MASK", HSW_EXC_STATUS_OVERFLOW_MASK},
    {"EXC_DATA_CODE_SHIFT", HSW_EXC_DATA_CODE_SHIFT},
    {"EXC_DATA_INFO_MASK", HSW_EXC_DATA_INFO_MASK},
    {"EXC_CONFIG", HSW_EXC_CONFIG},
    {"CHANNELS_MIN", HSW_CHANNELS_MIN},
    {"CHANNELS_MAX", HSW_CHANNELS_MAX},
    {"DIES_MIN", HSW_DIES_MIN},
    {"DIES_MAX", HSW_DIES_MAX},
    {"BLOCKS_MIN", HSW_BLOCKS_MIN},
    {"BLOCKS_MAX", HSW_BLOCKS_MAX},
    {"PAGES_MIN", HSW_PAGES_MIN},
    {"PAGES_MAX", HSW_PAGES_MAX},
    {"GC_BUF_COUNT_MIN", HSW_GC_BUF_COUNT_MIN},
};

/* Unknown names return -1, which no constant above takes */
int hsw_dpi_const(const char *name) {
  for (int i = 0; i < (int)(sizeof(constants) / sizeof(constants[0])); i++) {
    if (strcmp(constants[i].name, name) == 0) return (int)constants[i].value;
  }
  return -1;
}

#ifdef __cplusplus
}
#endif
