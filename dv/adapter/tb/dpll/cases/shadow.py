# ----------------------------------------------------------------------------
# shadow.py : samples of one channel one to nine cycles apart
# ----------------------------------------------------------------------------

SEED = 23
SIZES = ("full", "proof")


def build(s):
    s.length = 30000 if s.full() else 20000
    s.common(lock_cells=4)
    top = s.length - 200

    # Both planes in one slot, one cycle apart
    s.configure(0, 0.21, kp=5, ki=18)
    s.source(0, 0.21, 25.0)
    s.calendar(0, 0, 3, 100, top)
    s.calendar(0, 1, 3, 100, top)

    # Plane 1 in one slot and plane 0 in the next, seven cycles apart
    slots = s.calendar(1, 1, 2, 150, top)
    s.configure(1, 0.09, kp=5, ki=18)
    s.source(1, 0.09, -30.0)
    for start, slot in s.slot_starts(0, top):
        if (slot - 1) % s.slots in slots and slot % s.control:
            s.sample(start + 49, 1)

    # A second sample k cycles behind, k from 1 to 9 in turn
    s.track(2, 0.47, 40.0, 48, 211, top)
    for index, base in enumerate(range(211, top, 48 * 3)):
        s.sample(base + 1 + index % 9, 2, force=True)

    # An acquisition k cycles behind a tracking sample, and samples k cycles
    # behind an acquisition, k from 1 to 7
    s.track(3, 0.66, -10.0, 56, 307, top)
    for index, base in enumerate(range(307 + 56 * 20, top, 56 * 7)):
        gap = 1 + index % 7
        s.sample(base + gap, 3, force=True, acquire=True)
        s.sample(base + gap + 1 + (index // 7) % 6, 3, force=True)

    # Samples behind a reacquire request, still inside its window
    if s.full():
        s.track(4, 0.33, 15.0, 40, 403, top)
        for index, base in enumerate(range(403 + 40 * 30, top, 40 * 25)):
            s.sample(base, 4, force=True, glitch=200)
            s.sample(base + 1 + index % 6, 4, force=True)
            s.sample(base + 7, 4, force=True)
        for channel in range(5, s.channels, 7):
            s.track(channel, 0.02 + 0.013 * channel, channel - 30.0, 512, 600 + channel, top)
    else:
        for index, base in enumerate(range(211 + 48 * 40, top, 48 * 25)):
            s.sample(base, 2, force=True, glitch=-300)
            s.sample(base + 1 + index % 6, 2, force=True)
