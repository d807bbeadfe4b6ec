# ----------------------------------------------------------------------------
# be_frame_load.py : FRAME_LOAD refused while the ring holds a grant
# ----------------------------------------------------------------------------

from eo_ref_model import (ACCESS_LIMIT, CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL, REG_FRAME_LOAD,
                          REG_TIMER, RING_EMPTY_BOUND_CYCLES, RING_EMPTY_BOUND_SLOTS)

SEED = 135
SIZES = ("full", "proof")

POOL    = 64
QUEUE   = 400
OUTPUTS = 3
LINK_MAX = 8
NEW_FRAME = 0x1234


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.4)
    sync, first, rows = b.best_effort_start(calendar, POOL, link_max=LINK_MAX)

    for port in range(sizes.ports):
        for step in range(1, OUTPUTS + 1):
            b.queue(port, (port + step) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    # Line cards stop after slot last. Best effort stops in time for no grant
    # to fall after it, the element is disabled after the last receive beat,
    # and FRAME_LOAD comes while the grants of the last slots are in flight.
    last = first + 6 * sizes.control + 1
    while sizes.is_control(last % sizes.slots):
        last += 1
    lead = b.grant_lead
    b.write(REG_CTRL, CTRL_ENABLE, cycle=last * 8 - 8 * lead - 28, exact=True,
            label="best effort off before the grants of slot last + 1")
    stop = last * 8 + 7 + LINK_MAX + 8
    b.write(REG_CTRL, 0, cycle=stop, exact=True, label="element off after the last beat")
    refused = b.write(REG_FRAME_LOAD, NEW_FRAME, cycle=stop + 4, exact=True, expect="err",
                      label="FRAME_LOAD refused with grants in flight")
    b.ring_busy(refused)

    bound = RING_EMPTY_BOUND_SLOTS * lead + RING_EMPTY_BOUND_CYCLES
    b.write(REG_FRAME_LOAD, NEW_FRAME, cycle=stop + bound + 2 * ACCESS_LIMIT, exact=True,
            label="FRAME_LOAD after the ring has emptied")
    b.read(REG_TIMER, mask=0xFFFF0000, value=NEW_FRAME << 16)

    b.be_traffic(sync, last, rows)
    b.check(first - sizes.control, last - 8)
    b.finish()
