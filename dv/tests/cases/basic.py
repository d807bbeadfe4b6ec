# ----------------------------------------------------------------------------
# basic.py : random calendar and skew, two frames after the switch
# ----------------------------------------------------------------------------

SEED = 101
SIZES = ("full", "proof")


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.enable_all()

    # Reach SYNC while no calendar is active
    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)
    b.check_cycles(0, (sync + 2 * sizes.control + 8) * 8 - 1)

    calendar = b.random_calendar(reserve=0.6)
    b.load_calendar(calendar)
    plan = b.switch()

    first = plan.first_slot
    last = first + 2 * sizes.slots - 1
    b.traffic(first - 2 * sizes.control, last, requests=True)
    b.check(first - sizes.control, last)
    b.finish()
