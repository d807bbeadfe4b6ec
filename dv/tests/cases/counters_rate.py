# ----------------------------------------------------------------------------
# counters_rate.py : counter reads under full-rate traffic
# ----------------------------------------------------------------------------

from eo_ref_model import COUNTERS_PER_PORT, REG_COUNTER, SKEW_MAX, TYPE_IDLE

SEED = 113
SIZES = ("full",)

CRC_PORT = 1
LOSS_PORT = 2
TYPE_PORT = 4
LATE_PORT = 6
EARLY_PORT = 7
GAP_PORT = 8
SPARSE_PORT = 9
DUPLICATE_PORT = 10
IDLE_PORT = 12
FAVOURED = (CRC_PORT, LOSS_PORT, TYPE_PORT, LATE_PORT, GAP_PORT, SPARSE_PORT,
            DUPLICATE_PORT, IDLE_PORT)

# Exact reads of one counter every HAMMER_STEP cycles meet every phase of a
# flush period that HAMMER_STEP does not divide. Both steps exceed the
# longest legal access, so each read starts in its cycle at any slave speed.
HAMMER_STEP = 19
HAMMER_READS = 400
HAMMER_SECOND_STEP = 23
HAMMER_SECOND_READS = 200


def counter(port, index):
    return REG_COUNTER + 64 * port + 4 * index


def build(b):
    sizes = b.sizes
    control = sizes.control
    b.new_epoch()
    b.random_links(high=16)
    b.set_link(LATE_PORT, SKEW_MAX + 4, 10)
    b.set_link(EARLY_PORT, -6, 2)
    b.set_link(GAP_PORT, 4, 1)
    b.set_link(DUPLICATE_PORT, 3, 0)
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

    # Events on every receive counter and on MISSING
    lost = [first + 2 * control + 5 + k for k in range(7)]

    def events(port, slot_index):
        if sizes.is_control(slot_index % sizes.slots):
            return None
        offset = slot_index - first
        if port == LATE_PORT:
            return [{"window": "late"}]
        if port == EARLY_PORT:
            return [{"window": "early"}]
        if slot_index < first:
            return None
        if port == CRC_PORT and offset % 29 == 3:
            return [{"err": "crc"}]
        if port == LOSS_PORT:
            if slot_index in lost:
                return [{"err": "crc"}]
            if slot_index == lost[-1] + 1:
                return [{"junk": 11, "seed": slot_index}]
            if slot_index == lost[-1] + 2:
                return []
        if port == TYPE_PORT and offset % 13 == 5:
            return [{"type": 9}]
        if port == GAP_PORT and offset % 17 == 2:
            return [{"err": "gap3"}]
        if port == SPARSE_PORT and offset % 3 == 1:
            return []
        if port == DUPLICATE_PORT and slot_index % control == control - 1:
            return [{}, {}]
        if port == IDLE_PORT and offset % 5 == 0:
            return [{"type": TYPE_IDLE}]
        return None


    # Reads that meet the flush of the same counter at every phase
    begin = max(b.worst + 1, (first + 8) * 8)
    for k in range(HAMMER_READS):
        b.read(counter(0, 0), mask=0, cycle=begin + HAMMER_STEP * k, exact=True,
               label=f"RX_GOOD of port 0 every {HAMMER_STEP} cycles" if not k else "")
    begin = b.worst + 1
    for k in range(HAMMER_SECOND_READS):
        b.read(counter(sparse_output, 6), mask=0, cycle=begin + HAMMER_SECOND_STEP * k,
               exact=True, label=f"MISSING of output {sparse_output} every {HAMMER_SECOND_STEP} cycles"
               if not k else "")
    begin = b.worst + 1
    for k in range(HAMMER_SECOND_READS):
        b.read(counter(3, 4), mask=0, cycle=begin + HAMMER_SECOND_STEP * k,
               exact=True, label=f"TX_DATA of port 3 every {HAMMER_SECOND_STEP} cycles" if not k else "")

    # Every counter of every port, two rounds while the traffic runs
    for sweep in range(2):
        for port in range(sizes.ports):
            for index in range(COUNTERS_PER_PORT):
                b.read(counter(port, index), mask=0,
                       label=f"counter sweep {sweep}" if not (port or index) else "")
    last = max(first + 2 * sizes.slots, b.worst // 8 + 16)
    b.traffic(sync, last, special=events)
    b.check(first - control, last)
    b.finish()
