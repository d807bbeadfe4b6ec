# ----------------------------------------------------------------------------
# engine_demand_error.py : row and column over 1,008 under traffic
# ----------------------------------------------------------------------------

from eo_ref_model import (ENGINE_DEMAND_ERROR, ERROR_INDEX_SHIFT, FRAME_MODULUS,
                          INT_DEMAND_ERROR, INT_SWITCH_DONE, INT_SWITCH_MISSED,
                          REG_CAL_STATUS, REG_ENGINE_STATUS, REG_INT_ENABLE,
                          REG_INT_STATUS, REG_PERM_COUNT, REG_SWITCH_CTRL,
                          REG_SWITCH_FRAME, SLOT_CYCLES, SWITCH_ARM)
from eo_schedule_model import directed_case, run

SEED = 123
SIZES = ("full",)

STATUS_FIELDS = 0x3F0F
SHADOW_ROWS = (1, 300, 637, 1023)

# No limit is specified for a demand error, so the case sets one frame. A
# later interrupt fails the irqwait, and the traffic check covers the frame.
DEMAND_ERROR_LIMIT = 8192


def failing_run(b, name, active, shadow):
    demand = directed_case(name)
    index = run(demand).error_index
    b.load_demand(demand, label=f"{name} demand")
    start = b.start_engine(label=f"start with the {name} demand")
    b.irqwait_engine(start + DEMAND_ERROR_LIMIT, label="wait for DEMAND_ERROR")

    # Error reported, no completion
    b.read(REG_ENGINE_STATUS, mask=STATUS_FIELDS,
           value=ENGINE_DEMAND_ERROR | index << ERROR_INDEX_SHIFT,
           label=f"error index {index}")
    b.read(REG_INT_STATUS, mask=0x3E, value=INT_DEMAND_ERROR)
    b.read(REG_PERM_COUNT, value=0)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x01, label="shadow stays not valid")

    # Arm refused for the invalid shadow, not as a missed boundary
    frame = (b.frame_of(b.worst) + 64) % FRAME_MODULUS
    b.write(REG_SWITCH_FRAME, frame)
    b.write(REG_SWITCH_CTRL, SWITCH_ARM, expect="err", label="arm after the error")
    b.read(REG_INT_STATUS, mask=INT_SWITCH_MISSED, value=0)

    # Both banks as they were
    for row in SHADOW_ROWS:
        b.read_row(row, shadow[row], label=f"shadow row {row}" if row == 1 else "")
    b.read_row(SHADOW_ROWS[1], active[SHADOW_ROWS[1]], active=True,
               label="active row")
    b.write(REG_INT_STATUS, INT_DEMAND_ERROR)


def build(b):
    sizes = b.sizes
    b.new_epoch()
    b.random_links()
    b.write(REG_INT_ENABLE, INT_DEMAND_ERROR)
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)

    # Calendar A active through the load
    active = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(active, label="load calendar A")
    plan = b.switch(label="arm for calendar A")

    # A few rows of calendar B in the shadow
    shadow = b.walk_calendar(reserve=0.5, change=1.0)
    b.write(REG_INT_STATUS, INT_SWITCH_DONE, cycle=plan.swap + 64, label="after the swap")
    for row in SHADOW_ROWS:
        b.write_row(row, shadow[row], expect="ok")

    failing_run(b, "row_over", active, shadow)
    failing_run(b, "column_over", active, shadow)

    first = plan.first_slot
    last = -(-b.worst // SLOT_CYCLES) + 16
    b.traffic(first - 2 * sizes.control, last + 8)
    b.check(first - sizes.control, last)
    b.finish()
