# ----------------------------------------------------------------------------
# reset_traffic.py : rst_n in the middle of traffic, with samples in flight
# ----------------------------------------------------------------------------

SEED = 79
SIZES = ("full", "proof")

# First cycle and length of each reset
RESETS = [(4000, 1), (7000, 3), (10000, 40), (13000, 1), (16000, 2), (19000, 7)]


def build(s):
    s.length = 22000
    top = s.length - 50
    s.common(lock_cells=3, holdover_slots=20 if s.full() else 6)
    channels = list(range(8)) if s.full() else list(range(4))
    for channel in channels:
        s.track(channel, 0.11 * channel + 0.04, 5.0 * channel, 30, 100, top, offset=channel)
    for first, length in RESETS:
        s.reset(first, first + length - 1)

    # A sample in every cycle before each reset and after it, the first one
    # in the first cycle after the reset
    for first, length in RESETS:
        for cycle in range(first - 12, first):
            s.sample(cycle, channels[cycle % len(channels)], force=True)
        for cycle in range(first + length, first + length + 12):
            s.sample(cycle, channels[(cycle * 3) % len(channels)], force=True)

    # A channel in holdover when rst_n falls
    s.clear_samples(channels[-1], 14000, 16200)

    # A timer load soon after a reset
    times = s.times()
    s.load_time(7010, times[7011] + 5)

    # Lock runs across a reset with one-sample lock
    s.common(12990, lock_cells=0)
