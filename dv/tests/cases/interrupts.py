# ----------------------------------------------------------------------------
# interrupts.py : interrupt status, enables, clearing and irq timing
# ----------------------------------------------------------------------------

import eo_ref_model as model
from eo_ref_model import (INT_PORT_ALARM, INT_SWITCH_DONE, INT_SWITCH_MISSED, REG_CAL_STATUS,
                          REG_INT_ENABLE, REG_INT_STATUS, REG_PORT_STATUS, REG_SWITCH_CTRL,
                          REG_SWITCH_FRAME, STATUS_SKEW_LATE, STATUS_SYNC, SWITCH_COMMIT)

SEED = 115
SIZES = ("full", "proof")

LATE_PORT = 17
LATE_SLOTS = 4


def build(b):
    sizes = b.sizes
    control = sizes.control
    b.new_epoch()
    b.random_links(high=12)
    b.enable_all()
    b.write(REG_INT_ENABLE, INT_SWITCH_DONE, label="SWITCH_DONE enabled, nothing set")
    b.irq_after(1, 0)
    b.irq_after(2, 0)
    sync = b.traffic_start()

    # Switch, irq one cycle after INT_STATUS, which is set in the swap cycle
    calendar = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot
    b.irq_at(plan.swap + 1, 0, label="SWITCH_DONE set in the swap cycle")
    b.irq_at(plan.swap + 2, 1)
    b.read(REG_INT_STATUS, value=INT_SWITCH_DONE, cycle=plan.swap + 16,
           label="status after the swap")
    b.write(REG_INT_STATUS, INT_SWITCH_MISSED, label="writing 0 to a set bit keeps it")
    b.irq_after(2, 1)
    b.write(REG_INT_STATUS, INT_SWITCH_DONE, label="write 1 to clear")
    b.irq_after(1, 1)
    b.irq_after(2, 0)
    b.read(REG_INT_STATUS, value=0)

    # Missed arm with its interrupt enabled
    b.write(REG_INT_ENABLE, INT_SWITCH_MISSED)
    passed = (b.frame_of(plan.swap) - 1) % model.FRAME_MODULUS
    b.write(REG_SWITCH_FRAME, passed)
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT)
    decision = (plan.swap // 8 + 48) * 8 + 3
    b.arm(passed, decision, expect="err", label="arm for a passed frame")
    b.irq_at(decision + 1, 0, label="SWITCH_MISSED set in the decision cycle")
    b.irq_at(decision + 2, 1)
    b.write(REG_INT_STATUS, INT_SWITCH_MISSED)
    b.irq_after(2, 0)

    # Status set while disabled, then enabled and disabled
    b.write(REG_INT_ENABLE, 0)
    decision = b.ready() + 32
    b.arm(passed, decision, expect="err", label="missed arm while disabled")
    b.irq_after(2, 0)
    b.read(REG_INT_STATUS, value=INT_SWITCH_MISSED)
    b.write(REG_INT_ENABLE, INT_SWITCH_MISSED | INT_SWITCH_DONE, label="enable a set bit")
    b.irq_after(1, 0)
    b.irq_after(2, 1)
    b.write(REG_INT_ENABLE, INT_SWITCH_DONE, label="disable it again")
    b.irq_after(1, 1)
    b.irq_after(2, 0)
    b.write(REG_INT_STATUS, INT_SWITCH_MISSED)
    b.read(REG_CAL_STATUS, mask=0x1C, value=0x04, label="shadow still valid")

    # Port alarm from late cells on one link
    b.write(REG_INT_ENABLE, INT_PORT_ALARM)
    late_start = b.worst // 8 + 2 * control
    late_start += 4 - late_start % control if late_start % control < 4 else 0
    late = [late_start + k for k in range(LATE_SLOTS)]
    late_port = LATE_PORT % sizes.ports
    delay = b.epoch.links.get(late_port, 0)

    def special(port, slot_index):
        if port == late_port and slot_index in late:
            return []
        return None


    # Cells of slot t - 4 sent in the time of slot t arrive 32 cycles late
    pin = None
    for slot_index in late:
        stamp = slot_index - 4
        cycle = slot_index * 8 + model.WINDOW_OFFSET + b.offsets[late_port]
        b.epoch.cells.append(model.Cell(
            port=late_port, cycle=cycle - delay, type=model.TYPE_TDM, flags=0,
            tag=int(b.rng.integers(1, 1 << 24)), frame=b.frame_number(stamp),
            slot=stamp % sizes.slots))
        pin = cycle if pin is None else pin
    b.irq_at(pin + 2, 0, label="late cell, alarm set in the header check cycle")
    b.irq_at(pin + 3, 1)

    after = (late[-1] + 8) * 8
    b.read(REG_PORT_STATUS + 4 * late_port, mask=0xF, value=STATUS_SYNC | STATUS_SKEW_LATE,
           cycle=after, label="skew alarm")
    b.read(REG_INT_STATUS, mask=INT_PORT_ALARM, value=INT_PORT_ALARM)
    b.write(REG_INT_STATUS, INT_PORT_ALARM, label="PORT_ALARM is cleared only through PORT_STATUS")
    b.irq_after(2, 1)
    b.read(REG_INT_STATUS, mask=INT_PORT_ALARM, value=INT_PORT_ALARM)
    b.write(REG_PORT_STATUS + 4 * late_port, STATUS_SKEW_LATE, label="alarm cleared")
    b.irq_after(1, 1)
    b.irq_after(2, 0)
    b.read(REG_PORT_STATUS + 4 * late_port, mask=0xF, value=STATUS_SYNC)
    b.read(REG_INT_STATUS, value=0)
    last = max(first + sizes.slots // 2, b.worst // 8 + 16)
    b.traffic(sync, last, special=special)
    b.check(first - control, last)
    b.finish()
