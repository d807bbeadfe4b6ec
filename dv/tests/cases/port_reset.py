# ----------------------------------------------------------------------------
# port_reset.py : port reset of one port under traffic
# ----------------------------------------------------------------------------

from eo_ref_model import (REG_PORT_CTRL, REG_PORT_STATUS, PORT_RESET, PORT_RX_EN,
                          PORT_TX_EN, STATUS_SYNC, COUNTERS_PER_PORT, REG_COUNTER)

SEED = 109
SIZES = ("full",)

PORT = 5
HOLD_CYCLES = 48


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)
    b.check_cycles(0, (sync + 2 * sizes.control + 8) * 8 - 1)

    # Input 5 feeds many outputs and output 5 is busy
    weights = [1.0] * sizes.ports
    weights[PORT] = 12.0
    total = sum(weights)
    calendar = b.walk_calendar(reserve=0.7, change=0.6,
                               weights=[w / total for w in weights],
                               fixed={PORT: 0x80 | (PORT + 1)})
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot

    hold = (first + 200) * 8 + 3
    b.write(REG_PORT_CTRL + 4 * PORT, PORT_RX_EN | PORT_TX_EN | PORT_RESET,
            cycle=hold, exact=True, label="port reset")
    b.write(REG_PORT_CTRL + 4 * PORT, PORT_RX_EN | PORT_TX_EN,
            cycle=hold + HOLD_CYCLES, exact=True, label="release")
    b.read(REG_PORT_STATUS + 4 * PORT, mask=STATUS_SYNC, value=0,
           label="first access after the release")
    b.read(REG_PORT_CTRL + 4 * PORT, value=PORT_RX_EN | PORT_TX_EN)
    b.read(REG_PORT_STATUS + 4 * PORT, mask=STATUS_SYNC, value=STATUS_SYNC,
           cycle=hold + 40 * 8, label="resynchronised")
    b.read(REG_PORT_STATUS + 4 * (PORT + 1), mask=0xF, value=STATUS_SYNC)

    last = first + sizes.slots // 2
    b.traffic(first - 2 * sizes.control, last)
    b.check(first - sizes.control, last)
    # Every counter, once the traffic has ended
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   cycle=(last + 2) * 8 if not (port or index) else 0,
                   label="every counter" if not (port or index) else "")
    b.finish()
