# ----------------------------------------------------------------------------
# be_rebaseline.py : best-effort reset of one port under traffic
# ----------------------------------------------------------------------------

from eo_ref_model import (CTRL_BE_ENABLE, CTRL_ENABLE, PORT_BE_RESET, PORT_RX_EN, PORT_TX_EN,
                          REG_CTRL, REG_PORT_CTRL)

SEED = 123
SIZES = ("full",)

POOL  = 64
PORT  = 0
QUEUE = 40


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.4)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    # Line card 0 holds a short and a long queue, and output 0 is busy
    b.queue(PORT, 3, 0, 100)
    b.queue(PORT, 5, 0, 300)
    for port in range(1, sizes.ports):
        b.queue(port, PORT, 0, QUEUE // 2)
        b.queue(port, (port + 1) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    reset = (first + 150) * 8 + 5
    b.write(REG_PORT_CTRL + 4 * PORT, PORT_RX_EN | PORT_TX_EN | PORT_BE_RESET,
            cycle=reset, exact=True, label="best-effort reset of port 0")
    b.best_effort_reset(PORT, reset)

    quiet = b.best_effort_stop((first + sizes.slots + 600) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
