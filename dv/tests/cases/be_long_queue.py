# ----------------------------------------------------------------------------
# be_long_queue.py : more than 32,767 cells queued for one output
# ----------------------------------------------------------------------------

from eo_ref_model import CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL

SEED = 122
SIZES = ("full",)

POOL   = 96
PORT   = 3
OUTPUT = 7
QUEUE  = 33_000
OTHER  = 200


def build(b):
    sizes = b.sizes

    # Input 3 and output 7 are never reserved, so the queue drains at one cell a slot
    calendar = b.random_calendar(reserve=0.3)
    for row in sizes.data_rows():
        calendar[row, OUTPUT] = 0
        for output in range(sizes.ports):
            if calendar[row, output] == 0x80 | PORT:
                calendar[row, output] = 0x80 | (PORT + 1)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    b.queue(PORT, OUTPUT, 0, QUEUE)
    b.queue(PORT + 2, OUTPUT, 0, OTHER)
    b.queue(PORT, OUTPUT + 1, 0, OTHER)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    # Reports past the limit are refused until the card keeps to it again. The
    # first report sets the baseline, so the refusal hits the reports after it.
    b.overrun(PORT, 0, (first + 100) * 8)

    frames = (QUEUE + 2 * OTHER) // len(sizes.data_rows()) + 2
    quiet = b.best_effort_stop((first + frames * sizes.slots) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(last - sizes.slots, last)
    b.finish()
