# ----------------------------------------------------------------------------
# be_credit_outage.py : CREDIT_INIT limit and a long receive outage
# ----------------------------------------------------------------------------

from eo_ref_model import (CREDIT_INIT_MAX, CTRL_BE_ENABLE, CTRL_ENABLE, REG_CREDIT_INIT,
                          REG_CTRL)

SEED = 133
SIZES = ("full",)

POOL    = 64
PORT    = 5
QUEUE   = 1_100
REFUSED = (0x8000, 40_000, 0xFFFF)

# Line card 5 sends nothing while the element spends the whole pool of
# output 5, so its first header after the outage returns 32,767 credits
OUTAGE_SLACK_SLOTS = 1_500


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.3)
    for row in sizes.data_rows():
        calendar[row, PORT] = 0
        for output in range(sizes.ports):
            if calendar[row, output] == 0x80 | PORT:
                calendar[row, output] = 0
    sync, first, rows = b.best_effort_start(calendar, POOL)

    # Pool limit, values with bit 15 set refused and the largest one taken
    address = REG_CREDIT_INIT + 4 * PORT
    for value in REFUSED:
        b.write(address, value, expect="err", label=f"CREDIT_INIT {value:#x} refused")
    b.read(address, value=POOL, label="CREDIT_INIT unchanged")
    b.write(address, CREDIT_INIT_MAX, label="largest CREDIT_INIT")
    b.read(address, value=CREDIT_INIT_MAX)
    b.epoch.records.append(f"pool {PORT} {CREDIT_INIT_MAX}")

    for port in range(sizes.ports):
        if port != PORT:
            b.queue(port, PORT, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    outage = (first + 4, first + 8 + CREDIT_INIT_MAX * sizes.slots // len(sizes.data_rows())
              + OUTAGE_SLACK_SLOTS)
    remaining = (sizes.ports - 1) * QUEUE - CREDIT_INIT_MAX
    stop = outage[1] + remaining * sizes.slots // len(sizes.data_rows()) + 600
    quiet = b.best_effort_stop(stop * 8, POOL, pools={PORT: CREDIT_INIT_MAX})
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows, silent={PORT: outage})
    b.check(first - sizes.control, last)
    b.finish()
