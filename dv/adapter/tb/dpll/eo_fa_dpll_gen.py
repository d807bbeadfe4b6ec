#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_dpll_gen.py : clock recovery testbench stimulus and expectation
# ----------------------------------------------------------------------------
"""Stimulus and expectation of the clock recovery unit testbench.

Both files are text with one record per line, fields separated by spaces,
numbers decimal except where marked hex, and "#" starting a comment. Cycle n
is the cycle that begins with the n-th rising edge of clk.

Stimulus records, sorted by cycle:

    size CHANNELS SLOTS CYCLES        the run lasts CYCLES cycles
    reset CYCLE LEVEL                 rst_n from CYCLE on
    load CYCLE FRAME SLOT PHASE       timer load pulse, timer reads it in CYCLE + 1
    out_en CYCLE HEX                  OUT_EN of every channel from CYCLE on
    set CYCLE FIELD CHANNEL HEX       host setting from CYCLE on (CHANNEL 0 for
                                      the common settings)
    sample CYCLE CHANNEL ACQUIRE HEX HEX
                                      sample with R and TS

Expectation records, one "cycle" record for every cycle from the first
checked cycle to the end:

    freq CHANNEL HEX                  frequency of the channel from the next
                                      cycle record on
    cycle CYCLE TICK LOAD CHANNEL PHASE REACQUIRE CHANNEL UNLOCK LOCKED HOLDOVER
                                      TICK, PHASE, UNLOCK, LOCKED and HOLDOVER hex
"""

import argparse
import bisect
import importlib.util
import random
import sys
from dataclasses import dataclass, field
from fractions import Fraction
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "adapter" / "model"))
import eo_fa_dpll_model as dpll_model  # noqa: E402

CASE_DIR = Path(__file__).resolve().parent / "cases"

# ============================================================================
# Sizes and constants
# ============================================================================

SIZES = {
    "proof": {"channels": 4, "slots": 16, "control": 8, "time_bits": 23},
    "full": {"channels": 64, "slots": 1024, "control": 64, "time_bits": 24},
}

SLOT_CYCLES = 8
FRAME_BITS = 16
CHECK_PLANE0 = 49
STATE_WRITE = dpll_model.STATE_WRITE
PHASE_WRITE = dpll_model.PHASE_WRITE
THRESHOLD_READ = 5
LOCK_CELLS_READ = 6
FIRST_CHECKED = 1

CHANNEL_FIELDS = ("delay", "nominal", "range", "kp", "ki")
COMMON_FIELDS = ("lock_threshold", "unlock_threshold", "reacquire_threshold", "lock_cells",
                 "holdover_slots")
FIELD_WIDTHS = {"delay": 24, "nominal": 32, "range": 32, "kp": 5, "ki": 5,
                "lock_threshold": 16, "unlock_threshold": 16, "reacquire_threshold": 16,
                "lock_cells": 8, "holdover_slots": 16}
RESET_VALUES = {"delay": 0, "nominal": 0, "range": 0, "kp": 0, "ki": 0,
                "lock_threshold": 0x0080, "unlock_threshold": 0x0200,
                "reacquire_threshold": 0x0800, "lock_cells": 64, "holdover_slots": 1024}

# Word rates of the rate table at the nominal bit rate, words per cycle
RATES = {
    "ODU0": 1_244_160e3 / (256 * 400e6),
    "ODU1": 239 / 238 * 2_488_320e3 / (256 * 400e6),
    "ODUflex4": 4 * 1_249_177.230e3 / (256 * 400e6),
    "ODU2": 239 / 237 * 9_953_280e3 / (256 * 400e6),
    "ODU2e": 239 / 237 * 10_312_500e3 / (256 * 400e6),
    "ODU3": 239 / 236 * 39_813_120e3 / (256 * 400e6),
}


class CaseError(Exception):
    pass


def rate_raw(words_per_cycle):
    return dpll_model.rate_to_raw(words_per_cycle)


def loop_shifts(spacing, natural_frequency=1e-3, damping=1.0):
    """KP and KI of the design rule for a mean sample spacing in cycles."""
    ki = round(np.log2(1 / (natural_frequency ** 2 * spacing)))
    kp = round(np.log2(1 / (2 * damping * natural_frequency * spacing)))
    return max(0, min(31, int(kp))), max(0, min(31, int(ki)))


