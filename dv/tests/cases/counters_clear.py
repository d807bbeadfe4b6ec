# ----------------------------------------------------------------------------
# counters_clear.py : counter clears under full-rate traffic
# ----------------------------------------------------------------------------

from eo_ref_model import COUNTERS_PER_PORT, REG_COUNTER, TYPE_IDLE

SEED = 114
SIZES = ("full",)

CRC_PORT = 2
TYPE_PORT = 5
SPARSE_PORT = 11
IDLE_PORT = 13
FAVOURED = (CRC_PORT, TYPE_PORT, SPARSE_PORT, IDLE_PORT)

# Clears at exact cycles, one per phase of the slot, each followed by a read
PAIR_SPACING = 57
PAIRS = 96


def counter(port, index):
    return REG_COUNTER + 64 * port + 4 * index


def build(b):
    sizes = b.sizes
    control = sizes.control
    b.new_epoch()
    b.random_links(high=20)
    b.enable_all()
    sync = b.traffic_start()

    weights = [1.0] * sizes.ports
    for port in FAVOURED:
        weights[port] = 4.0
    total = sum(weights)
    calendar = b.walk_calendar(reserve=0.7, change=0.6,
                               weights=[w / total for w in weights])
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot
    selects = [(calendar[:, output] == 0x80 | SPARSE_PORT).sum() for output in range(sizes.ports)]
    sparse_output = int(max(range(sizes.ports), key=lambda output: selects[output]))

    def events(port, slot_index):
        if sizes.is_control(slot_index % sizes.slots) or slot_index < first:
            return None
        offset = slot_index - first
        if port == CRC_PORT and offset % 23 == 4:
            return [{"err": "crc"}]
        if port == TYPE_PORT and offset % 11 == 3:
            return [{"type": 5}]
        if port == SPARSE_PORT and offset % 2 == 1:
            return []
        if port == IDLE_PORT and offset % 3 == 0:
            return [{"type": TYPE_IDLE}]
        return None


    # Every counter cleared, with a written value that must be ignored
    start = (first + 16) * 8
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.write(counter(port, index), 0xFFFFFFFF if (port + index) % 2 else 0x5A5A5A5A,
                    cycle=start if not (port or index) else 0,
                    label="clear every counter" if not (port or index) else "")
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(counter(port, index), mask=0,
                   label="read every counter after the clear" if not (port or index) else "")

    # Clear and read at every phase of the slot
    targets = [(0, 0), (CRC_PORT, 1), (TYPE_PORT, 2), (4, 4), (IDLE_PORT, 5), (sparse_output, 6),
               (IDLE_PORT, 0), (7, 5)]
    begin = b.worst + 1
    for k in range(PAIRS):
        port, index = targets[k % len(targets)]
        b.write(counter(port, index), 0, cycle=begin + PAIR_SPACING * k, exact=True,
                label="clear and read at every phase" if not k else "")
        b.read(counter(port, index), mask=0)
        b.read(counter(port, index), mask=0)

    # Second sweep, long after the clears
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(counter(port, index), mask=0,
                   label="read every counter again" if not (port or index) else "")
    last = max(first + 2 * sizes.slots, b.worst // 8 + 16)
    b.traffic(sync, last, special=events)
    b.check(first - control, last)
    b.finish()
