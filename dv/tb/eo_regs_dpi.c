/* ----------------------------------------------------------------------------
 * eo_regs_dpi.c : C register header values for the testbench
 * ------------------------------------------------------------------------- */

#include <string.h>

#include "eo_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Constants by name
 * ========================================================================= */

#define EO_ENTRY(name) { #name, name }

static const struct {
  const char *name;
  unsigned    value;
} constants[] = {
  /* Fixed registers */
  EO_ENTRY(EO_ID),
  EO_ENTRY(EO_CONFIG),
  EO_ENTRY(EO_CTRL),
  EO_ENTRY(EO_GRANT_LEAD),
  EO_ENTRY(EO_STATUS),
  EO_ENTRY(EO_TIMER),
  EO_ENTRY(EO_FRAME_LOAD),
  EO_ENTRY(EO_SWITCH_FRAME),
  EO_ENTRY(EO_SWITCH_CTRL),
  EO_ENTRY(EO_CAL_STATUS),
  EO_ENTRY(EO_CAL_ACCESS),
  EO_ENTRY(EO_ENGINE_CTRL),
  EO_ENTRY(EO_ENGINE_STATUS),
  EO_ENTRY(EO_ENGINE_CYCLES),
  EO_ENTRY(EO_PERM_COUNT),
  EO_ENTRY(EO_INT_STATUS),
  EO_ENTRY(EO_INT_ENABLE),

  /* Fields used by the counter monitor */
  EO_ENTRY(EO_CTRL_ENABLE_MASK),
  EO_ENTRY(EO_CTRL_BE_ENABLE_MASK),
  EO_ENTRY(EO_FRAME_LOAD_FRAME_MASK),
  EO_ENTRY(EO_SWITCH_FRAME_F_MASK),
  EO_ENTRY(EO_SWITCH_CTRL_ARM_MASK),
  EO_ENTRY(EO_SWITCH_CTRL_DISARM_MASK),
  EO_ENTRY(EO_CAL_ACCESS_ROW_MASK),
  EO_ENTRY(EO_CAL_ACCESS_WRITE_MASK),
  EO_ENTRY(EO_CAL_BYTE_SELECT_MASK),
  EO_ENTRY(EO_CAL_BYTE_RESERVED_MASK),
  EO_ENTRY(EO_ENGINE_CTRL_START_MASK),
  EO_ENTRY(EO_PORT_CTRL_RX_EN_MASK),
  EO_ENTRY(EO_PORT_CTRL_TX_EN_MASK),
  EO_ENTRY(EO_PORT_CTRL_PORT_RESET_MASK),
  EO_ENTRY(EO_PORT_CTRL_BE_RESET_MASK),
  EO_ENTRY(EO_GRANT_LEAD_G_MASK),
  EO_ENTRY(EO_GRANT_LEAD_RESET),
  EO_ENTRY(EO_STATUS_RING_EMPTY_MASK),
  EO_ENTRY(EO_PORT_STATUS_CREDIT_ERROR_MASK),
  EO_ENTRY(EO_NUM_COUNTERS),

  /* Fields used by the race monitor */
  EO_ENTRY(EO_ENGINE_STATUS_BUSY_MASK),
  EO_ENTRY(EO_ENGINE_STATUS_DONE_MASK),
  EO_ENTRY(EO_ENGINE_STATUS_DEMAND_ERROR_MASK),
  EO_ENTRY(EO_ENGINE_STATUS_INTERNAL_ERROR_MASK),
  EO_ENTRY(EO_ENGINE_STATUS_ERROR_INDEX_MASK),

  /* Counter indices */
  EO_ENTRY(EO_CNT_RX_GOOD),
  EO_ENTRY(EO_CNT_RX_CRC_ERROR),
  EO_ENTRY(EO_CNT_RX_DROP),
  EO_ENTRY(EO_CNT_DELINEATION_LOSS),
  EO_ENTRY(EO_CNT_TX_DATA),
  EO_ENTRY(EO_CNT_TX_IDLE),
  EO_ENTRY(EO_CNT_MISSING),
  EO_ENTRY(EO_CNT_UNUSED_GRANT),
  EO_ENTRY(EO_CNT_REQUEST_ERROR),
};

/* Returns 1 and the value when the header defines name */
int eo_regs_constant(const char *name, unsigned *value) {
  size_t i;
  for (i = 0; i < sizeof constants / sizeof constants[0]; i++) {
    if (strcmp(constants[i].name, name) == 0) {
      *value = constants[i].value;
      return 1;
    }
  }
  return 0;
}

/* ============================================================================
 * Register addresses by name and index
 * ========================================================================= */

/* Register names as in the stimulus (CTRL, PORT_CTRL, COUNTER). The counter
 * index is looked up by name too, so a wrong EO_CNT_ value moves the access. */
int eo_regs_address(const char *name, int first, const char *second, unsigned *address) {
  char     full[64];
  unsigned counter;

  if (strcmp(name, "CAL_DATA") == 0) {
    *address = EO_CAL_DATA(first);
  } else if (strcmp(name, "PORT_CTRL") == 0) {
    *address = EO_PORT_CTRL(first);
  } else if (strcmp(name, "PORT_STATUS") == 0) {
    *address = EO_PORT_STATUS(first);
  } else if (strcmp(name, "CREDIT_INIT") == 0) {
    *address = EO_CREDIT_INIT(first);
  } else if (strcmp(name, "CREDIT_POOL") == 0) {
    *address = EO_CREDIT_POOL(first);
  } else if (strcmp(name, "DEMAND") == 0) {
    *address = EO_DEMAND(first / EO_DEMAND_ROW_ENTRIES, first % EO_DEMAND_ROW_ENTRIES);
  } else if (strcmp(name, "COUNTER") == 0) {
    if (strlen(second) + 8 > sizeof full) return 0;
    strcpy(full, "EO_CNT_");
    strcat(full, second);
    if (!eo_regs_constant(full, &counter)) return 0;
    *address = EO_COUNTER(first, counter);
  } else {
    if (strlen(name) + 4 > sizeof full) return 0;
    strcpy(full, "EO_");
    strcat(full, name);
    return eo_regs_constant(full, address);
  }
  return 1;
}

#ifdef __cplusplus
}
#endif
