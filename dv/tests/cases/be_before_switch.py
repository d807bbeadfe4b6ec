# ----------------------------------------------------------------------------
# be_before_switch.py : best-effort traffic before the first switchover
# ----------------------------------------------------------------------------

from eo_ref_model import CTRL_BE_ENABLE, CTRL_ENABLE, REG_CREDIT_INIT, REG_CTRL

SEED = 136
SIZES = ("full",)

POOL     = 64
QUEUE    = 30
MEASURED = 200


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    for port in range(sizes.ports):
        b.write(REG_CREDIT_INIT + 4 * port, POOL)
    b.best_effort([POOL] * sizes.ports)
    b.enable_all()
    sync = b.traffic_start()

    # No calendar is active, so every port is free from the start
    for port in range(sizes.ports):
        for output in range(sizes.ports):
            b.queue(port, output, 0, QUEUE)
    on = sync + 2 * sizes.ports
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=on * 8, exact=True,
            label="best effort on with no calendar")
    start = on + 2 * sizes.control
    calendar = b.random_calendar(reserve=0.5)
    b.load_calendar(calendar, cycle=(start + MEASURED) * 8)
    first = b.switch().first_slot

    def rows(slot_index):
        return calendar[slot_index % sizes.slots] if slot_index >= first else None

    b.measure(start, start + MEASURED - 1, rows, label="before_switch")
    quiet = b.best_effort_stop((first + sizes.slots) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(sync, last)
    b.finish()
