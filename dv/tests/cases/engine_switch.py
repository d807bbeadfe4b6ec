# ----------------------------------------------------------------------------
# engine_switch.py : random full demand through the engine
# ----------------------------------------------------------------------------

from eo_ref_model import (ENGINE_CYCLES_ZERO, ENGINE_DONE, ENGINE_RUN_LIMIT, INT_ENGINE_DONE,
                          REG_CAL_STATUS, REG_ENGINE_CYCLES, REG_ENGINE_STATUS, REG_INT_STATUS,
                          REG_PERM_COUNT, REG_STATUS)
from eo_schedule_model import random_full_demand, run

SEED = 121
SIZES = ("full",)

DEMAND_SEED = 7
STATUS_FIELDS = 0x3F0F


def build(b):
    sizes = b.sizes
    demand = random_full_demand(DEMAND_SEED)
    expected = run(demand)

    sync = b.engine_epoch()
    b.check_cycles(0, (sync + 2 * sizes.control + 8) * 8 - 1)

    # Engine run
    b.load_demand(demand, label=f"random full demand, seed {DEMAND_SEED}")
    start = b.start_engine()
    b.irqwait_engine(start + ENGINE_RUN_LIMIT + 64, label="wait for ENGINE_DONE")
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, value=ENGINE_DONE, label="run done")
    b.read(REG_STATUS, mask=2, value=0)
    b.read(REG_PERM_COUNT, value=expected.perm_count)
    b.read(REG_ENGINE_CYCLES, mask=ENGINE_CYCLES_ZERO, value=0)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x04, label="shadow valid from the engine")
    b.read(REG_INT_STATUS, mask=0x3E, value=INT_ENGINE_DONE)
    b.write(REG_INT_STATUS, INT_ENGINE_DONE)

    # Switch to the engine calendar
    plan, _margin = b.arm_after_engine()
    first = plan.first_slot
    last = first + 2 * sizes.slots - 1
    b.traffic(first - 2 * sizes.control, last)
    b.check(first - sizes.control, last)
    b.finish()
