# ----------------------------------------------------------------------------
# lock_unlock.py : lock after DPLL_LOCK_CELLS clean samples, loss and regain
# ----------------------------------------------------------------------------
# Reset thresholds and lock cells. Errors of a few words, above the unlock
# and below the reacquire threshold, cost the lock and clear the run.

SEED = 83
SIZES = ("full", "proof")


def build(s):
    if s.full():
        s.length = 60000
        plan = [("ODU2", 10.0, 72), ("ODU3", -5.0, 16), ("ODUflex4", 0.0, 140),
                ("ODU2e", 15.0, 70), ("ODU1", -12.0, 280)]
    else:
        s.length = 40000
        plan = [(0.2, 10.0, 24), (0.6, -5.0, 16), (0.9, 0.0, 32), (0.45, 15.0, 20)]
    top = s.length - 100
    for channel, (rate, ppm, period) in enumerate(plan):
        rate = s.rate(rate) if isinstance(rate, str) else rate
        s.track(channel, rate, ppm, period, 100, top, offset=5 * channel, natural_frequency=2e-3)
        first = 100 + 5 * channel + 90 * period
        for index, base in enumerate(range(first, top, 70 * period)):
            glitch = [3, -4, 7, -7, 2, 1, -6, 5][index % 8]
            s.sample(base, channel, force=True, glitch=glitch)
            if index % 3 == 2:
                s.sample(base + period * 20, channel, force=True, glitch=-glitch)
