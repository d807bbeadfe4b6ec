# ----------------------------------------------------------------------------
# switch_last_slot.py : arms in the last slot of a frame
# ----------------------------------------------------------------------------

from eo_ref_model import (REG_CAL_STATUS, REG_INT_STATUS, REG_SWITCH_CTRL,
                          REG_SWITCH_FRAME, INT_SWITCH_MISSED, SWITCH_COMMIT)

SEED = 104
SIZES = ("full",)


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)

    # Calendar A becomes active first
    old = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(old, label="load calendar A")
    plan_old = b.switch(label="arm for calendar A")

    # Calendar B, armed in the last slot of frame F - 1
    new = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(new, cycle=plan_old.swap + 16, label="load calendar B")
    ready = b.ready(accesses=3)
    last_slot = b.last_slot_of_frame(ready + 8)
    decision = last_slot * 8 + 3
    frame = (b.frame_number(last_slot) + 1) % 65536
    b.write(REG_SWITCH_FRAME, frame)
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT)
    plan = b.arm(frame, decision, label="arm in the last slot of frame F - 1")
    if plan.first_slot != last_slot + 1 + sizes.slots:
        raise ValueError("switch is not at the end of frame F")

    # Arm in the last slot of frame F + 1 comes too late
    late_frame = (frame + 1) % 65536
    b.write(REG_SWITCH_FRAME, late_frame, cycle=plan.swap + 16)
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT)
    late_slot = plan.first_slot + sizes.slots - 1
    b.arm(late_frame, late_slot * 8 + 3, expect="err",
          label="arm in the last slot of frame F + 1")
    b.read(REG_INT_STATUS, mask=INT_SWITCH_MISSED, value=INT_SWITCH_MISSED)
    b.read(REG_CAL_STATUS, mask=0x1F, value=0x07, label="B active, shadow valid")

    first = plan.first_slot
    b.traffic(first - sizes.slots - sizes.control, first + sizes.slots + 3 * sizes.control)
    b.check(first - sizes.slots - 8, first + sizes.slots + 3 * sizes.control)
    b.finish()
