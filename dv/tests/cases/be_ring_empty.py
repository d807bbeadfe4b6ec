# ----------------------------------------------------------------------------
# be_ring_empty.py : RING_EMPTY against the last refund after best effort stops
# ----------------------------------------------------------------------------

from eo_ref_model import (CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL, REG_STATUS,
                          RING_EMPTY_BOUND_CYCLES, RING_EMPTY_BOUND_SLOTS)

SEED = 134
SIZES = ("full",)

POOL    = 64
QUEUE   = 80
OUTPUTS = 3

# STATUS reads every READ_STEP cycles from the stop to past the bound, so
# several fall between the crossbar read of the last slot granted (T + 34)
# and its departure (T + 48)
READ_STEP   = 5
READ_MARGIN = 64
STOPS       = (150, 350)


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.5)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    for port in range(sizes.ports):
        for step in range(1, OUTPUTS + 1):
            b.queue(port, (port + step) % sizes.ports, 0, QUEUE)

    bound = RING_EMPTY_BOUND_SLOTS * b.grant_lead + RING_EMPTY_BOUND_CYCLES
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")
    for slot in STOPS:
        stop = (first + slot) * 8 + 3
        b.write(REG_CTRL, CTRL_ENABLE, cycle=stop, exact=True, label="best effort off")
        cycle = stop + READ_STEP
        while cycle < stop + bound + READ_MARGIN:
            b.read(REG_STATUS, mask=0xFFFFFFFE, value=0, cycle=cycle, exact=True,
                   label="RING_EMPTY checked by the scoreboard" if cycle == stop + READ_STEP else "")
            cycle += READ_STEP
        b.read(REG_STATUS, value=1, cycle=stop + bound + READ_MARGIN + 24,
               label="RING_EMPTY set within 8 x G + 66 cycles")
        b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, label="best effort on again")

    quiet = b.best_effort_stop((first + sizes.slots) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
