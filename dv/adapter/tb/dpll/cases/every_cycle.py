# ----------------------------------------------------------------------------
# every_cycle.py : a sample in every cycle, across channels and on one
# ----------------------------------------------------------------------------

SEED = 31

SIZES = ("full", "proof")

def build(s):
    phase = 4000 if s.full() else 3000
    s.length = 4 * phase + 600
    s.common(lock_cells=8)
    for channel in range(s.channels):
        rate = 0.03 + 0.9 * ((channel * 37) % s.channels) / s.channels
        spacing = s.channels if s.full() else 2 * s.channels
        kp, ki = s.shifts(spacing, 2e-3)
        s.configure(channel, rate, range_ppm=500, kp=kp, ki=ki)
        s.source(channel, rate, (channel % 9 - 4) * 10.0)

    # Channels in turn
    for cycle in range(100, 100 + phase):
        s.sample(cycle, cycle % s.channels)

    # Channels at random
    for cycle in range(100 + phase, 100 + 2 * phase):
        s.sample(cycle, s.rng.randrange(s.channels))

    # Runs of one channel, from one to twenty cycles long
    cycle = 100 + 2 * phase
    while cycle < 100 + 3 * phase:
        channel = s.rng.randrange(s.channels)
        run = s.rng.randrange(1, 21)
        for offset in range(run):
            s.sample(cycle + offset, channel)
        cycle += run

    # Channels in turn again, with large errors among them
    for cycle in range(100 + 3 * phase, 100 + 4 * phase):
        glitch = s.rng.choice([0] * 30 + [40, -40, 3, -3])
        s.sample(cycle, (cycle * 5) % s.channels, glitch=glitch)
