# ----------------------------------------------------------------------------
# be_starvation.py : two pairs of one input share a single free slot
# ----------------------------------------------------------------------------

import numpy as np

from eo_ref_model import CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL

SEED = 139
SIZES = ("full", "proof")

POOL        = 100
SHARED_ROW  = 1
INPUT       = 0
OUTPUTS     = (1, 2)
QUEUE_FLOOR = 8

# A load of CAL_ACCESS writes alone waits for the bank at almost every row,
# so the arm is placed two cycles a row beyond the access allowance
ARM_SLACK_PER_ROW = 2

# Frames after best effort is on, by port count. Both exceed PORTS, so the
# round-robin bound is reached in the shared slot.
FRAMES = {32: 34, 4: 40}


def shared_calendar(b):
    """Input 0 and outputs 1 and 2 are free together only in the shared row."""
    sizes = b.sizes
    calendar = np.zeros((sizes.slots, sizes.ports), dtype=np.int16)
    for row in sizes.data_rows():
        if row == SHARED_ROW:
            continue
        calendar[row, 1] = 0x80 | 1
        calendar[row, 2] = 0x80 | 2
        calendar[row, 3] = 0x80 | INPUT
    return calendar


def build(b):
    sizes = b.sizes
    frames = FRAMES[sizes.ports]
    calendar = shared_calendar(b)
    slack = ARM_SLACK_PER_ROW * len(sizes.data_rows())
    sync, first, rows = b.best_effort_start(calendar, POOL, arm_slack=slack)

    # Line card 0 never runs short, because each pair takes at most one grant a frame
    for output in OUTPUTS:
        b.queue(INPUT, output, 0, frames + QUEUE_FLOOR)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    last = first + (frames + 1) * sizes.slots - 1
    b.be_traffic(sync, last + 8, rows)
    b.check(first - sizes.control, last)
    b.finish()
