# ----------------------------------------------------------------------------
# skew_limit.py : links at both window edges and just outside
# ----------------------------------------------------------------------------

from eo_ref_model import (REG_INT_STATUS, REG_PORT_STATUS, SKEW_MAX, STATUS_SKEW_EARLY,
                          STATUS_SKEW_LATE, STATUS_SYNC, INT_PORT_ALARM, COUNTERS_PER_PORT, REG_COUNTER)

SEED = 103
SIZES = ("full",)

EARLIEST = range(0, 8)
LATEST = range(8, 16)
LATE_PORT = 20
EARLY_PORT = 21
LATE_OFFSET = SKEW_MAX + 8
EARLY_OFFSET = -8


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    for port in EARLIEST:
        b.set_link(port, 0, 0)
    for number, port in enumerate(LATEST):
        b.set_link(port, SKEW_MAX, SKEW_MAX if number % 2 else 3)
    b.set_link(LATE_PORT, LATE_OFFSET, 20)
    b.set_link(EARLY_PORT, EARLY_OFFSET, 5)
    b.enable_all()

    def skewed(port, slot_index):
        if sizes.is_control(slot_index % sizes.slots):
            return None
        if port == LATE_PORT:
            return [{"window": "late"}]
        if port == EARLY_PORT:
            return [{"window": "early"}]
        return None

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control, special=skewed)
    b.check_cycles(0, (sync + 2 * sizes.control + 8) * 8 - 1)

    # Favour the edge and out-of-window links as inputs
    weights = [1.0] * sizes.ports
    for port in list(EARLIEST) + list(LATEST):
        weights[port] = 2.0
    weights[LATE_PORT] = weights[EARLY_PORT] = 5.0
    total = sum(weights)
    calendar = b.walk_calendar(reserve=0.7, change=0.6,
                               weights=[w / total for w in weights])
    b.load_calendar(calendar)
    plan = b.switch()

    first = plan.first_slot
    last = first + sizes.slots - 1
    b.traffic(first - 2 * sizes.control, last, special=skewed)
    b.check(first - sizes.control, last)

    # Alarms, read while the traffic runs
    when = (first + 16) * 8
    b.read(REG_PORT_STATUS + 4 * LATE_PORT, mask=0xF, cycle=when,
           value=STATUS_SYNC | STATUS_SKEW_LATE, label="late link alarm")
    b.read(REG_PORT_STATUS + 4 * EARLY_PORT, mask=0xF,
           value=STATUS_SYNC | STATUS_SKEW_EARLY, label="early link alarm")
    for port in (EARLIEST[0], LATEST[0], LATEST[-1]):
        b.read(REG_PORT_STATUS + 4 * port, mask=0xF, value=STATUS_SYNC)
    b.read(REG_INT_STATUS, mask=INT_PORT_ALARM, value=INT_PORT_ALARM)
    # Every counter, once the traffic has ended
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   cycle=(last + 2) * 8 if not (port or index) else 0,
                   label="every counter" if not (port or index) else "")
    b.finish()
