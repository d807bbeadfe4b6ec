# ----------------------------------------------------------------------------
# acquire_track.py : acquisition and tracking at several rates and offsets
# ----------------------------------------------------------------------------

SEED = 11
SIZES = ("full", "proof")

# Rate, offset in ppm and cells a frame on planes 0 and 1
FULL_CHANNELS = [
    ("ODU0", 0.0, 8, 7), ("ODU0", 20.0, 8, 7), ("ODU0", -20.0, 7, 8),
    ("ODU1", 10.0, 15, 14), ("ODU1", -15.0, 14, 15),
    ("ODUflex4", 5.0, 29, 29), ("ODU2", 20.0, 58, 57), ("ODU2e", -20.0, 60, 59),
    ("ODU3", 12.0, 200, 200),
]

# Words per cycle, offset in ppm and cells a frame on each plane
PROOF_CHANNELS = [(0.05, 30.0, 2), (0.11, -40.0, 3), (0.37, 0.0, 4), (0.83, 60.0, 3)]


def build(s):
    if s.full():
        s.length = s.frames(5)
        s.common(lock_cells=8)
        for channel, (name, ppm, plane0, plane1) in enumerate(FULL_CHANNELS):
            rate = s.rate(name)
            kp, ki = s.shifts(s.frames(1) / (plane0 + plane1))
            s.configure(channel, rate, range_ppm=100, kp=kp, ki=ki)
            s.source(channel, rate, ppm)
            start = 200 + 40 * channel
            s.calendar(channel, 0, plane0, start, s.length)
            s.calendar(channel, 1, plane1, start, s.length)
        return

    s.length = 24000
    s.common(lock_cells=6)
    for channel, (rate, ppm, count) in enumerate(PROOF_CHANNELS):
        kp, ki = s.shifts(s.frames(1) / (2 * count))
        s.configure(channel, rate, range_ppm=300, kp=kp, ki=ki)
        s.source(channel, rate, ppm)
        start = 100 + 300 * channel
        s.calendar(channel, 0, count, start, s.length)
        s.calendar(channel, 1, count, start, s.length)
