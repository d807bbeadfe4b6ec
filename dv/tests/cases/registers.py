# ----------------------------------------------------------------------------
# registers.py : identity, reset values and register refusals
# ----------------------------------------------------------------------------

from eo_ref_model import (
    CAL_ACTIVE, CAL_WRITE, CTRL_BE_ENABLE, CTRL_ENABLE, GRANT_LEAD_MAX,
    GRANT_LEAD_MIN, GRANT_LEAD_RESET, ID_VALUE, INT_SWITCH_MISSED, PORT_BE_RESET,
    REG_CAL_ACCESS, REG_CAL_DATA, REG_CAL_STATUS, REG_CONFIG, REG_COUNTER,
    REG_CREDIT_INIT, REG_CREDIT_POOL, REG_CTRL, REG_DEMAND, REG_ENGINE_CTRL,
    REG_ENGINE_CYCLES, REG_ENGINE_STATUS, REG_FRAME_LOAD, REG_GRANT_LEAD, REG_ID,
    REG_INT_ENABLE, REG_INT_STATUS, REG_PERM_COUNT, REG_PORT_CTRL, REG_PORT_STATUS,
    REG_STATUS, REG_SWITCH_CTRL, REG_SWITCH_FRAME, REG_TIMER, SWITCH_ARM,
    SWITCH_COMMIT, SWITCH_DISARM)

SEED = 111
SIZES = ("full",)

UNMAPPED = (0x0002, 0x001C, 0x002C, 0x0034, 0x003C, 0x0078, 0x00FC, 0x0300,
            0x0FFC, 0x2800, 0x4000, 0xFFFC)
READ_ONLY = (REG_ID, REG_CONFIG, REG_STATUS, REG_TIMER, REG_CAL_STATUS,
             REG_ENGINE_STATUS, REG_ENGINE_CYCLES, REG_PERM_COUNT, REG_CREDIT_POOL)
WRITE_ONLY = (REG_FRAME_LOAD, REG_SWITCH_CTRL, REG_CAL_ACCESS, REG_ENGINE_CTRL)


