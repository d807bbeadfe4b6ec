#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_ref_model.py : transaction-level reference model of the datapath
# ----------------------------------------------------------------------------

import argparse
import copy
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eo_schedule_model as schedule  # noqa: E402

# ============================================================================
# Build switches
# ============================================================================
# Units that the element does not contain yet. Until they exist, the engine
# registers read as an idle engine, the ring stays empty and no grant is sent.

scheduler_built = True
engine_built = True
counters_built = True

# ============================================================================
# Constants
# ============================================================================

SLOT_CYCLES      = 8
FRAME_MODULUS    = 1 << 16
WINDOW_OFFSET    = 7
SKEW_MAX         = 24
DESKEW_CELLS     = 4
TAG_READ_CYCLE   = 40
XBAR_DELAY_SLOTS = 6
TX_PIN_CYCLE     = 48
XBAR_READ_BEHIND = 4
SCHED_AHEAD      = 3
GOOD_TO_SYNC     = 6
BAD_TO_HUNT      = 7
GRANT_LEAD_RESET = 16
GRANT_LEAD_MIN   = 2
GRANT_LEAD_MAX   = 57
ACCESS_LIMIT     = 16
CREDIT_INIT_MAX  = 32767

# RING_EMPTY is set at the latest 8 x G + 66 cycles after the clear of
# BE_ENABLE takes effect, the cycle T(t) + 48 of the last slot granted
RING_EMPTY_BOUND_SLOTS  = SLOT_CYCLES
RING_EMPTY_BOUND_CYCLES = 66
ID_VALUE         = 0x454F0100
HEADER_BYTES     = 16

TYPE_IDLE = 0
TYPE_TDM  = 1
TYPE_BE   = 2

FLAG_FS = 8
FLAG_RV = 4
FLAG_CV = 2
FLAG_GR = 1

CTRL_ENABLE    = 1
CTRL_BE_ENABLE = 2

PORT_RX_EN    = 1
PORT_TX_EN    = 2
PORT_RESET    = 4
PORT_BE_RESET = 8

STATUS_SYNC       = 1
STATUS_LOSS       = 2
STATUS_SKEW_EARLY = 4
STATUS_SKEW_LATE  = 8
STATUS_CREDIT     = 16
ALARM_BITS        = 0x1E

ALARMS            = (STATUS_LOSS, STATUS_SKEW_EARLY, STATUS_SKEW_LATE, STATUS_CREDIT)

INT_PORT_ALARM     = 1
INT_ENGINE_DONE    = 2
INT_DEMAND_ERROR   = 4
INT_INTERNAL_ERROR = 8
INT_SWITCH_DONE    = 0x10
INT_SWITCH_MISSED  = 0x20
INT_BITS           = 0x3F

SWITCH_ARM    = 1
SWITCH_DISARM = 2
SWITCH_COMMIT = 4

CAL_WRITE  = 1 << 16
CAL_ACTIVE = 1 << 17

ENGINE_START = 1
ENGINE_ABORT = 2

ENGINE_BUSY           = 1
ENGINE_DONE           = 2
ENGINE_DEMAND_ERROR   = 4
ENGINE_INTERNAL_ERROR = 8
ERROR_INDEX_SHIFT     = 8
ERROR_INDEX_MASK      = 0x3F << ERROR_INDEX_SHIFT

# ============================================================================
# Engine run time
# ============================================================================
# A run that completes writes 1,008 shadow rows through the six bank cycles
# of a slot, so it cannot end sooner than 168 slots after its start (one slot
# is given back for a start in mid-slot). A demand error and the end of an
# abort have no bound of their own. A demand error is bounded by the limit
# of the irqwait that follows it, and an abort by the settle limit of the
# schedule unit testbench. The cases allow a completing run 60,000 cycles,
# about twice the longest run of the schedule unit testbench (30,857 cycles
# over 200 full matrices) and far below the 4,000,000 of the target. A
# longer run fails the case, and the target itself is measured by the
# schedule unit testbench.

