# ----------------------------------------------------------------------------
# crc_delineation.py : header errors, loss and recovery of delineation
# ----------------------------------------------------------------------------

from eo_ref_model import (REG_PORT_STATUS, STATUS_LOSS, STATUS_SYNC, FLAG_CV,
                          TYPE_IDLE, COUNTERS_PER_PORT, REG_COUNTER)

SEED = 107
SIZES = ("full",)

LOST = 3
SHORT = 9
IDLE_LOST = 14
FAVOURED = (LOST, SHORT, IDLE_LOST)


def build(b):
    sizes = b.sizes
    control = sizes.control
    b.new_epoch()
    b.random_links(high=10)
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * control)
    b.check_cycles(0, (sync + 2 * control + 8) * 8 - 1)

    weights = [1.0] * sizes.ports
    for port in FAVOURED:
        weights[port] = 6.0
    total = sum(weights)
    calendar = b.walk_calendar(reserve=0.7, change=0.6,
                               weights=[w / total for w in weights])
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot

    # Slots of each event, counted from the first slot of the new calendar
    isolated = {first + 100, first + 301, first + 302 + control // 2}
    lost = [first + 3 * control + 10 + k for k in range(7)]
    junk_slot = lost[-1] + 1
    short = [first + 5 * control + 20 + k for k in range(6)]
    idle_control = first + 8 * control
    idle_lost = [idle_control - 6 + k for k in range(6)]

    def errors(port, slot_index):
        if port == LOST:
            if slot_index in isolated or slot_index in lost:
                return [{"err": "crc"}]
            if slot_index == junk_slot:
                return [{"junk": 13, "seed": slot_index}]
            if slot_index == junk_slot + 1:
                return []
        if port == SHORT and slot_index in short:
            return [{"err": "crc"}]
        if port == IDLE_LOST:
            if slot_index in idle_lost:
                return [{"err": "crc"}]
            if slot_index == idle_control:
                return [{"type": TYPE_IDLE, "flags": FLAG_CV, "credit": 5, "err": "crc"}]
        return None

    last = first + sizes.slots - 1
    b.traffic(first - 2 * control, last, special=errors)
    b.check(first - control, last)

    # Status during the outage and after the recovery
    loss_cycle = lost[-1] * 8 + 8 + b.offsets[LOST]
    b.read(REG_PORT_STATUS + 4 * LOST, mask=STATUS_SYNC | STATUS_LOSS,
           cycle=loss_cycle + 8, exact=True, value=STATUS_LOSS, label="hunting")
    after = (idle_control + 2 * control) * 8
    b.read(REG_PORT_STATUS + 4 * LOST, mask=0xF, cycle=after,
           value=STATUS_SYNC | STATUS_LOSS, label="recovered")
    b.read(REG_PORT_STATUS + 4 * SHORT, mask=0xF, value=STATUS_SYNC,
           label="six bad headers keep SYNC")
    b.read(REG_PORT_STATUS + 4 * IDLE_LOST, mask=0xF, value=STATUS_SYNC | STATUS_LOSS,
           label="idle cell is the seventh bad header")
    b.write(REG_PORT_STATUS + 4 * LOST, STATUS_LOSS)
    b.read(REG_PORT_STATUS + 4 * LOST, mask=0xF, value=STATUS_SYNC,
           label="alarm cleared")
    # Every counter, once the traffic has ended
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   cycle=(last + 2) * 8 if not (port or index) else 0,
                   label="every counter" if not (port or index) else "")
    b.finish()