# ============================================================================
# Client source at the far adapter
# ============================================================================
# The word phase is piecewise linear in the far adapter's cycles. Word k is
# accepted in the first cycle at which the phase reaches k, and a cell built
# in cycle b carries R = floor(phase(b)) + 1 and the far time of word R - 1.

class Source:
    def __init__(self, rate, phase, start, far_offset, transit):
        self.segments = [(start, Fraction(rate), Fraction(phase))]
        self.far_offset = far_offset
        self.transit = transit
        self.jumps = []

    def step(self, cycle, rate):
        start, old_rate, phase = self.segments[-1]
        if cycle <= start:
            raise CaseError("rate steps must be in increasing cycle order")
        self.segments.append((cycle, Fraction(rate), phase + old_rate * (cycle - start)))

    def jump(self, cycle, words):
        """R moves by words from samples presented in cycle on."""
        self.jumps.append((cycle, words))

    def phase(self, build):
        index = bisect.bisect_right([entry[0] for entry in self.segments], build) - 1
        start, rate, phase = self.segments[max(index, 0)]
        return phase + rate * (build - start)

    def accept(self, word):
        index = 0
        for position, (start, rate, phase) in enumerate(self.segments):
            if phase <= word:
                index = position
        start, rate, phase = self.segments[index]
        offset = (word - phase) / rate
        return start + -((-offset.numerator) // offset.denominator)

    def sample(self, cycle, time_bits):
        build = cycle - self.transit
        last = int(self.phase(build) // 1)
        received = last + 1 + sum(words for start, words in self.jumps if start <= cycle)
        stamp = self.accept(last) + self.far_offset
        return received & 0xFFFF, stamp & ((1 << time_bits) - 1)


# ============================================================================
# Scenario
# ============================================================================

@dataclass
class Sample:
    channel: int
    acquire: object = None
    glitch: int = 0
    received: object = None
    timestamp: object = None


@dataclass
class Records:
    """Output changes by cycle, per channel where it applies."""
    frequency: list
    phase: list
    locked: list
    holdover: list
    loads: dict = field(default_factory=dict)
    unlocks: dict = field(default_factory=dict)
    requests: dict = field(default_factory=dict)

    def truncate(self, cycle):
        for table in (self.frequency, self.phase, self.locked, self.holdover):
            for entries in table:
                entries[:] = [entry for entry in entries if entry[0] < cycle]
        for table in (self.loads, self.unlocks, self.requests):
            for key in [key for key in table if key >= cycle]:
                del table[key]


class Scenario:
    def __init__(self, size, seed, name):
        if size not in SIZES:
            raise CaseError(f"unknown size {size}")
        self.size = size
        self.name = name
        self.channels = SIZES[size]["channels"]
        self.slots = SIZES[size]["slots"]
        self.control = SIZES[size]["control"]
        self.time_bits = SIZES[size]["time_bits"]
        self.time_mask = (1 << self.time_bits) - 1
        self.rng = random.Random(seed)
        self.length = 0
        self.resets = [(0, 3)]
        self.loads = {}
        self.disabled = [[] for _ in range(self.channels)]
        self.changes = []
        self.sources = [None] * self.channels
        self.samples = {}
        self.transit = 136 if size == "full" else 60
        self.delay = 2048 if size == "full" else 400
        self.far_offset = 0
        self.slot_use = [set(), set()]
        self._times = None
        for name_ in CHANNEL_FIELDS:
            for channel in range(self.channels):
                self.changes.append((0, name_, channel, RESET_VALUES[name_]))
        for name_ in COMMON_FIELDS:
            self.changes.append((0, name_, 0, RESET_VALUES[name_]))

    # Sizes
    def frames(self, count):
        return int(count * self.slots * SLOT_CYCLES)

    def full(self):
        return self.size == "full"

    @staticmethod
    def rate(name):
        return RATES[name]

    @staticmethod
    def shifts(spacing, natural_frequency=1e-3):
        return loop_shifts(spacing, natural_frequency)

    # Events
    def reset(self, first, last):
        """rst_n low in cycles first to last."""
        if first <= self.resets[-1][1] + 1:
            raise CaseError("resets must be apart and in order")
        self.resets.append((first, last))
        self._times = None

    def load(self, cycle, frame, slot, phase):
        self.loads[cycle] = (frame & 0xFFFF, slot % self.slots, phase & 7)
        self._times = None

    def load_time(self, cycle, value):
        value &= self.time_mask
        shift = 3 + (self.slots.bit_length() - 1)
        self.load(cycle, value >> shift, (value >> 3) % self.slots, value & 7)

    def disable(self, channel, first, last):
        """OUT_EN of channel clear in cycles first to last."""
        self.disabled[channel].append((first, last))

    def set(self, cycle, name_, channel, value):
        if name_ not in FIELD_WIDTHS:
            raise CaseError(f"unknown setting {name_}")
        if value >> FIELD_WIDTHS[name_] or value < 0:
            raise CaseError(f"{name_} = {value:#x} does not fit its field")
        self.changes.append((cycle, name_, channel if name_ in CHANNEL_FIELDS else 0, value))

    def common(self, cycle=0, **values):
        for name_, value in values.items():
            self.set(cycle, name_, 0, value)

    def configure(self, channel, rate, range_ppm=200, kp=4, ki=16, delay=None, cycle=0):
        """Nominal rate in words per cycle and the loop of one channel."""
        nominal = rate_raw(rate)
        self.set(cycle, "nominal", channel, nominal)
        self.set(cycle, "range", channel, min(0xFFFFFFFF, int(nominal * range_ppm * 1e-6)))
        self.set(cycle, "kp", channel, kp)
        self.set(cycle, "ki", channel, ki)
        self.set(cycle, "delay", channel, self.delay if delay is None else delay)
        return nominal

    def source(self, channel, rate, ppm=0.0, start=-(1 << 20), phase=None):
        """Client of the channel at rate (1 + ppm) words per cycle."""
        if phase is None:
            phase = self.rng.randrange(1 << 16) + Fraction(self.rng.randrange(1 << 20), 1 << 20)
        exact = Fraction(round(rate * (1 + ppm * 1e-6) * (1 << 40)), 1 << 40)
        self.sources[channel] = Source(exact, phase, start, self.far_offset, self.transit)
        return self.sources[channel]

    def sample(self, cycle, channel, force=False, **options):
        """One sample; False when the cycle already has one or is in reset.
        force replaces a sample of the cycle."""
        if (cycle in self.samples and not force) or cycle < 0 or cycle >= self.length:
            return False
        if any(first <= cycle <= last for first, last in self.resets):
            return False
        self.samples[cycle] = Sample(channel, **options)
        return True

    def track(self, channel, rate, ppm, period, first, last, range_ppm=300,
              natural_frequency=1e-3, offset=0):
        """A channel with its loop set for samples every period cycles."""
        kp, ki = loop_shifts(period, natural_frequency)
        self.configure(channel, rate, range_ppm=range_ppm, kp=kp, ki=ki)
        self.source(channel, rate, ppm)
        self.periodic(channel, period, first + offset, last)
        return kp, ki

    # Local timer
    def times(self):
        """Local time of every cycle, as the testbench's timer gives it."""
        if self._times is not None and len(self._times) == self.length + 1:
            return self._times
        low = set()
        for first, last in self.resets:
            low.update(range(first, last + 1))
        times = [0] * (self.length + 1)
        value = 0
        for cycle in range(self.length + 1):
            times[cycle] = value
            if cycle in low:
                value = 0
            elif cycle in self.loads:
                frame, slot, phase = self.loads[cycle]
                value = self.timer_value(frame, slot, phase)
            else:
                value = (value + 1) & self.time_mask
        self._times = times
        return times

    def timer_value(self, frame, slot, phase):
        return ((frame * self.slots + slot) * SLOT_CYCLES + phase) & self.time_mask

    def slot_starts(self, first, last):
        """Cycles from first to last in which a local slot starts, with the slot."""
        times = self.times()
        for cycle in range(max(first, 0), min(last, self.length) + 1):
            if times[cycle] % SLOT_CYCLES == 0:
                yield cycle, (times[cycle] >> 3) % self.slots

    def data_slots(self):
        return [slot for slot in range(self.slots) if slot % self.control]

    # Schedules
    def calendar(self, channel, plane, count, first, last, **options):
        """count slots a frame on plane, evenly spread, from first to last."""
        free = [slot for slot in self.data_slots() if slot not in self.slot_use[plane]]
        if count > len(free):
            raise CaseError(f"plane {plane} has {len(free)} free slots, {count} asked")
        chosen = {free[(index * len(free)) // count] for index in range(count)}
        self.slot_use[plane].update(chosen)
        placed = 0
        for start, slot in self.slot_starts(first - CHECK_PLANE0 - plane, last):
            if slot in chosen:
                placed += self.sample(start + CHECK_PLANE0 + plane, channel, **options)
        return chosen

    def periodic(self, channel, period, first, last, **options):
        """A sample every period cycles, or in one of the three cycles after
        when another channel holds the cycle."""
        for cycle in range(first, last + 1, period):
            for delay in range(4):
                if self.sample(cycle + delay, channel, **options):
                    break

    def clear_samples(self, channel, first, last):
        for cycle in [cycle for cycle, item in self.samples.items()
                      if item.channel == channel and first <= cycle <= last]:
            del self.samples[cycle]

    # Slot counts and holdover checks by the specification's rule, for
    # placing events against them
    def slot_count(self, cycle):
        return (self.times()[cycle] >> 3) & 0xFFFF

    def last_sample(self, channel, before):
        cycles = [cycle for cycle, item in self.samples.items()
                  if item.channel == channel and cycle < before]
        return max(cycles) if cycles else None

    def holdover_check(self, channel, last, limit):
        """First check after the sample in last that finds limit slots."""
        last_slot = self.slot_count(last + 1)
        for cycle in range(last + STATE_WRITE - 1, self.length):
            if (self.times()[cycle] % self.channels == channel
                    and (self.slot_count(cycle) - last_slot) & 0xFFFF >= limit):
                return cycle
        raise CaseError(f"no holdover check of channel {channel} after {last}")


# ============================================================================
# Model run
# ============================================================================
# The model takes the samples in cycle order. The reassembler is imitated for
# the acquire flag: a channel is acquired by its first sample after rst_n, a
# timer load, an OUT_EN clear or a reacquire request, each lost at the end of
# its cycle, and a request in the check cycle of an acquisition is ignored.

class Settings:
    def __init__(self, changes, channels):
        self.table = {}
        for cycle, name_, channel, value in sorted(changes, key=lambda entry: entry[0]):
            entries = self.table.setdefault((name_, channel), ([], []))
            if entries[0] and entries[0][-1] == cycle:
                entries[1][-1] = value
            else:
                entries[0].append(cycle)
                entries[1].append(value)
        self.channels = channels

    def get(self, name_, channel, cycle):
        cycles, values = self.table[(name_, channel if name_ in CHANNEL_FIELDS else 0)]
        index = bisect.bisect_right(cycles, cycle) - 1
        return values[max(index, 0)]


class Run:
    def __init__(self, scenario):
        self.s = scenario
        s = scenario
        self.settings = Settings(s.changes, s.channels)
        self.model = dpll_model.Dpll(channels=s.channels, timestamp_bits=s.time_bits)
        self.records = Records([[] for _ in range(s.channels)], [[] for _ in range(s.channels)],
                               [[] for _ in range(s.channels)], [[] for _ in range(s.channels)])
        self.event_index = 0
        self.acquired_check = [None] * s.channels
        self.losses = [[] for _ in range(s.channels)]
        self.out_en_runs = [sorted(runs) for runs in s.disabled]
        self.stimulus = []
        self.kinds = {}

    # Model events to records
    def collect(self):
        events = self.model.events
        for event in events[self.event_index:]:
            if event.kind == "unlock":
                self.records.unlocks.setdefault(event.cycle, set()).add(event.channel)
            elif event.kind == "reacquire":
                if event.cycle in self.records.requests:
                    raise CaseError(f"two reacquire requests in cycle {event.cycle}")
                self.records.requests[event.cycle] = event.channel
                self.losses[event.channel].append((event.cycle, "request"))
            elif event.kind == "holdover":
                self.records.holdover[event.channel].append((event.cycle, True))
                self.records.locked[event.channel].append((event.cycle, False))
        self.event_index = len(events)

    def epoch_start(self, first, last, end):
        """rst_n low from first to last; the epoch runs to end."""
        s = self.s
        if first > 0:
            self.model.advance(first + 1)
            self.collect()
        self.records.truncate(first + 1)
        for channel in range(s.channels):
            self.records.frequency[channel].append((first + 1, 0))
            self.records.phase[channel].append((first + 1, 0, 0))
            self.records.locked[channel].append((first + 1, False))
            self.records.holdover[channel].append((first + 1, False))
            self.acquired_check[channel] = None
            self.losses[channel] = []
        self.model.reset(last + 1)
        self.event_index = len(self.model.events)
        self.model.globals.holdover_slots = self.settings.get("holdover_slots", 0, last + 1)
        for cycle in sorted(s.loads):
            if last + 1 <= cycle < end:
                frame, slot, phase = s.loads[cycle]
                self.model.timer_load(cycle, s.timer_value(frame, slot, phase))
                for channel in range(s.channels):
                    self.losses[channel].append((cycle, "load"))
                    self.records.locked[channel].append((cycle + 1, False))
                    self.records.holdover[channel].append((cycle + 1, False))
        for channel in range(s.channels):
            for run_first, run_last in self.out_en_runs[channel]:
                first_ = max(run_first, last + 1)
                last_ = min(run_last, end - 1)
                if first_ > last_:
                    continue
                self.model.disable(channel, first_, last_)
                self.records.locked[channel].append((first_ + 1, False))
                self.records.holdover[channel].append((first_ + 1, False))

    def out_en(self, channel, cycle):
        return not any(first <= cycle <= last for first, last in self.out_en_runs[channel])

    def acquired(self, channel, check):
        """The imitated reassembler's acquisition state in a check cycle."""
        start = self.acquired_check[channel]
        if start is None:
            return False
        for cycle, kind in self.losses[channel]:
            if start < cycle < check or (kind != "request" and cycle == start):
                return False
        for first, last in self.out_en_runs[channel]:
            if first < check and last >= start:
                return False
        return True

    def take(self, cycle, item):
        s = self.s
        model = self.model
        channel = item.channel
        config = model.configs[channel]
        config.delay = self.settings.get("delay", channel, cycle)
        config.nominal = self.settings.get("nominal", channel, cycle)
        config.range = self.settings.get("range", channel, cycle)
        config.set_shifts(self.settings.get("kp", channel, cycle),
                          self.settings.get("ki", channel, cycle))
        for name_ in ("lock_threshold", "unlock_threshold", "reacquire_threshold"):
            setattr(model.globals, name_, self.settings.get(name_, 0, cycle + THRESHOLD_READ))
        model.globals.lock_cells = self.settings.get("lock_cells", 0, cycle + LOCK_CELLS_READ)

        # Requests of the channel up to the cycle before the check
        model._apply_forced(cycle)
        model.holdover_until(channel, cycle)
        self.collect()

        acquire = item.acquire
        if acquire is None:
            acquire = not self.acquired(channel, cycle - 1)
        if acquire:
            self.acquired_check[channel] = cycle - 1
        if item.received is None:
            if s.sources[channel] is None:
                raise CaseError(f"channel {channel} has a sample in {cycle} and no source")
            received, stamp = s.sources[channel].sample(cycle, s.time_bits)
        else:
            received, stamp = item.received, item.timestamp
        received = (received + item.glitch) & 0xFFFF
        stamp &= s.time_mask

        result = model.sample(cycle, channel, received, stamp, acquire)
        self.kinds[result.kind] = self.kinds.get(result.kind, 0) + 1
        self.stimulus.append((cycle, 5, f"sample {cycle} {channel} {int(acquire)} "
                                        f"{received:04x} {stamp:06x}"))
        if result.kind in (dpll_model.KIND_ACQUIRE, dpll_model.KIND_TRACK):
            if cycle + STATE_WRITE in self.records.loads:
                raise CaseError(f"two loads in cycle {cycle + STATE_WRITE}")
            self.records.loads[cycle + STATE_WRITE] = (channel, result.phase >> 32)
            self.records.frequency[channel].append((cycle + STATE_WRITE, result.frequency))
            self.records.phase[channel].append((cycle + PHASE_WRITE, result.phase,
                                                result.frequency))
            self.records.locked[channel].append((cycle + STATE_WRITE, result.locked))
            if result.kind == dpll_model.KIND_ACQUIRE:
                self.records.holdover[channel].append((cycle + STATE_WRITE, False))
        elif result.kind == dpll_model.KIND_REACQUIRE:
            self.records.locked[channel].append((cycle + STATE_WRITE, False))
        self.collect()
        return result

    def run(self):
        s = self.s
        resets = s.resets
        # The model reads DPLL_HOLDOVER_SLOTS once an epoch
        for cycle, name_, _, _ in s.changes:
            if name_ == "holdover_slots" and not any(
                    first <= cycle <= last + 1 for first, last in resets) and cycle > 0:
                raise CaseError(f"DPLL_HOLDOVER_SLOTS changes outside a reset in {cycle}")
        for index, (first, last) in enumerate(resets):
            end = resets[index + 1][0] + 1 if index + 1 < len(resets) else s.length
            self.epoch_start(first, last, end)
            for cycle in range(last + 1, min(end, s.length)):
                item = s.samples.get(cycle)
                if item is None:
                    continue
                if not self.out_en(item.channel, cycle - 1):
                    continue
                self.take(cycle, item)
        self.model.advance(s.length + 1)
        self.collect()

        # Stimulus records
        for first, last in resets:
            self.stimulus.append((first, 0, f"reset {first} 0"))
            if last + 1 < s.length:
                self.stimulus.append((last + 1, 0, f"reset {last + 1} 1"))
        for cycle, (frame, slot, phase) in s.loads.items():
            if any(first <= cycle <= last for first, last in resets):
                raise CaseError(f"timer load in reset cycle {cycle}")
            self.stimulus.append((cycle, 1, f"load {cycle} {frame} {slot} {phase}"))
        mask_changes = sorted({0} | {first for runs in s.disabled for first, _ in runs}
                              | {last + 1 for runs in s.disabled for _, last in runs})
        for cycle in mask_changes:
            if cycle >= s.length:
                continue
            mask = sum(1 << channel for channel in range(s.channels)
                       if self.out_en(channel, cycle))
            self.stimulus.append((cycle, 2, f"out_en {cycle} {mask:x}"))
        for cycle, name_, channel, value in s.changes:
            self.stimulus.append((cycle, 3, f"set {cycle} {name_} {channel} {value:x}"))
        self.stimulus.sort(key=lambda entry: (entry[0], entry[1]))

    # Expected outputs in every cycle
    def expectation(self):
        s = self.s
        cycles = s.length
        records = self.records
        ticks = np.zeros((cycles, s.channels), dtype=bool)
        for channel in range(s.channels):
            segments = sorted(records.phase[channel], key=lambda entry: entry[0])
            for index, (start, phase, frequency) in enumerate(segments):
                stop = segments[index + 1][0] if index + 1 < len(segments) else cycles
                if stop <= start or start >= cycles:
                    continue
                steps = np.arange(0, min(stop, cycles) - start, dtype=np.int64)
                now = np.int64(phase) + np.int64(frequency) * steps
                after = now + np.int64(frequency)
                ticks[start:min(stop, cycles), channel] = (after >> 32) != (now >> 32)
        for cycle, (channel, _) in records.loads.items():
            if cycle < cycles:
                ticks[cycle, channel] = False
        weights = np.array([1 << channel for channel in range(s.channels)], dtype=np.uint64)
        tick_words = (ticks.astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)

        def timeline(entries, default):
            values = np.full(cycles, default, dtype=np.int64)
            for cycle, value in sorted(entries, key=lambda entry: entry[0]):
                if cycle < cycles:
                    values[cycle:] = int(value)
            return values

        frequency = np.stack([timeline(records.frequency[c], 0) for c in range(s.channels)], 1)
        locked = np.stack([timeline(records.locked[c], 0) for c in range(s.channels)], 1)
        holdover = np.stack([timeline(records.holdover[c], 0) for c in range(s.channels)], 1)
        self.audit(locked)
        locked_words = (locked.astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)
        holdover_words = (holdover.astype(np.uint64) * weights).sum(axis=1, dtype=np.uint64)
        self.summary = {
            "loads": sum(1 for cycle in records.loads if cycle < cycles),
            "requests": sum(1 for cycle in records.requests if cycle < cycles),
            "unlocks": sum(len(v) for cycle, v in records.unlocks.items() if cycle < cycles),
            "locked_cycles": int(locked.sum()),
            "holdover_cycles": int(holdover.sum()),
            "ticks": int(ticks.sum()),
        }

        lines = []
        for cycle in range(FIRST_CHECKED, cycles):
            for channel in range(s.channels):
                value = frequency[cycle, channel]
                if cycle == FIRST_CHECKED or value != frequency[cycle - 1, channel]:
                    lines.append(f"freq {channel} {int(value):x}")
            load = records.loads.get(cycle)
            request = records.requests.get(cycle)
            unlock = sum(1 << channel for channel in records.unlocks.get(cycle, ()))
            lines.append(
                f"cycle {cycle} {int(tick_words[cycle]):x} "
                f"{int(load is not None)} {load[0] if load else 0} {load[1] if load else 0:x} "
                f"{int(request is not None)} {request if request is not None else 0} "
                f"{unlock:x} {int(locked_words[cycle]):x} {int(holdover_words[cycle]):x}")
        return lines

    def audit(self, locked):
        """Every unlock pulse is a fall of LOCKED, and every fall has a pulse
        unless OUT_EN was cleared the cycle before."""
        s = self.s
        for cycle, channels in self.records.unlocks.items():
            if cycle >= s.length:
                continue
            for channel in channels:
                if cycle == 0 or not locked[cycle - 1, channel] or locked[cycle, channel]:
                    raise CaseError(f"unlock of channel {channel} in {cycle} without a fall")
        falls = np.argwhere(locked[:-1] & ~locked[1:].astype(bool))
        resets = {first + 1 for first, _ in s.resets}
        for before, channel in falls:
            cycle = int(before) + 1
            if channel in self.records.unlocks.get(cycle, ()) or cycle in resets:
                continue
            if not self.out_en(int(channel), cycle - 1):
                continue
            raise CaseError(f"LOCKED of channel {channel} falls in {cycle} without unlock")


# ============================================================================
# Cases
# ============================================================================

def load_case(name):
    path = CASE_DIR / f"{name}.py"
    if not path.exists():
        raise CaseError(f"no case {name}")
    spec = importlib.util.spec_from_file_location(f"dpll_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def case_names():
    return sorted(path.stem for path in CASE_DIR.glob("*.py"))


def generate(name, size, out):
    case = load_case(name)
    if size not in case.SIZES:
        raise CaseError(f"case {name} is not built at size {size}")
    scenario = Scenario(size, case.SEED, name)
    case.build(scenario)
    if scenario.length <= FIRST_CHECKED + 16:
        raise CaseError("the case sets no length")
    run = Run(scenario)
    run.run()
    expected = run.expectation()
    if hasattr(case, "check"):
        problems = case.check(scenario, run)
        if problems:
            raise CaseError("; ".join(problems))

    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    header = f"size {scenario.channels} {scenario.slots} {scenario.length}"
    with open(out / f"{name}.stim", "w") as handle:
        handle.write(f"# {name} at {size} size, seed {case.SEED}\n{header}\n")
        for _, _, line in run.stimulus:
            handle.write(line + "\n")
    with open(out / f"{name}.exp", "w") as handle:
        handle.write(f"# {name} at {size} size\n{header}\n")
        handle.write("\n".join(expected) + "\n")
    kinds = " ".join(f"{kind} {count}" for kind, count in sorted(run.kinds.items()))
    totals = " ".join(f"{key} {value}" for key, value in run.summary.items())
    print(f"{name} {size}: {scenario.length} cycles, samples: {kinds}")
    print(f"{name} {size}: {totals}")
    return run


def main(argv=None):
    parser = argparse.ArgumentParser(description="Clock recovery testbench case files")
    parser.add_argument("--case", help="case name")
    parser.add_argument("--size", choices=sorted(SIZES), help="build size")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--list", metavar="SIZE", help="print the cases built at SIZE")
    args = parser.parse_args(argv)
    if args.list:
        print(" ".join(name for name in case_names() if args.list in load_case(name).SIZES))
        return 0
    if not (args.case and args.size and args.out):
        parser.error("--case, --size and --out are needed")
    try:
        generate(args.case, args.size, args.out)
    except CaseError as error:
        print(f"case {args.case} {args.size} refused: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
