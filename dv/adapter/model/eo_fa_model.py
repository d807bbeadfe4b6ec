#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_model.py : transaction-level reference model of the fabric adapter
# ----------------------------------------------------------------------------

import argparse
import heapq
import os
import sys
import time
from collections import deque
from dataclasses import dataclass, field, replace
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# ============================================================================
# Constants
# ============================================================================

CLOCK_HZ         = 400_000_000
WORD_BITS        = 256
SLOT_CYCLES      = 8
FRAME_MODULUS    = 1 << 16
WORD_MODULUS     = 1 << 16
XBAR_DELAY_SLOTS = 6
TX_PIN_CYCLE     = 48
WINDOW_OFFSET    = 7
SKEW_MAX         = 24
PLANES           = 2
TS_BITS_MAX      = 24
FREQ_FRACTION    = 32
PHASE_INTEGER    = 16

TYPE_IDLE = 0
TYPE_TDM  = 1
TYPE_BE   = 2

FLAG_FS = 8
FLAG_RV = 4
FLAG_CV = 2
FLAG_GR = 1

ELEMENT_GOOD_TO_SYNC = 6
ELEMENT_BAD_TO_HUNT  = 7


class ModelError(Exception):
    """The scenario asks for something the model cannot decide."""


# ============================================================================
# Sizes
# ============================================================================


@dataclass(frozen=True)
class Sizes:
    channels: int
    beats: int
    slots: int
    control: int
    buffer_words: int
    region_min: int
    region_max: int

    @property
    def words_per_cell(self):
        return self.beats - 1

    @property
    def frame_cycles(self):
        return self.slots * SLOT_CYCLES

    @property
    def positions(self):
        return FRAME_MODULUS * self.slots

    @property
    def timer_range(self):
        return FRAME_MODULUS * self.frame_cycles

    @property
    def ts_modulus(self):
        return min(1 << TS_BITS_MAX, self.timer_range)

    def is_control(self, slot):
        return slot % self.control == 0

    def data_slots(self):
        return [slot for slot in range(self.slots) if not self.is_control(slot)]


SIZES = {
    "full":  Sizes(channels=64, beats=8, slots=1024, control=64,
                   buffer_words=2048, region_min=8, region_max=256),
    "proof": Sizes(channels=4, beats=2, slots=16, control=8,
                   buffer_words=32, region_min=8, region_max=8),
}


def half_range(difference, modulus):
    difference %= modulus
    return difference - modulus if difference >= modulus // 2 else difference

# ============================================================================
# CRC-16-CCITT
# ============================================================================


def _crc_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else crc << 1
        table.append(crc & 0xFFFF)
    return table


CRC_TABLE = _crc_table()


def crc16(data):
    crc = 0xFFFF
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ CRC_TABLE[((crc >> 8) ^ byte) & 0xFF]
    return crc


def crc16_bitwise(data):
    """Bit-serial form, kept apart from the table for the self-test."""
    crc = 0xFFFF
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = ((crc >> 15) ^ (byte >> bit)) & 1
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= 0x1021
    return crc

# ============================================================================
# Cell packing
# ============================================================================


@dataclass(slots=True)
class Header:
    type: int = TYPE_IDLE
    flags: int = 0
    tag: int = 0
    frame: int = 0
    slot: int = 0
    port: int = 0
    count: int = 0
    credit: int = 0
    lead: int = 0

    def to_bytes(self):
        head = [
            (self.type & 0xF) << 4 | (self.flags & 0xF),
            self.tag >> 16 & 0xFF, self.tag >> 8 & 0xFF, self.tag & 0xFF,
            self.frame >> 8 & 0xFF, self.frame & 0xFF,
            self.slot >> 8 & 0xFF, self.slot & 0xFF,
            self.port & 0x1F,
            self.count >> 8 & 0xFF, self.count & 0xFF,
            self.credit >> 8 & 0xFF, self.credit & 0xFF,
            self.lead & 0x3F,
        ]
        crc = crc16(head)
        return bytes(head + [crc >> 8, crc & 0xFF])

    @classmethod
    def from_bytes(cls, raw):
        head = cls(type=raw[0] >> 4, flags=raw[0] & 0xF,
                   tag=raw[1] << 16 | raw[2] << 8 | raw[3],
                   frame=raw[4] << 8 | raw[5], slot=(raw[6] << 8 | raw[7]) & 0x3FF,
                   port=raw[8] & 0x1F, count=raw[9] << 8 | raw[10],
                   credit=raw[11] << 8 | raw[12], lead=raw[13] & 0x3F)
        good = crc16(raw[:14]) == (raw[14] << 8 | raw[15])
        return head, good


@dataclass(slots=True)
class Adaptation:
    count: int = 0
    sent: int = 0
    received: int = 0
    timestamp: int = 0
    valid: bool = True

    def to_bytes(self):
        body = [int(bool(self.valid)) << 4 | self.count & 0xF,
                self.sent >> 8 & 0xFF, self.sent & 0xFF,
                self.received >> 8 & 0xFF, self.received & 0xFF,
                self.timestamp >> 16 & 0xFF, self.timestamp >> 8 & 0xFF,
                self.timestamp & 0xFF] + [0] * 6
        crc = crc16(body)
        return bytes(body + [crc >> 8, crc & 0xFF])

    @classmethod
    def from_bytes(cls, raw):
        body = cls(count=raw[0] & 0xF, sent=raw[1] << 8 | raw[2],
                   received=raw[3] << 8 | raw[4],
                   timestamp=raw[5] << 16 | raw[6] << 8 | raw[7],
                   valid=bool(raw[0] >> 4 & 1))
        good = crc16(raw[:14]) == (raw[14] << 8 | raw[15])
        return body, good


def cell_beats(sizes, header_raw, payload_raw, words):
    """Beats of a cell from 16 header bytes, 16 payload bytes and the words."""
    if len(words) > sizes.words_per_cell:
        raise ModelError(f"{len(words)} words do not fit a cell of {sizes.beats} beats")
    beats = [int.from_bytes(bytes(header_raw) + bytes(payload_raw), "big")]
    beats += [int(w) for w in words]
    beats += [0] * (sizes.beats - len(beats))
    return beats


def split_beat0(beat):
    raw = beat.to_bytes(32, "big")
    return raw[:16], raw[16:]

# ============================================================================
# Client word data
# ============================================================================
# Word k of a channel's source is four splitmix64 lanes of
# x = channel * 2^40 + k * 4 + lane, lane 0 in bits 255:192. The testbench
# computes the same function, so the case files carry only indices.

MASK64 = (1 << 64) - 1


def _splitmix(x):
    z = (x + 0x9E3779B97F4A7C15) & MASK64
    z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
    return z ^ (z >> 31)


def word_data(channel, index):
    base = channel << 40 | index << 2
    value = 0
    for lane in range(4):
        value = value << 64 | _splitmix(base + lane)
    return value


