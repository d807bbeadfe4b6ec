# ----------------------------------------------------------------------------
# drain.py : old bank read-only from commit to swap
# ----------------------------------------------------------------------------

import numpy as np

from eo_ref_model import (REG_CAL_ACCESS, REG_CAL_DATA, REG_CAL_STATUS, REG_GRANT_LEAD,
                          REG_INT_ENABLE, REG_INT_STATUS, REG_SWITCH_CTRL,
                          REG_SWITCH_FRAME, CAL_WRITE, INT_SWITCH_DONE,
                          INT_SWITCH_MISSED, SWITCH_ARM, SWITCH_COMMIT)

SEED = 106
SIZES = ("full",)

LATE_ROW = 1010


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.write(REG_INT_ENABLE, INT_SWITCH_DONE)
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)

    old = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(old, label="load calendar A")
    plan_old = b.switch(label="arm for calendar A")
    b.read(REG_INT_STATUS, mask=INT_SWITCH_DONE, value=INT_SWITCH_DONE,
           cycle=plan_old.swap + 8)
    b.write(REG_INT_STATUS, INT_SWITCH_DONE)

    new = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(new, cycle=plan_old.swap + 64, label="load calendar B")

    # Arm with several hundred cycles left before the commit
    decision = b.ready(accesses=3)
    frame = b.sched_position(decision + 800) // sizes.slots
    b.write(REG_SWITCH_FRAME, frame)
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT)
    plan = b.arm(frame, decision, label="arm for calendar B")

    # While armed
    row = old[LATE_ROW].copy()
    while np.array_equal(row, old[LATE_ROW]) or np.array_equal(row, new[LATE_ROW]):
        row = b.entries(sizes.ports, 0.6, None)
    for index in range(sizes.data_words):
        value = b.word(row, index)
        b.write(REG_CAL_DATA + 4 * index, value,
                label="row for after the swap" if not index else "")
    b.write(REG_GRANT_LEAD, 20, expect="err", label="grant lead while armed")
    b.write(REG_CAL_ACCESS, CAL_WRITE | LATE_ROW, expect="err", label="row write while armed")
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT, expect="err")
    b.read(REG_CAL_STATUS, mask=0x1F, value=0x0D, label="armed")
    if b.worst >= plan.commit:
        raise ValueError("armed accesses run into the commit")

    # While draining
    b.write(REG_CAL_ACCESS, CAL_WRITE | LATE_ROW, cycle=plan.commit + 16, exact=True,
            expect="err", label="row write while draining")
    b.write(REG_SWITCH_CTRL, SWITCH_ARM, expect="err", label="second arm")
    b.write(REG_SWITCH_FRAME, frame + 1, expect="err")
    b.read(REG_CAL_STATUS, mask=0x1F, value=0x15, label="draining")
    if b.worst >= plan.swap:
        raise ValueError("draining accesses run into the swap")

    # First cycle after the interrupt
    b.irqwait(plan.swap + 256, plan.swap + 2, label="wait for SWITCH_DONE")
    b.write(REG_CAL_ACCESS, CAL_WRITE | LATE_ROW, expect="ok",
            label="row write after the interrupt")
    b.read(REG_CAL_STATUS, mask=0x1F, value=0x03)
    b.read(REG_INT_STATUS, mask=INT_SWITCH_DONE | INT_SWITCH_MISSED,
           value=INT_SWITCH_DONE)
    b.read_row(LATE_ROW, row)
    b.read_row(LATE_ROW, new[LATE_ROW], active=True)

    first = plan.first_slot
    b.traffic(first - sizes.slots - sizes.control, first + sizes.slots // 2)
    b.check(first - sizes.slots - 8, first + sizes.slots // 2)
    b.finish()
