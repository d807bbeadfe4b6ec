# ----------------------------------------------------------------------------
# thresholds.py : lock, unlock and reacquire decisions at their boundaries
# ----------------------------------------------------------------------------
# NOMINAL_RATE and CH_RANGE are zero and KP is zero, so f_c stays zero, every
# acquisition puts P_c on R x 2^32 and every tracking sample moves it there.
# The error of a sample is then R less the R of the last acquiring or
# tracking sample, in whole words, and each boundary can be met exactly.

SEED = 41
SIZES = ("full", "proof")

SPACING = 16
REACQUIRE = "reacquire_threshold"


def build(s):
    s.length = 9000
    channels = [0, s.channels - 1]
    s.common(lock_cells=3)
    for channel in channels:
        s.set(0, "kp", channel, 0)
        s.set(0, "ki", channel, 7)
        s.set(0, "delay", channel, s.rng.randrange(1 << 24))
    state = {channel: {"reference": s.rng.randrange(1 << 16), "acquire": True}
             for channel in channels}
    clock = [100]

    def setting(name, cycle):
        values = [value for at, field, _, value in s.changes if field == name and at <= cycle]
        return values[-1]

    def play(errors, only=None):
        for error in errors:
            for offset, channel in enumerate(only or channels):
                cycle = clock[0] + 3 * offset
                entry = state[channel]
                if entry["acquire"]:
                    received = entry["reference"] + s.rng.randrange(-500, 500)
                    entry["reference"] = received
                    entry["acquire"] = False
                else:
                    received = entry["reference"] + error
                    if abs(error) << 8 > setting(REACQUIRE, cycle + 5):
                        entry["acquire"] = True
                    else:
                        entry["reference"] = received
                s.sample(cycle, channel, received=received & 0xFFFF,
                         timestamp=s.rng.randrange(1 << s.time_bits))
            clock[0] += SPACING

    def settings(**values):
        s.common(clock[0] - SPACING + 8, **values)

    # Reset thresholds: acquisition, lock after three clean samples, unlock
    # above 2 words, reacquire above 8 words
    play([None, 0, 0, 0, 2, 0, 3, 0, 0, 0, -2, -3, 0, 0, 0, 8, 0, 0, 0, -8, 0, 0, 0, 9,
          None, 0, 0, 0, -9, None, 0, 0, 0, 1, 1, 0, 0, 0])

    # One word for every threshold
    settings(lock_threshold=0x100, unlock_threshold=0x100, reacquire_threshold=0x100)
    play([0, 1, 0, 0, 0, 1, -1, 0, 0, 0, 2, None, 0, 0, 0, -2, None, 0, 0, 0])

    # Zero thresholds: never lock, any error reacquires
    settings(lock_threshold=0, unlock_threshold=0, reacquire_threshold=0, lock_cells=0)
    play([0, 0, 0, 1, None, 0, 0, -1, None, 0])

    # Largest thresholds and the half range of the error
    settings(lock_threshold=0xFFFF, unlock_threshold=0xFFFF, reacquire_threshold=0xFFFF,
             lock_cells=0xFF)
    play([255, -255, 256, None, -256, None, 0x7FFF, None, -0x7FFF, None, 0x8000, None]
         + [0] * 260 + [100, -100, 255, 256, None, 0])

    # Lock cells of zero and one
    settings(lock_threshold=0x80, unlock_threshold=0x200, reacquire_threshold=0x800,
             lock_cells=0)
    play([9, None, 0, 3, 1, 0, 0])
    settings(lock_cells=1)
    play([9, None, 1, 0, 3, 0, 0])

    # Settings sampled in x + 5 for the thresholds and x + 6 for the lock
    # cells, each changed in that cycle and in the cycle after, on one channel
    settings(lock_cells=10)
    first = channels[:1]
    play([9, None, 0, 0, 0, 0], only=first)
    s.common(clock[0] + 6, lock_cells=5)
    play([0, 3, 0, 0, 0, 0], only=first)
    s.common(clock[0] - SPACING + 8, lock_cells=10)
    s.common(clock[0] + 7, lock_cells=5)
    play([0, 0, 3], only=first)
    s.common(clock[0] + 5, reacquire_threshold=0xA00)
    play([9, 0], only=first)
    s.common(clock[0] - SPACING + 8, reacquire_threshold=0x800)
    s.common(clock[0] + 6, reacquire_threshold=0xA00)
    play([9, None, 0], only=first)
    s.common(clock[0] + 5, lock_threshold=0x180, unlock_threshold=0x80)
    play([1, 1, 0], only=first)
    s.common(clock[0] + 6, lock_threshold=0x80, unlock_threshold=0x200)
    play([1, 0, 0], only=first)
    s.length = clock[0] + 200
