# ----------------------------------------------------------------------------
# full_port.py : one output reserved in every data slot
# ----------------------------------------------------------------------------

SEED = 102
SIZES = ("full",)

OUTPUT = 0
INPUT = 7


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)
    b.check_cycles(0, (sync + 2 * sizes.control + 8) * 8 - 1)

    # Output 0 from one input in all 1,008 data slots, the rest sparse
    calendar = b.walk_calendar(reserve=0.1, change=0.6, fixed={OUTPUT: 0x80 | INPUT})
    b.load_calendar(calendar)
    plan = b.switch()

    first = plan.first_slot
    last = first + sizes.slots + sizes.control
    b.traffic(first - 2 * sizes.control, last)
    b.check(first - sizes.control, last)
    b.finish()
