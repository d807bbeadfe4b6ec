# ----------------------------------------------------------------------------
# engine_busy_rules.py : refusals while busy, abort and restart
# ----------------------------------------------------------------------------

from eo_ref_model import (ACCESS_LIMIT, CAL_WRITE, ENGINE_ABORT, ENGINE_ABORT_LIMIT, ENGINE_BUSY,
                          ENGINE_CYCLES_ZERO, ENGINE_DONE, ENGINE_RUN_LIMIT, ENGINE_RUN_MIN,
                          ENGINE_START, FRAME_MODULUS, REG_CAL_ACCESS, REG_CAL_DATA, REG_CAL_STATUS,
                          REG_DEMAND, REG_ENGINE_CTRL, REG_ENGINE_CYCLES, REG_ENGINE_STATUS,
                          REG_INT_STATUS, REG_PERM_COUNT, REG_STATUS, REG_SWITCH_CTRL,
                          REG_SWITCH_FRAME, SWITCH_ARM, SWITCH_COMMIT)
from eo_schedule_model import directed_case, run

SEED = 124
SIZES = ("full",)

STATUS_FIELDS = 0x3F0F
PROBE_ENTRY = 3


def build(b):
    demand = directed_case("single_perm")
    expected = run(demand)
    probe_value = int(demand.flat[PROBE_ENTRY])

    sync = b.engine_epoch()

    b.load_demand(demand, label="single_perm demand")
    b.write(REG_SWITCH_FRAME, (b.frame_of(b.worst) + 64) % FRAME_MODULUS)
    start = b.start_engine()

    # Refused while busy, all well inside the shortest possible run
    b.write(REG_DEMAND + 4 * PROBE_ENTRY, 5, expect="err", label="demand write while busy")
    b.read(REG_DEMAND + 4 * PROBE_ENTRY, value=0, expect="err", label="demand read while busy")
    b.write(REG_CAL_DATA, 0x81828384)
    b.write(REG_CAL_ACCESS, CAL_WRITE | 1, expect="err", label="shadow write while busy")
    b.write(REG_ENGINE_CTRL, ENGINE_START, expect="err", label="second start")
    b.write(REG_SWITCH_CTRL, SWITCH_ARM, expect="err", label="arm while busy")
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT, expect="err", label="commit valid while busy")
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, value=ENGINE_BUSY, label="busy")
    b.read(REG_STATUS, mask=2, value=2)
    b.read(REG_CAL_STATUS, mask=0x1C, value=0)
    b.read(REG_INT_STATUS, mask=0x3E, value=0)

    # Abort as late as the shortest run allows
    abort = start + ENGINE_RUN_MIN - 2 * (ACCESS_LIMIT + 2)
    b.write(REG_ENGINE_CTRL, ENGINE_ABORT, cycle=abort, exact=True, expect="ok",
            label="abort during the run")
    settled = abort + ENGINE_ABORT_LIMIT + 32
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, value=0, cycle=settled,
           label="busy clear after the abort")
    b.read(REG_CAL_STATUS, mask=0x1C, value=0, label="shadow not valid")
    b.read(REG_INT_STATUS, mask=0x3E, value=0, label="no ENGINE_DONE")
    b.read(REG_PERM_COUNT, value=0)
    b.read(REG_DEMAND + 4 * PROBE_ENTRY, value=probe_value, label="refused write left no trace")

    # Restart from the same demand
    restart = b.start_engine(label="restart")
    b.irqwait_engine(restart + ENGINE_RUN_LIMIT + 64, label="wait for ENGINE_DONE")
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, value=ENGINE_DONE, label="run done")
    b.read(REG_PERM_COUNT, value=expected.perm_count)
    b.read(REG_ENGINE_CYCLES, mask=ENGINE_CYCLES_ZERO, value=0)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x04)

    b.check_engine_calendar()
    b.finish()
