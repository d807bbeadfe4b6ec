# ----------------------------------------------------------------------------
# be_half_calendar.py : best-effort fill beside a 50 % reserved calendar
# ----------------------------------------------------------------------------

import numpy as np

from eo_ref_model import CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL

SEED = 121
SIZES = ("full",)

POOL            = 96
QUEUE           = 400
MEASURED_FRAMES = 3


def half_calendar(b):
    """Each half of the inputs feeds the other half of the outputs in alternate rows."""
    sizes = b.sizes
    half = sizes.ports // 2
    calendar = np.zeros((sizes.slots, sizes.ports), dtype=np.int16)
    for row in sizes.data_rows():
        inputs = b.rng.permutation(half) + (half if row % 2 else 0)
        outputs = range(0, half) if row % 2 else range(half, sizes.ports)
        for output, source in zip(outputs, inputs):
            calendar[row, output] = 0x80 | int(source)
    return calendar


def build(b):
    sizes = b.sizes
    calendar = half_calendar(b)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    # Every input backlogged to every output
    for port in range(sizes.ports):
        for output in range(sizes.ports):
            b.queue(port, output, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    start = first + 2 * sizes.control
    last = start + MEASURED_FRAMES * sizes.slots - 1
    b.read_counters(("UNUSED_GRANT", "REQUEST_ERROR"), cycle=(start + sizes.slots) * 8,
                    label="best-effort counters under full load")
    b.be_traffic(sync, last + 8, rows)
    b.measure(start, last, rows)
    b.check(first - sizes.control, last)
    b.finish()