ENGINE_WRITES_PER_SLOT = 6
ENGINE_RUN_MIN         = (-(-1008 // ENGINE_WRITES_PER_SLOT) - 1) * SLOT_CYCLES
ENGINE_RUN_LIMIT       = 60_000
ENGINE_ABORT_LIMIT     = 100_000
ENGINE_CYCLES_ZERO     = ~((1 << ENGINE_RUN_LIMIT.bit_length()) - 1) & 0xFFFFFFFF
ENGINE_INTERRUPTS      = {"done": INT_ENGINE_DONE, "demand_error": INT_DEMAND_ERROR}

# At the proof size every run ends within 1,196 cycles with every bank wait
# taken (Schedule Engine Algorithm, section 4). The cases allow twice that for
# a run and for the end of an abort, because an abort only cuts a run short.
PROOF_RUN_LIMIT        = 2_400


@dataclass(frozen=True)
class EngineLimits:
    run_min: int
    run_limit: int
    abort_limit: int

    @property
    def cycles_zero(self):
        return ~((1 << self.run_limit.bit_length()) - 1) & 0xFFFFFFFF


def engine_limits(sizes):
    capacity = sizes.slots - sizes.slots // sizes.control
    run_min = (-(-capacity // ENGINE_WRITES_PER_SLOT) - 1) * SLOT_CYCLES
    if (sizes.slots, sizes.control) == (schedule.FRAME_SLOTS, schedule.CONTROL_PERIOD):
        return EngineLimits(run_min, ENGINE_RUN_LIMIT, ENGINE_ABORT_LIMIT)
    return EngineLimits(run_min, PROOF_RUN_LIMIT, PROOF_RUN_LIMIT)

# ============================================================================
# Register map
# ============================================================================

REG_ID            = 0x0000
REG_CONFIG        = 0x0004
REG_CTRL          = 0x0008
REG_GRANT_LEAD    = 0x000C
REG_STATUS        = 0x0010
REG_TIMER         = 0x0014
REG_FRAME_LOAD    = 0x0018
REG_SWITCH_FRAME  = 0x0020
REG_SWITCH_CTRL   = 0x0024
REG_CAL_STATUS    = 0x0028
REG_CAL_ACCESS    = 0x0030
REG_CAL_DATA      = 0x0040
REG_ENGINE_CTRL   = 0x0060
REG_ENGINE_STATUS = 0x0064
REG_ENGINE_CYCLES = 0x0068
REG_PERM_COUNT    = 0x006C
REG_INT_STATUS    = 0x0070
REG_INT_ENABLE    = 0x0074
REG_PORT_CTRL     = 0x0100
REG_PORT_STATUS   = 0x0180
REG_CREDIT_INIT   = 0x0200
REG_CREDIT_POOL   = 0x0280
REG_DEMAND        = 0x1000
REG_COUNTER       = 0x2000

FIXED_REGISTERS = {
    REG_ID:            "ID",
    REG_CONFIG:        "CONFIG",
    REG_CTRL:          "CTRL",
    REG_GRANT_LEAD:    "GRANT_LEAD",
    REG_STATUS:        "STATUS",
    REG_TIMER:         "TIMER",
    REG_FRAME_LOAD:    "FRAME_LOAD",
    REG_SWITCH_FRAME:  "SWITCH_FRAME",
    REG_SWITCH_CTRL:   "SWITCH_CTRL",
    REG_CAL_STATUS:    "CAL_STATUS",
    REG_CAL_ACCESS:    "CAL_ACCESS",
    REG_ENGINE_CTRL:   "ENGINE_CTRL",
    REG_ENGINE_STATUS: "ENGINE_STATUS",
    REG_ENGINE_CYCLES: "ENGINE_CYCLES",
    REG_PERM_COUNT:    "PERM_COUNT",
    REG_INT_STATUS:    "INT_STATUS",
    REG_INT_ENABLE:    "INT_ENABLE",
}

PORT_REGISTERS = (
    (REG_PORT_CTRL,   "PORT_CTRL"),
    (REG_PORT_STATUS, "PORT_STATUS"),
    (REG_CREDIT_INIT, "CREDIT_INIT"),
    (REG_CREDIT_POOL, "CREDIT_POOL"),
)

READ_ONLY = {"ID", "CONFIG", "STATUS", "TIMER", "CAL_STATUS", "ENGINE_STATUS",
             "ENGINE_CYCLES", "PERM_COUNT", "CREDIT_POOL"}
WRITE_ONLY = {"FRAME_LOAD", "SWITCH_CTRL", "CAL_ACCESS", "ENGINE_CTRL"}

COUNTERS_PER_PORT = 9
COUNTER_NAMES     = ("RX_GOOD", "RX_CRC_ERROR", "RX_DROP", "DELINEATION_LOSS", "TX_DATA",
                     "TX_IDLE", "MISSING", "UNUSED_GRANT", "REQUEST_ERROR")


class ModelError(Exception):
    """The scenario asks for something the model cannot decide."""


# ============================================================================
# Sizes
# ============================================================================


@dataclass(frozen=True)
class Sizes:
    ports: int
    beats: int
    slots: int
    control: int

    @property
    def frame_cycles(self):
        return self.slots * SLOT_CYCLES

    @property
    def positions(self):
        return FRAME_MODULUS * self.slots

    @property
    def data_words(self):
        return (self.ports + 3) // 4

    @property
    def config_word(self):
        return self.ports | self.beats << 8 | self.slots << 16

    def is_control(self, slot):
        return slot % self.control == 0

    def data_rows(self):
        return [row for row in range(self.slots) if not self.is_control(row)]


SIZES = {
    "full":  Sizes(ports=32, beats=8, slots=1024, control=64),
    "proof": Sizes(ports=4, beats=2, slots=16, control=8),
}

# ============================================================================
# Scenario
# ============================================================================


@dataclass
class Cell:
    port: int
    cycle: int
    type: int
    flags: int
    tag: int
    frame: int
    slot: int
    rport: int = 0
    count: int = 0
    credit: int = 0
    err: str = "none"
    best_effort: bool = False

    @property
    def gap_beat(self):
        return gap_shape(self.err)[0]

    @property
    def gap_cycles(self):
        return gap_shape(self.err)[1]


def gap_shape(err):
    """Beat before which a gap falls and its length in cycles, (0, 0) for none.

    gapK holds rx_valid low for one cycle before beat K, gapKxL for L cycles.
    """
    if not err.startswith("gap"):
        return 0, 0
    beat, _, cycles = err[3:].partition("x")
    return int(beat), int(cycles or 1)


@dataclass
class Junk:
    port: int
    cycle: int
    count: int
    seed: int


@dataclass
class Access:
    cycle: int
    write: bool
    addr: int
    data: int = 0
    mask: int = 0xFFFFFFFF
    exact: bool = False
    expect: str = None
    label: str = ""
    intended: int = None
    resp: str = None
    value: int = None
    notes: list = field(default_factory=list)
    timing: object = None
    irq_levels: tuple = None
    clears: tuple = None
    ring_busy: bool = False
    race: tuple = None
    race_values: tuple = None


@dataclass
class IrqWait:
    limit: int
    label: str = ""
    start: tuple = None


@dataclass
class IrqLevel:
    """irq level in an absolute cycle, or delay cycles after the access before."""
    level: int
    cycle: int = None
    delay: int = None
    label: str = ""
    follows: object = None


@dataclass
class Epoch:
    reset_cycles: int
    end_cycle: int = 0
    links: dict = field(default_factory=dict)
    cells: list = field(default_factory=list)
    junk: list = field(default_factory=list)
    ops: list = field(default_factory=list)
    windows: list = field(default_factory=list)
    best_effort: bool = False
    quiet: int = None
    records: list = field(default_factory=list)


@dataclass
class Scenario:
    name: str
    sizes: Sizes
    epochs: list = field(default_factory=list)

# ============================================================================
# Header CRC and payload
# ============================================================================


def _crc_table():
    table = np.zeros(256, dtype=np.uint32)
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else crc << 1
        table[byte] = crc & 0xFFFF
    return table


CRC_TABLE = _crc_table()


def crc16(data):
    crc = 0xFFFF
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ int(CRC_TABLE[((crc >> 8) ^ byte) & 0xFF])
    return crc


def crc16_rows(rows):
    """CRC of every row of a (n, k) uint8 array."""
    crc = np.full(rows.shape[0], 0xFFFF, dtype=np.uint32)
    for column in range(rows.shape[1]):
        index = ((crc >> 8) ^ rows[:, column].astype(np.uint32)) & 0xFF
        crc = ((crc << 8) & 0xFFFF) ^ CRC_TABLE[index]
    return crc


def header_bytes(cell_type, flags, tag, frame, slot, port=0, count=0, credit=0,
                 lead=0):
    head = [
        (cell_type & 0xF) << 4 | (flags & 0xF),
        tag >> 16 & 0xFF, tag >> 8 & 0xFF, tag & 0xFF,
        frame >> 8 & 0xFF, frame & 0xFF,
        slot >> 8 & 0xFF, slot & 0xFF,
        port & 0x1F,
        count >> 8 & 0xFF, count & 0xFF,
        credit >> 8 & 0xFF, credit & 0xFF,
        lead & 0x3F,
    ]
    crc = crc16(head)
    return head + [crc >> 8, crc & 0xFF]


def _mix(x):
    x = x & 0xFFFFFFFF
    x ^= x >> 16
    x = (x * 0x7FEB352D) & 0xFFFFFFFF
    x ^= x >> 15
    x = (x * 0x846CA68B) & 0xFFFFFFFF
    x ^= x >> 16
    return x


def payload_seed(port, frame, slot, tag):
    return (tag * 2654435761 + port * 40503 + frame * 65599 + slot * 131) \
        & 0xFFFFFFFF


def payload_words(port, frame, slot, tag, count=60):
    seed = payload_seed(port, frame, slot, tag)
    return [_mix(seed + k) for k in range(count)]


def payload_words_array(seeds, first, count):
    """Words first .. first+count-1 of the payload of every seed (uint64)."""
    seeds = np.asarray(seeds, dtype=np.uint64)
    k = np.arange(first, first + count, dtype=np.uint64)
    x = (seeds[:, None] + k[None, :]) & np.uint64(0xFFFFFFFF)
    x ^= x >> np.uint64(16)
    x = (x * np.uint64(0x7FEB352D)) & np.uint64(0xFFFFFFFF)
    x ^= x >> np.uint64(15)
    x = (x * np.uint64(0x846CA68B)) & np.uint64(0xFFFFFFFF)
    x ^= x >> np.uint64(16)
    return x


def payload_beat_good(cells, beats):
    """Per cell and beat 1.., whether the beat would pass as a header.

    Beat j holds payload words 8j-4 .. 8j-1 in its first 16 bytes, so a
    receive port in HUNT tests those four words as a header.
    """
    if not cells or beats < 2:
        return np.zeros((len(cells), max(beats - 1, 0)), dtype=bool)
    seeds = np.array([payload_seed(c.port, c.frame, c.slot, c.tag) for c in cells],
                     dtype=np.uint64)
    good = np.zeros((len(cells), beats - 1), dtype=bool)
    shifts = np.array([24, 16, 8, 0], dtype=np.uint64)
    for beat in range(1, beats):
        words = payload_words_array(seeds, 8 * beat - 4, 4)
        raw = ((words[:, :, None] >> shifts[None, None, :]) & np.uint64(0xFF))
        raw = raw.reshape(len(cells), 16).astype(np.uint8)
        crc = crc16_rows(raw[:, :14])
        stored = raw[:, 14].astype(np.uint32) << 8 | raw[:, 15].astype(np.uint32)
        good[:, beat - 1] = crc == stored
    return good

# ============================================================================
# Frame positions
# ============================================================================


def half_range(difference, modulus):
    difference %= modulus
    return difference - modulus if difference >= modulus // 2 else difference


class FrameNumbers:
    """Frame numbering of one epoch, with the loads of FRAME_LOAD."""

    def __init__(self, sizes):
        self.sizes = sizes
        self.changes = []

    def add(self, first, last, offset):
        self.changes.append((first, last, offset))

    def offset_at(self, cycle):
        offset = 0
        for first, last, value in self.changes:
            if cycle >= last:
                offset = value
            elif cycle >= first:
                raise ModelError(f"frame number at cycle {cycle} depends on when "
                                 f"FRAME_LOAD completes")
        return offset

    def position(self, cycle):
        sizes = self.sizes
        slot_index = cycle // SLOT_CYCLES
        return (slot_index + self.offset_at(cycle) * sizes.slots) % sizes.positions

    def frame(self, slot_index):
        cycle = slot_index * SLOT_CYCLES
        return (slot_index // self.sizes.slots + self.offset_at(cycle)) \
            % FRAME_MODULUS

# ============================================================================
# Access timing
# ============================================================================


@dataclass
class Timing:
    start: tuple
    access: tuple
    decide: tuple
    sample: tuple
    effect: tuple
    assumed: bool = False


def plan_segment(ops, done, epoch_end):
    """Start, decision and effect intervals of consecutive APB accesses.

    done is the interval of the cycle in which the driver finished the
    previous record. The upper bounds assume the longest legal access and are
    then cut back by every exact access, which the testbench starts in its
    own cycle or fails.
    """
    count = len(ops)
    start_lo = [0] * count
    start_hi = [0] * count
    assumed = [False] * count
    done_lo, done_hi = done
    for index, op in enumerate(ops):
        low = max(op.cycle, done_lo + 1)
        high = max(op.cycle, done_hi + 1)
        if op.exact:
            if low > op.cycle:
                raise ModelError(f"exact access at {op.cycle} ({op.label}) cannot "
                                 f"start before {low}")
            assumed[index] = high > op.cycle
            low = high = op.cycle
        start_lo[index] = low
        start_hi[index] = high
        done_lo = low + 1
        done_hi = high + 1 + ACCESS_LIMIT

    # Exact accesses bound the ones before them
    for index in range(count - 1, -1, -1):
        if not ops[index].exact:
            continue
        bound = ops[index].cycle - 1
        for before in range(index - 1, -1, -1):
            if ops[before].exact:
                break
            start_hi[before] = min(start_hi[before], bound - 1)
            if start_hi[before] < start_lo[before]:
                raise ModelError(f"exact access at {ops[index].cycle} "
                                 f"({ops[index].label}) leaves no time for "
                                 f"{ops[before].label}")
            bound = start_hi[before] - 1

    timings = []
    for index, op in enumerate(ops):
        access = (start_lo[index] + 1, start_hi[index] + 1)
        if index + 1 < count:
            next_start = start_hi[index + 1]
        else:
            next_start = access[1] + ACCESS_LIMIT + 1
        complete_hi = min(access[1] + ACCESS_LIMIT, next_start - 1)
        is_arm = op.write and op.addr == REG_SWITCH_CTRL and op.data & 7 == SWITCH_ARM
        decide = access if is_arm else (access[0], complete_hi)
        timings.append(Timing(start=(start_lo[index], start_hi[index]),
                              access=access, decide=decide,
                              sample=(access[0], complete_hi),
                              effect=(access[0] + 1, complete_hi + 1),
                              assumed=assumed[index]))
        if complete_hi >= epoch_end:
            raise ModelError(f"access {op.label} at {op.cycle} may still run at the "
                             f"end of the epoch ({epoch_end})")
    last = timings[-1] if timings else None
    end = (last.access[0], last.effect[1] - 1) if last else done
    return timings, end

# ============================================================================
# Register state
# ============================================================================


@dataclass
class Switch:
    frame: int
    bank: int
    commit: int
    swap: int
    first_slot: int
    calendar: np.ndarray


class Control:
    """Register and calendar state, updated in APB order."""

    def __init__(self, sizes):
        self.sizes = sizes
        self.ctrl = 0
        self.grant_lead = GRANT_LEAD_RESET
        self.switch_frame = 0
        self.int_enable = 0
        self.int_status = 0
        self.cal_data = [0] * 32
        self.banks = [np.full((sizes.slots, sizes.ports), -1, dtype=np.int16)
                      for _ in range(2)]
        self.shadow = 0
        self.active = None
        self.shadow_valid = False
        self.phase = "idle"
        self.pending = None
        self.port_ctrl = [0] * sizes.ports
        self.credit_init = [0] * sizes.ports
        self.pool = [0] * sizes.ports
        self.pool_unknown = set()
        self.grants_until = -1
        self.demand = {}
        self.frame_offset = 0
        self.events = []
        self.engine_busy = False
        self.engine_end = None
        self.engine_calendar = None
        self.engine_perm_count = 0
        self.engine_error_index = 0
        self.engine_status = 0
        self.engine_known = 0xFFFFFFFF
        self.engine_cycles_known = 0xFFFFFFFF
        self.perm_count = 0
        self.engine_limits = engine_limits(sizes)

    def apply(self, event):
        kind, _cycle = event
        if kind == "commit":
            self.phase = "draining"
        elif kind == "swap":
            switch = self.pending
            self.active = switch.bank
            self.shadow = 1 - switch.bank
            self.shadow_valid = False
            self.int_status |= INT_SWITCH_DONE
            self.phase = "idle"
            self.pending = None
        self.events.remove(event)

    def end_engine(self):
        kind = self.engine_end[0]
        self.engine_busy = False
        self.engine_end = None
        self.engine_status &= ~ENGINE_BUSY

        # Result of this run
        if kind == "done":
            self.engine_status |= ENGINE_DONE
            self.engine_known |= ENGINE_DONE
            rows = self.sizes.data_rows()
            self.banks[self.shadow][rows] = self.engine_calendar[rows]
            self.shadow_valid = True
            self.perm_count = self.engine_perm_count
            self.engine_cycles_known = self.engine_limits.cycles_zero
            self.int_status |= INT_ENGINE_DONE
        elif kind == "demand_error":
            self.engine_status = (self.engine_status & ~ERROR_INDEX_MASK) \
                | ENGINE_DEMAND_ERROR | self.engine_error_index << ERROR_INDEX_SHIFT
            self.engine_known |= ENGINE_DEMAND_ERROR | ERROR_INDEX_MASK
            self.int_status |= INT_DEMAND_ERROR

        # An error index left from an earlier run may or may not be cleared
        if kind != "demand_error" and self.engine_status & ERROR_INDEX_MASK:
            self.engine_known &= ~ERROR_INDEX_MASK

    def signature(self):
        return (self.ctrl, self.grant_lead, self.switch_frame, self.int_status,
                tuple(self.cal_data), self.shadow, self.active, self.shadow_valid,
                self.phase, tuple(self.port_ctrl), self.frame_offset,
                self.banks[0].tobytes(), self.banks[1].tobytes(),
                self.engine_busy, self.engine_end, self.engine_status,
                self.engine_known, self.perm_count, self.engine_cycles_known,
                self.grants_until)


@dataclass
class Outcome:
    resp: str
    value: int = 0
    known: int = 0xFFFFFFFF
    deferred: tuple = None
    effects: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    alternatives: tuple = None

    def key(self):
        return (self.resp, self.value & self.known, self.known, self.deferred)


def decode(addr, sizes):
    if addr & 3 or addr > 0xFFFF:
        return None
    if addr in FIXED_REGISTERS:
        return FIXED_REGISTERS[addr], 0
    if REG_CAL_DATA <= addr < REG_CAL_DATA + 32:
        word = (addr - REG_CAL_DATA) // 4
        if word >= sizes.data_words:
            raise ModelError(f"CAL_DATA{word} has no outputs in this build")
        return "CAL_DATA", word
    for base, name in PORT_REGISTERS:
        if base <= addr < base + 0x80:
            port = (addr - base) // 4
            return (name, port) if port < sizes.ports else None
    if REG_DEMAND <= addr < REG_COUNTER:
        index = (addr - REG_DEMAND) // 4
        row, column = divmod(index, 32)
        return ("DEMAND", index) if row < sizes.ports and column < sizes.ports \
            else None
    if REG_COUNTER <= addr < REG_COUNTER + 64 * 32:
        port, offset = divmod(addr - REG_COUNTER, 64)
        counter = offset // 4
        if port < sizes.ports and counter < COUNTERS_PER_PORT:
            return "COUNTER", (port, counter)
    return None


def register_symbol(addr, sizes):
    """Name of an address for the testbench, which takes the address from
    the C register header. Unmapped addresses are written as -."""
    try:
        where = decode(addr, sizes)
    except ModelError:
        where = None
    if where is None:
        return "-"
    name, index = where
    if name == "COUNTER":
        return f"COUNTER.{index[0]}.{COUNTER_NAMES[index[1]]}"
    if name in FIXED_REGISTERS.values():
        return name
    return f"{name}.{index}"


class RegisterModel:
    def __init__(self, sizes, build, frames):
        self.sizes = sizes
        self.build = build
        self.frames = frames
        self.state = Control(sizes)
        self.enables = []
        self.switches = []
        self.status_clears = []
        self.be_resets = []
        self.other = None
        self.splitting = False

    # ------------------------------------------------------------------------
    # Scheduler position
    # ------------------------------------------------------------------------

    def sched_position(self, state, cycle):
        sizes = self.sizes
        timer = (cycle // SLOT_CYCLES + state.frame_offset * sizes.slots) \
            % sizes.positions
        return (timer + state.grant_lead + SCHED_AHEAD) % sizes.positions

    def ring_may_hold(self, state, timing, op):
        """Whether RING_EMPTY is clear inside the decide interval.

        A case can state that the ring holds a grant over the whole access, and
        the best-effort scoreboard then checks that from the grants at the pins.
        """
        if op.ring_busy:
            return True
        if state.grants_until < timing.decide[0]:
            return False
        raise ModelError("access decided while the ring may still hold a grant")

    def arm_in_time(self, state, cycle):
        sizes = self.sizes
        limit = (state.switch_frame * sizes.slots + sizes.slots - 1) % sizes.positions
        ahead = (limit - self.sched_position(state, cycle)) % sizes.positions
        return ahead < sizes.positions // 2

    # ------------------------------------------------------------------------
    # One access
    # ------------------------------------------------------------------------

    def run(self, op, timing, record=True):
        if self.other is not None:
            return self.run_split(op, timing, record)
        state = self.state
        lo, hi = timing.decide
        for event in sorted(state.events, key=lambda e: e[1]):
            if event[1] < lo - 1:
                state.apply(event)
        near = sorted((e for e in state.events if e[1] <= hi + 1),
                      key=lambda e: e[1])
        if op.race is not None and op.race[0] in ("probe", "echo"):
            return self.race_probe(op)
        if state.engine_end is not None:
            kind, end_first, end_last = state.engine_end
            if end_last is not None and end_last < lo - 1:
                if kind == "race":
                    self.state, self.other = self.ends(state)
                    return self.run_split(op, timing, record)
                state.end_engine()
            elif kind == "done" and end_first <= hi + 1 and self.is_abort(op):
                return self.start_race(op, timing)
            elif end_first <= hi + 1:
                outcome = self.run_across_engine_end(op, timing, near)
                for effect in outcome.effects if record else ():
                    self.record(effect, timing)
                return outcome
        if op.race is not None and not op.write and not self.splitting:
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: race read "
                             f"with no abort race behind it")
        if not near:
            outcome = self.evaluate(state, op, timing)
        else:
            trials = []
            for count in range(len(near) + 1):
                trial = copy.deepcopy(state)
                for event in near[:count]:
                    trial.apply(event)
                result = self.evaluate(trial, op, timing)
                for event in near[count:]:
                    trial.apply(event)
                trials.append((result, trial))
            keys = {(r.key(), t.signature()) for r, t in trials}
            if len(keys) > 1:
                raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: outcome "
                                 f"depends on the order against "
                                 f"{[e[0] for e in near]} near cycle {near[0][1]}")
            outcome, self.state = trials[-1]
        for effect in outcome.effects if record else ():
            self.record(effect, timing)
        return outcome

    # ------------------------------------------------------------------------
    # Abort near the completion
    # ------------------------------------------------------------------------
    # An abort decided where the run may already have completed races the
    # last shadow write. The run then ends either way, and from its end the
    # model keeps one state for each outcome. Accesses must agree in both,
    # except the race reads, which the testbench checks against the outcome
    # it finds and against the cycle of the last write.

    def is_abort(self, op):
        where = decode(op.addr, self.sizes)
        return op.write and where is not None and where[0] == "ENGINE_CTRL" \
            and op.data & ENGINE_ABORT and not op.data & ENGINE_START

    def start_race(self, op, timing):
        state = self.state
        _kind, end_first, end_last = state.engine_end
        limits = state.engine_limits
        state.engine_end = ("race", min(end_first, timing.effect[0]),
                            max(end_last, timing.effect[1] + limits.abort_limit))
        return Outcome("ok", notes=["abort near the completion, the run may complete "
                                    "or stop, checked by the race monitor"])

    def ends(self, state):
        """States once the run of state has ended, completed first after a race."""
        kinds = ("done", "abort") if state.engine_end[0] == "race" else (None,)
        result = []
        for kind in kinds:
            end = copy.deepcopy(state)
            if kind is not None:
                end.engine_end = (kind,) + state.engine_end[1:]
            end.end_engine()
            result.append(end)
        return result

    def race_probe(self, op):
        where = decode(op.addr, self.sizes)
        if op.write or where is None or where[0] != "ENGINE_STATUS":
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: a race probe "
                             f"is a read of ENGINE_STATUS")
        return Outcome("ok", 0, known=0, notes=["busy probe, checked by the race monitor"])

    def run_split(self, op, timing, record):
        completed, aborted = self.state, self.other
        self.state, self.other = aborted, None
        self.splitting = True
        try:
            second = self.run(op, timing, record=False)
            aborted = self.state
            self.state = completed
            first = self.run(op, timing, record=record)
        finally:
            self.splitting = False
        self.other = aborted
        if op.race is not None and not op.write:
            first.alternatives = (second, first)
            return first
        if first.key() != second.key():
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: outcome "
                             f"depends on whether the abort won")
        return first

    def run_across_engine_end(self, op, timing, near):
        """An access that the engine may finish before or after.

        Both orders must give the same response and the same state once the
        engine has finished. The engine is left running, because later
        accesses may still come before its end.
        """
        if near:
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: engine end "
                             f"and {[e[0] for e in near]} both near")
        before = copy.deepcopy(self.state)
        outcome = self.evaluate(before, op, timing)
        afters = self.ends(self.state)
        settled = self.ends(before) if before.engine_end is not None else [before]
        if len(settled) != len(afters):
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: outcome "
                             f"depends on when the engine run ends")
        for after, end in zip(afters, settled):
            other = self.evaluate(after, op, timing)
            if outcome.key() != other.key() or end.signature() != after.signature():
                raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: outcome "
                                 f"depends on when the engine run ends")
        self.state = before
        return outcome

    def record(self, effect, timing):
        kind = effect[0]
        if kind == "enables":
            self.enables.append((timing.effect, effect[1], list(effect[2])))
        elif kind == "frame_offset":
            self.frames.add(timing.effect[0], timing.effect[1], effect[1])
        elif kind == "switch":
            self.switches.append(effect[1])
        elif kind == "cancel":
            self.switches.pop()
        elif kind == "status_clear":
            self.status_clears.append((effect[1], effect[2], timing.effect))
        elif kind == "be_reset":
            self.be_resets.append((effect[1], timing.effect))

    def evaluate(self, state, op, timing):
        sizes = self.sizes
        build = self.build
        where = decode(op.addr, sizes)
        if where is None:
            return Outcome("err", 0)
        name, index = where

        if name == "DEMAND":
            if not build["engine_built"] or state.engine_busy:
                return Outcome("err", 0)
            if op.write:
                state.demand[index] = op.data & 0x3FF
                return Outcome("ok")
            if index in state.demand:
                return Outcome("ok", state.demand[index])
            return Outcome("ok", 0, known=0)
        if name == "COUNTER":
            if not build["counters_built"]:
                return Outcome("err", 0)
            # Event counts are not modelled, so only the response is checked
            return Outcome("ok", 0, known=0)

        if not op.write:
            return self.read(state, name, index, timing)
        if name in READ_ONLY:
            return Outcome("err", 0)
        return self.write(state, name, index, op, timing)

    # ------------------------------------------------------------------------
    # Reads
    # ------------------------------------------------------------------------

    def read(self, state, name, index, timing):
        sizes = self.sizes
        if name in WRITE_ONLY:
            return Outcome("ok", 0)
        if name == "ID":
            return Outcome("ok", ID_VALUE)
        if name == "CONFIG":
            return Outcome("ok", sizes.config_word)
        if name == "CTRL":
            return Outcome("ok", state.ctrl)
        if name == "GRANT_LEAD":
            return Outcome("ok", state.grant_lead)
        if name == "STATUS":
            first, last = timing.decide
            if state.grants_until < first:
                return Outcome("ok", 1 | state.engine_busy << 1)
            return Outcome("ok", state.engine_busy << 1, known=~1 & 0xFFFFFFFF)
        if name == "TIMER":
            return self.read_timer(state, timing)
        if name == "SWITCH_FRAME":
            return Outcome("ok", state.switch_frame)
        if name == "CAL_STATUS":
            value = (state.active is not None) | (state.shadow_valid << 2) \
                | ((state.phase == "armed") << 3) | ((state.phase == "draining") << 4)
            known = 0x1D
            if state.active is not None:
                value |= state.active << 1
                known |= 2
            return Outcome("ok", value, known)
        if name == "CAL_DATA":
            value = 0
            known = 0
            for byte in range(4):
                content = state.cal_data[4 * index + byte]
                if content >= 0:
                    value |= content << 8 * byte
                    known |= 0xFF << 8 * byte
            return Outcome("ok", value, known)
        if name == "ENGINE_STATUS":
            return Outcome("ok", state.engine_status, state.engine_known)
        if name == "ENGINE_CYCLES":
            return Outcome("ok", 0, state.engine_cycles_known)
        if name == "PERM_COUNT":
            return Outcome("ok", state.perm_count)
        if name == "INT_STATUS":
            return Outcome("ok", state.int_status,
                           deferred=("int_status", len(self.status_clears)))
        if name == "INT_ENABLE":
            return Outcome("ok", state.int_enable)
        if name == "PORT_CTRL":
            return Outcome("ok", state.port_ctrl[index] & 7)
        if name == "PORT_STATUS":
            return Outcome("ok", 0, deferred=("port_status", index,
                                              len(self.status_clears)))
        if name == "CREDIT_INIT":
            return Outcome("ok", state.credit_init[index])
        if name == "CREDIT_POOL":
            if not self.build["best_effort"]:
                return Outcome("ok", state.pool[index])
            # Every credit is back once the case is quiet and the ring empty
            quiet = self.build["quiet"]
            if index in state.pool_unknown:
                return Outcome("ok", 0, known=0)
            if quiet is not None and timing.sample[0] >= quiet \
                    and state.grants_until < timing.decide[0]:
                return Outcome("ok", state.credit_init[index],
                               notes=["pool from credit conservation"])
            return Outcome("ok", 0, known=0)
        if name == "DEMAND":
            return Outcome("ok", state.demand.get(index, 0))
        raise ModelError(f"read of {name} not modelled")

    def read_timer(self, state, timing):
        sizes = self.sizes
        first, last = timing.sample
        values = set()
        for slot_index in range(first // SLOT_CYCLES, last // SLOT_CYCLES + 1):
            frame = (slot_index // sizes.slots + state.frame_offset) % FRAME_MODULUS
            values.add(frame << 16 | slot_index % sizes.slots)
        value = min(values)
        known = 0xFFFFFFFF
        for other in values:
            known &= ~(value ^ other)
        return Outcome("ok", value, known & 0xFFFFFFFF)

    # ------------------------------------------------------------------------
    # Writes
    # ------------------------------------------------------------------------

    def write(self, state, name, index, op, timing):
        sizes = self.sizes
        build = self.build
        data = op.data & 0xFFFFFFFF
        busy = state.phase != "idle"

        if name == "CTRL":
            # Grants need ENABLE and BE_ENABLE together, so either alone is exact
            if data & 3 == 3 and build["scheduler_built"] and not build["best_effort"]:
                raise ModelError("best effort with ports enabled needs a best-effort "
                                 "epoch")
            if data & 3 == 3:
                state.grants_until = 1 << 62
            elif state.ctrl == 3:
                state.grants_until = timing.effect[1] + RING_EMPTY_BOUND_SLOTS * \
                    state.grant_lead + RING_EMPTY_BOUND_CYCLES
            state.ctrl = data & 3
            return Outcome("ok", effects=[("enables", state.ctrl, state.port_ctrl)])

        if name == "GRANT_LEAD":
            lead = data & 0x3F
            if lead < GRANT_LEAD_MIN or lead > GRANT_LEAD_MAX \
                    or state.ctrl & CTRL_BE_ENABLE or busy \
                    or self.ring_may_hold(state, timing, op):
                return Outcome("err")
            state.grant_lead = lead
            return Outcome("ok")

        if name == "FRAME_LOAD":
            if state.ctrl & CTRL_ENABLE or busy or self.ring_may_hold(state, timing, op):
                return Outcome("err")
            first, last = timing.effect
            frame_cycles = sizes.frame_cycles
            if first // frame_cycles != last // frame_cycles:
                raise ModelError("FRAME_LOAD may take effect on either side of a "
                                 "frame boundary")
            state.frame_offset = ((data & 0xFFFF) - first // frame_cycles) \
                % FRAME_MODULUS
            return Outcome("ok", effects=[("frame_offset", state.frame_offset)])

        if name == "SWITCH_FRAME":
            if busy:
                return Outcome("err")
            state.switch_frame = data & 0xFFFF
            return Outcome("ok")

        if name == "SWITCH_CTRL":
            return self.switch_ctrl(state, data & 7, timing)

        if name == "CAL_ACCESS":
            return self.cal_access(state, data, busy)

        if name == "CAL_DATA":
            for byte in range(4):
                state.cal_data[4 * index + byte] = (data >> 8 * byte) & 0x9F
            return Outcome("ok")

        if name == "ENGINE_CTRL":
            if data & ENGINE_START:
                if not build["engine_built"] or state.engine_busy or busy:
                    return Outcome("err")
                return self.engine_start(state, timing)
            if data & ENGINE_ABORT and state.engine_busy:
                return self.engine_abort(state, timing)
            return Outcome("ok")

        if name == "INT_STATUS":
            state.int_status &= ~(data & (INT_BITS & ~INT_PORT_ALARM))
            return Outcome("ok")

        if name == "INT_ENABLE":
            state.int_enable = data & INT_BITS
            return Outcome("ok")

        if name == "PORT_CTRL":
            state.port_ctrl[index] = data & 7
            effects = [("enables", state.ctrl, state.port_ctrl)]
            if data & PORT_BE_RESET:
                # The pool is loaded less the grants in flight, which only a
                # best-effort epoch can have, and the scoreboard checks it there
                state.pool[index] = state.credit_init[index]
                if build["best_effort"]:
                    state.pool_unknown.add(index)
                effects.append(("be_reset", index))
            return Outcome("ok", effects=effects)

        if name == "PORT_STATUS":
            return Outcome("ok", effects=[("status_clear", index, data & ALARM_BITS)])

        if name == "CREDIT_INIT":
            if state.ctrl & CTRL_BE_ENABLE or data & 0xFFFF > CREDIT_INIT_MAX \
                    or self.ring_may_hold(state, timing, op):
                return Outcome("err")
            state.credit_init[index] = data & 0xFFFF
            state.pool[index] = data & 0xFFFF
            return Outcome("ok")

        if name == "DEMAND":
            state.demand[index] = data & 0x3FF
            return Outcome("ok")

        raise ModelError(f"write of {name} not modelled")

    def switch_ctrl(self, state, bits, timing):
        sizes = self.sizes
        if bits not in (SWITCH_ARM, SWITCH_DISARM, SWITCH_COMMIT):
            return Outcome("err")

        if bits == SWITCH_COMMIT:
            if state.phase != "idle" or state.engine_busy:
                return Outcome("err")
            state.shadow_valid = True
            return Outcome("ok")

        if bits == SWITCH_DISARM:
            if state.phase != "armed":
                return Outcome("err")
            commit = state.pending.commit
            if timing.decide[0] - 1 <= commit <= timing.decide[1] + 1:
                raise ModelError("DISARM decided next to the commit cycle")
            state.events = [e for e in state.events if e[0] not in ("commit", "swap")]
            state.pending = None
            state.phase = "idle"
            return Outcome("ok", effects=[("cancel",)])

        first, last = timing.decide
        in_time = {self.arm_in_time(state, first), self.arm_in_time(state, last)}
        if len(in_time) > 1:
            raise ModelError("arm decided on either side of its cut-off")
        in_time = in_time.pop()
        ready = state.shadow_valid and state.phase == "idle" and not state.engine_busy
        if not (ready and in_time):
            if ready:
                state.int_status |= INT_SWITCH_MISSED
                return Outcome("err", notes=["switch missed"])
            return Outcome("err")

        # Commit where the scheduler position reaches (F + 1, 0)
        slot_index = first // SLOT_CYCLES
        target = ((state.switch_frame + 1) % FRAME_MODULUS) * sizes.slots
        distance = (target - self.sched_position(state, first)) % sizes.positions
        commit_slot = slot_index + distance
        if (last // SLOT_CYCLES) + (target - self.sched_position(state, last)) \
                % sizes.positions != commit_slot:
            raise ModelError("arm interval spans two commit slots")
        lead = state.grant_lead + SCHED_AHEAD
        commit = commit_slot * SLOT_CYCLES
        swap = (commit_slot + lead + XBAR_READ_BEHIND) * SLOT_CYCLES
        bank = state.shadow
        switch = Switch(frame=state.switch_frame, bank=bank, commit=commit, swap=swap,
                        first_slot=commit_slot + lead,
                        calendar=state.banks[bank].copy())
        state.phase = "armed"
        state.pending = switch
        state.events.append(("commit", commit))
        state.events.append(("swap", swap))
        return Outcome("ok", effects=[("switch", switch)],
                       notes=[f"commit {commit} swap {swap}"])

    def engine_start(self, state, timing):
        sizes = self.sizes
        entries = [32 * i + j for i in range(sizes.ports) for j in range(sizes.ports)]
        missing = [n for n in entries if n not in state.demand]
        if missing:
            raise ModelError(f"engine start with {len(missing)} demand entries never "
                             f"written (first {missing[0]})")
        demand = np.array([state.demand[n] for n in entries],
                          dtype=np.int64).reshape(sizes.ports, sizes.ports)
        result = schedule.run(demand, sizes.slots, sizes.control)
        limits = state.engine_limits
        first, last = timing.effect

        state.engine_busy = True
        state.shadow_valid = False
        state.engine_known &= ~(state.engine_status & ~ENGINE_BUSY)
        state.engine_status |= ENGINE_BUSY
        if result.status == schedule.STATUS_OK:
            calendar = result.calendar.row_bytes().astype(np.int16)
            shadow = state.banks[state.shadow]
            rows = sizes.data_rows()
            shadow[rows] = np.where(shadow[rows] == calendar[rows], shadow[rows], -1)
            state.engine_calendar = calendar
            state.engine_perm_count = result.perm_count
            state.engine_end = ("done", first + limits.run_min, last + limits.run_limit)
            note = f"engine completes, perm_count {result.perm_count}"
        elif result.status == schedule.STATUS_DEMAND_ERROR:
            state.engine_error_index = result.error_index
            state.engine_end = ("demand_error", first, None)
            note = f"demand error, error index {result.error_index}"
        else:
            raise ModelError("an internal error of the engine is not modelled")
        return Outcome("ok", notes=[note])

    def engine_abort(self, state, timing):
        kind = state.engine_end[0]
        if kind != "done":
            raise ModelError(f"abort of a run that ends in {kind} is not modelled")
        limit = state.engine_limits.abort_limit
        state.shadow_valid = False
        state.engine_end = ("abort", timing.effect[0], timing.effect[1] + limit)
        return Outcome("ok", notes=[f"abort, busy falls within {limit} cycles"])

    def cal_access(self, state, data, busy):
        sizes = self.sizes
        row = data & 0x3FF
        if row >= sizes.slots:
            raise ModelError(f"calendar row {row} does not exist in this build")
        if data & CAL_WRITE:
            if data & CAL_ACTIVE or sizes.is_control(row) or busy or state.engine_busy:
                return Outcome("err")
            content = np.array(state.cal_data[:sizes.ports], dtype=np.int16)
            state.banks[state.shadow][row] = content
            state.shadow_valid = False
            return Outcome("ok")
        if data & CAL_ACTIVE:
            if state.active is None:
                return Outcome("err")
            bank = state.active
        else:
            bank = state.shadow
        state.cal_data[:sizes.ports] = [int(v) for v in state.banks[bank][row]]
        return Outcome("ok")

# ============================================================================
# Receive ports
# ============================================================================


@dataclass
class PortRun:
    stored: dict
    unknown: set
    alarms: list
    sync: list
    accepted: int = 0
    dropped: int = 0
    crc_errors: int = 0
    updates: list = field(default_factory=list)


def build_beats(sizes, epoch, port, delay, cells, good_payload):
    """Valid beats of one link at the receive pins, in cycle order."""
    cycles = []
    good = []
    owner = []
    beat_index = []
    for number, cell in cells:
        first = cell.cycle + delay
        gap = cell.gap_beat
        for beat in range(sizes.beats):
            cycles.append(first + beat + (cell.gap_cycles if gap and beat >= gap else 0))
            if beat == 0:
                good.append(cell.err != "crc")
            else:
                good.append(bool(good_payload[number][beat - 1]))
            owner.append(number)
            beat_index.append(beat)
    for junk in epoch.junk:
        if junk.port != port:
            continue
        for beat in range(junk.count):
            cycles.append(junk.cycle + delay + beat)
            good.append(False)
            owner.append(-1)
            beat_index.append(beat)
    order = sorted(range(len(cycles)), key=lambda i: cycles[i])
    beats = [(cycles[i], good[i], owner[i], beat_index[i]) for i in order]
    for before, after in zip(beats, beats[1:]):
        if before[0] == after[0]:
            raise ModelError(f"link {port}: two beats in cycle {after[0]}")
    return beats


def receive(sizes, cells, beats, modes, frames, end_cycle):
    """Delineation, cell checks and deskew tags of one port.

    modes lists (cycle, mode) changes with mode "off", "active" or "reset".
    """
    run = PortRun(stored={}, unknown=set(), alarms=[], sync=[])
    resets = [cycle for cycle, mode in modes if mode == "reset"]
    disables = []
    entries = [None] * DESKEW_CELLS
    cleared = {}
    written = []
    state = "hunt"
    since = 0
    good_run = 0
    bad_run = 0
    mode = "off"
    mode_index = 0
    seen = False
    lost = False
    track = None

    for cycle, good, owner, beat in beats:
        if cycle >= end_cycle:
            break

        # Port mode at this beat
        while mode_index < len(modes) and modes[mode_index][0] <= cycle:
            change_cycle, new_mode = modes[mode_index]
            mode_index += 1
            if mode == "active" and new_mode != "active":
                # A beat missing while the port was still active is a gap
                if track is not None and track[1] + 1 < change_cycle:
                    cleared[track[0]] = track[1] + 2
                track = None
            mode = new_mode
            if mode == "reset":
                entries = [None] * DESKEW_CELLS
                if state == "sync":
                    run.sync.append((change_cycle, False))
                state = "hunt"
                lost = False
            elif mode == "off" and seen:
                # The specification gives no state for a disabled port
                disables.append(change_cycle)
                lost = True
            elif mode == "active" and lost:
                raise ModelError("receive port enabled again after a disable under "
                                 "traffic without a port reset")
        if mode != "active":
            continue
        seen = True

        # Beats of the last stored cell
        if track is not None:
            number, last_cycle, remaining = track
            if owner != number:
                raise ModelError(f"port {cells[number].port}: cell sent in "
                                 f"{cells[number].cycle} interleaved with other beats")
            if cycle != last_cycle + 1:
                cleared[number] = last_cycle + 2
                track = None
            else:
                track = (number, cycle, remaining - 1) if remaining > 1 else None

        # Delineation
        if state == "hunt":
            if good:
                state = "presync"
                good_run = 1
                since = 0
            continue
        since += 1
        if since < sizes.beats:
            continue
        since = 0
        check = cycle + 1
        if state == "presync":
            if not good:
                state = "hunt"
                continue
            good_run += 1
            if good_run < GOOD_TO_SYNC:
                continue
            state = "sync"
            bad_run = 0
            run.sync.append((check, True))
        elif good:
            bad_run = 0
        else:
            run.crc_errors += 1
            bad_run += 1
            if bad_run == BAD_TO_HUNT:
                state = "hunt"
                run.alarms.append((STATUS_LOSS, check))
                run.sync.append((check, False))
            continue

        # Cell checks
        if owner < 0 or beat != 0:
            raise ModelError(f"delineation locked on a payload beat in cycle {cycle}")
        cell = cells[owner]
        run.accepted += 1
        if cell.flags & (FLAG_RV | FLAG_CV):
            run.updates.append((cycle, cell.flags & (FLAG_RV | FLAG_CV), cell.rport,
                                cell.count, cell.credit))
        if cell.type not in (TYPE_TDM, TYPE_BE):
            if cell.type != TYPE_IDLE:
                run.dropped += 1
            continue
        stamp = ((cell.frame & 0xFFFF) * sizes.slots
                 + (cell.slot & (sizes.slots - 1))) % sizes.positions
        behind = half_range(frames.position(cycle) - stamp, sizes.positions)
        offset = behind * SLOT_CYCLES + cycle % SLOT_CYCLES - WINDOW_OFFSET
        if offset < 0 or offset > SKEW_MAX:
            bit = STATUS_SKEW_EARLY if offset < 0 else STATUS_SKEW_LATE
            run.alarms.append((bit, check))
            run.dropped += 1
            continue
        target = cycle // SLOT_CYCLES - behind
        entry = target % DESKEW_CELLS
        holder = entries[entry]
        if holder is not None and cleared.get(holder[1], check + 1) <= check:
            holder = None
        if holder is not None and holder[0] == stamp:
            run.dropped += 1
            continue
        entries[entry] = (stamp, owner)
        written.append((target, owner, check))
        track = (owner, cycle, sizes.beats - 1)

    # Tag read of every stored cell
    for target, owner, check in written:
        read = target * SLOT_CYCLES + TAG_READ_CYCLE
        if owner in cleared:
            if cleared[owner] > read:
                raise ModelError(f"gap of slot {target} seen after its tag read")
            continue
        present = True
        known = True
        for reset in resets:
            if reset < check:
                continue
            if reset <= read - 2:
                present = False
            elif reset <= read + 1:
                known = False
        if present and any(check < disable <= read + 1 for disable in disables):
            known = False
        if not known:
            run.unknown.add(target)
        elif present:
            if target in run.stored:
                raise ModelError(f"two cells stored for slot {target}")
            run.stored[target] = owner
    return run


def merge_runs(runs):
    """Presence per slot over every realisation: owner, or None if unknown."""
    targets = set()
    for run in runs:
        targets.update(run.stored)
        targets.update(run.unknown)
    present = {}
    unknown = set()
    for target in targets:
        seen = {("?" if target in run.unknown else run.stored.get(target))
                for run in runs}
        if len(seen) == 1 and "?" not in seen:
            owner = seen.pop()
            if owner is not None:
                present[target] = owner
        else:
            unknown.add(target)
    return present, unknown

# ============================================================================
# Epoch
# ============================================================================


@dataclass
class Record:
    cycle: int
    port: int
    text: str
    kind: str


@dataclass
class EpochResult:
    records: list
    notes: list
    counts: dict


class EpochModel:
    def __init__(self, sizes, epoch, build):
        self.sizes = sizes
        self.epoch = epoch
        self.build = build
        self.frames = FrameNumbers(sizes)
        self.registers = RegisterModel(sizes, build, self.frames)
        self.notes = []
        self.deferred = []
        self.irq_checks = []

    # ------------------------------------------------------------------------
    # APB driver
    # ------------------------------------------------------------------------

    def drive(self):
        epoch = self.epoch
        done = (-1, -1)
        segment = []
        last = None
        for op in epoch.ops + [None]:
            if isinstance(op, Access):
                segment.append(op)
                last = op
                continue
            if isinstance(op, IrqLevel):
                if op.delay is not None:
                    if last is None or op.delay not in (1, 2):
                        raise ModelError("irq check after an access takes a delay of 1 or 2")
                    op.follows = last
                    self.irq_checks.append(op)
                continue
            timings, done = plan_segment(segment, done, epoch.end_cycle)
            for access, timing in zip(segment, timings):
                self.access(access, timing)
            segment = []
            if isinstance(op, IrqWait):
                done = self.irq_wait(op, done)

    @staticmethod
    def irq_level(state):
        """irq from INT_STATUS and INT_ENABLE, None while it rests on PORT_ALARM."""
        if state.int_status & state.int_enable & ~INT_PORT_ALARM:
            return 1
        return None if state.int_enable & INT_PORT_ALARM else 0

    def split_irq_level(self):
        registers = self.registers
        level = self.irq_level(registers.state)
        if registers.other is not None and self.irq_level(registers.other) != level:
            raise ModelError("irq depends on whether the abort won")
        return level

    def access(self, op, timing):
        before = self.split_irq_level()
        clears = len(self.registers.status_clears)
        outcome = self.registers.run(op, timing)
        op.irq_levels = (before, self.split_irq_level())
        if op.race is not None and not op.write:
            outcome = self.race_values(op, outcome)
        op.clears = (clears, len(self.registers.status_clears))
        op.resp = outcome.resp
        op.value = outcome.value & op.mask if not op.write else 0
        op.notes = list(outcome.notes)
        if timing.assumed:
            op.notes.append("start relies on the access allowance")
        if op.expect is not None and op.expect != outcome.resp:
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: case expects "
                             f"{op.expect}, model gives {outcome.resp}")
        if not op.write:
            if outcome.deferred is not None:
                self.deferred.append((op, timing, outcome))
            elif op.mask & ~outcome.known & 0xFFFFFFFF:
                raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: bits "
                                 f"{op.mask & ~outcome.known:#x} are not decided")
        op.timing = timing

    def race_values(self, op, outcome):
        """Values of a race read for an aborted and a completed run.

        The APB record checks the bits on which both outcomes agree, and the
        race record carries each outcome in full.
        """
        if outcome.deferred is not None and op.mask & INT_PORT_ALARM:
            raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: a race read of "
                             f"INT_STATUS leaves PORT_ALARM out")
        alternatives = outcome.alternatives or (outcome, outcome)
        values = []
        for alternative in alternatives:
            known = alternative.known & op.mask
            values.append((alternative.value & known, known))
        (aborted, aborted_known), (completed, completed_known) = values
        common = aborted_known & completed_known & ~(aborted ^ completed) & 0xFFFFFFFF
        op.race_values = tuple(values)
        op.mask = common
        return Outcome(outcome.resp, completed & common, known=common, notes=outcome.notes)

    def irq_wait(self, op, done):
        if self.registers.other is not None:
            raise ModelError("irqwait after an abort race is not modelled")
        state = self.registers.state
        if state.int_enable & INT_PORT_ALARM:
            raise ModelError("irqwait with PORT_ALARM enabled is not modelled")
        if state.int_status & state.int_enable:
            op.start = (done[0] + 1, done[1] + 1)
            return done
        end = state.engine_end
        if end is not None and state.int_enable & ENGINE_INTERRUPTS.get(end[0], 0):
            return self.irq_wait_engine(op, done)
        if not state.int_enable & INT_SWITCH_DONE:
            raise ModelError("irqwait with no interrupt that can rise")
        swaps = sorted(e[1] for e in state.events if e[0] == "swap")
        if not swaps:
            raise ModelError("irqwait with no switch pending")
        swap = swaps[0]
        if swap + 3 > op.limit:
            raise ModelError(f"irq rises after the limit {op.limit}")
        first = max(done[0] + 1, swap + 2)
        last = max(done[1] + 1, swap + 4)
        op.start = (first, last)
        return (first - 1, last - 1)

    def irq_wait_engine(self, op, done):
        """Wait for the interrupt that ends an engine run.

        The run ends where the driver sees the interrupt, so the end is
        applied at once. A demand error has no bound of its own, and the
        limit of the wait stands for it, so a later interrupt fails the case.
        """
        state = self.registers.state
        kind, first_end, last_end = state.engine_end
        if last_end is None:
            last_end = op.limit - 3
            if last_end < first_end:
                raise ModelError(f"irqwait limit {op.limit} before the engine start")
            self.notes.append(f"{kind} must raise irq by cycle {op.limit}")
        elif last_end + 3 > op.limit:
            raise ModelError(f"engine may end at {last_end}, after the irqwait limit "
                             f"{op.limit}")
        state.end_engine()
        first = max(done[0] + 1, first_end + 2)
        last = max(done[1] + 1, last_end + 4)
        op.start = (first, last)
        return (first - 1, last - 1)

    # ------------------------------------------------------------------------
    # Port modes from the register writes
    # ------------------------------------------------------------------------

    def port_modes(self):
        ports = self.sizes.ports
        receive_modes = [[] for _ in range(ports)]
        transmit = [[] for _ in range(ports)]
        last_mode = ["off"] * ports
        last_on = [False] * ports
        for interval, ctrl, port_ctrl in self.registers.enables:
            for port in range(ports):
                bits = port_ctrl[port]
                if bits & PORT_RESET:
                    mode = "reset"
                elif ctrl & CTRL_ENABLE and bits & PORT_RX_EN:
                    mode = "active"
                else:
                    mode = "off"
                on = bool(ctrl & CTRL_ENABLE and bits & PORT_TX_EN
                          and not bits & PORT_RESET)
                if mode != last_mode[port]:
                    receive_modes[port].append((interval[0], interval[1], mode,
                                                last_mode[port]))
                    last_mode[port] = mode
                if on != last_on[port]:
                    transmit[port].append((interval[0], interval[1], on))
                    last_on[port] = on
        return receive_modes, transmit

    # ------------------------------------------------------------------------
    # Receive side
    # ------------------------------------------------------------------------

    def receive_all(self, receive_modes):
        sizes = self.sizes
        epoch = self.epoch
        self.port_cells = []
        self.presence = []
        self.unknown = []
        self.runs = []
        self.updates = []
        for port in range(sizes.ports):
            cells = [c for c in epoch.cells if c.port == port]
            self.port_cells.append(cells)
            good = payload_beat_good(cells, sizes.beats)
            numbered = list(enumerate(cells))
            beats = build_beats(sizes, epoch, port, epoch.links.get(port, 0),
                                numbered, good)
            events = receive_modes[port]
            base = [(lo, mode) for lo, _hi, mode, _before in events]
            runs = [receive(sizes, cells, beats, base, self.frames, epoch.end_cycle)]
            beat_cycles = np.array([b[0] for b in beats], dtype=np.int64)
            for index, (lo, hi, mode, before) in enumerate(events):
                busy = np.any((beat_cycles >= lo - 2) & (beat_cycles <= hi + 2))
                if not (busy or "reset" in (mode, before)):
                    continue
                floor = base[index - 1][0] + 1 if index else 0
                ceiling = base[index + 1][0] - 1 if index + 1 < len(base) else hi + 1
                if hi + 1 >= ceiling and index + 1 < len(base):
                    raise ModelError(f"port {port}: mode changes too close together")
                for realised in range(max(lo - 1, floor), min(hi + 1, ceiling) + 1):
                    modes = list(base)
                    modes[index] = (realised, mode)
                    runs.append(receive(sizes, cells, beats, modes, self.frames,
                                        epoch.end_cycle))
            present, unknown = merge_runs(runs)
            if any(run.updates != runs[0].updates for run in runs):
                raise ModelError(f"port {port}: header updates depend on when its "
                                 f"mode changes")
            self.updates.append(runs[0].updates)
            self.presence.append(present)
            self.unknown.append(unknown)
            self.runs.append(runs)

    # ------------------------------------------------------------------------
    # Status reads that depend on the receive side
    # ------------------------------------------------------------------------

    def status_bits(self, port, sample, clear_count):
        """Possible values of each PORT_STATUS bit over the sample interval."""
        first, last = sample
        clears = [c for c in self.registers.status_clears[:clear_count]
                  if c[0] == port]
        values = {}
        for run in self.runs[port]:
            seen = set()
            state = False
            for cycle, value in run.sync:
                if cycle + 1 <= first - 1:
                    state = value
                elif cycle - 1 <= last + 1:
                    seen.add(value)
            seen.add(state)
            values.setdefault(STATUS_SYNC, set()).update(seen)
            for bit in ALARMS:
                last_clear = None
                for _port, bits, interval in clears:
                    if bits & bit:
                        last_clear = interval
                clear_lo, clear_hi = last_clear if last_clear else (-10, -10)
                events = [cycle for b, cycle in run.alarms if b == bit]
                certain = any(clear_hi < e and e + 1 < first for e in events)
                possible = any(clear_lo - 1 <= e <= last + 1 for e in events)
                values.setdefault(bit, set()).update(
                    {True} if certain else ({False, True} if possible else {False}))
        return values

    def credit_reset_ports(self):
        if not self.build["best_effort"]:
            return set()
        return {port for port, _effect in self.registers.be_resets}

    def resolve(self):
        ports = self.sizes.ports
        for op, timing, outcome in self.deferred:
            value = outcome.value
            known = 0xFFFFFFFF
            if outcome.deferred[0] == "port_status":
                _kind, port, clear_count = outcome.deferred
                for bit, seen in self.status_bits(port, timing.sample,
                                                  clear_count).items():
                    if seen == {True}:
                        value |= bit
                    elif len(seen) > 1:
                        known &= ~bit
                # A best-effort reset under traffic overflows the pool when the
                # line card's first credit count after it misses a cell that
                # left before it, which the scoreboard decides
                if port in self.credit_reset_ports():
                    known &= ~STATUS_CREDIT
            else:
                clear_count = outcome.deferred[1]
                certain = False
                possible = False
                for port in range(ports):
                    bits = self.status_bits(port, timing.sample, clear_count)
                    for bit in ALARMS:
                        certain |= bits[bit] == {True}
                        possible |= True in bits[bit]
                if certain:
                    value |= INT_PORT_ALARM
                elif possible or self.credit_reset_ports():
                    known &= ~INT_PORT_ALARM
            if op.mask & ~known & 0xFFFFFFFF:
                raise ModelError(f"{op.label or hex(op.addr)} at {op.cycle}: bits "
                                 f"{op.mask & ~known:#x} are not decided")
            op.value = value & op.mask

        # irq checks after an access, with PORT_ALARM over the access sample
        for check in self.irq_checks:
            access = check.follows
            level = access.irq_levels[check.delay - 1]
            if level is None:
                clear_count = access.clears[check.delay - 1]
                certain = possible = False
                for port in range(ports):
                    bits = self.status_bits(port, access.timing.sample, clear_count)
                    for bit in ALARMS:
                        certain |= bits[bit] == {True}
                        possible |= True in bits[bit]
                if certain != possible:
                    raise ModelError(f"irq after {access.label or hex(access.addr)} at "
                                     f"{access.cycle} rests on an undecided alarm")
                level = int(certain)
            if level != check.level:
                raise ModelError(f"irq check {check.label or ''} after "
                                 f"{access.label or hex(access.addr)} at {access.cycle}: "
                                 f"case expects {check.level}, model gives {level}")

    # ------------------------------------------------------------------------
    # Request and credit baselines
    # ------------------------------------------------------------------------
    # Every event is placed at the cycle in which the scheduler can first use
    # it: a header update six cycles after its beat 0 at the pins, a
    # best-effort reset two cycles after its write takes effect. A refresh in
    # departure slot d = t - G comes from the state used for slot t + 1, taken
    # in cycle 6 of timer slot d - 2 whatever G is. A reset and a header that
    # meet in one cycle apply the reset first.

    def baselines(self):
        ports = self.sizes.ports
        self.requests = [dict() for _ in range(ports)]
        self.resets = [[] for _ in range(ports)]
        for port in range(ports):
            if self.build["best_effort"]:
                continue
            for cycle, flags, rport, count, credit in self.updates[port]:
                if flags & FLAG_RV:
                    self.requests[port].setdefault(rport & 0x1F, []).append(
                        (cycle + 6, count & 0xFFFF))
                if flags & FLAG_CV and self.build["scheduler_built"] \
                        and not self.build["best_effort"] and credit & 0xFFFF:
                    raise ModelError(f"port {port}: credit count {credit} in a "
                                     f"header, the credit alarm is not modelled")
        for port, (first, last) in self.registers.be_resets:
            self.resets[port].append((first + 2, last + 2))

    def refresh(self, port, output, cut):
        """Grant count of a pair for the refresh, None while it waits, "?" unknown.

        No grant exists outside best-effort epochs, so the grant count is the
        request count that set the baseline.
        """
        updates = [u for u in self.requests[port].get(output, []) if u[0] <= cut]
        since = -1
        for first, last in self.resets[port]:
            if first > cut:
                continue
            if last > cut and updates:
                return "?"
            if any(first - 1 <= u[0] <= last + 1 for u in updates):
                return "?"
            since = max(since, last)
        for applied, count in updates:
            if applied >= since:
                return count
        return None

    # ------------------------------------------------------------------------
    # Crossbar and transmit side
    # ------------------------------------------------------------------------

    def transmit(self, transmit_modes):
        sizes = self.sizes
        build = self.build
        epoch = self.epoch
        switches = sorted(self.registers.switches, key=lambda s: s.first_slot)
        records = []
        counts = {"data": 0, "idle": 0, "off": 0, "any": 0, "be": 0}
        windows = sorted(epoch.windows)
        for first, last in windows:
            if last + SLOT_CYCLES > epoch.end_cycle:
                raise ModelError(f"window {first}..{last} runs past the epoch end")
        slots = sorted({d for first, last in windows
                        for d in range(-(-first // SLOT_CYCLES), last // SLOT_CYCLES + 1)})
        for departure in slots:
            start = departure * SLOT_CYCLES
            source = departure - XBAR_DELAY_SLOTS
            slot = departure % sizes.slots
            frame = None
            flags = FLAG_CV | (FLAG_FS if slot == 0 else 0)
            cut = (departure - SCHED_AHEAD + 1) * SLOT_CYCLES + 6
            calendar = None
            for switch in switches:
                if switch.first_slot <= source:
                    calendar = switch.calendar
            row = source % sizes.slots
            for port in range(sizes.ports):
                on = self.transmit_state(transmit_modes[port], start - 1)
                if on is False:
                    records.append(Record(start, port, f"off {port} {start}", "off"))
                    continue
                if on is None or source < 0:
                    records.append(Record(start, port, f"any {port} {start}", "any"))
                    continue
                cell = None
                unknown = False
                if calendar is not None and not sizes.is_control(row):
                    entry = int(calendar[row, port])
                    if entry < 0:
                        unknown = True
                    elif entry & 0x80:
                        select = entry & 0x1F
                        if select >= sizes.ports:
                            raise ModelError(f"row {row} selects input {select}")
                        if source in self.unknown[select]:
                            unknown = True
                        elif source in self.presence[select]:
                            candidate = self.port_cells[select][self.presence[select][source]]
                            if candidate.type == TYPE_TDM:
                                cell = candidate
                if unknown:
                    records.append(Record(start, port, f"any {port} {start}", "any"))
                    continue
                if frame is None:
                    frame = self.frames.frame(departure)

                # Free outputs and every grant field go to the best-effort scoreboard
                if build["best_effort"]:
                    if calendar is None or sizes.is_control(row) \
                            or not int(calendar[row, port]) & 0x80:
                        records.append(Record(start, port, f"be {port} {start}", "be"))
                        continue
                    kind = "idle" if cell is None else "data"
                    head = (f"tx {port} {start} {kind} {TYPE_TDM if cell else TYPE_IDLE} "
                            f"{flags & FLAG_FS}/{FLAG_FS} "
                            f"{cell.tag if cell else 0:#08x} {frame} {slot} - - - -")
                    origin = (f"{cell.port} {cell.frame} {cell.slot} {cell.tag:#08x}"
                              if cell else "- - - -")
                    records.append(Record(start, port, f"{head} {origin}", kind))
                    continue

                # The refresh pointer of an input advances in every slot processed
                # without a grant to it. Without grants it has advanced once for
                # every timer slot since rst_n, and the first slot processed,
                # G + 3, departs in slot 3.
                pair = (departure - SCHED_AHEAD) % sizes.ports
                count = self.refresh(port, pair, cut) if build["scheduler_built"] else None
                if count == "?":
                    records.append(Record(start, port, f"any {port} {start}", "any"))
                    continue
                if count is None:
                    cell_flags = flags
                    tail = "0 0 0 0"
                else:
                    cell_flags = flags | FLAG_GR
                    tail = f"{pair} {count} 0 0"
                if cell is None:
                    text = (f"tx {port} {start} idle {TYPE_IDLE} {cell_flags} 0x000000 "
                            f"{frame} {slot} {tail} - - - -")
                    records.append(Record(start, port, text, "idle"))
                else:
                    text = (f"tx {port} {start} data {TYPE_TDM} {cell_flags} "
                            f"{cell.tag:#08x} {frame} {slot} {tail} {cell.port} "
                            f"{cell.frame} {cell.slot} {cell.tag:#08x}")
                    records.append(Record(start, port, text, "data"))
        for record in records:
            counts[record.kind] += 1
        return records, counts

    @staticmethod
    def transmit_state(events, cycle):
        on = False
        for lo, hi, value in events:
            if cycle >= hi:
                on = value
            elif cycle >= lo:
                return None
            else:
                break
        return on

    # ------------------------------------------------------------------------
    # Whole epoch
    # ------------------------------------------------------------------------

    def run(self):
        self.drive()
        receive_modes, transmit_modes = self.port_modes()
        self.receive_all(receive_modes)
        self.baselines()
        self.resolve()
        records, counts = self.transmit(transmit_modes)
        for op in self.epoch.ops:
            if isinstance(op, Access) and any("allowance" in n for n in op.notes):
                self.notes.append(f"exact access at {op.cycle} ({op.label}) relies on "
                                  f"the access allowance")
        return EpochResult(records=records, notes=self.notes, counts=counts)


def run_scenario(scenario, build=None):
    if build is None:
        build = {"scheduler_built": scheduler_built,
                 "engine_built": engine_built,
                 "counters_built": counters_built}
    return [EpochModel(scenario.sizes, epoch,
                       dict(build, best_effort=epoch.best_effort,
                            quiet=epoch.quiet)).run()
            for epoch in scenario.epochs]

# ============================================================================
# Test files
# ============================================================================


def _config_line(sizes):
    return f"config {sizes.ports} {sizes.beats} {sizes.slots} {sizes.control}"


def write_stim(path, scenario):
    sizes = scenario.sizes
    lines = [_config_line(sizes)]
    for epoch in scenario.epochs:
        lines.append(f"epoch {epoch.reset_cycles} {epoch.end_cycle}")
        for port in range(sizes.ports):
            lines.append(f"link {port} {epoch.links.get(port, 0)}")
        lines.extend(epoch.records)
        for op in epoch.ops:
            if isinstance(op, IrqWait):
                if op.label:
                    lines.append(f"# {op.label}")
                lines.append(f"irqwait {op.limit}")
                continue
            if isinstance(op, IrqLevel):
                if op.label:
                    lines.append(f"# {op.label}")
                if op.delay is None:
                    lines.append(f"irq {op.cycle} {op.level}")
                else:
                    lines.append(f"irqafter {op.delay} {op.level}")
                continue
            if op.label:
                lines.append(f"# {op.label}")
            for note in op.notes:
                lines.append(f"# {note}")
            direction = "W" if op.write else "R"
            data = op.data if op.write else op.value
            mask = 0xFFFFFFFF if op.write else op.mask
            text = (f"apb {op.cycle} {direction} {op.addr:#06x} {data:#010x} "
                    f"{mask:#010x} {op.resp} {register_symbol(op.addr, sizes)}")
            lines.append(text + (" exact" if op.exact else ""))
            if op.ring_busy:
                lines.append("ringbusy")
            if op.race is not None:
                role, offset = op.race
                (aborted, aborted_mask), (completed, completed_mask) = \
                    op.race_values or ((0, 0), (0, 0))
                lines.append(f"race {role} {offset} {aborted:#010x} {aborted_mask:#010x} "
                             f"{completed:#010x} {completed_mask:#010x}")
        for cell in sorted(epoch.cells, key=lambda c: (c.cycle, c.port)):
            if cell.best_effort:
                lines.append(f"becell {cell.port} {cell.cycle} {cell.frame} {cell.slot} "
                             f"{cell.err}")
                continue
            lines.append(f"cell {cell.port} {cell.cycle} {cell.type} {cell.flags} "
                         f"{cell.tag:#08x} {cell.frame} {cell.slot} {cell.rport} "
                         f"{cell.count} {cell.credit} {cell.err}")
        for junk in epoch.junk:
            lines.append(f"junk {junk.port} {junk.cycle} {junk.count} {junk.seed}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_exp(path, scenario, results):
    lines = [_config_line(scenario.sizes)]
    for epoch, result in zip(scenario.epochs, results):
        lines.append("epoch")
        for first, last in sorted(epoch.windows):
            lines.append(f"window {first} {last}")
        for record in sorted(result.records, key=lambda r: (r.cycle, r.port)):
            lines.append(record.text)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")

# ============================================================================
# Self-test
# ============================================================================


def selftest():
    head = header_bytes(TYPE_TDM, FLAG_CV, 0x123456, 7, 9)
    words = payload_words(3, 5, 7, 11, 8)
    array = payload_words_array([payload_seed(3, 5, 7, 11)], 0, 8)[0]
    rows = np.array([list(head[:14])], dtype=np.uint8)
    sizes = SIZES["full"]
    checks = [
        ("CRC-16 check value", crc16(b"123456789") == 0x29B1),
        ("header CRC placement", crc16(head[:14]) == head[14] << 8 | head[15]),
        ("payload words, scalar against array", [int(w) for w in array] == words),
        ("CRC rows", int(crc16_rows(rows)[0]) == crc16(head[:14])),
        ("position wrap", half_range(5 - (sizes.positions - 3), sizes.positions) == 8),
    ]
    failures = [name for name, passed in checks if not passed]
    for failure in failures:
        print(f"selftest: {failure} FAILED")
    print(f"selftest: {len(checks) - len(failures)} passed, {len(failures)} failed")
    return 1 if failures else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Datapath reference model checks.")
    parser.add_argument("--selftest", action="store_true")
    args = parser.parse_args(argv)
    if args.selftest:
        return selftest()
    parser.print_help()
    return 0


if __name__ == "__main__":
    sys.exit(main())
