# ----------------------------------------------------------------------------
# relock_abandon.py : a relock abandons transmit slots after announce and take
# ----------------------------------------------------------------------------

import eo_fa_model as model

SEED = 238
SIZES = ("full", "proof")
MISMATCHES = 7


def load_cycle(b, jump):
    """Load cycle of the header after the seventh mismatch, two cycles after its beat 0."""
    arrival = b.local_cycle(jump + MISMATCHES) + b.settings().rx_align
    return arrival + model.HEADER_EVENT


def taken_slot(b, load):
    """Transmit slot whose take comes before the load and whose cell comes after it."""
    for index in (b.tx_index(load) + 1, b.tx_index(load) + 2):
        start = b.tx_cycle(index)
        if start + model.TX_TAKE_CYCLE <= load < start:
            return index
    return None


def build(b):
    sizes = b.sizes
    b.new_epoch()

    # Channels 0 and 1 share rows on the two planes, channel 0 also takes the row after
    if b.size == "full":
        rows = sizes.data_slots()[3::34]
        shared = rows[::2]
    else:
        rows = [2, 5, 10, 13]
        shared = [2, 10]
    after = [row + 1 for row in shared if not sizes.is_control(row + 1)]
    b.channel(0, "ODU1", 0, slots={0: rows, 1: after})
    b.channel(1, "ODU0", 0, slots={1: shared})
    b.assign_regions()
    b.write("INT_ENABLE", b.regs["INT_LOCK_LOSS_MASK"], label="lock loss interrupt")
    start = b.program()
    b.traffic(start)

    # The element renumbers so that the relock load falls between the takes
    # of a shared row and their departure
    frames = 1 if b.size == "full" else 30
    first = b.local_index(start + b.frames(2 * frames))
    for jump in range(first, first + sizes.slots):
        index = taken_slot(b, load_cycle(b, jump))
        if index is not None and index % sizes.slots in shared:
            break
    else:
        raise ValueError(f"{b.name}: no renumbering puts the load after a shared take")
    for plane in range(model.PLANES):
        b.epoch.fabric.renumber(plane, jump, 3 * sizes.slots + 5)
    end = start + b.frames(6 * frames)
    b.read("LOCK_STATUS", cycle=load_cycle(b, jump) + 400,
           mask=b.regs["LOCK_STATUS_LOCKED_MASK"], label="locked again after the load")
    b.read_all(end - 600, [0, 1])
    b.finish(end)


def check(b):
    sizes = b.sizes
    plan = b.epochs[0].adapters[0]
    ingress = plan.ingress
    problems = []
    if len(plan.adapter.timer.segments) != 3 or not plan.adapter.interrupts:
        problems.append("no lock loss followed by a second load")

    # Takes with words kept on both planes in one slot
    load = plan.adapter.timer.segments[-1].first - 1
    kept = [entry for entry in ingress.abandoned if entry[4]
            and entry[0] + model.TX_TAKE_CYCLE <= load < entry[0]]
    if {entry[2] for entry in kept} != {0, 1} or len({entry[0] for entry in kept}) != 1:
        problems.append("no slot with abandoned takes of words on both planes")

    # The next cell of each channel carries the words after the abandoned ones
    for _, _, _, channel, _, total, _ in kept:
        later = [cell for cell in ingress.cells if cell.channel == channel
                 and cell.cycle > load]
        body = later[0].adaptation()[0] if later else None
        if body is None or (body.sent - body.count) % model.WORD_MODULUS \
                != total % model.WORD_MODULUS:
            problems.append(f"the next cell of channel {channel} does not follow the "
                            f"abandoned take")

    # A reserved slot announced, then abandoned before its take
    sent = {model.position_of(sizes, cell.index) for cell in ingress.cells}
    taken = {model.position_of(sizes, entry[1]) for entry in ingress.abandoned}
    announced = [(frame, slot) for cycle, frame, slot, reserved, active in ingress.announces
                 if any(reserved) and any(active) and (frame, slot) not in sent | taken
                 and cycle <= load < cycle - model.BE_ANNOUNCE + model.TX_TAKE_CYCLE]
    if not announced:
        problems.append("no reserved slot abandoned between its announce and its take")
    for channel in (0, 1):
        if plan.egress.counters["ACQUISITIONS"][channel] != 2:
            problems.append(f"channel {channel} did not acquire again")
    return problems
