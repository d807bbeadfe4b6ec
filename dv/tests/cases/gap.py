# ----------------------------------------------------------------------------
# gap.py : valid gaps, duplicate stamps, types and ignored slot bits
# ----------------------------------------------------------------------------

from eo_ref_model import TYPE_BE, TYPE_IDLE, COUNTERS_PER_PORT, REG_COUNTER

SEED = 108
SIZES = ("full",)

GAP_FIRST = 2
GAP_LAST = 6
DUPLICATE = 11
GAP_THEN_DUPLICATE = 17
TYPES = 23
HIGH_SLOT_BITS = 28
FAVOURED = (GAP_FIRST, GAP_LAST, DUPLICATE, GAP_THEN_DUPLICATE, TYPES, HIGH_SLOT_BITS)


def build(b):
    sizes = b.sizes
    control = sizes.control
    b.new_epoch()
    b.random_links()
    for port, offset in ((GAP_FIRST, 12), (GAP_LAST, 24), (DUPLICATE, 4),
                         (GAP_THEN_DUPLICATE, 2), (TYPES, 10), (HIGH_SLOT_BITS, 17)):
        b.set_link(port, offset, offset // 2)
    b.enable_all()

    sync = b.traffic_start()
    b.traffic(sync, sync + 2 * control)
    b.check_cycles(0, (sync + 2 * control + 8) * 8 - 1)

    weights = [1.0] * sizes.ports
    for port in FAVOURED:
        weights[port] = 5.0
    total = sum(weights)
    calendar = b.walk_calendar(reserve=0.7, change=0.6,
                               weights=[w / total for w in weights])
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot

    def data_slots(start, count, step):
        slots = []
        index = start
        while len(slots) < count:
            if not sizes.is_control(index % sizes.slots):
                slots.append(index)
            index += step
        return slots

    gap_one = set(data_slots(first + 40, 12, 37))
    # At offset 24 the shifted beats only fit before a control slot
    gap_seven = {first + k * control - 1 for k in range(1, 13)}
    duplicates = set(data_slots(first + 70, 10, 61))
    gap_duplicates = set(data_slots(first + 75, 8, 67))
    best_effort = set(data_slots(first + 20, 8, 53))
    idle = set(data_slots(first + 22, 8, 59))
    bad_type = set(data_slots(first + 24, 8, 71))
    high_bits = range(first + 200, first + 400)

    def special(port, slot_index):
        if sizes.is_control(slot_index % sizes.slots):
            return None
        if port == GAP_FIRST and slot_index in gap_one:
            return [{"err": "gap1"}]
        if port == GAP_LAST and slot_index in gap_seven:
            return [{"err": "gap7"}]
        if port == DUPLICATE and slot_index in duplicates:
            return [{}, {}]
        if port == GAP_THEN_DUPLICATE and slot_index in gap_duplicates:
            return [{"err": "gap1"}, {}]
        if port == TYPES:
            if slot_index in best_effort:
                return [{"type": TYPE_BE}]
            if slot_index in idle:
                return [{"type": TYPE_IDLE}]
            if slot_index in bad_type:
                return [{"type": 7}]
        if port == HIGH_SLOT_BITS and slot_index in high_bits:
            return [{"slot_high": 1 + slot_index % 63}]
        return None

    last = first + sizes.slots - 1
    b.traffic(first - 2 * control, last, special=special)
    b.check(first - control, last)
    # Every counter, once the traffic has ended
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(REG_COUNTER + 64 * port + 4 * index, mask=0,
                   cycle=(last + 2) * 8 if not (port or index) else 0,
                   label="every counter" if not (port or index) else "")
    b.finish()
