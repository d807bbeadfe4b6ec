# ----------------------------------------------------------------------------
# rst_n_short.py : one-cycle rst_n at power-up and under traffic
# ----------------------------------------------------------------------------

from eo_ref_model import (CAL_ACTIVE, COUNTERS_PER_PORT, GRANT_LEAD_RESET, ID_VALUE,
                          INT_BITS, REG_CAL_ACCESS, REG_CAL_STATUS, REG_COUNTER, REG_CTRL,
                          REG_GRANT_LEAD, REG_ID, REG_INT_STATUS, REG_PORT_CTRL,
                          REG_PORT_STATUS, REG_TIMER)

SEED = 117
SIZES = ("full", "proof")


def read_counters(b, cycle=0, label=""):
    for port in range(b.sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            first = not (port or index)
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   cycle=cycle if first else 0, label=label if first else "")


def after_reset(b, label):
    sizes = b.sizes
    b.read(REG_ID, cycle=0, exact=True, value=ID_VALUE, label=label)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0, label="no calendar active")
    b.read(REG_CTRL, value=0)
    b.read(REG_GRANT_LEAD, value=GRANT_LEAD_RESET)
    b.read(REG_INT_STATUS, mask=INT_BITS, value=0)
    b.read(REG_TIMER, mask=0xFFFF0000, value=0)
    for port in (0, sizes.ports - 1):
        b.read(REG_PORT_CTRL + 4 * port, value=0)
        b.read(REG_PORT_STATUS + 4 * port, value=0)
    b.write(REG_CAL_ACCESS, CAL_ACTIVE | 1, expect="err")
    for port in (0, sizes.ports - 1):
        for index in range(COUNTERS_PER_PORT):
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   label="counters zero" if not (port or index) else "")


def run_to_switch(b):
    """Enables, a new calendar and an exact arm. Returns the sync and first slots."""
    b.enable_all()
    sync = b.traffic_start()
    calendar = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(calendar)
    plan = b.switch()
    return sync, plan.first_slot


def build(b):
    sizes = b.sizes
    control = sizes.control

    # Power-up reset of one cycle, cut under traffic after the switch
    b.new_epoch(reset_cycles=1)
    b.random_links()
    after_reset(b, "first cycle after a power-up reset of one cycle")
    sync, first = run_to_switch(b)
    cut = first + 5 * control
    b.traffic(sync, cut + 8)
    b.check_cycles(0, (cut - 8 + 6) * 8 - 1)
    b.finish(cut * 8 + 5)

    # One-cycle reset with a calendar active
    b.new_epoch(reset_cycles=1)
    b.random_links()
    after_reset(b, "first cycle after a reset of one cycle")
    sync, first = run_to_switch(b)
    last = first + max(sizes.slots // 2, 4 * control)
    b.traffic(sync, last)
    b.check_cycles(0, (last + 6) * 8 - 1)
    read_counters(b, cycle=(last + 2) * 8, label="every counter")
    b.finish()
