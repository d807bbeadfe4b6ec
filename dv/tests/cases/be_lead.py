# ----------------------------------------------------------------------------
# be_lead.py : grant lead at both ends of its range under traffic
# ----------------------------------------------------------------------------

from eo_ref_model import (CTRL_BE_ENABLE, CTRL_ENABLE, GRANT_LEAD_MAX, GRANT_LEAD_MIN,
                          REG_CTRL, REG_GRANT_LEAD)

SEED = 125
SIZES = ("full",)

POOL    = 64
QUEUE   = 100
OUTPUTS = 3


def build(b):
    sizes = b.sizes
    calendar = b.random_calendar(reserve=0.3)
    sync, first, rows = b.best_effort_start(calendar, POOL)
    for port in range(sizes.ports):
        for step in range(1, OUTPUTS + 1):
            b.queue(port, (port + 3 * step) % sizes.ports, 0, QUEUE)

    # Shortest lead
    b.write(REG_GRANT_LEAD, GRANT_LEAD_MIN, cycle=(first + 8) * 8, expect="ok",
            label="grant lead 2")
    b.grant_lead = GRANT_LEAD_MIN
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, label="best effort on")
    b.write(REG_GRANT_LEAD, 20, cycle=(first + 200) * 8, expect="err",
            label="grant lead under traffic")
    b.write(REG_GRANT_LEAD, GRANT_LEAD_MAX + 1, expect="err", label="grant lead 58")

    # Stop, let the ring drain, take the longest lead and restart under backlog
    stop = (first + 300) * 8
    b.write(REG_CTRL, CTRL_ENABLE, cycle=stop, label="best effort off")
    empty = stop + (GRANT_LEAD_MIN + 6 + 2) * 8 + 64
    b.write(REG_GRANT_LEAD, GRANT_LEAD_MIN - 1, cycle=empty, expect="err",
            label="grant lead 1")
    b.write(REG_GRANT_LEAD, GRANT_LEAD_MAX, expect="ok", label="grant lead 57")
    b.grant_lead = GRANT_LEAD_MAX
    b.read(REG_GRANT_LEAD, value=GRANT_LEAD_MAX)
    b.write(REG_CTRL, CTRL_ENABLE | CTRL_BE_ENABLE, label="best effort on again")

    quiet = b.best_effort_stop((first + sizes.slots + 400) * 8, POOL)
    last = quiet // 8 + 2 * sizes.control
    b.be_traffic(sync, last + 16, rows)
    b.check(first - sizes.control, last)
    b.finish()
