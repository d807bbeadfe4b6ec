# ----------------------------------------------------------------------------
# random_long.py : a long run of random traffic, settings and events
# ----------------------------------------------------------------------------

SEED = 101
SIZES = ("full", "proof")


def build(s):
    rng = s.rng
    s.length = 120000 if s.full() else 200000
    top = s.length - 100
    channels = range(s.channels)
    resets = sorted(rng.sample(range(20000, s.length - 20000, 1000), 2))
    for first in resets:
        s.reset(first, first + rng.randrange(1, 20))

    # DPLL_HOLDOVER_SLOTS changes only while rst_n is low
    limits = (16, 300) if s.full() else (8, 64)
    s.common(0, holdover_slots=rng.randrange(*limits), lock_cells=rng.randrange(1, 16))
    for first in resets:
        s.common(first + 1, holdover_slots=rng.randrange(*limits))

    # Channels, their loops and their sources
    periods = {}
    for channel in channels:
        rate = 10 ** rng.uniform(-2.3, -0.005)
        period = rng.randrange(64, 700) if s.full() else rng.randrange(10, 60)
        periods[channel] = period
        kp, ki = s.shifts(period, 10 ** rng.uniform(-3.3, -2.5))
        s.configure(channel, rate, range_ppm=rng.uniform(100, 1000), kp=kp, ki=ki,
                    delay=s.delay + rng.randrange(-200, 200))
        source = s.source(channel, rate, rng.uniform(-80, 80))
        if rng.random() < 0.3:
            source.step(rng.randrange(10000, top), rate * (1 + rng.uniform(-80, 80) * 1e-6))
        if rng.random() < 0.3:
            source.jump(rng.randrange(10000, top), rng.choice([-1, 1]) * rng.randrange(20, 2000))

    # Samples: jittered periods, second samples close behind, glitches and
    # silences long enough for holdover
    for channel in channels:
        period = periods[channel]
        cycle = 100 + rng.randrange(period)
        while cycle < top:
            draw = rng.random()
            if draw < 0.002:
                cycle += period * rng.randrange(50, 300)
                continue
            glitch = 0
            if draw < 0.03:
                glitch = rng.choice([-1, 1]) * rng.randrange(1, 7)
            elif draw < 0.034:
                glitch = rng.choice([-1, 1]) * rng.randrange(9, 5000)
            jitter = rng.randrange(4)
            s.sample(cycle + jitter, channel, glitch=glitch)
            if rng.random() < 0.05:
                s.sample(cycle + jitter + rng.randrange(1, 10), channel)
            cycle += period

    # OUT_EN clears, timer loads of a few cycles' move, settings
    for channel in channels:
        for _ in range(rng.randrange(3)):
            first = rng.randrange(1000, top)
            s.disable(channel, first, first + rng.randrange(0, 300))
    times = s.times()
    for _ in range(4):
        cycle = rng.randrange(1000, top)
        if any(first - 2 <= cycle <= first + 25 for first in resets):
            continue
        s.load_time(cycle, times[cycle + 1] + rng.randrange(-40, 40))
        times = s.times()
    for _ in range(6):
        s.common(rng.randrange(1000, top), lock_threshold=rng.randrange(0x40, 0x200),
                 unlock_threshold=rng.randrange(0x100, 0x600),
                 reacquire_threshold=rng.randrange(0x400, 0x1000),
                 lock_cells=rng.randrange(1, 64))
    for _ in range(4 * len(channels)):
        channel = rng.choice(list(channels))
        cycle = rng.randrange(1000, top)
        field = rng.choice(["kp", "ki", "range", "nominal", "delay"])
        if field in ("kp", "ki"):
            s.set(cycle, field, channel, rng.randrange(2, 20) if field == "kp"
                  else rng.randrange(10, 28))
        elif field == "range":
            s.set(cycle, field, channel, rng.randrange(1 << 20))
        elif field == "nominal":
            current = [value for at, name, index, value in s.changes
                       if name == "nominal" and index == channel][-1]
            s.set(cycle, field, channel, min(0xFFFFFFFF, current + rng.randrange(-3000, 3000)))
        else:
            s.set(cycle, field, channel, s.delay + rng.randrange(-300, 300))
