# ----------------------------------------------------------------------------
# forced_waits.py : timer loads and OUT_EN clears against samples in flight
# ----------------------------------------------------------------------------
# A load or a clear in cycle z is put k cycles behind a tracking sample, k
# from 0 to 9, so the sample is presented in z - k. Channels lock between the
# loads, so a load also shows its unlock pulses.

SEED = 67
SIZES = ("full", "proof")


def build(s):
    period = 40
    gap = 1200 if s.full() else 900
    s.length = 30 * gap + 2000
    s.common(lock_cells=3)
    channels = list(range(6)) if s.full() else list(range(4))
    for channel in channels:
        s.track(channel, 0.13 + 0.15 * channel, 8.0 * channel - 20.0, period, 100,
                s.length - 50, offset=6 * channel)
    if s.full():
        for channel in range(6, s.channels, 5):
            s.track(channel, 0.5, 0.0, 400, 300 + channel, s.length - 50)
    times = s.times()

    # Timer loads k cycles behind a sample of channel 0, the odd ones moving
    # the local time by a realignment's few cycles
    base = 2000
    for step in range(10):
        sample = base + step * gap
        sample -= (sample - 100) % period
        load = sample + step
        moved = step % 2 * s.rng.choice([-1, 1]) * s.rng.randrange(1, 40)
        s.load_time(load, times[load + 1] + moved)
        times = s.times()

    # An acquisition in the cycle of a load and in the cycle after it
    for step, delay in ((10, 0), (11, 1)):
        load = base + step * gap
        s.sample(load + delay, 1, force=True, acquire=True)
        s.load_time(load, times[load + 1])
        times = s.times()

    # OUT_EN clear for one cycle k cycles behind a sample of channel 1, then
    # clears of several cycles with samples of the channel around them
    for step in range(10):
        sample = base + (12 + step) * gap + 6
        sample -= (sample - 106) % period
        s.disable(1, sample + step, sample + step)
    for step in range(4):
        first = base + (22 + 2 * step) * gap + 300
        s.disable(2, first, first + 5 + 17 * step)
        for offset in (-8, -3, 1, 2, 6 + 17 * step, 7 + 17 * step):
            s.sample(first + offset, 2, force=True)

    # OUT_EN of every channel clear together
    first = base + 29 * gap
    for channel in channels:
        s.disable(channel, first, first + 3)
