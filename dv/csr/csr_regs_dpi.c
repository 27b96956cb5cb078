#include <string.h>

#include "../../include/mm_regs.h"

struct named_value {
  const char *name;
  unsigned value;
};

static const struct named_value header_values[] = {
    {"ID", MM_REG_ID},
    {"CTRL", MM_REG_CTRL},
    {"STATUS", MM_REG_STATUS},
    {"IRQ_STATUS", MM_REG_IRQ_STATUS},
    {"IRQ_ENABLE", MM_REG_IRQ_ENABLE},
    {"UNC_LPN", MM_REG_UNC_LPN},
    {"FREE_COUNT", MM_REG_FREE_COUNT},
    {"CACHE_BASE_LO", MM_REG_CACHE_BASE_LO},
    {"CACHE_BASE_HI", MM_REG_CACHE_BASE_HI},
    {"DIR_BASE_LO", MM_REG_DIR_BASE_LO},
    {"DIR_BASE_HI", MM_REG_DIR_BASE_HI},
    {"BLK_BASE_LO", MM_REG_BLK_BASE_LO},
    {"BLK_BASE_HI", MM_REG_BLK_BASE_HI},
    {"SUMMARY_BASE_LO", MM_REG_SUMMARY_BASE_LO},
    {"SUMMARY_BASE_HI", MM_REG_SUMMARY_BASE_HI},
    {"GC_BASE_LO", MM_REG_GC_BASE_LO},
    {"GC_BASE_HI", MM_REG_GC_BASE_HI},
    {"JOURNAL_BASE_LO", MM_REG_JOURNAL_BASE_LO},
    {"JOURNAL_BASE_HI", MM_REG_JOURNAL_BASE_HI},
    {"WB_BASE_LO", MM_REG_WB_BASE_LO},
    {"WB_BASE_HI", MM_REG_WB_BASE_HI},
    {"WB_SLOTS", MM_REG_WB_SLOTS},
    {"COLD_PAGES", MM_REG_COLD_PAGES},
    {"PAD_TIMEOUT", MM_REG_PAD_TIMEOUT},
    {"DIRTY_WAYS", MM_REG_DIRTY_WAYS},
    {"FREE_LOW", MM_REG_FREE_LOW},
    {"FREE_CRITICAL", MM_REG_FREE_CRITICAL},
    {"DIE_CAP", MM_REG_DIE_CAP},
    {"WEAR_THRESHOLD", MM_REG_WEAR_THRESHOLD},
    {"STAT_COMMANDS", MM_REG_STAT_COMMANDS},
    {"STAT_PAGE_OPS", MM_REG_STAT_PAGE_OPS},
    {"STAT_MAP_HITS", MM_REG_STAT_MAP_HITS},
    {"STAT_MAP_MISSES", MM_REG_STAT_MAP_MISSES},
    {"STAT_WRITEBACKS", MM_REG_STAT_WRITEBACKS},
    {"STAT_PROGRAMS", MM_REG_STAT_PROGRAMS},
    {"STAT_FLASH_READS", MM_REG_STAT_FLASH_READS},
    {"STAT_SLOTS_HOT", MM_REG_STAT_SLOTS_HOT},
    {"STAT_SLOTS_COLD", MM_REG_STAT_SLOTS_COLD},
    {"STAT_SLOTS_GC", MM_REG_STAT_SLOTS_GC},
    {"STAT_SLOTS_MAP", MM_REG_STAT_SLOTS_MAP},
    {"ID_VALUE", MM_ID_VALUE},
    {"CTRL_ENABLE", MM_CTRL_ENABLE},
    {"CTRL_FORMAT", MM_CTRL_FORMAT},
    {"STATUS_INIT_DONE", MM_STATUS_INIT_DONE},
    {"STATUS_FORMAT_BUSY", MM_STATUS_FORMAT_BUSY},
    {"STATUS_FORMAT_DONE", MM_STATUS_FORMAT_DONE},
    {"STATUS_READY", MM_STATUS_READY},
    {"IRQ_POOL_EMPTY", MM_IRQ_POOL_EMPTY},
    {"IRQ_READ_UNC", MM_IRQ_READ_UNC},
    {"IRQ_MAP_UNC", MM_IRQ_MAP_UNC},
    {"IRQ_PROGRAM_FAIL", MM_IRQ_PROGRAM_FAIL},
    {"IRQ_ERASE_FAIL", MM_IRQ_ERASE_FAIL},
    {"IRQ_ALL", MM_IRQ_ALL},
    {"BASE_HI_MASK", MM_BASE_HI_MASK},
    {"WB_SLOTS_MASK", MM_WB_SLOTS_MASK},
    {"COLD_PAGES_MASK", MM_COLD_PAGES_MASK},
    {"PAD_TIMEOUT_MASK", MM_PAD_TIMEOUT_MASK},
    {"DIRTY_WAYS_MASK", MM_DIRTY_WAYS_MASK},
    {"FREE_LOW_MASK", MM_FREE_LOW_MASK},
    {"FREE_CRITICAL_MASK", MM_FREE_CRITICAL_MASK},
    {"DIE_CAP_MASK", MM_DIE_CAP_MASK},
    {"WEAR_THRESHOLD_MASK", MM_WEAR_THRESHOLD_MASK},
    {"UNC_LPN_MASK", MM_UNC_LPN_MASK},
    {"FREE_COUNT_MASK", MM_FREE_COUNT_MASK},
    {"COLD_PAGES_RESET", MM_COLD_PAGES_RESET},
    {"PAD_TIMEOUT_RESET", MM_PAD_TIMEOUT_RESET},
    {"DIRTY_WAYS_RESET", MM_DIRTY_WAYS_RESET},
    {"FREE_LOW_RESET", MM_FREE_LOW_RESET},
    {"FREE_CRITICAL_RESET", MM_FREE_CRITICAL_RESET},
    {"DIE_CAP_RESET", MM_DIE_CAP_RESET},
    {"WEAR_THRESHOLD_RESET", MM_WEAR_THRESHOLD_RESET},
};

/* Verilator builds this file as C++, and the bench imports the function by its C name. */
#ifdef __cplusplus
extern "C" long long mm_header_value(const char *name);
#endif

/* Returns the header's value for a name without its MM_ or MM_REG_ prefix, or -1 if absent. */
long long mm_header_value(const char *name) {
  for (unsigned index = 0; index < sizeof header_values / sizeof header_values[0]; index++) {
    if (strcmp(header_values[index].name, name) == 0) return header_values[index].value;
  }
  return -1;
}
