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
  };
  for (unsigned i = 0; i < sizeof(table) / sizeof(table[0]); i++)
    if (!strcmp(table[i].name, name)) return table[i].value;
  return -1;
}
