/* ----------------------------------------------------------------------------
 * eo_fa_regs_dpi.c : adapter and element register headers for the testbench
 * ------------------------------------------------------------------------- */

#include <string.h>

#include "eo_fa_regs.h"
#include "eo_regs.h"

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Constants by name
 * ========================================================================= */

#define EO_FA_ENTRY(name) { #name, name }

static const struct {
  const char *name;
  unsigned    value;
} constants[] = {
  /* Adapter map access and switch */
  EO_FA_ENTRY(EO_FA_MAP_DATA),
  EO_FA_ENTRY(EO_FA_MAP_ACCESS),
  EO_FA_ENTRY(EO_FA_MAP_ACCESS_ROW_MASK),
  EO_FA_ENTRY(EO_FA_MAP_ACCESS_WRITE_MASK),
  EO_FA_ENTRY(EO_FA_MAP_ACCESS_ACTIVE_MASK),
  EO_FA_ENTRY(EO_FA_MAP_ACCESS_EGRESS_MASK),
  EO_FA_ENTRY(EO_FA_MAP_CHANNEL_MASK),
  EO_FA_ENTRY(EO_FA_MAP_RESERVED_MASK),
  { "EO_FA_MAP_PLANE_SHIFT0", EO_FA_MAP_PLANE_SHIFT(0) },
  { "EO_FA_MAP_PLANE_SHIFT1", EO_FA_MAP_PLANE_SHIFT(1) },
  EO_FA_ENTRY(EO_FA_SWITCH_FRAME),
  EO_FA_ENTRY(EO_FA_SWITCH_FRAME_F_MASK),
  EO_FA_ENTRY(EO_FA_SWITCH_CTRL),
  EO_FA_ENTRY(EO_FA_SWITCH_CTRL_ARM_MASK),
  EO_FA_ENTRY(EO_FA_SWITCH_CTRL_DISARM_MASK),
  EO_FA_ENTRY(EO_FA_FILL_WORDS),

  /* Element setup of the joined fabric */
  EO_FA_ENTRY(EO_CTRL),
  EO_FA_ENTRY(EO_CTRL_ENABLE_MASK),
  EO_FA_ENTRY(EO_GRANT_LEAD),
  EO_FA_ENTRY(EO_GRANT_LEAD_MIN),
  EO_FA_ENTRY(EO_FRAME_LOAD),
  EO_FA_ENTRY(EO_FRAME_LOAD_FRAME_MASK),
  EO_FA_ENTRY(EO_SWITCH_FRAME),
  EO_FA_ENTRY(EO_SWITCH_CTRL),
  EO_FA_ENTRY(EO_SWITCH_CTRL_ARM_MASK),
  EO_FA_ENTRY(EO_SWITCH_CTRL_COMMIT_VALID_MASK),
  EO_FA_ENTRY(EO_CAL_ACCESS),
  EO_FA_ENTRY(EO_CAL_ACCESS_WRITE_MASK),
  EO_FA_ENTRY(EO_CAL_DATA_OUTPUTS_PER_WORD),
  EO_FA_ENTRY(EO_CAL_BYTE_SELECT_MASK),
  EO_FA_ENTRY(EO_CAL_BYTE_RESERVED_MASK),
  EO_FA_ENTRY(EO_PORT_CTRL_RX_EN_MASK),
  EO_FA_ENTRY(EO_PORT_CTRL_TX_EN_MASK),
};

/* Returns 1 and the value when a header defines name */
int eo_fa_regs_constant(const char *name, unsigned *value) {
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

#define EO_FA_NAMED(name) { #name, EO_FA_##name }

static const struct {
  const char *name;
  unsigned    address;
} fixed[] = {
  EO_FA_NAMED(ID),
  EO_FA_NAMED(CONFIG),
  EO_FA_NAMED(CTRL),
  EO_FA_NAMED(ALIGN),
  EO_FA_NAMED(TX_OFFSET),
  EO_FA_NAMED(LOCK_STATUS),
  EO_FA_NAMED(TIMER),
  EO_FA_NAMED(TX_TIMER),
  EO_FA_NAMED(SWITCH_FRAME),
  EO_FA_NAMED(SWITCH_CTRL),
  EO_FA_NAMED(MAP_STATUS),
  EO_FA_NAMED(MAP_ACCESS),
  EO_FA_NAMED(MAP_DATA),
  EO_FA_NAMED(DPLL_LOCK_THRESHOLD),
  EO_FA_NAMED(DPLL_UNLOCK_THRESHOLD),
  EO_FA_NAMED(DPLL_REACQUIRE_THRESHOLD),
  EO_FA_NAMED(DPLL_LOCK_CELLS),
  EO_FA_NAMED(DPLL_HOLDOVER_SLOTS),
  EO_FA_NAMED(INT_STATUS),
  EO_FA_NAMED(INT_ENABLE),
};

static const struct {
  const char *name;
  unsigned    offset;
} channel_offsets[] = {
  EO_FA_NAMED(CH_CTRL),
  EO_FA_NAMED(CH_STATUS),
  EO_FA_NAMED(CH_IN_BUFFER),
  EO_FA_NAMED(CH_OUT_BUFFER),
  EO_FA_NAMED(CH_CONN_TAG),
  EO_FA_NAMED(CH_EXPECT_TAG),
  EO_FA_NAMED(CH_DELAY),
  EO_FA_NAMED(CH_NOMINAL),
  EO_FA_NAMED(CH_RANGE),
  EO_FA_NAMED(CH_LOOP),
  EO_FA_NAMED(CH_FREQ),
  EO_FA_NAMED(CH_LEVEL),
};

/* Names as the case files write them: CTRL, FILL with its word, CH_CTRL
 * with its channel, PLANE_COUNTER with plane and index. Element registers
 * carry the prefix ELEMENT_. */
int eo_fa_regs_address(const char *name, int first, int second, unsigned *address) {
  size_t i;

  if (strcmp(name, "FILL") == 0) {
    if (first < 0 || (unsigned)first >= EO_FA_FILL_WORDS) return 0;
    *address = EO_FA_FILL(first);
    return 1;
  }
  if (strcmp(name, "PLANE_CTRL") == 0) {
    *address = EO_FA_PLANE_CTRL(first);
    return 1;
  }
  if (strcmp(name, "PLANE_STATUS") == 0) {
    *address = EO_FA_PLANE_STATUS(first);
    return 1;
  }
  if (strcmp(name, "PLANE_OFFSET") == 0) {
    *address = EO_FA_PLANE_OFFSET(first);
    return 1;
  }
  if (strcmp(name, "PLANE_COUNTER") == 0) {
    *address = EO_FA_PLANE_COUNTER(first, second);
    return 1;
  }
  if (strcmp(name, "CHANNEL_COUNTER") == 0) {
    *address = EO_FA_CHANNEL_COUNTER(first, second);
    return 1;
  }
  if (strcmp(name, "ELEMENT_PORT_CTRL") == 0) {
    *address = EO_PORT_CTRL(first);
    return 1;
  }
  if (strcmp(name, "ELEMENT_CAL_DATA") == 0) {
    *address = EO_CAL_DATA(first);
    return 1;
  }
  for (i = 0; i < sizeof channel_offsets / sizeof channel_offsets[0]; i++) {
    if (strcmp(channel_offsets[i].name, name) == 0) {
      *address = EO_FA_CH(first, channel_offsets[i].offset);
      return 1;
    }
  }
  for (i = 0; i < sizeof fixed / sizeof fixed[0]; i++) {
    if (strcmp(fixed[i].name, name) == 0) {
      *address = fixed[i].address;
      return 1;
    }
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
