# ----------------------------------------------------------------------------
# be_idle_crc.py : credit-carrying idle cell with a bad CRC
# ----------------------------------------------------------------------------

from eo_ref_model import CTRL_BE_ENABLE, CTRL_ENABLE, REG_CTRL

SEED = 126
SIZES = ("full",)

POOL    = 64
QUEUE   = 60
OUTPUTS = 4
PORT    = 6


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.5)
    sync, first, rows = b.best_effort_start(calendar, POOL)

    for port in range(sizes.ports):
        for step in range(1, OUTPUTS + 1):
            b.queue(port, (port + step) % sizes.ports, 0, QUEUE)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, cycle=(first + 8) * 8,
            label="best effort on")

    # Bad headers on the free slots of line card 6 that follow slot first + 200,
    # three in a row so SYNC is kept
    errors = {}
    slot_index = first + 200
    while len(errors) < 3:
        row = rows(slot_index)
        busy = {int(e) & 0x1F for e in row if int(e) & 0x80}
        if not sizes.is_control(slot_index % sizes.slots) and PORT not in busy:
            errors[(PORT, slot_index)] = "crc"
        slot_index += 1

    quiet = b.best_effort_stop((first + sizes.slots) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows, errors=errors)
    b.check(first - sizes.control, last)
    b.finish()
