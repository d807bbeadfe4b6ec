# ----------------------------------------------------------------------------
# field_extremes.py : every setting at the ends of its field
# ----------------------------------------------------------------------------
# Each epoch after rst_n holds one set of extremes. The last one also runs
# the local time, the timestamps and the word counts through their wrap.

from fractions import Fraction

SEED = 97
SIZES = ("full", "proof")

EPOCH = 6000
MASK32 = 0xFFFFFFFF


def build(s):
    s.length = 4 * EPOCH
    top = s.length - 60
    starts = [100] + [EPOCH * index for index in range(1, 4)]
    for first in starts[1:]:
        s.reset(first - 20, first - 11)
    last = starts[3]
    s.far_offset = (1 << s.time_bits) - last - 3000
    channels = range(s.channels) if s.full() else range(4)

    # Sources, the fourth epoch's word counts wrapping soon after its start
    rates = {}
    for channel in channels:
        rate = [0.999, 0.5, 0.28, 0.51][channel % 4]
        rates[channel] = rate
        exact = Fraction(round(rate * (1 << 40)), 1 << 40)
        start = -(1 << 20)
        phase = (Fraction(0xFFF0 + channel) - exact * (last + 200 - s.transit - start)) % 65536
        s.source(channel, rate, 0.0, start=start, phase=phase)

    # Channel 1 takes 255 clean samples to lock in the first epoch. In the
    # second and third, channels 0 and 1 have a sample every three cycles,
    # which keeps them out of holdover at zero and one slot.
    for index, first in enumerate(starts):
        stop = starts[index + 1] - 25 if index < 3 else top
        for channel in channels:
            period = 24 + channel % 5
            if index == 0 and channel == 1:
                period = 7
            elif index in (1, 2) and channel < 2:
                period = 3
            s.periodic(channel, period, first + channel, stop)

    # Largest delay, nominal rate and range, shifts of 0 and 31, largest
    # thresholds, lock cells and holdover slots
    s.common(0, lock_threshold=0xFFFF, unlock_threshold=0xFFFF, reacquire_threshold=0xFFFF,
             lock_cells=0xFF, holdover_slots=0xFFFF)
    for channel in channels:
        kind = channel % 4
        s.set(0, "delay", channel, [0xFFFFFF, 0, 0x7FFFFF, 2000][kind])
        s.set(0, "nominal", channel, [MASK32, 0x80000000, 0, 1][kind])
        s.set(0, "range", channel, [MASK32, 0, 0, MASK32][kind])
        s.set(0, "kp", channel, [0, 31, 0, 1][kind])
        s.set(0, "ki", channel, [0, 31, 31, 1][kind])

    # Zero thresholds, lock cells and holdover slots, with ordinary loops
    first = starts[1]
    s.common(first - 15, lock_threshold=0, unlock_threshold=0, reacquire_threshold=0,
             lock_cells=0, holdover_slots=0)
    for channel in channels:
        nominal = s.configure(channel, rates[channel], range_ppm=200, kp=3, ki=12,
                              cycle=first - 15)
        del nominal

    # A lock threshold above the unlock threshold, one holdover slot
    first = starts[2]
    s.common(first - 15, lock_threshold=0x0400, unlock_threshold=0x0100,
             reacquire_threshold=0x1000, lock_cells=1, holdover_slots=1)

    # Reset thresholds; the local timer loaded next to the far time just
    # before both wrap
    first = starts[3]
    s.common(first - 15, lock_threshold=0x80, unlock_threshold=0x200, reacquire_threshold=0x800,
             lock_cells=2, holdover_slots=0xFFFF)
    s.load_time(first + 30, first + 31 + s.far_offset + 7)
    for channel in channels:
        s.clear_samples(channel, first + 20, first + 40)
