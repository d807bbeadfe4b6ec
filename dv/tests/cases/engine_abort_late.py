# ----------------------------------------------------------------------------
# engine_abort_late.py : abort sweep across the completion of an engine run
# ----------------------------------------------------------------------------

import numpy as np

from eo_ref_model import (ENGINE_ABORT, ENGINE_DONE, REG_CAL_STATUS, REG_ENGINE_CTRL,
                          REG_ENGINE_CYCLES, REG_ENGINE_STATUS, REG_INT_STATUS, REG_PERM_COUNT,
                          REG_STATUS, engine_limits)
import eo_schedule_model as schedule

SEED = 133
SIZES = ("proof",)

DEMAND = ((1, 2, 7, 1), (2, 3, 3, 3), (3, 3, 1, 3), (2, 5, 1, 4))

# Sweep from just after START to past the longest run the demand allows
FIRST_OFFSET = 8
PAST_BOUND   = 24
PROBE_LEAD   = 4
SETTLE_SPARE = 64

STATUS_FIELDS = 0x3F0F
CAL_FIELDS    = 0x1D
INT_FIELDS    = 0x3E

SETTLE_READS = (
    (REG_ENGINE_STATUS, STATUS_FIELDS, "status"),
    (REG_CAL_STATUS,    CAL_FIELDS,    "shadow"),
    (REG_ENGINE_CYCLES, 0xFFFFFFFF,    "cycles"),
    (REG_PERM_COUNT,    0xFFFFFFFF,    "perms"),
    (REG_INT_STATUS,    INT_FIELDS,    "interrupts"),
)


def sweep_run(b, demand, offset, limits):
    """One epoch: START, ABORT offset cycles after it between two busy probes, settle reads."""
    b.new_epoch()
    b.load_demand(demand, label=f"demand, abort offset {offset}")
    start = b.start_engine()
    b.race(b.epoch.ops[-1], "start", offset)

    probe = b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, cycle=start + offset - PROBE_LEAD,
                   exact=True, label="busy probe before the abort")
    b.race(probe, "probe", offset)
    abort = b.write(REG_ENGINE_CTRL, ENGINE_ABORT, cycle=start + offset, exact=True,
                    expect="ok", label=f"abort {offset} cycles after START")
    b.race(abort, "abort", offset)
    echo = b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, label="busy right after the abort")
    b.race(echo, "echo", offset)

    # Both outcomes have ended by the settle point
    settled = start + max(limits.run_limit, offset + limits.abort_limit) + SETTLE_SPARE
    for index, (address, mask, role) in enumerate(SETTLE_READS):
        read = b.read(address, mask=mask, cycle=0 if index else settled,
                      label="" if index else "outcome after the settle")
        b.race(read, role, offset)
    b.read(REG_STATUS, mask=3, value=1, label="ring empty, engine idle")
    b.finish()


def build(b):
    sizes = b.sizes
    limits = engine_limits(sizes)
    demand = np.array(DEMAND, dtype=np.int64)
    expected = schedule.run(demand, sizes.slots, sizes.control)
    bound = schedule.cycle_bound(demand, sizes.slots, sizes.control)

    for offset in range(FIRST_OFFSET, bound + PAST_BOUND + 1):
        sweep_run(b, demand, offset, limits)

    # Completed run switched in, so the calendar reaches the pins
    sync = b.engine_epoch()

    b.load_demand(demand, label="demand for the completed run")
    start = b.start_engine(label="start without an abort")
    b.irqwait_engine(start + limits.run_limit + SETTLE_SPARE, label="wait for ENGINE_DONE")
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS, value=ENGINE_DONE, label="run done")
    b.read(REG_PERM_COUNT, value=expected.perm_count)
    b.read(REG_ENGINE_CYCLES, mask=limits.cycles_zero, value=0)
    b.read(REG_CAL_STATUS, mask=CAL_FIELDS, value=0x04)

    b.check_engine_calendar()
    b.finish()
