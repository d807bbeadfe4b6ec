# ----------------------------------------------------------------------------
# be_lost_grant.py : grant lost on the transmit link, stranded cell re-requested
# ----------------------------------------------------------------------------

from eo_ref_model import CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL

SEED = 127
SIZES = ("full",)

POOL    = 64
QUEUE   = 60
OUTPUTS = 4
LOSSES  = (4, 17, 30)


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.5)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    for port in range(sizes.ports):
        for step in range(1, OUTPUTS + 1):
            b.queue(port, (port + step) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    # The next grant after these cycles is taken as corrupted by the line card
    for index, port in enumerate(LOSSES):
        b.tx_error(port, (first + 100 + 50 * index) * 8)

    quiet = b.best_effort_stop((first + sizes.slots) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
