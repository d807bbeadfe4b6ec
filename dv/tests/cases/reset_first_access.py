# ----------------------------------------------------------------------------
# reset_first_access.py : each reset alone under traffic, first access after
# ----------------------------------------------------------------------------

from eo_ref_model import (COUNTERS_PER_PORT, ID_VALUE, INT_BITS, PORT_BE_RESET, PORT_RESET,
                          PORT_RX_EN, PORT_TX_EN, REG_COUNTER, REG_ID, REG_INT_STATUS,
                          REG_PORT_CTRL, REG_PORT_STATUS, SKEW_MAX, STATUS_SYNC)

SEED = 116
SIZES = ("full",)

# One port reset per phase of the slot, so one release meets a header beat
RESET_PORTS = (3, 8, 14, 19, 22, 25, 28, 30)
HOLD_CYCLES = 40
RESET_SPACING = 24
BE_PORT = 11
SLOW_LINKS = range(0, 32, 3)


def counter(port, index):
    return REG_COUNTER + 64 * port + 4 * index


def read_counters(b, ports, label):
    for port in ports:
        for index in range(COUNTERS_PER_PORT):
            b.read(counter(port, index), mask=0, label=label if not (port or index) else "")


def build(b):
    sizes = b.sizes
    control = sizes.control
    running = PORT_RX_EN | PORT_TX_EN

    # First epoch, port resets and a best-effort reset, cut by rst_n
    b.new_epoch()
    b.random_links(high=20)
    for port in SLOW_LINKS:
        b.set_link(port, SKEW_MAX, SKEW_MAX)
    b.enable_all()
    sync = b.traffic_start()
    calendar = b.walk_calendar(reserve=0.7, change=0.6)
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot

    base = (first + 32) * 8
    for number, port in enumerate(RESET_PORTS):
        hold = base + RESET_SPACING * 8 * number
        b.write(REG_PORT_CTRL + 4 * port, running | PORT_RESET, cycle=hold, exact=True,
                label=f"port reset of port {port}")
        release = hold + HOLD_CYCLES + number
        b.write(REG_PORT_CTRL + 4 * port, running, cycle=release, exact=True,
                label=f"release in phase {(release + 2) % 8} of the slot")
        b.read(counter(port, 0), mask=0, label="first access after the release")

    b.write(REG_PORT_CTRL + 4 * BE_PORT, running | PORT_BE_RESET, label="best-effort reset")
    b.read(REG_PORT_CTRL + 4 * BE_PORT, value=running, label="first access after it")
    read_counters(b, (BE_PORT,), "")

    resynced = b.worst + 48 * 8
    b.read(REG_PORT_STATUS + 4 * RESET_PORTS[-1], mask=STATUS_SYNC, value=STATUS_SYNC,
           cycle=resynced, label="resynchronised")
    read_counters(b, RESET_PORTS + (BE_PORT, 0, 1), "counters of the reset ports")
    cut = b.worst // 8 + 3 * control
    b.traffic(sync, cut + 8)
    b.check(first - control, cut - 8)
    b.finish(cut * 8 + 3)

    # Second epoch, counters from zero after rst_n
    b.new_epoch(reset_cycles=40)
    b.random_links(high=20)
    b.read(counter(0, 0), cycle=0, exact=True, mask=0, label="first cycle after rst_n")
    b.read(REG_ID, value=ID_VALUE)
    read_counters(b, range(sizes.ports), "every counter after rst_n")
    b.read(REG_INT_STATUS, mask=INT_BITS, value=0)
    b.enable_all()
    sync = b.traffic_start()
    calendar = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot
    last = first + sizes.slots
    b.traffic(sync, last)
    b.check(first - control, last)
    b.read(counter(0, 4), mask=0, cycle=(first + 16) * 8, label="counting again")
    read_counters(b, range(sizes.ports), "")
    if b.worst >= last * 8:
        raise ValueError("accesses run past the checked traffic")
    b.finish()