def word_data_array(channels, indices):
    """Lanes (n, 4) of uint64 for arrays of channels and indices."""
    channels = np.asarray(channels, dtype=np.uint64)
    indices = np.asarray(indices, dtype=np.uint64)
    base = (channels << np.uint64(40)) | (indices << np.uint64(2))
    x = base[:, None] + np.arange(4, dtype=np.uint64)[None, :]
    with np.errstate(over="ignore"):
        z = x + np.uint64(0x9E3779B97F4A7C15)
        z = (z ^ (z >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)
        z = (z ^ (z >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)
    return z ^ (z >> np.uint64(31))

# ============================================================================
# Rate table
# ============================================================================
# Nominal ODU bit rates in bit/s, from ITU-T G.709 (Interfaces for the optical
# transport network), Table 7-2 for the ODUk. The ODUflex entry is an
# ODUflex(GFP) of four ODU2.ts tributary slots of 1,249,177.230 kbit/s each,
# Table 7-8.

ODU_RATES = {
    "ODU0":    Fraction(1_244_160_000),
    "ODU1":    Fraction(239, 238) * 2_488_320_000,
    "ODU2":    Fraction(239, 237) * 9_953_280_000,
    "ODU2e":   Fraction(239, 237) * 10_312_500_000,
    "ODU3":    Fraction(239, 236) * 39_813_120_000,
    "ODUflex": 4 * Fraction(1_249_177_230),
}

PPM_LIMIT = 20


def words_per_cycle(rate, ppm=0):
    """Client words per clock cycle of an ODU rate with an offset in ppm."""
    bits = ODU_RATES[rate] if isinstance(rate, str) else Fraction(rate)
    return float(bits * (1 + Fraction(ppm) / 1_000_000) / (WORD_BITS * CLOCK_HZ))


def nominal_word(rate, ppm=0):
    """Frequency word in words per cycle x 2^32, rounded to nearest."""
    bits = ODU_RATES[rate] if isinstance(rate, str) else Fraction(rate)
    exact = bits * (1 + Fraction(ppm) / 1_000_000) * (1 << FREQ_FRACTION) \
        / (WORD_BITS * CLOCK_HZ)
    return int(exact + Fraction(1, 2))


def slots_needed(sizes, words_per_cycle_value, margin=1):
    per_frame = words_per_cycle_value * sizes.frame_cycles
    return int(np.ceil(per_frame / sizes.words_per_cell)) + margin

# ============================================================================
# Client sources
# ============================================================================


@dataclass
class Source:
    """One channel's word source: a rate, an offset and optional ppm steps.

    Word k ideally arrives at start + phase + the time that k words take at
    the rate in force. steps lists (cycle, ppm) changes of the offset.
    """
    channel: int
    rate: object
    ppm: float = 0.0
    start: int = 0
    stop: int = None
    phase: float = 0.0
    steps: list = field(default_factory=list)
    first_index: int = 0

    def ideal_cycles(self, end):
        stop = end if self.stop is None else min(self.stop, end)
        changes = [(self.start, self.ppm)] + sorted(self.steps)
        times = []
        position = self.start + self.phase
        for number, (begin, ppm) in enumerate(changes):
            limit = changes[number + 1][0] if number + 1 < len(changes) else stop
            limit = min(limit, stop)
            period = 1.0 / words_per_cycle(self.rate, ppm)
            position = max(position, begin)
            count = max(0, int(np.ceil((limit - position) / period)))
            if count:
                times.append(position + period * np.arange(count))
                position += period * count
        if not times:
            return np.zeros(0)
        return np.concatenate(times)


@dataclass
class ClientTrace:
    cycles: np.ndarray
    channels: np.ndarray
    indices: np.ndarray

    def __len__(self):
        return len(self.cycles)


def merge_sources(sources, end, first_cycle=0):
    """One word per cycle: words queue in the mapper in order of ideal time.

    A word presented later than its ideal cycle carries that lateness into its
    arrival time, as a real mapper's small queue does.
    """
    cycles, channels, indices = [], [], []
    for source in sources:
        ideal = np.ceil(source.ideal_cycles(end)).astype(np.int64)
        cycles.append(np.maximum(ideal, first_cycle))
        channels.append(np.full(len(ideal), source.channel, dtype=np.int64))
        indices.append(source.first_index + np.arange(len(ideal), dtype=np.int64))
    if not cycles:
        empty = np.zeros(0, dtype=np.int64)
        return ClientTrace(empty, empty, empty)
    ideal = np.concatenate(cycles)
    channel = np.concatenate(channels)
    index = np.concatenate(indices)
    order = np.lexsort((index, channel, ideal))
    ideal, channel, index = ideal[order], channel[order], index[order]
    rank = np.arange(len(ideal), dtype=np.int64)
    cycle = rank + np.maximum.accumulate(ideal - rank)
    keep = cycle < end
    return ClientTrace(cycle[keep], channel[keep], index[keep])


def full_bus(channels, first, end):
    """A word in every cycle, the channels in turn."""
    cycle = np.arange(first, end, dtype=np.int64)
    rank = cycle - first
    channel = rank % len(channels)
    return ClientTrace(cycle, np.asarray(channels, dtype=np.int64)[channel],
                       rank // len(channels))


def join_traces(traces):
    cycle = np.concatenate([t.cycles for t in traces])
    channel = np.concatenate([t.channels for t in traces])
    index = np.concatenate([t.indices for t in traces])
    order = np.argsort(cycle, kind="stable")
    cycle, channel, index = cycle[order], channel[order], index[order]
    if len(cycle) > 1 and np.any(np.diff(cycle) == 0):
        raise ModelError("two client words in one cycle")
    return ClientTrace(cycle, channel, index)

# ============================================================================
# Slot maps
# ============================================================================
# Slots are kept as absolute indices k (frame k // SLOTS modulo 2^16, slot
# k % SLOTS) so that switch boundaries and wraps compare as plain integers.


class SlotMap:
    """One direction's map: a bank in force from each switch boundary on.

    A switch whose swap cycle is known puts its bank in force for every read
    from that cycle on, whatever the slot read, because a timer load can
    move the read position back or bring the swap forward.
    """

    def __init__(self, sizes):
        self.sizes = sizes
        self.banks = [(None, np.full((PLANES, sizes.slots), -1, dtype=np.int64), None)]

    @staticmethod
    def table(sizes, entries):
        """entries: {(plane, slot): channel} into a (PLANES, SLOTS) array."""
        bank = np.full((PLANES, sizes.slots), -1, dtype=np.int64)
        for (plane, slot), channel in entries.items():
            if sizes.is_control(slot):
                raise ModelError(f"control slot {slot} cannot be reserved")
            bank[plane, slot] = channel
        return bank

    def load(self, bank):
        """The first bank, in force from the start."""
        self.banks = [(None, np.asarray(bank, dtype=np.int64), None)]

    def switch(self, boundary, bank):
        """bank is in force from absolute slot index boundary on."""
        if self.banks[-1][0] is not None and boundary <= self.banks[-1][0]:
            raise ModelError("switch boundaries must rise")
        self.banks.append((boundary, np.asarray(bank, dtype=np.int64), None))

    def cancel(self, boundary):
        """Drop the switch at boundary, which a timer load disarmed."""
        self.banks = [entry for entry in self.banks if entry[0] != boundary]

    def set_swap(self, boundary, cycle):
        self.banks = [(b, table, cycle if b == boundary else swap)
                      for b, table, swap in self.banks]

    def bank_at(self, index, cycle=None):
        bank = self.banks[0][1]
        for boundary, table, swap in self.banks[1:]:
            timed = swap is not None and cycle is not None
            if (timed and cycle >= swap) or (not timed and index >= boundary):
                bank = table
        return bank

    def channel(self, plane, index, cycle=None):
        """Channel of an entry read in cycle, or -1 when it is not reserved."""
        sizes = self.sizes
        if sizes.is_control(index % sizes.slots):
            return -1
        channel = int(self.bank_at(index, cycle)[plane, index % sizes.slots])
        return channel if channel < sizes.channels else -1


def spread_slots(sizes, count, plane_offset=0, stride=None, taken=None):
    """count data slots spread evenly over a frame, skipping taken ones."""
    data = [s for s in sizes.data_slots() if taken is None or s not in taken]
    if count > len(data):
        raise ModelError(f"{count} slots asked, {len(data)} free")
    step = len(data) / count
    return sorted({data[(int(i * step) + plane_offset) % len(data)] for i in range(count)})

# ============================================================================
# Timelines
# ============================================================================


class Timeline:
    """A value that changes at given cycles, from an initial value."""

    def __init__(self, initial):
        self.changes = [(-(1 << 62), initial)]

    def set(self, cycle, value):
        self.changes.append((cycle, value))
        self.changes.sort(key=lambda change: change[0])

    def at(self, cycle):
        value = self.changes[0][1]
        for when, new in self.changes:
            if when <= cycle:
                value = new
            else:
                break
        return value

    def edges(self):
        return self.changes[1:]

# ============================================================================
# Fabric cells
# ============================================================================


@dataclass(slots=True)
class FabricCell:
    """A cell on a link: beat 0 at the sender's pins in cycle.

    index is the absolute slot index that the stamp names. length is the
    number of beats sent, fewer than BEATS for a cell cut by a timer load.
    """
    plane: int
    cycle: int
    index: int
    header: Header
    payload: bytes
    words: tuple = ()
    beats: tuple = None
    header_raw: bytes = None
    channel: int = -1
    note: str = ""
    length: int = 0
    be_beats: tuple = None
    checked: bool = None

    def raw_header(self):
        return self.header_raw if self.header_raw is not None else self.header.to_bytes()

    def beat_values(self, sizes):
        """Every beat. Beat 0 always comes from the header and payload fields."""
        if self.beats is not None:
            first = int.from_bytes(self.raw_header() + self.payload, "big")
            return [first] + list(self.beats[1:])
        data = [word_data(channel, index) for channel, index in self.words]
        return cell_beats(sizes, self.raw_header(), self.payload, data)

    def header_good(self):
        if self.checked is None:
            raw = self.raw_header()
            self.checked = crc16(raw[:14]) == int.from_bytes(raw[14:16], "big")
        return self.checked

    def beat_good(self, sizes, beat):
        """Whether beat would pass as a header, as a hunting receiver tests it."""
        if beat == 0:
            return self.header_good()
        raw = self.beat_values(sizes)[beat].to_bytes(32, "big")
        return crc16(raw[:14]) == int.from_bytes(raw[14:16], "big")

    def adaptation(self):
        return Adaptation.from_bytes(self.payload)

    def copy(self, **changes):
        return replace(self, checked=None, **changes)


def position_of(sizes, index):
    return (index // sizes.slots) % FRAME_MODULUS, index % sizes.slots


def unwrap_index(sizes, frame, slot, near):
    """Absolute slot index of a stamp, the one nearest to index near."""
    position = (frame % FRAME_MODULUS) * sizes.slots + (slot % sizes.slots)
    return near + half_range(position - near, sizes.positions)

# ============================================================================
# Delineation
# ============================================================================
# Both the element's receive ports and the adapter's link receivers find
# cell boundaries from header CRCs over the valid beats. A hunting receiver
# tests every beat, so a cell cut short by a transmit timer load puts the
# receiver out of step until it has hunted again.


@dataclass(slots=True)
class LinkCell:
    cell: FabricCell
    arrival: int
    status: str


def delineate(sizes, cells, enabled=None):
    """Cells in arrival order with their status, then the cycles of delineation
    losses, of CRC errors and of SYNC changes.

    Status: good (header good in SYNC, whole cell), gap (good header, cell
    cut short), crc (bad header at an expected header beat in SYNC), or
    hunt (not taken).
    """
    result = []
    losses = []
    errors = []
    changes = []
    state = "hunt"
    count = 0
    bad = 0
    to_next = 0
    last_end = None
    for cell in sorted(cells, key=lambda c: c.cycle):
        length = cell.length or sizes.beats
        if last_end is not None and cell.cycle <= last_end:
            raise ModelError(f"plane {cell.plane}: beats overlap at cycle {cell.cycle}")
        last_end = cell.cycle + length - 1
        if enabled is not None and not enabled.at(cell.cycle):
            if state == "sync":
                changes.append((cell.cycle, False))
            state, count, bad, to_next = "hunt", 0, 0, 0
            continue
        status = "hunt"
        for beat in range(length):
            if state == "hunt":
                if cell.beat_good(sizes, beat):
                    if beat:
                        raise ModelError(f"plane {cell.plane}: beat {beat} of the cell at "
                                         f"{cell.cycle} passes as a header")
                    state, count, to_next = "presync", 1, sizes.beats
                    if count >= ELEMENT_GOOD_TO_SYNC:
                        state, bad = "sync", 0
                        status = "good"
                continue
            if to_next > 1:
                to_next -= 1
                continue
            to_next = sizes.beats
            good = cell.beat_good(sizes, beat)
            if good and beat:
                raise ModelError(f"plane {cell.plane}: beat {beat} of the cell at {cell.cycle} "
                                 f"passes as a header at an expected beat")
            if state == "presync":
                if good:
                    count += 1
                    if count >= ELEMENT_GOOD_TO_SYNC:
                        state, bad = "sync", 0
                        status = "good"
                        changes.append((cell.cycle + beat, True))
                else:
                    state, count = "hunt", 0
                continue
            if good:
                bad = 0
                status = "good"
            else:
                bad += 1
                errors.append(cell.cycle + beat)
                if beat == 0:
                    status = "crc"
                if bad >= ELEMENT_BAD_TO_HUNT:
                    state, count, to_next = "hunt", 0, 0
                    losses.append(cell.cycle + beat)
                    changes.append((cell.cycle + beat, False))
        if status == "good" and length < sizes.beats:
            status = "gap"
        result.append(LinkCell(cell, cell.cycle, status))
    return result, losses, errors, changes

# ============================================================================
# Fabric model
# ============================================================================
# One element per plane. Element slot index j starts in cycle
# origin[plane] + 8 (j - base), base being start_frame x SLOTS, and a
# renumbering (the element's FRAME_LOAD) shifts the stamps of departure
# index j and later by delta slots. Ports are adapters. A calendar maps, per
# plane and calendar slot, each output port to its input port.


@dataclass
class FabricFault:
    kind: str
    port: int
    plane: int
    first: int
    last: int
    value: int = 0
    direction: str = "down"


class Calendar:
    def __init__(self, sizes):
        self.sizes = sizes
        self.tables = [[(None, {})] for _ in range(PLANES)]

    def set(self, plane, rows, boundary=None):
        """rows: {slot: {output: input}}, in force from boundary on."""
        for slot in rows:
            if self.sizes.is_control(slot):
                raise ModelError(f"calendar reserves control slot {slot}")
        if boundary is None:
            self.tables[plane] = [(None, rows)]
        else:
            self.tables[plane].append((boundary, rows))

    def input_for(self, plane, index, output):
        rows = self.tables[plane][0][1]
        for boundary, table in self.tables[plane][1:]:
            if index >= boundary:
                rows = table
        return rows.get(index % self.sizes.slots, {}).get(output)

    @classmethod
    def from_maps(cls, sizes, pairs):
        """Calendar of (source ingress map, source port, destination port) pairs."""
        calendar = cls(sizes)
        boundaries = sorted({entry[0] for slot_map, _, _ in pairs
                             for entry in slot_map.banks[1:]})
        for number, boundary in enumerate([None] + boundaries):
            for plane in range(PLANES):
                rows = {}
                for slot_map, source, destination in pairs:
                    bank = slot_map.bank_at(boundary if boundary is not None else -(1 << 62))
                    reserved = (bank[plane] >= 0) & (bank[plane] < sizes.channels)
                    for slot in np.nonzero(reserved)[0]:
                        rows.setdefault(int(slot), {})[destination] = source
                calendar.set(plane, rows, boundary)
        return calendar


class Fabric:
    def __init__(self, sizes, calendar, ports=1, origin=(0, 0), start_frame=0):
        self.sizes = sizes
        self.calendar = calendar
        self.ports = ports
        self.origin = list(origin)
        self.start_frame = start_frame
        self.base = start_frame * sizes.slots
        self.up = {(p, q): 0 for p in range(ports) for q in range(PLANES)}
        self.down = {(p, q): 0 for p in range(ports) for q in range(PLANES)}
        self.faults = []
        self.grants = {}
        self.renumbers = [[] for _ in range(PLANES)]
        self.alarms = []
        self.counts = {}

    def set_link(self, port, plane, up=None, down=None):
        if up is not None:
            self.up[(port, plane)] = up
        if down is not None:
            self.down[(port, plane)] = down

    def fault(self, kind, port, plane, first, last=None, value=0, direction="down"):
        """Fault on the cells of absolute slot indices first .. last.

        Downlink faults name the departure stamps the adapter sees, uplink
        faults the adapter's stamps. Kinds: loss, header, adaptation,
        payload, tag (value is the tag), replay (value slots back).
        """
        kinds = ("loss", "header", "adaptation", "payload", "tag", "replay")
        if kind not in kinds or direction not in ("up", "down"):
            raise ModelError(f"fabric fault {kind} {direction}")
        if direction == "up" and kind not in ("loss", "header"):
            raise ModelError(f"uplink fault {kind} is not modelled")
        self.faults.append(FabricFault(kind, port, plane, first,
                                       first if last is None else last, value, direction))

    def renumber(self, plane, departure, delta):
        """Stamps of departure index departure on are delta slots further on."""
        self.renumbers[plane].append((departure, delta))
        self.renumbers[plane].sort()

    def delta(self, plane, index):
        total = 0
        for first, delta in self.renumbers[plane]:
            if index >= first:
                total = delta
        return total

    def grant(self, plane, index, output, source, fields=None):
        """Forward the best-effort cell of source in calendar slot index."""
        self.grants[(plane, index, output)] = (source, fields or {})

    def faults_for(self, direction, port, plane, index):
        return [f for f in self.faults if f.direction == direction and f.port == port
                and f.plane == plane and f.first <= index <= f.last]

    def element_index(self, plane, cycle):
        """Element index of the slot in progress in cycle."""
        return (cycle - self.origin[plane]) // SLOT_CYCLES + self.base

    def slot_cycle(self, plane, index):
        return self.origin[plane] + SLOT_CYCLES * (index - self.base)

    def stamp_index(self, plane, index):
        return index + self.delta(plane, index)

    def count(self, name, port, plane, amount=1):
        key = (name, port, plane)
        self.counts[key] = self.counts.get(key, 0) + amount

    # ------------------------------------------------------------------------
    # Element receive side
    # ------------------------------------------------------------------------

    def receive(self, port, plane, cells):
        """Cells taken into the deskew buffer, by element index."""
        sizes = self.sizes
        arriving = []
        for cell in cells:
            faults = self.faults_for("up", port, plane, cell.index)
            if any(f.kind == "loss" for f in faults):
                self.count("up_lost", port, plane)
                continue
            moved = cell.copy(cycle=cell.cycle + self.up[(port, plane)])
            if any(f.kind == "header" for f in faults):
                raw = bytearray(moved.raw_header())
                raw[faults[0].value % 16] ^= 0x01
                moved = moved.copy(header_raw=bytes(raw))
            arriving.append(moved)
        links, losses, _, _ = delineate(sizes, arriving)
        for cycle in losses:
            self.alarms.append(("element_delineation_loss", port, plane, cycle))
        stored = {}
        for item in links:
            if item.status == "crc":
                self.count("element_crc", port, plane)
            if item.status not in ("good", "gap"):
                continue
            cell = item.cell
            if cell.header.type not in (TYPE_TDM, TYPE_BE):
                continue
            now = self.element_index(plane, item.arrival - WINDOW_OFFSET)
            shift = self.delta(plane, now)
            index = unwrap_index(sizes, cell.header.frame, cell.header.slot, now + shift) - shift
            offset = item.arrival - self.slot_cycle(plane, index) - WINDOW_OFFSET
            if not 0 <= offset <= SKEW_MAX:
                kind = "early" if offset < 0 else "late"
                self.alarms.append((f"element_{kind}", port, plane, item.arrival))
                self.count(f"element_{kind}", port, plane)
                continue
            if index in stored:
                self.count("element_duplicate", port, plane)
                continue
            if item.status == "gap":
                self.count("element_gap", port, plane)
                continue
            stored[index] = cell
        return stored

    # ------------------------------------------------------------------------
    # Element transmit side
    # ------------------------------------------------------------------------

    def deliver(self, sent, end_cycle):
        """Cells at each adapter's receive pins.

        sent[port] lists the FabricCells the adapter put on its links.
        Returns {(port, plane): [FabricCell with cycle at the receive pins]}.
        """
        sizes = self.sizes
        delivered = {}
        self.counts = {}
        self.alarms = []
        for plane in range(PLANES):
            stored = {}
            for port in range(self.ports):
                cells = [c for c in sent.get(port, []) if c.plane == plane]
                stored[port] = self.receive(port, plane, cells)
            for output in range(self.ports):
                delay = self.down[(output, plane)]
                credit = 0
                first = self.element_index(plane, -delay - 1) + 1
                last = self.element_index(plane, end_cycle - delay)
                history = {}
                cells = []
                for departure in range(max(first, self.base + XBAR_DELAY_SLOTS), last + 1):
                    source = departure - XBAR_DELAY_SLOTS
                    cell = None
                    select = self.calendar.input_for(plane, self.stamp_index(plane, source),
                                                     output)
                    grant = self.grants.get((plane, self.stamp_index(plane, source), output))
                    fields = {}
                    if select is not None:
                        candidate = stored.get(select, {}).get(source)
                        if candidate is not None and candidate.header.type == TYPE_TDM:
                            cell = candidate
                        else:
                            self.count("missing", output, plane)
                    elif grant is not None:
                        candidate = stored.get(grant[0], {}).get(source)
                        fields = grant[1]
                        if candidate is not None and candidate.header.type == TYPE_BE:
                            cell = candidate
                            credit = (credit + 1) % WORD_MODULUS
                    stamp = self.stamp_index(plane, departure)
                    frame, slot = position_of(sizes, stamp)
                    flags = FLAG_CV | (FLAG_FS if slot == 0 else 0) | fields.get("flags", 0)
                    header = Header(type=cell.header.type if cell else TYPE_IDLE,
                                    flags=flags, tag=cell.header.tag if cell else 0,
                                    frame=frame, slot=slot, port=fields.get("port", 0),
                                    count=fields.get("count", 0),
                                    credit=fields.get("credit", credit),
                                    lead=fields.get("lead", 0))
                    out = FabricCell(plane=plane, channel=cell.channel if cell else -1,
                                     cycle=self.slot_cycle(plane, departure) + delay,
                                     index=stamp, header=header,
                                     payload=cell.payload if cell else bytes(16),
                                     words=cell.words if cell else (),
                                     beats=cell.beats if cell else None,
                                     be_beats=cell.be_beats if cell else None,
                                     note="tdm" if cell and cell.header.type == TYPE_TDM
                                     else ("be" if cell else "idle"))
                    history[out.index] = out
                    out = self.apply_faults(output, plane, out, history)
                    if out is not None:
                        cells.append(out)
                delivered[(output, plane)] = cells
        return delivered

    def apply_faults(self, port, plane, cell, history):
        for fault in self.faults_for("down", port, plane, cell.index):
            if fault.kind == "loss":
                self.count("down_lost", port, plane)
                return None
            if fault.kind == "replay":
                old = history.get(cell.index - fault.value)
                if old is None:
                    raise ModelError(f"replay of slot {cell.index - fault.value}, not sent")
                header = replace(cell.header, type=old.header.type, tag=old.header.tag)
                cell = cell.copy(header=header, payload=old.payload, words=old.words,
                                 beats=old.beats, channel=old.channel, note="replay")
            elif fault.kind == "tag":
                header = replace(cell.header, tag=fault.value & 0xFFFFFF)
                cell = cell.copy(header=header, note="tag")
            elif fault.kind == "header":
                raw = bytearray(cell.raw_header())
                raw[fault.value % 16] ^= 0x01
                cell = cell.copy(header_raw=bytes(raw), note="header")
            elif fault.kind == "adaptation":
                raw = bytearray(cell.payload)
                raw[fault.value % 16] ^= 0x01
                cell = cell.copy(payload=bytes(raw), note="adaptation")
            elif fault.kind == "payload":
                beats = cell.beat_values(self.sizes)
                beat = 1 + fault.value % (self.sizes.beats - 1)
                beats[beat] ^= 1 << (fault.value * 7 % WORD_BITS)
                cell = cell.copy(beats=tuple(beats), note="payload")
        return cell

# ============================================================================
# Adapter settings
# ============================================================================


@dataclass
class ChannelSettings:
    conn_tag: int = 0
    expect_tag: int = 0
    in_base: int = 0
    in_size: int = 0
    out_base: int = 0
    out_size: int = 0
    delay: int = 0
    nominal: int = 0
    range: int = 0
    kp: int = 0
    ki: int = 0

    @property
    def in_depth(self):
        return 8 << self.in_size

    @property
    def out_depth(self):
        return 8 << self.out_size


@dataclass
class AdapterSettings:
    """Register settings of one adapter and the cycles in which they change.

    Timelines hold the value of each cycle, a write taking effect in the
    cycle after it completes.
    """
    sizes: Sizes
    channels: list = None
    in_enable: list = None
    out_enable: list = None
    tx_enable: list = None
    rx_enable: list = None
    lock_enable: Timeline = None
    tx_offset: Timeline = None
    rx_align: int = 19
    reference: int = 0
    fill: int = 0
    fill_changes: list = field(default_factory=list)
    dpll: dict = field(default_factory=dict)

    def fill_at(self, cycle):
        """The 256-bit FILL word as it stands in cycle."""
        value = 0
        for when, word in self.fill_changes:
            if when <= cycle:
                value = word
        return value if self.fill_changes else self.fill

    def __post_init__(self):
        count = self.sizes.channels
        if self.channels is None:
            self.channels = [ChannelSettings() for _ in range(count)]
        if self.in_enable is None:
            self.in_enable = [Timeline(False) for _ in range(count)]
        if self.out_enable is None:
            self.out_enable = [Timeline(False) for _ in range(count)]
        if self.tx_enable is None:
            self.tx_enable = [Timeline(False) for _ in range(PLANES)]
        if self.rx_enable is None:
            self.rx_enable = [Timeline(False) for _ in range(PLANES)]
        if self.lock_enable is None:
            self.lock_enable = Timeline(False)
        if self.tx_offset is None:
            self.tx_offset = Timeline(0)

    def used_channels(self, side):
        enables = self.in_enable if side == "in" else self.out_enable
        return [c for c in range(self.sizes.channels)
                if enables[c].at(-1) or any(value for _, value in enables[c].edges())]

    def check_regions(self):
        """Regions of used channels: inside the buffer, aligned, apart."""
        sizes = self.sizes
        rows = sizes.buffer_words // 8
        for side in ("in", "out"):
            used = np.zeros(rows, dtype=np.int64)
            for number in self.used_channels(side):
                channel = self.channels[number]
                base = getattr(channel, f"{side}_base")
                size = 1 << getattr(channel, f"{side}_size")
                if 8 * size > min(sizes.region_max, sizes.buffer_words // 4) \
                        or base % size or base + size > rows:
                    raise ModelError(f"channel {number}: {side} region {base}+{size} rows")
                used[base:base + size] += 1
            if np.any(used > 1):
                raise ModelError(f"{side} regions overlap")

# ============================================================================
# Adapter timing
# ============================================================================
# Cycles of the interface specification. Transmit steps count from T(f, t)
# of the transmit timer, receive steps from T(f, s) of the local timer.

TX_MAP_READ        = -40
TX_ACTIVE_SAMPLE   = -33
BE_ANNOUNCE        = -32
BE_ANSWER          = -16
TX_TAKE_REQUEST    = -10
TX_TAKE_WORD_LIMIT = -11
TX_TAKE_CYCLE      = -9
TX_TAKE_LOWER      = -7
LOAD_SETTLE        = 3
HEADER_EVENT       = 2
RX_WINDOW_LOW      = WINDOW_OFFSET
RX_WINDOW_HIGH     = WINDOW_OFFSET + SKEW_MAX
RX_MAP_READ        = 32
RX_CHECK           = (48, 49)
PLAY_READ          = 2
PLAY_PIN           = 4
LOCK_LOSS_HEADERS  = 7
ACCEPT_DELAY       = 1

# ============================================================================
# Clock recovery
# ============================================================================


def make_dpll(settings):
    """The clock recovery model, set up from an adapter's registers."""
    import eo_fa_dpll_model as dpll_model
    sizes = settings.sizes
    bits = sizes.ts_modulus.bit_length() - 1
    globals_ = dpll_model.Globals(**settings.dpll)
    configs = [dpll_model.ChannelConfig(delay=c.delay, nominal=c.nominal, range=c.range,
                                        loop=(c.kp & 0x1F) | (c.ki & 0x1F) << 8)
               for c in settings.channels]
    return dpll_model.Dpll(channels=sizes.channels, timestamp_bits=bits, globals=globals_,
                           configs=configs)


def dpll_constant(name):
    import eo_fa_dpll_model as dpll_model
    return getattr(dpll_model, name)

# ============================================================================
# Event record
# ============================================================================


class Events:
    """Counted events and alarms by name and index, each in its count cycle."""

    def __init__(self):
        self.lists = {}
        self.sorted = {}

    def add(self, name, index, cycle, amount=1):
        self.lists.setdefault((name, index), []).append((cycle, amount))
        self.sorted.pop((name, index), None)

    def _arrays(self, name, index):
        key = (name, index)
        if key not in self.sorted:
            items = sorted(self.lists.get(key, []))
            cycles = np.array([c for c, _ in items], dtype=np.int64)
            totals = np.cumsum(np.array([a for _, a in items], dtype=np.int64))
            self.sorted[key] = (cycles, totals)
        return self.sorted[key]

    def count(self, name, index, upto, since=None):
        """Events counted in cycles since + 1 .. upto (all up to upto by default)."""
        cycles, totals = self._arrays(name, index)
        high = np.searchsorted(cycles, upto, side="right")
        value = int(totals[high - 1]) if high else 0
        if since is not None:
            low = np.searchsorted(cycles, since, side="right")
            value -= int(totals[low - 1]) if low else 0
        return value

# ============================================================================
# Adapter timer
# ============================================================================


@dataclass
class TimerSegment:
    first: int
    offset: int


class AdapterTimer:
    """Local time as cycle + offset, per segment between loads, and the lock."""

    def __init__(self):
        self.segments = [TimerSegment(0, 0)]
        self.lock = Timeline(False)
        self.mismatches = Timeline(0)

    def segment(self, cycle):
        found = self.segments[0]
        for segment in self.segments:
            if segment.first <= cycle:
                found = segment
            else:
                break
        return found

    def local(self, cycle):
        return cycle + self.segment(cycle).offset

    def cycle_of(self, local, near):
        """Cycle in which the local time is local, in the segment of cycle near."""
        return local - self.segment(near).offset

# ============================================================================
# Adapter
# ============================================================================


@dataclass
class IngressResult:
    cells: list
    accepted: np.ndarray
    counters: dict
    plane_counters: dict
    announces: list
    abandoned: list = field(default_factory=list)


@dataclass
class BestEffortAnswer:
    """The port's answer for one plane and transmit slot."""
    request: tuple = None
    credit: int = None
    tag: int = None
    beats: tuple = None


class Adapter:
    def __init__(self, settings, ingress_map, egress_map, port=0, name="A", dpll=None):
        self.settings = settings
        self.sizes = settings.sizes
        self.ingress_map = ingress_map
        self.egress_map = egress_map
        self.port = port
        self.name = name
        self.timer = AdapterTimer()
        self.dpll = dpll if dpll is not None else make_dpll(settings)
        self.answers = {}
        self.alarms = []
        self.interrupts = []
        self.record = Events()

    # ------------------------------------------------------------------------
    # Link receive and timer lock
    # ------------------------------------------------------------------------

    def delineate_all(self, delivered):
        self.links = {}
        self.link_events = {}
        self.sync_changes = {}
        for plane in range(PLANES):
            cells = delivered.get((self.port, plane), [])
            links, losses, errors, changes = delineate(self.sizes, cells,
                                                       self.settings.rx_enable[plane])
            self.links[plane] = links
            self.link_events[plane] = (losses, errors)
            self.sync_changes[plane] = changes
        return self.links

    def offset_of(self, item):
        """Arrival offset a = n - T(f, s) on the local timer, in half range."""
        local = self.timer.local(item.arrival)
        cell = item.cell
        index = unwrap_index(self.sizes, cell.header.frame, cell.header.slot,
                             local // SLOT_CYCLES)
        return local - SLOT_CYCLES * index, index

    def lock(self, delivered):
        """Timer loads and lock losses from the reference plane's good headers."""
        settings = self.settings
        timer = self.timer
        self.delineate_all(delivered)
        locked = False
        misses = 0
        for item in self.links[settings.reference]:
            if item.status not in ("good", "gap"):
                continue
            decide = item.arrival + HEADER_EVENT
            if not settings.lock_enable.at(decide):
                if locked:
                    locked = False
                    timer.lock.set(decide + 1, False)
                    timer.mismatches.set(decide + 1, 0)
                continue
            if not locked:
                first = item.arrival + LOAD_SETTLE
                local = SLOT_CYCLES * item.cell.index + settings.rx_align + LOAD_SETTLE
                timer.segments.append(TimerSegment(first, local - first))
                timer.lock.set(first, True)
                locked = True
                misses = 0
                continue
            offset, _ = self.offset_of(item)
            count = 0 if offset == settings.rx_align else misses + 1
            if count >= LOCK_LOSS_HEADERS:
                locked = False
                count = 0
                timer.lock.set(decide + 1, False)
                self.interrupts.append((decide, "LOCK_LOSS"))
            if count != misses:
                timer.mismatches.set(decide + 1, count)
            misses = count
        # The count reads 0 while the lock is in HUNT
        for edge, value in settings.lock_enable.edges():
            if not value and timer.lock.at(edge):
                timer.lock.set(edge, False)
                timer.mismatches.set(edge, 0)

    # ------------------------------------------------------------------------
    # Transmit timer
    # ------------------------------------------------------------------------

    def tx_segments(self, end):
        """(first cycle, offset, next first) of every transmit timer load.

        Transmit slot t starts in local cycle T(t) + TX_OFFSET, so the
        transmit time of a cycle is its local time less TX_OFFSET.
        """
        starts = {segment.first for segment in self.timer.segments}
        starts.update(edge + 1 for edge, _ in self.settings.tx_offset.edges())
        starts = sorted(s for s in starts if s < end)
        segments = []
        for number, first in enumerate(starts):
            following = starts[number + 1] if number + 1 < len(starts) else end
            offset = self.timer.segment(first).offset - self.settings.tx_offset.at(first)
            segments.append((first, offset, following))
        return segments

    def tx_slots(self, end):
        """(start cycle, slot index, cut) of every transmit slot that is announced.

        A slot belongs to the segment in which its map read falls, and cut is
        the first cycle after the load that ends the segment, or end. A step
        of the slot in cycle cut or later is abandoned, but the steps before
        it stand.
        """
        slots = []
        for first, offset, following in self.tx_segments(end):
            index = -(-(first - TX_MAP_READ + offset) // SLOT_CYCLES)
            while True:
                start = SLOT_CYCLES * index - offset
                if start + BE_ANNOUNCE >= following:
                    break
                slots.append((start, index, following))
                index += 1
        return slots

    # ------------------------------------------------------------------------
    # Ingress buffer and segmenter
    # ------------------------------------------------------------------------

    def transmit(self, trace, end):
        sizes = self.sizes
        settings = self.settings
        channels = sizes.channels
        fifo = [deque() for _ in range(channels)]
        pending = [0] * channels
        received = [0] * channels
        sent = [0] * channels
        stamp = [0] * channels
        stamp_valid = [False] * channels
        counters = {name: np.zeros(channels, dtype=np.int64)
                    for name in ("IN_WORDS", "IN_DROP", "CELLS_SENT")}
        record = self.record
        plane_counters = {plane: {"TX_TDM": 0, "TX_BE": 0, "TX_IDLE": 0}
                          for plane in range(PLANES)}
        accepted = np.zeros(len(trace), dtype=bool)
        cycles = trace.cycles
        limit = int(np.searchsorted(cycles, end))

        # Level 0, W = R and TS_VALID clear at the end of every cycle with IN_EN clear
        flushes = sorted((cycle, channel) for channel in range(channels)
                         for cycle, value in settings.in_enable[channel].edges() if not value)
        state = {"word": 0, "flush": 0}

        def flush_before(cycle):
            while state["flush"] < len(flushes) and flushes[state["flush"]][0] < cycle:
                _, channel = flushes[state["flush"]]
                fifo[channel].clear()
                pending[channel] = 0
                sent[channel] = received[channel]
                stamp_valid[channel] = False
                state["flush"] += 1

        def accept_until(pins):
            """Decide every word at the pins up to cycle pins, in cycle pins + 1."""
            word = state["word"]
            while word < limit and cycles[word] <= pins:
                cycle = int(cycles[word])
                decide = cycle + ACCEPT_DELAY
                flush_before(decide)
                channel = int(trace.channels[word])
                if channel < channels:
                    level = len(fifo[channel]) + pending[channel]
                    if not settings.in_enable[channel].at(decide):
                        counters["IN_DROP"][channel] += 1
                        record.add("IN_DROP", channel, decide)
                    elif level >= settings.channels[channel].in_depth:
                        counters["IN_DROP"][channel] += 1
                        record.add("IN_DROP", channel, decide)
                        record.add("IN_OVERFLOW", channel, decide)
                    else:
                        fifo[channel].append(int(trace.indices[word]))
                        received[channel] += 1
                        stamp[channel] = self.timer.local(cycle) % sizes.ts_modulus
                        stamp_valid[channel] = True
                        counters["IN_WORDS"][channel] += 1
                        record.add("IN_WORDS", channel, decide)
                        accepted[word] = True
                word += 1
            state["word"] = word

        cells = []
        announces = []
        abandoned = []
        for start, index, cut in self.tx_slots(end):
            frame, slot = position_of(sizes, index)
            form = start + TX_TAKE_CYCLE
            length = min(sizes.beats, cut - start)

            # Active planes and their channels
            plan = []
            for plane in range(PLANES):
                active = self.timer.lock.at(start + TX_ACTIVE_SAMPLE) \
                    and settings.tx_enable[plane].at(start + TX_ACTIVE_SAMPLE)
                channel = self.ingress_map.channel(plane, index, start + TX_MAP_READ)
                taking = active and channel >= 0 and settings.in_enable[channel].at(form)
                plan.append((active, channel, taking))
            announces.append((start + BE_ANNOUNCE, frame, slot,
                              [int(p[1] >= 0) for p in plan], [int(p[0]) for p in plan]))
            if form >= cut:
                continue

            # Takes formed in T - 9 from the words at the pins up to T - 11
            accept_until(start + TX_TAKE_WORD_LIMIT)
            flush_before(form)
            takes = {}
            snapshot = {}
            for plane, (active, channel, taking) in enumerate(plan):
                if not taking:
                    continue
                if channel not in snapshot:
                    snapshot[channel] = (received[channel], stamp[channel],
                                         stamp_valid[channel])
                count = min(sizes.words_per_cell, len(fifo[channel]))
                words = tuple((channel, fifo[channel].popleft()) for _ in range(count))
                pending[channel] += count
                sent[channel] += count
                takes[plane] = (channel, count, sent[channel], words)

            # Words decided before T - 7 still see the level before the takes
            accept_until(start + TX_TAKE_LOWER - ACCEPT_DELAY - 1)
            for channel in snapshot:
                pending[channel] = 0

            # A load after the take keeps it, and no cell carries its words
            if length <= 0:
                for plane, (owner, count, total, words) in sorted(takes.items()):
                    abandoned.append((start, index, plane, owner, count, total, words))
                continue

            for plane, (active, channel, taking) in enumerate(plan):
                answer = self.answers.get((plane, index)) if active else None
                flags = 0
                extra = {}
                if answer is not None:
                    if answer.request is not None:
                        flags |= FLAG_RV
                        extra["port"], extra["count"] = answer.request
                    if answer.credit is not None:
                        flags |= FLAG_CV
                        extra["credit"] = answer.credit
                header = Header(type=TYPE_IDLE, flags=flags, frame=frame, slot=slot, **extra)
                payload = bytes(16)
                words = ()
                be_beats = None
                kind = "TX_IDLE"
                owner = -1
                if plane in takes:
                    owner, count, total, words = takes[plane]
                    received_count, time_stamp, time_valid = snapshot[owner]
                    if count and not time_valid:
                        raise ModelError(f"channel {owner} takes {count} words with "
                                         f"TS_VALID clear")
                    header.type = TYPE_TDM
                    header.tag = settings.channels[owner].conn_tag
                    payload = Adaptation(count, total % WORD_MODULUS,
                                         received_count % WORD_MODULUS, time_stamp,
                                         time_valid).to_bytes()
                    counters["CELLS_SENT"][owner] += 1
                    record.add("CELLS_SENT", owner, start)
                    kind = "TX_TDM"
                elif active and channel < 0 and answer is not None and answer.tag is not None:
                    header.type = TYPE_BE
                    header.tag = answer.tag
                    be_beats = tuple(answer.beats)
                    payload = (be_beats[0] & ((1 << 128) - 1)).to_bytes(16, "big")
                    kind = "TX_BE"
                plane_counters[plane][kind] += 1
                record.add(kind, plane, start)
                cell = FabricCell(plane=plane, cycle=start, index=index, header=header,
                                  payload=payload, words=words, channel=owner,
                                  length=length, be_beats=be_beats,
                                  note=kind[3:].lower())
                if be_beats is not None:
                    cell.beats = tuple([0] + list(be_beats[1:]))
                cells.append(cell)
        accept_until(end - 1)
        cells.sort(key=lambda c: (c.cycle, c.plane))
        return IngressResult(cells, accepted, counters, plane_counters, announces, abandoned)

    # ------------------------------------------------------------------------
    # Receive window and deskew
    # ------------------------------------------------------------------------

    def deskew(self, end):
        """Present cells as (check cycle, plane, stamp index, cell)."""
        taken = []
        record = self.record
        self.plane_counts = {plane: {name: 0 for name in PLANE_COUNTERS}
                             for plane in range(PLANES)}
        self.headers = {plane: [] for plane in range(PLANES)}
        for plane in range(PLANES):
            entries = {}
            counts = self.plane_counts[plane]
            losses, errors = self.link_events[plane]
            counts["RX_CRC_ERROR"] = len([c for c in errors if c < end])
            counts["DELINEATION_LOSS"] = len([c for c in losses if c < end])
            for cycle in errors:
                record.add("RX_CRC_ERROR", plane, cycle + HEADER_EVENT)
            for cycle in losses:
                record.add("DELINEATION_LOSS", plane, cycle + HEADER_EVENT)
            for cycle in losses:
                self.alarms.append((cycle + HEADER_EVENT, plane, "DELINEATION_LOSS"))
            for item in self.links[plane]:
                if item.status not in ("good", "gap") or item.arrival >= end:
                    continue
                counts["RX_GOOD"] += 1
                record.add("RX_GOOD", plane, item.arrival + HEADER_EVENT)
                cell = item.cell
                self.headers[plane].append(item)
                if cell.header.type not in (TYPE_TDM, TYPE_BE):
                    if cell.header.type != TYPE_IDLE:
                        counts["RX_DROP"] += 1
                        record.add("RX_DROP", plane, item.arrival + HEADER_EVENT)
                    continue
                offset, index = self.offset_of(item)
                if offset < RX_WINDOW_LOW or offset > RX_WINDOW_HIGH:
                    name = "SKEW_EARLY" if offset < RX_WINDOW_LOW else "SKEW_LATE"
                    counts[name] += 1
                    record.add(name, plane, item.arrival + HEADER_EVENT)
                    self.alarms.append((item.arrival + HEADER_EVENT, plane, name))
                    continue
                if index in entries:
                    counts["RX_DROP"] += 1
                    record.add("RX_DROP", plane, item.arrival + HEADER_EVENT)
                    continue
                if item.status == "gap":
                    counts["RX_DROP"] += 1
                    length = cell.length or self.sizes.beats
                    record.add("RX_DROP", plane, item.arrival + length + HEADER_EVENT)
                    continue
                entries[index] = cell
                if cell.header.type != TYPE_TDM:
                    continue
                check = self.timer.cycle_of(SLOT_CYCLES * index + RX_CHECK[plane],
                                            item.arrival)
                if check < end:
                    taken.append((check, plane, index, cell))
        taken.sort(key=lambda entry: (entry[0], entry[1]))
        return taken

    # ------------------------------------------------------------------------
    # Egress
    # ------------------------------------------------------------------------

    def receive(self, delivered, end):
        """Egress words, clock recovery updates and counters up to cycle end."""
        self.alarms = []
        self.delineate_all(delivered)
        taken = self.deskew(end)
        return Egress(self, end).run(taken)

# ============================================================================
# Reassembler, clock recovery and playout
# ============================================================================


@dataclass
class EgressWord:
    cycle: int
    channel: int
    number: int
    source: tuple
    fill: str = ""
    data: int = None


@dataclass
class DpllRecord:
    cycle: int
    channel: int
    freq: int
    phase: int
    error: int
    kind: str
    locked: bool = False


CHANNEL_COUNTERS = ("IN_WORDS", "IN_DROP", "CELLS_SENT", "CELLS_RECEIVED", "DROP_DISABLED",
                    "DROP_TAG", "DROP_ADAPT", "DUPLICATE", "OUT_OVERFLOW", "LATE", "PLAYED",
                    "FILL_LOST", "FILL_UNDERRUN", "ACQUISITIONS")
PLANE_COUNTERS = ("RX_GOOD", "RX_CRC_ERROR", "RX_DROP", "DELINEATION_LOSS", "SKEW_EARLY",
                  "SKEW_LATE", "UNRESERVED", "TX_TDM", "TX_BE", "TX_IDLE")

PHASE_BITS = PHASE_INTEGER + FREQ_FRACTION
PHASE_MASK = (1 << PHASE_BITS) - 1
ONE_WORD   = 1 << FREQ_FRACTION


def behind(a, b):
    """Word a is behind word b, modulo 2^16."""
    return 1 <= (b - a) % WORD_MODULUS <= WORD_MODULUS // 2


def word_outcome(number, expected, played, depth):
    """Counter that drops word number of an accepted cell, or None to write it."""
    if behind(number, expected):
        return "DUPLICATE"
    if behind(number, played):
        return "LATE"
    if (number - played) % WORD_MODULUS >= depth:
        return "OUT_OVERFLOW"
    return None


class ChannelPlay:
    """Reassembler and playout state of one channel.

    E is kept modulo 2^16 and the played count as a plain integer, and word
    numbers are compared modulo 2^16 in half range. The due backlog is the
    integer part of P_c less the played count less bias, where bias holds the
    backlog at 0 from an acquisition or an enable until the next NCO load.
    entries holds the playout buffer region as the RAM does, one entry per
    word number modulo the region size, with its generation and number modulo
    2^16.
    """

    def __init__(self):
        self.enabled = False
        self.acquired = False
        self.expected = 0
        self.played = 0
        self.bias = 0
        self.generation = 0
        self.entries = {}
        self.nco = (0, 0, 0)
        self.version = 0
        self.last_pick = None
        self.acquired_at = None
        self.acquired_line = Timeline(False)

    def phase_at(self, cycle):
        phase, freq, since = self.nco
        return (phase + freq * (cycle - since)) & PHASE_MASK

    def relative(self, cycle):
        offset = ((self.played + self.bias) % WORD_MODULUS) << FREQ_FRACTION
        difference = (self.phase_at(cycle) - offset) & PHASE_MASK
        return difference - (1 << PHASE_BITS) if difference >> (PHASE_BITS - 1) else difference

    def hold(self, cycle):
        """Backlog 0 from cycle on, until the next load."""
        self.bias = ((self.phase_at(cycle) >> FREQ_FRACTION) - self.played) % WORD_MODULUS

    def due_from(self, cycle):
        """First cycle at or after cycle with a due word, or None."""
        if not self.enabled:
            return None
        relative = self.relative(cycle)
        if relative >= ONE_WORD:
            return cycle
        freq = self.nco[1]
        if freq <= 0:
            return None
        return cycle + -(-(ONE_WORD - relative) // freq)


@dataclass
class EgressResult:
    words: list
    dpll: list
    counters: dict
    plane_counters: dict
    alarms: list
    events: list
    unwritten: int = 0
    acquired: list = None


class Egress:
    PRE = ("load", "enable", "disabled", "timer", "reacquire")

    def __init__(self, adapter, end):
        self.adapter = adapter
        self.sizes = adapter.sizes
        self.settings = adapter.settings
        self.end = end
        count = self.sizes.channels
        self.channels = [ChannelPlay() for _ in range(count)]
        self.counters = {name: np.zeros(count, dtype=np.int64) for name in CHANNEL_COUNTERS}
        self.words = []
        self.records = []
        self.events = []
        self.log = []
        self.order = 0
        self.cycle = 0
        self.pointer = 0
        self.due = set()
        self.heap = []
        self.picks = deque()
        self.dpll = adapter.dpll
        self.dpll_events = 0
        self.unwritten = 0
        self.unwritten_sweep = 0
        self.sweep_rows = self.sizes.buffer_words // 8
        self.record = adapter.record

    # ------------------------------------------------------------------------
    # Events
    # ------------------------------------------------------------------------

    def push(self, cycle, kind, payload):
        self.order += 1
        rank = 0 if kind in self.PRE else (2 if kind == "poll" else 1)
        heapq.heappush(self.events, (cycle, rank, self.order, kind, payload))

    def run(self, taken):
        self.phase_write = dpll_constant("PHASE_WRITE")
        self.holdover_slots = self.dpll.globals.holdover_slots & 0xFFFF
        for cycle, plane, index, cell in taken:
            self.push(cycle, "check", (plane, index, cell))
        for channel in range(self.sizes.channels):
            edges = self.settings.out_enable[channel].edges()
            for number, (cycle, value) in enumerate(edges):
                self.push(cycle, "enable", (channel, value))
                if not value:
                    following = [c for c, v in edges[number + 1:] if v]
                    last = (following[0] if following else self.end + 64) - 1
                    self.dpll.disable(channel, cycle, last)
        for number, segment in enumerate(self.adapter.timer.segments):
            if number:
                self.dpll.timer_load(segment.first - 1,
                                     (segment.first + segment.offset) % self.sizes.ts_modulus)
                self.push(segment.first, "timer", number)
        while self.events and self.events[0][0] < self.end:
            cycle = self.events[0][0]
            self.advance(cycle)
            self.finalize(cycle - 3)
            while self.events and self.events[0][0] == cycle and self.events[0][1] == 0:
                _, _, _, kind, payload = heapq.heappop(self.events)
                getattr(self, f"on_{kind}")(cycle, payload)
            self.advance(cycle + 1)
            self.finalize(cycle - 2)
            while self.events and self.events[0][0] == cycle:
                _, _, _, kind, payload = heapq.heappop(self.events)
                getattr(self, f"on_{kind}")(cycle, payload)
            self.dpll_events_until(cycle)
        self.advance(self.end)
        self.finalize(self.end)
        self.dpll_events_until(self.end)
        self.words = [w for w in self.words if w.cycle < self.end]
        return EgressResult(self.words, self.records, self.counters,
                            self.adapter.plane_counts, self.adapter.alarms, self.log,
                            self.unwritten, [c.acquired_line for c in self.channels])

    def dpll_events_until(self, cycle):
        """Turn the clock recovery's new events into requests and alarms."""
        events = self.dpll.events
        while self.dpll_events < len(events):
            event = events[self.dpll_events]
            self.dpll_events += 1
            self.log.append((event.cycle, event.channel, event.kind))
            if event.kind == "unlock":
                self.record.add("UNLOCK", event.channel, event.cycle)
            elif event.kind == "reacquire":
                if event.cycle + 1 <= cycle:
                    raise ModelError(f"reacquire of channel {event.channel} in "
                                     f"{event.cycle} found in {cycle}")
                self.push(event.cycle + 1, "reacquire", event.channel)

    def on_reacquire(self, cycle, channel):
        # Loss at the end of the request cycle, unless a check acquired in it
        if self.channels[channel].acquired_at == cycle - 1:
            self.log.append((cycle - 1, channel, "reacquire ignored"))
            return
        self.lose(channel, cycle)

    def on_poll(self, cycle, payload):
        """Holdover checks of a channel that has gone without samples."""
        channel, last_sample = payload
        dpll_state = self.dpll.states[channel]
        if dpll_state.last_sample != last_sample:
            return
        self.dpll.holdover_until(channel, cycle + 1)
        if dpll_state.mode == dpll_constant("MODE_TRACK"):
            self.push(cycle + 1, "poll", payload)

    def schedule_poll(self, channel, sample):
        """First cycle in which a holdover check of the channel can succeed."""
        slot = self.dpll.slot_count(sample + dpll_constant("LAST_SLOT_WRITE"))
        local = self.dpll.time(sample)
        target = (slot + self.holdover_slots) * SLOT_CYCLES
        distance = (target - local) % self.sizes.ts_modulus
        self.push(sample + max(distance - 2, 1), "poll", (channel, sample))

    def lose(self, channel, cycle):
        """Loss at the end of cycle - 1, seen from cycle."""
        state = self.channels[channel]
        if state.acquired:
            state.acquired = False
            state.generation += 1
            state.acquired_line.set(cycle, False)

    def on_enable(self, cycle, payload):
        channel, value = payload
        state = self.channels[channel]
        if value and state.enabled:
            return
        state.enabled = value
        if value:
            state.hold(cycle)
        else:
            # The pick stops now, but the loss lands at the end of the cycle, so
            # the lane read of this cycle still compares with the old generation
            self.push(cycle + 1, "disabled", channel)
        self.reschedule(channel, cycle)
        self.log.append((cycle, channel, "OUT_EN set" if value else "OUT_EN clear"))

    def on_disabled(self, cycle, channel):
        self.lose(channel, cycle)

    def on_timer(self, cycle, number):
        for channel in range(self.sizes.channels):
            self.lose(channel, cycle)
        self.log.append((cycle, -1, "timer load"))

    # ------------------------------------------------------------------------
    # Reassembler
    # ------------------------------------------------------------------------

    def on_check(self, cycle, payload):
        plane, index, cell = payload
        sizes = self.sizes
        settings = self.settings
        counters = self.counters
        channel = self.adapter.egress_map.channel(plane, index - XBAR_DELAY_SLOTS,
                                                  cycle - RX_CHECK[plane] + RX_MAP_READ)
        if channel < 0:
            self.adapter.plane_counts[plane]["UNRESERVED"] += 1
            self.record.add("UNRESERVED", plane, cycle)
            self.adapter.alarms.append((cycle, plane, "UNRESERVED"))
            return
        if not settings.out_enable[channel].at(cycle):
            counters["DROP_DISABLED"][channel] += 1
            self.record.add("DROP_DISABLED", channel, cycle)
            return
        if cell.header.tag != settings.channels[channel].expect_tag:
            counters["DROP_TAG"][channel] += 1
            self.record.add("DROP_TAG", channel, cycle)
            self.log.append((cycle, channel, "TAG"))
            return
        adaptation, good = cell.adaptation()
        if not good or adaptation.count > sizes.words_per_cell:
            counters["DROP_ADAPT"][channel] += 1
            self.record.add("DROP_ADAPT", channel, cycle)
            self.log.append((cycle, channel, "ADAPT"))
            return
        counters["CELLS_RECEIVED"][channel] += 1
        self.record.add("CELLS_RECEIVED", channel, cycle)
        state = self.channels[channel]
        if cell.beats is not None:
            words = [("beat", value) for value in cell.beat_values(sizes)[1:1 + adaptation.count]]
        else:
            words = list(cell.words)
        played = state.played - (1 if state.last_pick == cycle else 0)
        acquire = adaptation.valid and not state.acquired
        if acquire:
            first = (adaptation.sent - adaptation.count) % WORD_MODULUS
            played = state.played + half_range(first - state.played, WORD_MODULUS)
            state.acquired = True
            state.acquired_at = cycle
            state.acquired_line.set(cycle + 1, True)
            state.played = played
            state.expected = played
            state.generation += 1
            state.hold(cycle + 1)
            counters["ACQUISITIONS"][channel] += 1
            self.record.add("ACQUISITIONS", channel, cycle)
            self.log.append((cycle, channel, "acquire"))
            self.reschedule(channel, cycle + 1)
        depth = settings.channels[channel].out_depth
        expected = state.expected % WORD_MODULUS
        played %= WORD_MODULUS
        for offset, source in enumerate(words):
            number = (adaptation.sent - adaptation.count + offset) % WORD_MODULUS
            outcome = word_outcome(number, expected, played, depth)
            if outcome:
                counters[outcome][channel] += 1
                self.record.add(outcome, channel, cycle)
                if outcome != "DUPLICATE":
                    self.log.append((cycle, channel, outcome))
            elif self.swept_later(channel, number, cycle + 1):
                state.entries.pop(number % depth, None)
                self.unwritten_sweep += 1
            else:
                state.entries[number % depth] = (state.generation % 4, number, source)
        if behind(expected, adaptation.sent):
            state.expected = adaptation.sent
        if adaptation.valid:
            self.push(cycle + 1, "sample", (channel, adaptation, acquire))

    def swept_later(self, channel, number, write):
        """A write that the tag sweep after rst_n reaches in a later cycle."""
        config = self.settings.channels[channel]
        row = config.out_base + (number % config.out_depth) // 8
        return write < row < self.sweep_rows

    # ------------------------------------------------------------------------
    # Clock recovery
    # ------------------------------------------------------------------------

    def on_sample(self, cycle, payload):
        channel, adaptation, acquire = payload
        result = self.dpll.sample(cycle, channel, adaptation.received, adaptation.timestamp,
                                  acquire=acquire)
        self.dpll_events_until(cycle)
        if result.kind in ("acquire", "track"):
            load = cycle + self.phase_write
            self.records.append(DpllRecord(load, channel, result.frequency, result.phase,
                                           result.error, result.kind, result.locked))
            self.push(load, "load", (channel, result.phase, result.frequency))
        if self.dpll.states[channel].mode == dpll_constant("MODE_TRACK"):
            self.schedule_poll(channel, cycle)

    def on_load(self, cycle, payload):
        channel, phase, freq = payload
        state = self.channels[channel]
        state.nco = (phase, freq, cycle)
        state.bias = 0
        if state.acquired_at == cycle - 1 or not state.enabled:
            state.hold(cycle)
        self.reschedule(channel, cycle)

    # ------------------------------------------------------------------------
    # Playout
    # ------------------------------------------------------------------------

    def reschedule(self, channel, cycle):
        state = self.channels[channel]
        state.version += 1
        self.due.discard(channel)
        when = state.due_from(cycle)
        if when is None:
            return
        if when <= cycle:
            self.due.add(channel)
        else:
            heapq.heappush(self.heap, (when, channel, state.version))

    def advance(self, until):
        """Picks of every cycle before until."""
        channels = self.sizes.channels
        while self.cycle < until:
            while self.heap and self.heap[0][0] <= self.cycle:
                when, channel, version = heapq.heappop(self.heap)
                if self.channels[channel].version == version:
                    self.due.add(channel)
            if not self.due:
                while self.heap and self.channels[self.heap[0][1]].version != self.heap[0][2]:
                    heapq.heappop(self.heap)
                if not self.heap:
                    self.cycle = until
                    break
                self.cycle = min(self.heap[0][0], until)
                continue
            pointer = self.pointer
            channel = min(self.due, key=lambda c: (c - pointer) % channels)
            self.pointer = (channel + 1) % channels
            state = self.channels[channel]
            self.picks.append((self.cycle, channel, state.played))
            state.played += 1
            state.last_pick = self.cycle
            self.reschedule(channel, self.cycle + 1)
            self.cycle += 1

    def finalize(self, last):
        """Word or fill of every pick up to cycle last, read two cycles later."""
        while self.picks and self.picks[0][0] <= last:
            cycle, channel, number = self.picks.popleft()
            state = self.channels[channel]
            depth = self.settings.channels[channel].out_depth
            entry = state.entries.get(number % depth)
            out = cycle + PLAY_PIN
            swept = cycle + PLAY_READ < self.sweep_rows
            if state.acquired_at != cycle and not swept and entry is not None \
                    and entry[:2] == (state.generation % 4, number % WORD_MODULUS):
                self.words.append(EgressWord(out, channel, number, entry[2]))
                self.counters["PLAYED"][channel] += 1
                self.record.add("PLAYED", channel, out)
                continue
            lost = state.acquired_at != cycle \
                and behind(number % WORD_MODULUS, state.expected % WORD_MODULUS)
            kind = "lost" if lost else "underrun"
            self.counters["FILL_LOST" if lost else "FILL_UNDERRUN"][channel] += 1
            self.record.add("FILL_LOST" if lost else "FILL_UNDERRUN", channel, out)
            self.log.append((cycle + PLAY_READ, channel, "LOST" if lost else "UNDERRUN"))
            # FILL is sampled in y + 3, one cycle before the word is on the pins
            self.words.append(EgressWord(out, channel, number, None, kind,
                                         self.settings.fill_at(out - 1)))
            if entry is None:
                self.unwritten += 1

# ============================================================================
# Self-test
# ============================================================================


def _element_model():
    """The element's own reference model, an independent CRC and header."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model")
    sys.path.insert(0, os.path.abspath(path))
    try:
        import eo_ref_model
    finally:
        sys.path.pop(0)
    return eo_ref_model


def selftest_packing(log):
    log("CRC check value of 123456789 is 0x29B1", crc16(b"123456789") == 0x29B1)
    log("CRC of no bytes is the initial value", crc16(b"") == 0xFFFF)
    rng = np.random.default_rng(7)
    vectors = [bytes(rng.integers(0, 256, size=length, dtype=np.uint8))
               for length in (1, 2, 14, 14, 14, 31)]
    log("CRC table equals the bit-serial form",
        all(crc16(v) == crc16_bitwise(v) for v in vectors))
    element = _element_model()
    log("CRC equals the element model's",
        all(crc16(v) == element.crc16(v) for v in vectors))
    header = Header(TYPE_TDM, FLAG_CV | FLAG_FS, 0xABCDEF, 0xFFFE, 1023, 5, 0x1234, 0x8001, 9)
    log("header bytes equal the element model's",
        list(header.to_bytes()) == element.header_bytes(TYPE_TDM, FLAG_CV | FLAG_FS, 0xABCDEF,
                                                         0xFFFE, 1023, 5, 0x1234, 0x8001, 9))
    back, good = Header.from_bytes(header.to_bytes())
    log("header round trip", good and back == header)
    adaptation = Adaptation(7, 0xFFFF, 0x1234, 0xABCDEF)
    raw = adaptation.to_bytes()
    back, good = Adaptation.from_bytes(raw)
    log("adaptation round trip", good and back == adaptation)
    log("adaptation layout", raw[0] == 0x17 and raw[1:3] == b"\xff\xff" and raw[3:5] == b"\x12\x34"
        and raw[5:8] == b"\xab\xcd\xef" and raw[8:14] == bytes(6)
        and int.from_bytes(raw[14:16], "big") == crc16_bitwise(raw[:14]))
    cleared = Adaptation(0, 5, 5, 0, valid=False)
    back, good = Adaptation.from_bytes(cleared.to_bytes())
    log("TS_VALID clear in byte 16 bit 4", good and cleared.to_bytes()[0] == 0
        and not back.valid and back == cleared)
    spoiled = bytearray(raw)
    spoiled[3] ^= 0x10
    log("adaptation CRC catches a flipped bit", not Adaptation.from_bytes(bytes(spoiled))[1])
    sizes = SIZES["full"]
    words = [word_data(3, k) for k in range(5)]
    beats = cell_beats(sizes, header.to_bytes(), raw[:], words)
    head_raw, payload_raw = split_beat0(beats[0])
    log("beat 0 holds byte 0 in bits 255:248",
        beats[0] >> 248 == header.to_bytes()[0] and head_raw == header.to_bytes()
        and payload_raw == raw)
    log("beats 1 to n carry the words, later beats zero",
        beats[1:6] == words and beats[6:] == [0, 0] and len(beats) == sizes.beats)
    lanes = word_data_array([3, 60], [4, 123456])
    log("word data, scalar against array",
        all(int.from_bytes(b"".join(int(x).to_bytes(8, "big") for x in lanes[i]), "big")
            == word_data(c, k) for i, (c, k) in enumerate([(3, 4), (60, 123456)])))
    log("splitmix64 reference value", _splitmix(0) == 0xE220A8397B1DCDAF)

# ============================================================================
# Loopback runs
# ============================================================================
# A looped-back adapter set up directly, without register accesses, for the
# self-test and the run-time figure. Maps are in force from the first slot
# of frame 2, and client words start there.


@dataclass
class Loopback:
    sizes: Sizes
    settings: AdapterSettings
    adapter: Adapter
    trace: ClientTrace
    ingress: IngressResult
    egress: EgressResult
    start: int
    end: int
    rates: dict
    channel_rates: dict = None


TRANSIT_MIN = 100


LOOP_SHIFTS = {"ODU0": (6, 23), "ODU1": (7, 24), "ODUflex": (8, 25), "ODU2": (9, 26),
               "ODU2e": (9, 26), "ODU3": (11, 28)}


def loopback(sizes, channels, frames, seed=1, every_cycle=False, steps=None, out_clear=None):
    """channels: list of (rate, ppm, {plane: slots}). Returns a Loopback.

    steps maps a channel to its (frame, ppm) offset steps, frames counted
    from the first client word, and out_clear maps a channel to the cycle
    from which its OUT_EN is clear.
    """
    rng = np.random.default_rng(seed)
    settings = AdapterSettings(sizes)
    settings.lock_enable.set(0, True)
    settings.rx_align = 19
    settings.tx_offset.set(0, 19)
    for plane in range(PLANES):
        settings.rx_enable[plane].set(0, True)
        settings.tx_enable[plane].set(0, True)
    entries = {}
    rows = {"in": 0, "out": 0}
    rates = {}
    for channel, (rate, ppm, planes) in enumerate(channels):
        words = words_per_cycle(rate, ppm)
        rates[channel] = words
        for plane, count in planes.items():
            taken = {s for (p, s) in entries if p == plane}
            for slot in spread_slots(sizes, count, plane_offset=channel, taken=taken):
                entries[(plane, slot)] = channel
        config = settings.channels[channel]
        config.conn_tag = config.expect_tag = int(rng.integers(1, 1 << 24))
        slots = sorted(s for (p, s), c in entries.items() if c == channel)
        gap = max([(b - a) % sizes.slots for a, b in zip(slots, slots[1:] + slots[:1])]
                  or [sizes.slots]) * SLOT_CYCLES
        config.delay = int(gap + 200 + 2 / words)
        config.nominal = nominal_word(rate)
        config.range = max(1, config.nominal * 100 // 1_000_000)
        config.kp, config.ki = LOOP_SHIFTS.get(rate, (8, 25))
        waiting_out = words * (config.delay - TRANSIT_MIN + 64) + 2 * sizes.words_per_cell
        for side, waiting in (("in", words * gap + 2 * sizes.words_per_cell),
                              ("out", waiting_out)):
            size = 0
            limit = min(sizes.region_max, sizes.buffer_words // 4)
            while 8 << size < waiting and 8 << (size + 1) <= limit:
                size += 1
            setattr(config, f"{side}_size", size)
            setattr(config, f"{side}_base", rows[side])
            rows[side] += 1 << size
        settings.in_enable[channel].set(0, True)
        settings.out_enable[channel].set(0, True)
        if out_clear and channel in out_clear:
            settings.out_enable[channel].set(out_clear[channel], False)
    settings.check_regions()
    bank = SlotMap.table(sizes, entries)
    ingress_map = SlotMap(sizes)
    egress_map = SlotMap(sizes)
    boundary = 2 * sizes.slots
    ingress_map.switch(boundary, bank)
    egress_map.switch(boundary, bank)
    fabric = Fabric(sizes, Calendar.from_maps(sizes, [(ingress_map, 0, 0)]),
                    origin=(-1000, -1000))
    for plane in range(PLANES):
        fabric.set_link(0, plane, up=5, down=7)
    adapter = Adapter(settings, ingress_map, egress_map)
    end = (frames + 2) * sizes.frame_cycles
    adapter.lock(fabric.deliver({}, end))
    offset = adapter.timer.segments[-1].offset
    start = SLOT_CYCLES * boundary - offset
    if every_cycle:
        trace = full_bus(list(range(len(channels))), start, end)
    else:
        steps = steps or {}
        trace = merge_sources([Source(c, channels[c][0], channels[c][1], start=start,
                                      phase=float(rng.random() * 8),
                                      steps=[(start + f * sizes.frame_cycles, p)
                                             for f, p in steps.get(c, [])])
                               for c in range(len(channels))], end)
    ingress = adapter.transmit(trace, end)
    delivered = fabric.deliver({0: ingress.cells}, end)
    egress = adapter.receive(delivered, end)
    adapter.delivered = delivered
    return Loopback(sizes, settings, adapter, trace, ingress, egress, start, end, rates,
                    {c: channels[c][0] for c in range(len(channels))})


def transparency(run, settle):
    """Problems of a loopback: words lost, doubled, reordered or changed.

    Words are checked from the first played word of each channel to the last
    played word, against the words accepted from the client bus. Every
    delivered cell's beats are compared with the client data computed by the
    array form of the data function, apart from the one that built them.
    """
    problems = []
    sizes = run.sizes
    for (port, plane), cells in run.adapter.delivered.items():
        for cell in cells:
            if cell.header.type != TYPE_TDM or not cell.words:
                continue
            beats = cell.beat_values(sizes)
            head, payload = split_beat0(beats[0])
            adaptation, good = Adaptation.from_bytes(payload)
            if not good or adaptation.count != len(cell.words):
                problems.append(f"cell at {cell.cycle}: adaptation header")
            lanes = word_data_array([c for c, _ in cell.words], [k for _, k in cell.words])
            for number, (channel, index) in enumerate(cell.words):
                expected = 0
                for lane in lanes[number]:
                    expected = expected << 64 | int(lane)
                if beats[1 + number] != expected:
                    problems.append(f"cell at {cell.cycle}: word {channel}:{index} changed")
    accepted = {}
    for cycle, channel, index, taken in zip(run.trace.cycles, run.trace.channels,
                                            run.trace.indices, run.ingress.accepted):
        if taken:
            accepted.setdefault(int(channel), []).append(int(index))
    for channel, indices in accepted.items():
        played = [w for w in run.egress.words if w.channel == channel and w.cycle >= settle]
        data = [w.source[1] for w in played if w.source is not None]
        fills = [w for w in played if w.source is None]
        if not data:
            problems.append(f"channel {channel}: nothing played after {settle}")
            continue
        first = indices.index(data[0])
        expected = indices[first:first + len(data)]
        if data != expected:
            problems.append(f"channel {channel}: played words differ from accepted words")
        if fills:
            problems.append(f"channel {channel}: {len(fills)} fill words after {settle}")
    return problems


def latency_excess(run, settle):
    """Largest excess over L_c + one word period + 64 cycles, per channel."""
    arrival = {(int(c), int(k)): int(t) for t, c, k in
               zip(run.trace.cycles, run.trace.channels, run.trace.indices)}
    worst = {}
    for word in run.egress.words:
        if word.source is None or word.cycle < settle:
            continue
        channel = word.channel
        bound = run.settings.channels[channel].delay + 1 / run.rates[channel] + 64
        excess = word.cycle - arrival[word.source] - bound
        worst[channel] = max(worst.get(channel, -1e18), excess)
    return worst


def frequency_ppm(run, channel, first, last, ppm=None):
    """Mean f_c error in ppm over cycles first .. last against the client rate."""
    records = [r for r in run.egress.dpll if r.channel == channel]
    rate = run.rates[channel] if ppm is None else \
        words_per_cycle(run.channel_rates[channel], ppm)
    true = rate * (1 << FREQ_FRACTION)
    total = 0.0
    for number, record in enumerate(records):
        begin = max(record.cycle, first)
        finish = min(records[number + 1].cycle if number + 1 < len(records) else last, last)
        if finish > begin:
            total += record.freq * (finish - begin)
    return (total / (last - first) / true - 1) * 1e6


def selftest_out_enable(log):
    """OUT_EN cleared in the lane read cycle of a pick, and one cycle earlier."""
    sizes = SIZES["proof"]
    channels = [("ODU1", 0, {0: 5})]
    frames = 40
    base = loopback(sizes, channels, frames)
    middle = (base.start + base.end) // 2
    word = next(w for w in base.egress.words if w.source is not None and w.cycle >= middle)
    pick = word.cycle - PLAY_PIN
    before = [w for w in base.egress.words if w.cycle <= word.cycle - 1]
    for lead, played in ((PLAY_READ, True), (PLAY_READ - 1, False)):
        clear = pick + lead
        run = loopback(sizes, channels, frames, out_clear={0: clear})
        words = [w for w in run.egress.words if w.channel == 0]
        same = [w for w in words if w.cycle == word.cycle]
        left = bool(same) and same[0].number == word.number \
            and (same[0].source == word.source if played else same[0].fill != "")
        outcome = "plays from the buffer" if played else "leaves as fill"
        log(f"OUT_EN clear from pick y + {lead}: the picked word {outcome}", left)
        log(f"OUT_EN clear from pick y + {lead}: earlier words unchanged and no pick from "
            f"y + {lead} on", [w for w in words if w.cycle < word.cycle] == before
            and all(w.cycle < clear + PLAY_PIN for w in words))


def check_one_cell(expected, played, sent, count):
    """Drop counts, words written and E after one cell of channel 0 is checked.

    The channel is acquired with E and the played count as given, and the
    cell carries TS_VALID clear so that it cannot acquire.
    """
    sizes = SIZES["full"]
    tag = 0x5A5A5A
    settings = AdapterSettings(sizes)
    settings.out_enable[0].set(0, True)
    settings.channels[0].expect_tag = tag
    egress_map = SlotMap(sizes)
    egress_map.load(SlotMap.table(sizes, {(0, 1): 0}))
    adapter = Adapter(settings, SlotMap(sizes), egress_map)
    adapter.plane_counts = {plane: dict.fromkeys(PLANE_COUNTERS, 0) for plane in range(PLANES)}
    egress = Egress(adapter, 1 << 20)
    state = egress.channels[0]
    state.enabled = state.acquired = True
    state.expected, state.played = expected, played
    index = 1 + XBAR_DELAY_SLOTS
    words = tuple((0, (sent - count + k) % WORD_MODULUS) for k in range(count))
    cell = FabricCell(plane=0, cycle=0, index=index, header=Header(type=TYPE_TDM, tag=tag),
                      payload=Adaptation(count, sent, 0, 0, valid=False).to_bytes(),
                      words=words)
    egress.on_check(1000, (0, index, cell))
    drops = tuple(int(egress.counters[name][0]) for name in ("DUPLICATE", "LATE",
                                                               "OUT_OVERFLOW"))
    return drops, len(state.entries), state.expected % WORD_MODULUS


def selftest_word_numbers(log):
    """Word comparisons modulo 2^16, with a region of eight words."""
    half = WORD_MODULUS // 2
    log("words across the wrap: one duplicate, five written, one beyond the region",
        check_one_cell(65533, 65530, 3, 7) == ((1, 0, 1), 5, 3))
    log("a word exactly 2^15 behind E is a duplicate",
        check_one_cell(40000, 40000, 40001 - half, 1) == ((1, 0, 0), 0, 40000))
    log("a word 2^15 + 1 behind E is beyond the region, and W 2^15 from E is ahead",
        check_one_cell(40000, 40000, 40000 - half, 1) == ((0, 0, 1), 0, 40000 - half))
    log("a word past E with the played count 40,000 ahead is beyond the region, not late",
        check_one_cell(100, 40100, 102, 1) == ((0, 0, 1), 0, 102))


def selftest_abandoned(log):
    """A local timer load in cycle T - 5 of transmit slot 20, every data slot taking.

    The load moves neither timer, so slot 25 is the first slot of the new
    segment. Channel 0 is reserved on both planes of every data slot and gets
    a client word in every cycle.
    """
    sizes = SIZES["proof"]
    settings = AdapterSettings(sizes)
    for plane in range(PLANES):
        settings.tx_enable[plane].set(0, True)
    settings.in_enable[0].set(0, True)
    ingress_map = SlotMap(sizes)
    ingress_map.load(SlotMap.table(sizes, {(plane, slot): 0 for plane in range(PLANES)
                                           for slot in sizes.data_slots()}))
    adapter = Adapter(settings, ingress_map, SlotMap(sizes))
    adapter.timer.lock.set(0, True)
    load = SLOT_CYCLES * 20 - 5
    adapter.timer.segments.append(TimerSegment(load + 1, 0))
    end = 400
    trace = full_bus([0], 0, end)
    result = adapter.transmit(trace, end)

    announced = {cycle for cycle, *_ in result.announces}
    expected = {SLOT_CYCLES * slot + BE_ANNOUNCE for slot in range(20, 24)}
    log("a load after T - 32 keeps the announce of the slots in flight",
        expected <= announced and SLOT_CYCLES * 24 + BE_ANNOUNCE not in announced)
    cells = {(cell.index, cell.plane): cell for cell in result.cells}
    log("no cell of the abandoned slots, the cell before the load whole",
        not any(index in range(20, 25) for index, _ in cells)
        and cells[(19, 1)].length == sizes.beats and (25, 0) in cells)

    # Two words taken in slot 20 and never sent
    before = cells[(19, 1)].adaptation()[0]
    after = cells[(25, 0)].adaptation()[0]
    order = list(trace.indices[result.accepted])
    skipped = order.index(cells[(25, 0)].words[0][1]) - order.index(cells[(19, 1)].words[0][1])
    log("a load after T - 9 keeps the take: W and the words of the next cell pass over it",
        after.sent == before.sent + 3 and after.count == 1 and skipped == 3)


def _switch_run(generator, load_in_swap):
    """MAP_STATUS reads around the first switch of a proof-size adapter.

    With load_in_swap both planes' TX_EN are cleared and TX_OFFSET is written
    again so that the transmit timer loads in the ingress map's swap cycle.
    Returns the switch state, the switch, its ingress swap cycle as armed and
    the read values by name.
    """
    builder = generator.CaseBuilder("selftest", "proof", 1, generator.Registers())
    regs = builder.regs
    builder.new_epoch()
    builder.channel(0, "ODU1", 0, slots={0: [1, 4, 9, 13]})
    builder.assign_regions()
    builder.program(arm=False)
    reads = {"idle": builder.read("MAP_STATUS")}
    if load_in_swap:
        for plane in range(PLANES):
            builder.write("PLANE_CTRL", regs["PLANE_CTRL_RX_EN_MASK"], index=plane)
    builder.arm()
    switch = builder.plan().switch["swaps"][-1]
    if load_in_swap:
        builder.write("TX_OFFSET", builder.settings().tx_offset_target & 0x3FF,
                      cycle=switch["in"] - generator.ACCESS_CYCLES)
    else:
        reads["draining"] = builder.read("MAP_STATUS", cycle=switch["in"] + 4)
    reads["after"] = builder.read("MAP_STATUS", cycle=switch["out"] + 4)
    swap = switch["in"]
    builder.finish(switch["out"] + 200)
    builder.epoch.run()
    reader = generator.RegisterReader(builder, builder.plan())
    for op in reads.values():
        reader.fill(op)
    values = {name: op.values[1] for name, op in reads.items()}
    return builder.plan().switch, switch, swap, values


def selftest_switch_rules(log):
    """Active banks before a map is active, and a load in the first swap cycle."""
    import eo_fa_gen_cases as generator
    regs = generator.Registers()
    valid = regs["MAP_STATUS_ACTIVE_VALID_MASK"]
    banks = regs["MAP_STATUS_ACTIVE_BANK_MASK"] | regs["MAP_STATUS_EGRESS_ACTIVE_BANK_MASK"]
    draining = regs["MAP_STATUS_DRAINING_MASK"] | regs["MAP_STATUS_EGRESS_ACTIVE_BANK_MASK"] \
        | regs["MAP_STATUS_SHADOW_VALID_MASK"]
    try:
        _, _, _, values = _switch_run(generator, False)
        log("MAP_STATUS reads both active banks 1 while no map is active",
            values["idle"] == banks)
        log("the egress map reads bank 1 until its first swap, while the ingress map drains",
            values["draining"] == valid | draining and values["after"] == valid)
    except generator.model.ModelError as error:
        log(f"MAP_STATUS before and during the first switch ({error})", False)
    try:
        state, switch, load, values = _switch_run(generator, True)
        log("a load in the first swap cycle swaps the other map in that cycle",
            switch["in"] == switch["out"] == load and switch["disarmed"] is None
            and values["after"] == valid)
        log("a load in the first swap cycle sets SWITCH_DONE there and not SWITCH_MISSED",
            state["done"] == [load] and not state["missed"])
    except generator.model.ModelError as error:
        log(f"a load in the first swap cycle ({error})", False)


def selftest():
    results = []

    def log(name, passed):
        results.append((name, bool(passed)))

    selftest_packing(log)
    selftest_out_enable(log)
    selftest_word_numbers(log)
    selftest_abandoned(log)
    selftest_switch_rules(log)
    sizes = SIZES["proof"]
    entries = SlotMap(sizes)
    entries.load(SlotMap.table(sizes, {(0, 3): sizes.channels - 1, (1, 3): sizes.channels}))
    log("a map entry with a channel at or above CHANNELS reads as unreserved",
        entries.channel(0, 3) == sizes.channels - 1 and entries.channel(1, 3) == -1)

    # Loopback at both sizes, one channel on both planes
    cases = (
        ("full", [("ODU2", 15, {0: 60, 1: 60}), ("ODU0", -20, {1: 16}), ("ODU1", 5, {0: 30})], 12),
        ("proof", [("ODU1", 20, {0: 5, 1: 5}), ("ODU0", -10, {1: 4})], 400),
    )
    for size, channels, frames in cases:
        sizes = SIZES[size]
        run = loopback(sizes, channels, frames)
        settle = run.start + 4 * max(sizes.frame_cycles, 2048)
        problems = transparency(run, settle)
        for problem in problems[:5]:
            print(f"  {size}: {problem}")
        played = sum(1 for w in run.egress.words if w.source is not None)
        log(f"{size} loopback: every word bit-exact and in order, none lost or doubled "
            f"({played} words)", not problems and played > 100)
        locked = {}
        for record in run.egress.dpll:
            if record.locked and record.channel not in locked:
                locked[record.channel] = record.cycle
        log(f"{size} loopback: every channel's clock recovery locks",
            len(locked) == len(channels))
        after = max(locked.values(), default=run.end)
        excess = latency_excess(run, after)
        log(f"{size} loopback: every word within L_c + a word period + 64 cycles after "
            f"lock (worst margin {-max(excess.values(), default=0):.0f} cycles)",
            excess and max(excess.values()) <= 0)

    failed = [name for name, passed in results if not passed]
    for name, passed in results:
        print(f"{'pass' if passed else 'FAIL'} {name}")
    print(f"selftest: {len(results) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


def speed(frames):
    """Seconds per simulated frame with 64 channels and a word in every cycle."""
    sizes = SIZES["full"]
    share = Fraction(WORD_BITS * CLOCK_HZ, sizes.channels)
    channels = [(share, 0, {c % 2: 20}) for c in range(sizes.channels)]
    started = time.time()
    run = loopback(sizes, channels, frames, every_cycle=True)
    seconds = time.time() - started
    simulated = run.end / sizes.frame_cycles
    print(f"{sizes.channels} channels, client bus valid in every cycle: "
          f"{simulated:.1f} frames in {seconds:.1f} s, {seconds / simulated:.2f} s per frame, "
          f"{len(run.egress.words)} words out")
    return 0


def targets(frames_before=60, frames_after=55):
    """Frequency target at every rate: a step of +20 ppm from -20 ppm.

    One channel per rate runs on plane 0 through the whole adapter. Prints the
    worst one-frame average of the f_c error over the ten frames before the
    step, and the frames after the step until every later frame average stays
    within 1 ppm.
    """
    sizes = SIZES["full"]
    failed = 0
    for rate in ODU_RATES:
        need = slots_needed(sizes, words_per_cycle(rate, PPM_LIMIT))
        total = frames_before + frames_after
        run = loopback(sizes, [(rate, -20, {0: need})], total,
                       steps={0: [(frames_before, 0)]})
        frame = sizes.frame_cycles
        averages = []
        for number in range(total):
            first = run.start + number * frame
            ppm = -20 if number < frames_before else 0
            averages.append(frequency_ppm(run, 0, first, first + frame, ppm))
        settled = None
        for number in range(frames_before, total):
            if all(abs(a) <= 1 for a in averages[number:]):
                settled = number - frames_before
                break
        before = max(abs(a) for a in averages[frames_before - 10:frames_before])
        ok = settled is not None and settled <= 50
        failed += not ok
        print(f"{rate:8s} slots {need:4d}  worst frame before the step {before:6.3f} ppm  "
              f"within 1 ppm {settled if settled is not None else 'never'} frames after "
              f"the step  {'pass' if ok else 'FAIL'}")
    return 1 if failed else 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Adapter reference model checks.")
    parser.add_argument("--selftest", action="store_true")
    parser.add_argument("--speed", type=int, metavar="FRAMES",
                        help="time a 64-channel loopback of FRAMES frames")
    parser.add_argument("--targets", action="store_true",
                        help="frequency target after a 20 ppm step at every rate")
    args = parser.parse_args(argv)
    if args.targets:
        return targets()
    if args.selftest:
        return selftest()
    if args.speed:
        return speed(args.speed)
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
