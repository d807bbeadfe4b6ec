# ----------------------------------------------------------------------------
# engine_full_port.py : one pair in all 1,008 slots from the engine
# ----------------------------------------------------------------------------

from eo_ref_model import (ENGINE_CYCLES_ZERO, ENGINE_DONE, ENGINE_RUN_LIMIT, INT_ENGINE_DONE,
                          REG_CAL_STATUS, REG_ENGINE_CYCLES, REG_ENGINE_STATUS, REG_INT_STATUS,
                          REG_PERM_COUNT)
from eo_schedule_model import directed_case, run

SEED = 122
SIZES = ("full",)

STATUS_FIELDS = 0x3F0F


def build(b):
    demand = directed_case("full_port")
    expected = run(demand)

    sync = b.engine_epoch()

    # Input 5 to output 9 in every data slot, sparse elsewhere
    b.load_demand(demand, label="full_port demand")
    start = b.start_engine()
    b.irqwait_engine(start + ENGINE_RUN_LIMIT + 64, label="wait for ENGINE_DONE")
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, value=ENGINE_DONE, label="run done")
    b.read(REG_PERM_COUNT, value=expected.perm_count)
    b.read(REG_ENGINE_CYCLES, mask=ENGINE_CYCLES_ZERO, value=0)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x04)
    b.read(REG_INT_STATUS, mask=0x3E, value=INT_ENGINE_DONE)

    b.check_engine_calendar()
    b.finish()
