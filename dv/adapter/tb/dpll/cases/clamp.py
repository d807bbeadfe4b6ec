# ----------------------------------------------------------------------------
# clamp.py : f_c held at both clamp limits, and limits moved while tracking
# ----------------------------------------------------------------------------

SEED = 71
SIZES = ("full", "proof")


def build(s):
    period = 32
    s.length = 26000
    top = s.length - 100
    s.common(lock_cells=4)

    # Offsets beyond a narrow range, each way
    for channel, ppm in ((0, 150.0), (1, -150.0)):
        s.track(channel, 0.3, ppm, period, 100, top, range_ppm=20, offset=3 * channel)

    # KI zero: a small error drives the integral to the limit at once. The
    # low limit of a small nominal rate is zero, and the high limit of a
    # rate near one word per cycle is 2^32 - 1.
    s.configure(2, 0.002, range_ppm=2e6, kp=4, ki=0)
    s.source(2, 0.002)
    s.periodic(2, period, 107, top)
    s.configure(3, 0.99999, range_ppm=100, kp=4, ki=0)
    s.source(3, 0.99999)
    s.periodic(3, period, 109, top)
    for base in range(2000, top, 2000):
        s.sample(base + 7, 2, force=True, glitch=-3)
        s.sample(base + 9, 3, force=True, glitch=3)
        s.sample(base + 1007, 2, force=True, glitch=2)
        s.sample(base + 1009, 3, force=True, glitch=-2)

    # Range of zero, then the range and the nominal rate moved while
    # tracking, the new limits applying from the next update
    nominal = s.configure(0, 0.3, range_ppm=20, kp=3, ki=14)
    s.set(8000, "range", 0, 0)
    s.set(12000, "range", 0, nominal // 1000)
    s.set(16000, "nominal", 0, nominal + nominal // 5000)
    s.set(20000, "nominal", 0, nominal - nominal // 5000)
    s.set(20000, "range", 0, nominal // 50000)

    if s.full():
        for channel in range(4, s.channels, 6):
            s.track(channel, 0.01 * channel, 500.0 - 17 * channel, 256, 200 + channel, top,
                    range_ppm=10 * channel)
