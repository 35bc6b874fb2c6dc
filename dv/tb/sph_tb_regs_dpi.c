/* Register offsets, fields and reset values from the software header */
#include <string.h>

#include "../../sw/sph_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned value;
} named_value_t;

#define NAMED(symbol) {#symbol, (unsigned)(SPH_##symbol)}

/* Registers in offset order */
static const named_value_t registers[] = {
    NAMED(ID),
    NAMED(CONFIG0),
    NAMED(CONFIG1),
    NAMED(CTRL),
    NAMED(STATUS),
    NAMED(INT_ENABLE),
    NAMED(INT_STATUS),
    NAMED(ERR_LOG_STATUS),
    NAMED(ERR_LOG_CTRL),
    NAMED(ERR_REC0),
    NAMED(ERR_REC1),
    NAMED(ERR_REC2),
    NAMED(SF_SINGLE_COUNT),
    NAMED(INJECT_CTRL),
    NAMED(INJECT_TAG_MASK0),
    NAMED(INJECT_TAG_MASK1),
    NAMED(INJECT_DIR_MASK0),
    NAMED(INJECT_DIR_MASK1),
    NAMED(CNT_REQUESTS),
    NAMED(CNT_RETRIES),
    NAMED(CNT_SNOOPS),
    NAMED(CNT_MEM_READS),
    NAMED(CNT_SPEC_DROPPED),
    NAMED(CNT_MEM_WRITES),
    NAMED(CNT_EVICTIONS),
    NAMED(CNT_BACK_INVAL),
    NAMED(CNT_STASH_ACCEPTED),
    NAMED(CNT_STASH_DECLINED),
    NAMED(CNT_STASH_DROPPED),
};

/* Fields, classes and reset values */
static const named_value_t constants[] = {
    NAMED(ID_RESET),
    NAMED(CTRL_RESET),
    NAMED(INT_ENABLE_RESET),
    NAMED(CONFIG0_LARGE),
    NAMED(CONFIG0_SMALL),
    NAMED(CONFIG1_LARGE),
    NAMED(CONFIG1_SMALL),
    NAMED(ID_MINOR_MASK),
    NAMED(ID_MINOR_SHIFT),
    NAMED(ID_MAJOR_MASK),
    NAMED(ID_MAJOR_SHIFT),
    NAMED(ID_BLOCK_SHIFT),
    NAMED(ID_BLOCK_MASK),
    NAMED(CONFIG0_AGENTS_SHIFT),
    NAMED(CONFIG0_TRACKERS_SHIFT),
    NAMED(CONFIG0_SF_WAYS_SHIFT),
    NAMED(CONFIG0_SF_BANKS_SHIFT),
    NAMED(CONFIG0_BUILD_SHIFT),
    NAMED(CONFIG1_SF_SETS_SHIFT),
    NAMED(CONFIG1_SLICE_BITS_SHIFT),
    NAMED(CONFIG1_POINTER_MODE),
    NAMED(CONFIG1_BI_SLOTS_SHIFT),
    NAMED(CONFIG1_WB_ENTRIES_SHIFT),
    NAMED(CTRL_SPEC_READ_EN),
    NAMED(CTRL_COUNTER_CLEAR),
    NAMED(CTRL_STASH_EN),
    NAMED(STATUS_INIT_DONE),
    NAMED(STATUS_RETIRED_WAYS_SHIFT),
    NAMED(STATUS_RETIRED_WAYS_MASK),
    NAMED(INT_ERR_CLASS_MASK),
    NAMED(INT_LOG_OVERFLOW),
    NAMED(ERR_SF_SINGLE),
    NAMED(ERR_SF_DIR_DOUBLE),
    NAMED(ERR_SF_TAG_DOUBLE),
    NAMED(ERR_PROTOCOL),
    NAMED(ERR_AXI_READ),
    NAMED(ERR_AXI_WRITE),
    NAMED(ERR_IO_UNSUPPORTED),
    NAMED(ERR_LOG_DEPTH),
    NAMED(ERR_LOG_STATUS_LEVEL_SHIFT),
    NAMED(ERR_LOG_STATUS_LEVEL_MASK),
    NAMED(ERR_LOG_STATUS_OVERFLOW_SHIFT),
    NAMED(ERR_LOG_STATUS_OVERFLOW_MASK),
    NAMED(ERR_LOG_CTRL_POP),
    NAMED(ERR_LOG_CTRL_CLEAR_OVERFLOW),
    NAMED(ERR_REC0_CLASS_SHIFT),
    NAMED(ERR_REC0_CLASS_MASK),
    NAMED(ERR_REC0_SET_SHIFT),
    NAMED(ERR_REC0_SET_MASK),
    NAMED(ERR_REC0_WAY_SHIFT),
    NAMED(ERR_REC0_WAY_MASK),
    NAMED(ERR_REC0_AGENT_SHIFT),
    NAMED(ERR_REC0_AGENT_MASK),
    NAMED(ERR_REC0_VALID),
    NAMED(ERR_REC2_LINE_HI_MASK),
    NAMED(INJECT_CTRL_ARM),
    NAMED(INJECT_CTRL_SET_SHIFT),
    NAMED(INJECT_CTRL_SET_MASK),
    NAMED(INJECT_CTRL_WAY_SHIFT),
    NAMED(INJECT_CTRL_WAY_MASK),
    NAMED(INJECT_MASK1_MASK),
};

#define COUNT(table) ((int)(sizeof(table) / sizeof((table)[0])))

int sph_regs_count(void) { return COUNT(registers); }

const char *sph_regs_name(int index) {
  return (index >= 0 && index < COUNT(registers)) ? registers[index].name : "";
}

int sph_regs_offset(int index) {
  return (index >= 0 && index < COUNT(registers)) ? (int)registers[index].value : -1;
}

/* Offset of a register by name, or -1 */
int sph_regs_find(const char *name) {
  for (int i = 0; i < COUNT(registers); i++) {
    if (!strcmp(registers[i].name, name)) return (int)registers[i].value;
  }
  return -1;
}

/* A named constant of the header without its prefix; known is cleared when there is none */
int sph_regs_constant(const char *name, int *known) {
  for (int i = 0; i < COUNT(constants); i++) {
    if (!strcmp(constants[i].name, name)) {
      *known = 1;
      return (int)constants[i].value;
    }
  }
  *known = 0;
  return 0;
}

/* Reset value of a register as the header gives it; registers the header
   names no reset value for reset to zero */
int sph_regs_reset(const char *name, int large) {
  if (!strcmp(name, "ID")) return (int)SPH_ID_RESET;
  if (!strcmp(name, "CTRL")) return (int)SPH_CTRL_RESET;
  if (!strcmp(name, "INT_ENABLE")) return (int)SPH_INT_ENABLE_RESET;
  if (!strcmp(name, "CONFIG0")) return (int)(large ? SPH_CONFIG0_LARGE : SPH_CONFIG0_SMALL);
  if (!strcmp(name, "CONFIG1")) return (int)(large ? SPH_CONFIG1_LARGE : SPH_CONFIG1_SMALL);
  return 0;
}

#ifdef __cplusplus
}
#endif