def build(b):
    sizes = b.sizes
    last_port = sizes.ports - 1
    b.new_epoch()
    b.random_links()

    # Identity and reset values
    b.read(REG_ID, value=ID_VALUE, label="identity")
    b.read(REG_CONFIG, value=sizes.config_word)
    for address, value in ((REG_CTRL, 0), (REG_GRANT_LEAD, GRANT_LEAD_RESET),
                           (REG_STATUS, 1), (REG_SWITCH_FRAME, 0),
                           (REG_ENGINE_STATUS, 0), (REG_ENGINE_CYCLES, 0),
                           (REG_PERM_COUNT, 0), (REG_INT_STATUS, 0),
                           (REG_INT_ENABLE, 0), (REG_PORT_CTRL, 0),
                           (REG_PORT_CTRL + 4 * last_port, 0), (REG_PORT_STATUS, 0),
                           (REG_CREDIT_INIT, 0), (REG_CREDIT_POOL + 4 * last_port, 0)):
        b.read(address, value=value)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0)
    b.read(REG_TIMER, mask=0xFFFF0000, value=0)
    for word in range(sizes.data_words):
        b.read(REG_CAL_DATA + 4 * word, value=0)
    for address in WRITE_ONLY:
        b.read(address, value=0, label="write-only reads zero" if address == REG_FRAME_LOAD else "")

    # Address decode
    for address in UNMAPPED:
        b.read(address, value=0, expect="err", label="unmapped" if address == 2 else "")
        b.write(address, 0x5A5A5A5A, expect="err")
    for address in READ_ONLY:
        b.write(address, 0xFFFFFFFF, expect="err", label="read-only" if address == REG_ID else "")
    b.read(REG_ID, value=ID_VALUE)

    # Engine and counters (an engine run is covered by its own testbench)
    b.write(REG_ENGINE_CTRL, 2, expect="ok", label="engine abort while idle")
    b.read(REG_ENGINE_STATUS, value=0)
    for index in (0, 33, 32 * sizes.ports - 1):
        b.write(REG_DEMAND + 4 * index, 5 + index % 7)
        b.read(REG_DEMAND + 4 * index, value=5 + index % 7)
    for port, counter in ((0, 0), (1, 8), (last_port, 4)):
        address = REG_COUNTER + 64 * port + 4 * counter
        b.read(address, mask=0, value=0)
        b.write(address, 0)

    # Fields and plain read-back
    b.write(REG_SWITCH_FRAME, 0x00012345, label="field width")
    b.read(REG_SWITCH_FRAME, value=0x2345)
    b.write(REG_CAL_DATA, 0xFFFFFFFF)
    b.read(REG_CAL_DATA, value=0x9F9F9F9F)
    b.write(REG_INT_ENABLE, 0x3F)
    b.read(REG_INT_ENABLE, value=0x3F)
    b.write(REG_INT_ENABLE, 0)
    b.write(REG_INT_STATUS, 0x3F)
    b.write(REG_PORT_STATUS, 0x1E)
    b.write(REG_CREDIT_INIT + 4, 100)
    b.read(REG_CREDIT_INIT + 4, value=100)
    b.write(REG_PORT_CTRL + 4, PORT_BE_RESET, label="best-effort reset reads zero")
    b.read(REG_PORT_CTRL + 4, value=0)

    # Grant lead range and best effort
    current = GRANT_LEAD_RESET
    for lead, expect in ((1, "err"), (GRANT_LEAD_MAX + 1, "err"), (0, "err"),
                         (GRANT_LEAD_MIN, "ok"), (GRANT_LEAD_MAX, "ok")):
        b.write(REG_GRANT_LEAD, lead, expect=expect, label=f"grant lead {lead}")
        if expect == "ok":
            current = lead
        b.read(REG_GRANT_LEAD, value=current)
    b.write(REG_CTRL, CTRL_BE_ENABLE)
    b.write(REG_GRANT_LEAD, 20, expect="err", label="grant lead with best effort on")
    b.write(REG_CREDIT_INIT + 8, 7, expect="err", label="credit init with best effort on")
    b.write(REG_CTRL, 0)
    b.write(REG_GRANT_LEAD, GRANT_LEAD_RESET)
    b.read(REG_CREDIT_INIT + 8, value=0)

    # Switch control without a calendar
    b.write(REG_SWITCH_FRAME, 0)
    for bits in (0, SWITCH_ARM | SWITCH_COMMIT, SWITCH_DISARM | SWITCH_COMMIT):
        b.write(REG_SWITCH_CTRL, bits, expect="err", label="switch control bits")
    b.write(REG_SWITCH_CTRL, SWITCH_DISARM, expect="err", label="disarm while not armed")
    b.write(REG_SWITCH_CTRL, SWITCH_ARM, expect="err", label="arm with no valid shadow")
    b.read(REG_INT_STATUS, mask=INT_SWITCH_MISSED, value=0)
    b.write(REG_CAL_ACCESS, 1 | CAL_ACTIVE, expect="err", label="read of the active bank")
    b.write(REG_CAL_ACCESS, 0 | CAL_WRITE, expect="err", label="write to a control row")
    b.write(REG_CAL_ACCESS, sizes.control | CAL_WRITE, expect="err")
    b.write(REG_CAL_ACCESS, 1 | CAL_WRITE | CAL_ACTIVE, expect="err")
    b.write(REG_FRAME_LOAD, 0, expect="ok", label="frame load while disabled")

    # Enabled
    b.enable_all()
    b.write(REG_FRAME_LOAD, 9, expect="err", label="frame load while enabled")
    b.read(REG_CTRL, value=CTRL_ENABLE)
    b.read(REG_TIMER, mask=0xFFFF0000, value=0)
    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * sizes.control)
    b.check_cycles(sync * 8, (sync + 2 * sizes.control + 8) * 8 - 1)

    # Shadow valid against row writes
    calendar = b.walk_calendar(reserve=0.6, change=0.6)
    b.load_calendar(calendar)
    b.write(REG_SWITCH_CTRL, SWITCH_COMMIT)
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x04, label="shadow valid")
    b.write(REG_CAL_ACCESS, 0 | CAL_WRITE, expect="err")
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x04, label="refused write keeps it valid")
    b.write_row(1, calendar[1], expect="ok")
    b.read(REG_CAL_STATUS, mask=0x1D, value=0x00, label="row write clears it")
    b.read_row(1, calendar[1])
    b.read_row(sizes.slots - 1, calendar[sizes.slots - 1])
    plan = b.switch()

    first = plan.first_slot
    b.read_row(5, calendar[5], active=True, cycle=plan.swap + 8,
               label="read of the active bank")
    b.read(REG_CAL_STATUS, mask=0x1F, value=0x01)
    last = first + sizes.slots // 4
    b.traffic(first - 2 * sizes.control, last)
    b.check(first - sizes.control, last)
    b.finish()

