# ----------------------------------------------------------------------------
# rst_n.py : element reset under traffic and a fresh start
# ----------------------------------------------------------------------------

from eo_ref_model import (ID_VALUE, REG_CAL_ACCESS, REG_CAL_STATUS, REG_CTRL,
                          REG_GRANT_LEAD, REG_ID, REG_PORT_CTRL, REG_PORT_STATUS,
                          REG_TIMER, CAL_ACTIVE, GRANT_LEAD_RESET, COUNTERS_PER_PORT, REG_COUNTER)

SEED = 110
SIZES = ("full",)


def build(b):
    sizes = b.sizes
    control = sizes.control

    # First epoch, cut short by rst_n
    b.new_epoch()
    b.random_links()
    b.enable_all()
    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * control)
    old = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(old)
    plan = b.switch()
    first = plan.first_slot
    cut = first + 5 * control
    b.traffic(first - 2 * control, cut + 8)
    b.check(first - control, cut - 8)
    b.finish(cut * 8 + 3)

    # Second epoch, from reset
    b.new_epoch(reset_cycles=40)
    b.random_links()
    b.read(REG_ID, cycle=0, exact=True, value=ID_VALUE, label="first cycle after reset")
    b.read(REG_CAL_STATUS, mask=0x1D, value=0, label="no calendar active")
    b.read(REG_CTRL, value=0)
    b.read(REG_GRANT_LEAD, value=GRANT_LEAD_RESET)
    b.read(REG_PORT_CTRL, value=0)
    b.read(REG_PORT_STATUS, value=0)
    b.read(REG_TIMER, mask=0xFFFF0000, value=0)
    b.write(REG_CAL_ACCESS, CAL_ACTIVE | 1, expect="err")
    b.enable_all()
    sync = b.traffic_start()
    b.traffic(sync, sync + 4 * control)
    b.check_cycles(0, (sync + 4 * control + 8) * 8 - 1)

    new = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(new)
    plan = b.switch()
    first = plan.first_slot
    last = first + sizes.slots // 2
    b.traffic(first - 2 * control, last)
    b.check(first - control, last)
    # Every counter, once the traffic has ended
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   cycle=(last + 2) * 8 if not (port or index) else 0,
                   label="every counter" if not (port or index) else "")
    b.finish()
