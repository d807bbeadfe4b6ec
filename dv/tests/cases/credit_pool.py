# ----------------------------------------------------------------------------
# credit_pool.py : credit pool set by CREDIT_INIT and best-effort reset
# ----------------------------------------------------------------------------

from eo_ref_model import (PORT_BE_RESET, PORT_RX_EN, PORT_TX_EN, REG_CREDIT_INIT,
                          REG_CREDIT_POOL, REG_PORT_CTRL)

SEED = 112
SIZES = ("full",)


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.enable_all()

    # Pool readback
    b.write(REG_CREDIT_INIT + 4, 100)
    b.read(REG_CREDIT_POOL + 4, value=100, label="pool follows CREDIT_INIT")
    b.write(REG_PORT_CTRL + 4, PORT_BE_RESET)
    b.read(REG_CREDIT_POOL + 4, value=100, label="pool after best-effort reset")

    # Reserved traffic on a small calendar
    sync = b.traffic_start()
    calendar = b.random_calendar(reserve=0.2)
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot
    last = first + sizes.slots // 8
    b.traffic(min(sync, first - 2 * sizes.control), last, requests=True)
    b.check(first - sizes.control, last)

    # Re-baseline of input 2 under request traffic
    b.write(REG_PORT_CTRL + 8, PORT_RX_EN | PORT_TX_EN | PORT_BE_RESET,
            cycle=(first + 40) * 8 + 5, exact=True, label="best-effort reset of port 2")
    b.read(REG_CREDIT_POOL + 8, value=0)
    b.read_counters(("UNUSED_GRANT", "REQUEST_ERROR"), cycle=(last + 8) * 8,
                    label="request errors of the RV counts")
    b.finish()
