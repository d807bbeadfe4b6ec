# ----------------------------------------------------------------------------
# be_reset_in_flight.py : best-effort reset of an output with grants in flight
# ----------------------------------------------------------------------------

from eo_ref_model import (CTRL_BE_ENABLE, CTRL_ENABLE, PORT_BE_RESET, PORT_RX_EN, PORT_TX_EN,
                          REG_CTRL, REG_PORT_CTRL)

SEED = 132
SIZES = ("full",)

POOL      = 32
PORT      = 9
HOT_QUEUE = 25
QUEUE     = 30

# Resets in mid-traffic at different phases of the slot
RESET_SLOTS = (150, 301, 452)
RESET_PHASES = (1, 4, 6)


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.3)
    for row in sizes.data_rows():
        calendar[row, PORT] = 0
    sync, first, rows = b.best_effort_start(calendar, POOL)

    # Every input backlogged to output 9, so its pool is spent and the ring
    # holds its grants when the resets come
    for port in range(sizes.ports):
        if port != PORT:
            b.queue(port, PORT, 0, HOT_QUEUE)
        b.queue(port, (port + 1) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    for slot, phase in zip(RESET_SLOTS, RESET_PHASES):
        reset = (first + slot) * 8 + phase
        b.write(REG_PORT_CTRL + 4 * PORT, PORT_RX_EN | PORT_TX_EN | PORT_BE_RESET,
                cycle=reset, exact=True, label=f"best-effort reset of port {PORT}")
        b.best_effort_reset(PORT, reset)

    quiet = b.best_effort_stop((first + sizes.slots + 200) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
