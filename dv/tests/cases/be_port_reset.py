# ----------------------------------------------------------------------------
# be_port_reset.py : port reset under best-effort traffic
# ----------------------------------------------------------------------------

from eo_ref_model import (CTRL_BE_ENABLE, CTRL_ENABLE, PORT_RESET, PORT_RX_EN, PORT_TX_EN,
                          REG_CTRL, REG_PORT_CTRL)

SEED = 124
SIZES = ("full",)

POOL        = 64
QUEUE       = 40
HOT_QUEUE   = 12
PORT        = 9
HOLD_CYCLES = 30 * 8


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.4)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    # Output 9 backlogged from every input, so the ring holds its grants
    for port in range(sizes.ports):
        if port != PORT:
            b.queue(port, PORT, 0, HOT_QUEUE)
        for step in (1, 2):
            b.queue(port, (port + step) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    hold = (first + 200) * 8 + 3
    b.write(REG_PORT_CTRL + 4 * PORT, PORT_RX_EN | PORT_TX_EN | PORT_RESET,
            cycle=hold, exact=True, label="port reset under best effort")
    b.write(REG_PORT_CTRL + 4 * PORT, PORT_RX_EN | PORT_TX_EN,
            cycle=hold + HOLD_CYCLES, exact=True, label="release")
    b.held(PORT, hold, hold + HOLD_CYCLES)

    quiet = b.best_effort_stop((first + sizes.slots + 200) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
