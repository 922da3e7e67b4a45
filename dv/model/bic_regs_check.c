#include <string.h>

#include "../../sw/bic_regs.h"

/* the register header as software sees it, for comparison with the specification */
int regs_header_value(const char *name) {
  static const struct {
    const char *name;
    int value;
  } table[] = {
      {"ID", BIC_ID},
      {"CTRL", BIC_CTRL},
      {"CMD", BIC_CMD},
      {"STATUS", BIC_STATUS},
      {"HOST_PAGES", BIC_HOST_PAGES},
      {"DRAM_PAGES", BIC_DRAM_PAGES},
      {"META_BASE", BIC_META_BASE},
      {"FRAME_RESERVE", BIC_FRAME_RESERVE},
      {"FRAME_LOW_WM", BIC_FRAME_LOW_WM},
      {"FRAME_HIGH_WM", BIC_FRAME_HIGH_WM},
      {"EXT_LOW_WM", BIC_EXT_LOW_WM},
      {"EPOCH_LEN", BIC_EPOCH_LEN},
      {"THRESH", BIC_THRESH},
      {"CAP", BIC_CAP},
      {"CAP_INTERVAL", BIC_CAP_INTERVAL},
      {"POOL_BASE", BIC_POOL_BASE(0)},
      {"POOL_COUNT", BIC_POOL_COUNT(0)},
      {"STACK_BASE", BIC_POOL_STACK_BASE(0)},
      {"FREE_COUNT", BIC_POOL_FREE(0)},
      {"STACK_DEPTH", BIC_POOL_DEPTH(0)},
      {"BUMP", BIC_POOL_BUMP(0)},
      {"CACHED", BIC_POOL_CACHED(0)},
      {"POOL_STRIDE", BIC_POOL_BASE(1) - BIC_POOL_BASE(0)},
      {"STAT_LO", BIC_STAT_LO(0)},
      {"STAT_HI", BIC_STAT_HI(0)},
      {"STAT_STRIDE", BIC_STAT_LO(1) - BIC_STAT_LO(0)},
      {"ERR_COUNT", BIC_ERR_COUNT},
      {"ERR_CLEAR", BIC_ERR_CLEAR},
      {"ERR_FIRST_INFO", BIC_ERR_FIRST + BIC_ERR_REC_CAUSE},
      {"ERR_FIRST_ADDR_LO", BIC_ERR_FIRST + BIC_ERR_REC_ADDR_LO},
      {"ERR_FIRST_ADDR_HI", BIC_ERR_FIRST + BIC_ERR_REC_ADDR_HI},
      {"ERR_LAST_INFO", BIC_ERR_LAST + BIC_ERR_REC_CAUSE},
      {"ERR_LAST_ADDR_LO", BIC_ERR_LAST + BIC_ERR_REC_ADDR_LO},
      {"ERR_LAST_ADDR_HI", BIC_ERR_LAST + BIC_ERR_REC_ADDR_HI},
      {"IRQ_STATUS", BIC_IRQ_STATUS},
      {"IRQ_ENABLE", BIC_IRQ_ENABLE},
      {"ID_VALUE", (int)BIC_ID_VALUE},
      {"STATUS_IDLE", BIC_STATUS_IDLE},
      {"STATUS_INITIALIZED", BIC_STATUS_INITIALIZED},
      {"STATUS_INIT_BUSY", BIC_STATUS_INIT_BUSY},
      {"STATUS_FLUSH_BUSY", BIC_STATUS_FLUSH_BUSY},
      {"STATUS_FATAL", BIC_STATUS_FATAL},
      {"STATUS_INIT_CFG_ERR", BIC_STATUS_INIT_CFG_ERR},
      {"STATUS_INIT_MEM_ERR", BIC_STATUS_INIT_MEM_ERR},
      {"REFUSED_ENABLE", BIC_REFUSED_ENABLE},
      {"ERR_INIT_CFG", BIC_ERR_INIT_CFG},
      {"IRQ_ALLOC_FAIL", BIC_IRQ_ALLOC_FAIL},
      {"IRQ_ERROR", BIC_IRQ_ERROR},
      {"IRQ_FATAL", BIC_IRQ_FATAL},
      {"IRQ_CMD_DONE", BIC_IRQ_CMD_DONE},
      {"IRQ_DECODE", BIC_IRQ_DECODE},
      {"ERR_ALLOC", BIC_ERR_ALLOC},
      {"ERR_FATAL_STATE", BIC_ERR_FATAL_STATE},
      {"STAT_HOST_ERR", BIC_STAT_HOST_ERR},
      {"CTRL_ENABLE", BIC_CTRL_ENABLE},
      {"CMD_INIT", BIC_CMD_INIT},
      {"CMD_FLUSH", BIC_CMD_FLUSH},
      {"HOST_PAGES_MASK", BIC_HOST_PAGES_MASK},
      {"DRAM_PAGES_MASK", BIC_DRAM_PAGES_MASK},
      {"PTR_MASK", BIC_PTR_MASK},
      {"COUNT_MASK", BIC_COUNT_MASK},
      {"HOST_PAGES_MIN", BIC_HOST_PAGES_MIN},
      {"HOST_PAGES_MAX", BIC_HOST_PAGES_MAX},
      {"DRAM_PAGES_MIN", BIC_DRAM_PAGES_MIN},
      {"DRAM_PAGES_MAX", BIC_DRAM_PAGES_MAX},
      {"FRAMES_MIN", BIC_FRAMES_MIN},
      {"THRESH_PROMOTE", BIC_THRESH_PROMOTE_MASK},
      {"THRESH_DEMOTE", BIC_THRESH_DEMOTE_MASK},
      {"CAP_BEATS", BIC_CAP_BEATS_MASK},
      {"CAP_UNLIMITED", BIC_CAP_UNLIMITED},
      {"CAP_INTERVAL_MASK", BIC_CAP_INTERVAL_MASK},
      {"ERR_COUNT_MASK", BIC_ERR_COUNT_MASK},
      {"ERR_COUNT_OVERFLOW", BIC_ERR_COUNT_OVERFLOW},
      {"ERR_CLEAR_ALL", BIC_ERR_CLEAR_ALL},
      {"ERR_INFO_CAUSE", BIC_ERR_REC_CAUSE_MASK},
      {"ERR_INFO_VALID", BIC_ERR_REC_VALID},
      {"ERR_INFO_ID", (int)BIC_ERR_REC_ID_MASK},
      {"ERR_ADDR_HI_MASK", BIC_ERR_REC_ADDR_HI_MASK},
      {"ERR_BURST", BIC_ERR_BURST},
      {"ERR_RANGE", BIC_ERR_RANGE},
      {"ERR_DISABLED", BIC_ERR_DISABLED},
      {"ERR_META", BIC_ERR_META},
      {"ERR_META_FILL", BIC_ERR_META_FILL},
      {"ERR_HOST_MEM", BIC_ERR_HOST_MEM},
      {"ERR_STREAM", BIC_ERR_STREAM},
      {"ERR_CMD_REFUSED", BIC_ERR_CMD_REFUSED},
      {"ERR_MIG_MEM", BIC_ERR_MIG_MEM},
      {"ERR_FATAL_WB", BIC_ERR_FATAL_WB},
      {"ERR_FATAL_SPILL", BIC_ERR_FATAL_SPILL},
      {"ERR_FATAL_REFILL", BIC_ERR_FATAL_REFILL},
      {"REFUSED_INIT", BIC_REFUSED_INIT},
      {"REFUSED_FLUSH", BIC_REFUSED_FLUSH},
      {"INIT_CFG_HOST_SIZE", BIC_INIT_BAD_HOST_PAGES},
      {"INIT_CFG_DRAM_SIZE", BIC_INIT_BAD_DRAM_PAGES},
      {"INIT_CFG_FRAME_ALIGN", BIC_INIT_BAD_FRAME_ALIGN},
      {"INIT_CFG_FRAME_COUNT", BIC_INIT_FEW_FRAMES},
      {"INIT_CFG_META", BIC_INIT_BAD_META},
      {"INIT_CFG_POOL", BIC_INIT_BAD_POOL},
      {"INIT_CFG_STACK", BIC_INIT_BAD_STACK},
      {"INIT_CFG_CLEAR", BIC_INIT_CLEAR_MEM},
      {"IRQ_ALL", BIC_IRQ_ALL},
      {"POOLS", BIC_POOLS},
      {"POOL_FRAME", BIC_POOL_FRAME},
      {"POOL_E3K", BIC_POOL_E3K},
      {"STAT_RD_ZERO", BIC_STAT_RD_ZERO},
      {"STAT_RD_HOT", BIC_STAT_RD_HOT},
      {"STAT_RD_COLD", BIC_STAT_RD_COLD},
      {"STAT_WR_ZERO", BIC_STAT_WR_ZERO},
      {"STAT_WR_HOT", BIC_STAT_WR_HOT},
      {"STAT_WR_COLD", BIC_STAT_WR_COLD},
      {"STAT_META_HIT", BIC_STAT_META_HIT},
      {"STAT_META_MISS", BIC_STAT_META_MISS},
      {"STAT_META_WB", BIC_STAT_META_WB},
      {"STAT_ZERO_FILL", BIC_STAT_ZERO_FILL},
      {"STAT_PROMOTE", BIC_STAT_PROMOTE},
      {"STAT_DEMOTE", BIC_STAT_DEMOTE},
      {"STAT_ABORT_WRITE", BIC_STAT_ABORT_WRITE},
      {"STAT_ABORT_ERROR", BIC_STAT_ABORT_ERROR},
      {"STAT_ALLOC_FAIL", BIC_STAT_ALLOC_FAIL},
      {"STAT_ENC_IN", BIC_STAT_ENC_IN},
      {"STAT_ENC_OUT", BIC_STAT_ENC_OUT},
      {"STAT_DEC_IN", BIC_STAT_DEC_IN},
      {"STAT_DEC_OUT", BIC_STAT_DEC_OUT},
      {"STAT_DEC_ERR", BIC_STAT_DEC_ERR},
      {"STAT_MIG_BEATS", BIC_STAT_MIG_BEATS},
      {"STATS", BIC_STATS},
      {"STAT_HI_MASK", BIC_STAT_HI_MASK},
      {"STAT_UNIT_BYTES", BIC_STAT_UNIT_BYTES},
  };
  for (unsigned i = 0; i < sizeof(table) / sizeof(table[0]); i++)
    if (!strcmp(table[i].name, name)) return table[i].value;
  return -1;
}

