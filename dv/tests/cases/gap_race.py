# ----------------------------------------------------------------------------
# gap_race.py : receive events just before a port reset or disable
# ----------------------------------------------------------------------------

from eo_ref_model import (COUNTERS_PER_PORT, COUNTER_NAMES, CTRL_ENABLE, PORT_RESET,
                          PORT_RX_EN, PORT_TX_EN, REG_COUNTER, REG_CTRL, REG_PORT_CTRL,
                          REG_PORT_STATUS, STATUS_SYNC)

SEED = 118
SIZES = ("full", "proof")

RX_GOOD = COUNTER_NAMES.index("RX_GOOD")
RX_DROP = COUNTER_NAMES.index("RX_DROP")

# Beat 1 is due in the cycle after beat 0 and comes three cycles late
GAP = "gap1x2"
HOLD_CYCLES = 48
RACE_SPACING = 24


def counter(port, index):
    return REG_COUNTER + 64 * port + 4 * index


def build(b):
    sizes = b.sizes
    control = sizes.control
    running = PORT_RX_EN | PORT_TX_EN
    if sizes.ports == 32:
        reset_port, disable_port, header_port, enable_port = 5, 12, 27, 20
    else:
        reset_port, disable_port, header_port, enable_port = 0, 1, 3, 2

    b.new_epoch()
    b.random_links()
    # The cell after a gap comes two cycles late and must stay in the window
    for port, offset in ((reset_port, 9), (disable_port, 14), (header_port, 20),
                         (enable_port, 3)):
        b.set_link(port, offset, offset // 2)
    b.enable_all()
    sync = b.traffic_start()
    b.check_cycles(0, (sync + 2 * control + 8) * 8 - 1)

    calendar = b.walk_calendar(reserve=0.7, change=0.6)
    b.load_calendar(calendar)
    plan = b.switch()
    first = plan.first_slot

    def data_slot(index):
        while sizes.is_control(index % sizes.slots) or sizes.is_control((index - 1) % sizes.slots):
            index += 1
        return index

    reset_slot = data_slot(first + 16)
    disable_slot = data_slot(reset_slot + RACE_SPACING)
    header_slot = data_slot(disable_slot + RACE_SPACING)
    enable_slot = data_slot(header_slot + RACE_SPACING)
    gaps = {(reset_port, reset_slot), (disable_port, disable_slot), (enable_port, enable_slot)}

    def special(port, slot_index):
        if (port, slot_index) in gaps:
            return [{"err": GAP}]
        # Silent slot before the header race leaves room for the clear
        if (port, slot_index) == (header_port, header_slot - 1):
            return []
        return None

    b.traffic(sync, enable_slot + 1, special=special)

    def pin_cycle(port, slot_index):
        for cell in b.epoch.cells:
            if cell.port == port and cell.slot % sizes.slots == slot_index % sizes.slots \
                    and cell.frame == b.frame_number(slot_index):
                return cell.cycle + b.epoch.links[port]
        raise ValueError(f"no cell of port {port} for slot {slot_index}")

    # Gap due in a + 1, port reset from a + 2
    start = pin_cycle(reset_port, reset_slot)
    b.write_effective(REG_PORT_CTRL + 4 * reset_port, running | PORT_RESET, start + 2,
                      label=f"port reset of port {reset_port} from the cycle after its gap")
    b.read(counter(reset_port, RX_DROP), mask=0, label="RX_DROP reads 1 in the reset")
    b.write(REG_PORT_CTRL + 4 * reset_port, running, cycle=start + HOLD_CYCLES, exact=True,
            label="release")
    b.read(counter(reset_port, RX_DROP), mask=0, label="RX_DROP reads 1 after the release")
    b.tally(reset_port, "RX_DROP", 1)

    # Gap due in a + 1, RX_EN clear from a + 2
    start = pin_cycle(disable_port, disable_slot)
    b.write_effective(REG_PORT_CTRL + 4 * disable_port, PORT_TX_EN, start + 2,
                      label=f"receive of port {disable_port} off from the cycle after its gap")
    b.read(counter(disable_port, RX_DROP), mask=0, label="RX_DROP reads 1 while disabled")
    b.write(REG_PORT_CTRL + 4 * disable_port, running | PORT_RESET, cycle=start + 40,
            exact=True, label="port reset before the receive is enabled again")
    b.write(REG_PORT_CTRL + 4 * disable_port, running, cycle=start + 40 + HOLD_CYCLES,
            exact=True, label="release")
    b.read(counter(disable_port, RX_DROP), mask=0, label="RX_DROP reads 1 after the release")
    b.tally(disable_port, "RX_DROP", 1)

    # Header in n, port reset from n + 1
    start = pin_cycle(header_port, header_slot)
    b.write(counter(header_port, RX_GOOD), 0x5A5A5A5A, cycle=start - 10, exact=True,
            label=f"clear RX_GOOD of port {header_port} between two of its headers")
    b.write_effective(REG_PORT_CTRL + 4 * header_port, running | PORT_RESET, start + 1,
                      label="port reset from the cycle after a header beat")
    b.read(counter(header_port, RX_GOOD), mask=0, label="RX_GOOD reads 1 in the reset")
    b.write(REG_PORT_CTRL + 4 * header_port, running, cycle=start - 1 + HOLD_CYCLES,
            exact=True, label="release")
    b.read(counter(header_port, RX_GOOD), mask=0, label="RX_GOOD reads 1 after the release")

    # Gap due in a + 1, CTRL.ENABLE clear from a + 2, then every port reset
    start = pin_cycle(enable_port, enable_slot)
    b.write_effective(REG_CTRL, 0, start + 2,
                      label=f"element off from the cycle after the gap of port {enable_port}")
    b.read(counter(enable_port, RX_DROP), mask=0, label="RX_DROP reads 1 while disabled")
    for port in range(sizes.ports):
        b.write(REG_PORT_CTRL + 4 * port, running | PORT_RESET, cycle=start + 40 if not port else 0,
                exact=not port, label="every port in reset" if not port else "")
    b.write(REG_CTRL, CTRL_ENABLE, label="element on")
    release = b.worst + 8
    for port in range(sizes.ports):
        b.write(REG_PORT_CTRL + 4 * port, running, cycle=release if not port else 0,
                exact=not port, label="release every port" if not port else "")
    b.read(counter(enable_port, RX_DROP), mask=0, label="RX_DROP reads 1 after the release")
    b.tally(enable_port, "RX_DROP", 1)
    b.read(REG_PORT_STATUS + 4 * enable_port, mask=STATUS_SYNC, value=STATUS_SYNC,
           cycle=b.worst + 48 * 8, label="resynchronised")
    last = max(enable_slot + sizes.slots // 4, -(-b.worst // 8) + 2 * control)
    b.traffic(enable_slot + 2, last)
    b.check(first - control, last)

    # Every counter, once the traffic has ended
    for port in range(sizes.ports):
        for index in range(COUNTERS_PER_PORT):
            b.read(counter(port, index), mask=0,
                   cycle=(last + 2) * 8 if not (port or index) else 0,
                   label="every counter" if not (port or index) else "")
    b.finish()
