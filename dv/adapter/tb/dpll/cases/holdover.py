# ----------------------------------------------------------------------------
# holdover.py : holdover entry, the events that hold it off, and recovery
# ----------------------------------------------------------------------------
# Each channel tracks, then its samples stop. The first check that finds
# DPLL_HOLDOVER_SLOTS slots since its last sample is placed from the rule of
# the specification, and a sample's reacquire request, a sample, a timer load
# or an OUT_EN clear is put against it.

SEED = 53
SIZES = ("full", "proof")


def build(s):
    limit = 40 if s.full() else 12
    period = 64 if s.full() else 24
    s.length = 40000 if s.full() else 18000
    s.common(lock_cells=4, holdover_slots=limit)
    channels = list(range(8)) if s.full() else list(range(4))
    for channel in channels:
        rate = 0.07 + 0.11 * channel
        s.track(channel, rate, 10.0 * channel - 30.0, period, 100, s.length - 100,
                offset=7 * channel)
    quiet = 30 * period + limit * 8

    def silence(channel, first):
        """Samples of channel stop after first; returns the check cycle."""
        s.clear_samples(channel, first + 1, first + quiet)
        last = s.last_sample(channel, first + 1)
        return last, s.holdover_check(channel, last, limit)

    def request(cycle, channel):
        """A reacquire request of channel in cycle, from a glitched sample."""
        s.sample(cycle - 8, channel, force=True, glitch=3000)

    # Plain entry, and the sample after it acquiring
    start = 3000
    silence(0, start)

    # A request of another channel in the cycle of the entry
    last, check = silence(1, start + 2000)
    request(check + 2, 2)

    # A sample of the channel in y + 1, then entry later
    last, check = silence(3, start + 4000)
    s.sample(check + 1, 3, force=True)

    # A sample in y - 6 and in y - 7, against a small holdover limit
    last, check = silence(0, start + 6000)
    s.sample(check - 6, 0, force=True)
    last, check = silence(1, start + 8000)
    s.sample(check - 7, 1, force=True)

    # OUT_EN clear in y + 1 and in y + 2
    last, check = silence(2, start + 10000)
    s.disable(2, check + 1, check + 1)
    last, check = silence(3, start + 12000)
    s.disable(3, check + 2, check + 2)

    # A timer load in y + 1 that keeps the local time
    last, check = silence(0, start + 14000 if s.full() else start + 11500)
    times = s.times()
    s.load_time(check + 1, times[check + 1] + 1)

    # A timer load and a long OUT_EN clear while channels are in holdover
    start_ = start + (16000 if s.full() else 12500)
    last, check = silence(1, start_)
    s.load_time(check + 300, s.times()[check + 301])
    last, check = silence(2, start_ + 1000)
    s.disable(2, check + 200, check + 260)

    # Samples in the cycle of the entry and the cycle after, before the
    # reassembler has seen the request
    if s.full():
        last, check = silence(4, start + 20000)
        s.sample(check + 2, 4, force=True)
        s.sample(check + 3, 4, force=True)
        last, check = silence(5, start + 24000)
        request(check + 2, 6)
        request(check + 2 + s.channels, 7)
        silence(7, start + 26000)
        silence(6, start + 26000 + 9)