/* 1 when a word address holds a register of the map in the register header */
static int regs_mapped(unsigned a) {
  if (a <= BIC_META_BASE || (a >= BIC_FRAME_RESERVE && a <= BIC_CAP_INTERVAL)) return 1;
  if (a >= BIC_POOL_BASE(0) && a < BIC_POOL_BASE(BIC_POOLS)) return (a - BIC_POOL_BASE(0)) % 16u <= 8u;
  if (a >= BIC_POOL_FREE(0) && a < BIC_POOL_FREE(BIC_POOLS)) return 1;
  if (a >= BIC_STAT_LO(0) && a < BIC_STAT_LO(BIC_STATS)) return 1;
  if (a == BIC_ERR_COUNT || a == BIC_ERR_CLEAR || a == BIC_IRQ_STATUS || a == BIC_IRQ_ENABLE) return 1;
  return (a >= BIC_ERR_FIRST && a <= BIC_ERR_FIRST + BIC_ERR_REC_ADDR_HI) ||
         (a >= BIC_ERR_LAST && a <= BIC_ERR_LAST + BIC_ERR_REC_ADDR_HI);
}

/* 1 when an APB access to a byte address completes with PSLVERR, which then reads as zero and has no effect;
   an address with bits 1:0 not zero names no register */
int regs_apb_error(int addr) {
  unsigned a = (unsigned)addr & 0xFFFu;
  return (a & 3u) != 0 || !regs_mapped(a);
}
