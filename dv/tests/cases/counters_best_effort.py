# ----------------------------------------------------------------------------
# counters_best_effort.py : unused grants and request errors made on purpose
# ----------------------------------------------------------------------------

from eo_ref_model import (COUNTER_NAMES, CTRL_BE_ENABLE, CTRL_ENABLE, REG_COUNTER,
                          REG_CTRL)

SEED = 131
SIZES = ("full",)

POOL    = 64
QUEUE   = 60
OUTPUTS = 4

# Line cards that leave grants unused, with the number of grants
SKIPS = ((11, 100, 3), (20, 150, 2))

# Faulty headers of line card 6, slot after the switch and request errors
FAULT_PORT = 6
FAULTS = (("back", 120, 1), ("lead", 170, 1), ("credit", 220, 1), ("both", 300, 2))
CLEAR_SLOT = 260

# Reads well clear of every event, so each one is exact
READ_DELAY_SLOTS = 30


def counter(port, name):
    return REG_COUNTER + 64 * port + 4 * COUNTER_NAMES.index(name)


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.4)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    for port in range(sizes.ports):
        for step in range(1, OUTPUTS + 1):
            b.queue(port, (port + step) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    # Granted slots sent idle, each cell requested again
    for port, slot, count in SKIPS:
        b.skip_grants(port, (first + slot) * 8, count)
    b.tally(None, "UNUSED_GRANT", sum(count for _, _, count in SKIPS))

    # Request and credit counts moved back or too far ahead, a read after each
    # and a clear under traffic before the last
    for kind, slot, _ in FAULTS:
        if slot > CLEAR_SLOT:
            b.write(counter(FAULT_PORT, "REQUEST_ERROR"), 0xFFFFFFFF,
                    cycle=(first + CLEAR_SLOT) * 8, label="clear REQUEST_ERROR")
            b.read(counter(FAULT_PORT, "REQUEST_ERROR"), mask=0, label="read after the clear")
        b.fault(FAULT_PORT, (first + slot) * 8, kind)
        b.read(counter(FAULT_PORT, "REQUEST_ERROR"), mask=0,
               cycle=(first + slot + READ_DELAY_SLOTS) * 8,
               label=f"REQUEST_ERROR after the {kind} fault")
    b.tally(FAULT_PORT, "REQUEST_ERROR", sum(errors for _, _, errors in FAULTS))
    b.tally(None, "REQUEST_ERROR", sum(errors for _, _, errors in FAULTS))

    # Every port while the traffic runs
    b.read_counters(("UNUSED_GRANT", "REQUEST_ERROR"), cycle=(first + 400) * 8,
                    label="best-effort counters under traffic")

    quiet = b.best_effort_stop((first + sizes.slots) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
