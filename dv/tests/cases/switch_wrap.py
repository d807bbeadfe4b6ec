# ----------------------------------------------------------------------------
# switch_wrap.py : switchover across the frame counter wrap
# ----------------------------------------------------------------------------

from eo_ref_model import (REG_CAL_STATUS, REG_FRAME_LOAD, REG_INT_STATUS,
                          REG_SWITCH_CTRL, REG_SWITCH_FRAME, REG_TIMER,
                          INT_SWITCH_MISSED, SWITCH_COMMIT)

SEED = 105
SIZES = ("full",)

WRAP_FRAME = 65535
FAR_AHEAD = 40000


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()

    # Frame number is set once the load length is known
    load = b.write(REG_FRAME_LOAD, 0, cycle=4, exact=True, label="frame load")
    timer = b.read(REG_TIMER, mask=0xFFFF0000)
    b.enable_all()
    sync = b.traffic_start()
    calendar = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(calendar)

    # Arm for a frame 40,000 ahead, which is behind in half range
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT)
    far = b.write(REG_SWITCH_FRAME, 0)
    refused = b.ready(accesses=1)
    b.arm(0, refused, expect="err", label="arm for the current frame + 40,000")
    b.read(REG_INT_STATUS, mask=INT_SWITCH_MISSED, value=INT_SWITCH_MISSED)
    b.write(REG_INT_STATUS, INT_SWITCH_MISSED)
    b.read(REG_INT_STATUS, mask=INT_SWITCH_MISSED, value=0)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x04, label="shadow still valid")
    b.write(REG_SWITCH_FRAME, WRAP_FRAME)

    # Last cycle in which the arm for frame 65535 is taken
    ready = b.ready(accesses=1)
    frame_cycles = sizes.frame_cycles
    lead = b.grant_lead + 3
    wrap_index = ready // frame_cycles
    while (wrap_index * sizes.slots + sizes.slots - 1 - lead) * 8 + 7 < ready:
        wrap_index += 1
    b.frame_offset = (WRAP_FRAME - wrap_index) % 65536
    load.data = b.frame_offset
    timer.intended = b.frame_offset << 16
    far.data = (b.frame_of(refused) + FAR_AHEAD) % 65536
    cutoff = b.cutoff_slot(WRAP_FRAME, wrap_index * frame_cycles)
    plan = b.arm(WRAP_FRAME, cutoff * 8 + 7, label="last cycle before the cut-off")
    if plan.commit != cutoff * 8 + 8:
        raise ValueError("commit is not in the cycle after the arm")
    b.read(REG_TIMER, mask=0xFFFF0000, cycle=(plan.first_slot + 40) * 8, value=0)

    b.traffic(sync, sync + 2 * sizes.control)
    b.check_cycles(0, (sync + 2 * sizes.control + 8) * 8 - 1)
    first = plan.first_slot
    last = first + 2 * sizes.slots - 1
    b.traffic(first - 2 * sizes.control, last)
    b.check(first - sizes.control, last)
    b.finish()
