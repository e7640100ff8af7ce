/* Compare the register package, as the simulator sees it, with the C header */

#include <stdio.h>
#include <string.h>
#include "../../../sw/include/nd_regs.h"

struct entry {
  const char *name;
  unsigned value;
};

static const struct entry header[] = {
  {"CHIP_INFO", ND_REG_CHIP_INFO},
  {"TRIG_LATENCY", ND_REG_TRIG_LATENCY},
  {"TRIG_WINDOW", ND_REG_TRIG_WINDOW},
  {"TRIG_CONTROL", ND_REG_TRIG_CONTROL},
  {"OUTPUT_MODE", ND_REG_OUTPUT_MODE},
  {"STREAM_EVENTS", ND_REG_STREAM_EVENTS},
  {"SERVICE_RATIO", ND_REG_SERVICE_RATIO},
  {"BUILD_TIMEOUT", ND_REG_BUILD_TIMEOUT},
  {"RESYNC_BOUND", ND_REG_RESYNC_BOUND},
  {"COL_ENABLE_0", ND_REG_COL_ENABLE_0},
  {"COL_ENABLE_1", ND_REG_COL_ENABLE_1},
  {"COL_ENABLE_2", ND_REG_COL_ENABLE_2},
  {"COL_ENABLE_3", ND_REG_COL_ENABLE_3},
  {"CAL_CONTROL", ND_REG_CAL_CONTROL},
  {"INJECT_ROW_MASK", ND_REG_INJECT_ROW_MASK},
  {"INJECT_COL_MASK", ND_REG_INJECT_COL_MASK},
  {"PIX_ROW", ND_REG_PIX_ROW},
  {"PIX_PAIR", ND_REG_PIX_PAIR},
  {"PIX_WRITE", ND_REG_PIX_WRITE},
  {"PIX_READ", ND_REG_PIX_READ},
  {"CORE_SELECT", ND_REG_CORE_SELECT},
  {"CORE_READ", ND_REG_CORE_READ},
  {"MON_CONTROL", ND_REG_MON_CONTROL},
  {"STATUS", ND_REG_STATUS},
  {"MONITOR_BASE", ND_REG_MONITOR_BASE},
  {"RESET_TRIG_LATENCY", ND_RESET_TRIG_LATENCY},
  {"RESET_TRIG_WINDOW", ND_RESET_TRIG_WINDOW},
  {"RESET_OUTPUT_MODE", ND_RESET_OUTPUT_MODE},
  {"RESET_STREAM_EVENTS", ND_RESET_STREAM_EVENTS},
  {"RESET_SERVICE_RATIO", ND_RESET_SERVICE_RATIO},
  {"RESET_BUILD_TIMEOUT", ND_RESET_BUILD_TIMEOUT},
  {"RESET_RESYNC_BOUND", ND_RESET_RESYNC_BOUND},
  {"RESET_INJECT_MASK", ND_RESET_INJECT_MASK},
  {"CHIP_REVISION", ND_CHIP_REVISION},
  {"MON_COUNT", ND_MON_COUNT},
  {"MON_HITS_OUT", ND_MON_HITS_OUT},
  {"MON_HITS_LOST", ND_MON_HITS_LOST},
  {"MON_TMR_CORRECTIONS", ND_MON_TMR_CORRECTIONS},
  {"MON_HITS_STORED", ND_MON_HITS_STORED},
  {"MON_READBACK_DROPPED", ND_MON_READBACK_DROPPED},
  {"MON_HITS_DROPPED", ND_MON_HITS_DROPPED},
  {"READBACK_REGISTER", ND_READBACK_REGISTER},
  {"READBACK_PIXEL", ND_READBACK_PIXEL},
  {"READBACK_STORED", ND_READBACK_STORED},
  {"READBACK_LOST", ND_READBACK_LOST},
  {"READBACK_DROPPED", ND_READBACK_DROPPED},
  {"CORE_STORED", ND_CORE_STORED},
  {"CORE_LOST", ND_CORE_LOST},
  {"CORE_DROPPED", ND_CORE_DROPPED},
};

static int checked;

#ifdef __cplusplus
extern "C" {
#endif

/* Returns 0 when the package value matches the header */
int regmap_check(const char *name, int value) {
  for (size_t i = 0; i < sizeof header / sizeof header[0]; i++) {
    if (strcmp(header[i].name, name) == 0) {
      checked++;
      if (header[i].value != (unsigned)value) {
        printf("regmap: %s is 0x%x in the package and 0x%x in the header\n", name, (unsigned)value,
               header[i].value);
        return 1;
      }
      return 0;
    }
  }
  printf("regmap: %s is not in the header\n", name);
  return 1;
}

/* Every header entry must have been compared */
int regmap_missing(void) {
  int total = (int)(sizeof header / sizeof header[0]);
  if (checked != total) {
    printf("regmap: %d of %d header entries compared\n", checked, total);
  }
  return total - checked;
}

#ifdef __cplusplus
}
#endif
