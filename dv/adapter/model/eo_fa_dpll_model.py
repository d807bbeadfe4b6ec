#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_dpll_model.py : bit-exact model of the clock recovery
# ----------------------------------------------------------------------------

import argparse
import sys
from dataclasses import dataclass, field

# ============================================================================
# Arithmetic formats
# ============================================================================

FRACTION_BITS   = 32
COUNT_BITS      = 16
PHASE_BITS      = COUNT_BITS + FRACTION_BITS
PHASE_MASK      = (1 << PHASE_BITS) - 1
COUNT_MASK      = (1 << COUNT_BITS) - 1
FREQUENCY_MAX   = (1 << FRACTION_BITS) - 1
EXTENSION_BITS  = 16
EXTENSION_MASK  = (1 << EXTENSION_BITS) - 1
STEP_LIMIT      = 1 << (FRACTION_BITS + EXTENSION_BITS)
THRESHOLD_SHIFT = FRACTION_BITS - 8
THRESHOLD_MASK  = 0xFFFF
DELAY_MASK      = (1 << 24) - 1
SHIFT_MASK      = 0x1F
RUN_MAX         = 255
SLOT_CYCLES     = 8
SLOT_COUNT_MASK = 0xFFFF

# ============================================================================
# Pipeline cycles
# ============================================================================
# Counted from the cycle x in which the sample is presented. f_c is read as
# it is in x + 2 and P_c as it is in x + 5, which is the cycle "now" of the
# predictor. The new P_c and f_c hold from x + 9, PHASE_AHEAD cycles after
# now, and the mode, lock state, load, unlock and reacquire outputs change in
# x + 8. A sample less than SHADOW_WINDOW + 1 cycles behind an active sample
# of its channel would read the state before that sample's write.

FREQUENCY_READ   = 2
PHASE_READ       = 5
STATE_READ       = 1
STATE_WRITE      = 8
PHASE_WRITE      = 9
PHASE_AHEAD      = PHASE_WRITE - PHASE_READ
PHASE_AHEAD_SHIFT = 2
SHADOW_WINDOW    = STATE_WRITE - FREQUENCY_READ
LAST_SLOT_WRITE  = 1
HOLDOVER_REQUEST = 2

assert PHASE_AHEAD == 1 << PHASE_AHEAD_SHIFT
assert SHADOW_WINDOW == STATE_WRITE - 1 - STATE_READ

MODE_WAIT     = 0
MODE_TRACK    = 1
MODE_HOLDOVER = 2

KIND_ACQUIRE   = "acquire"
KIND_TRACK     = "track"
KIND_REACQUIRE = "reacquire"
KIND_SHADOW    = "shadow"
KIND_WAIT      = "wait"
KIND_DISCARD   = "discard"


# ============================================================================
# Helpers
# ============================================================================

def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(value, shift):
    """Arithmetic right shift, rounding half up."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def rate_to_raw(words_per_cycle):
    return int(round(words_per_cycle * (1 << FRACTION_BITS)))


# ============================================================================
# Registers
# ============================================================================
# Whole 32-bit register values, as the registers hold them. Only the fields
# are used.

@dataclass
class Globals:
    lock_threshold: int = 0x0080
    unlock_threshold: int = 0x0200
    reacquire_threshold: int = 0x0800
    lock_cells: int = 64
    holdover_slots: int = 1024


@dataclass
class ChannelConfig:
    delay: int = 0
    nominal: int = 0
    range: int = 0
    loop: int = 0

    @property
    def kp(self):
        return self.loop & SHIFT_MASK

    @property
    def ki(self):
        return (self.loop >> 8) & SHIFT_MASK

    def set_shifts(self, kp, ki):
        self.loop = (kp & SHIFT_MASK) | ((ki & SHIFT_MASK) << 8)

    def limits(self):
        low = max(0, self.nominal - self.range)
        high = min(FREQUENCY_MAX, self.nominal + self.range)
        return low, high


# ============================================================================
# Channel state
# ============================================================================
# P_c is kept as its value in reference_cycle and stepped by f_c on demand,
# which equals one addition per cycle because f_c only changes at writes.

@dataclass
class ChannelState:
    phase: int = 0
    reference_cycle: int = 0
    frequency: int = 0
    extension: int = 0
    mode: int = MODE_WAIT
    locked: bool = False
    run: int = 0
    last_slot: int = 0
    last_sample: int = None
    last_active: int = None

    def phase_at(self, cycle):
        return (self.phase + self.frequency * (cycle - self.reference_cycle)) & PHASE_MASK

    def integral(self):
        return (self.frequency << EXTENSION_BITS) | self.extension

    def write(self, cycle, phase, integral):
        self.phase = phase & PHASE_MASK
        self.frequency = integral >> EXTENSION_BITS
        self.extension = integral & EXTENSION_MASK
        self.reference_cycle = cycle


@dataclass
class Result:
    cycle: int
    channel: int
    kind: str
    error: int = 0
    phase: int = 0
    frequency: int = 0
    extension: int = 0
    mode: int = MODE_WAIT
    locked: bool = False
    lock_gained: bool = False
    lock_lost: bool = False


@dataclass
class Event:
    cycle: int
    channel: int
    kind: str


# ============================================================================
# Clock recovery
# ============================================================================
# Samples must be given in increasing cycle order, and every forced wait
# (disable, timer load) before the samples that follow it.

@dataclass
class Dpll:
    channels: int = 64
    timestamp_bits: int = 24
    globals: Globals = field(default_factory=Globals)
    configs: list = None
    states: list = None
    events: list = field(default_factory=list)

    def __post_init__(self):
        if self.configs is None:
            self.configs = [ChannelConfig() for _ in range(self.channels)]
        self.reset(0)

    def reset(self, cycle):
        """rst_n sampled low up to cycle - 1. The timer reads 0 in cycle."""
        self.states = [ChannelState(reference_cycle=cycle) for _ in range(self.channels)]
        self.segments = [(cycle, 0)]
        self.forced = []
        self.discards = []
        self.request_cycles = set()
        self.status = [[] for _ in range(self.channels)]

    # LOCKED and HOLDOVER of CH_STATUS
    def _set_status(self, cycle, channel, locked, holdover):
        self.status[channel].append((cycle, locked, holdover))

    def status_at(self, channel, cycle):
        """(LOCKED, HOLDOVER) of a channel as they read in cycle."""
        value = (False, False)
        for when, locked, holdover in sorted(self.status[channel], key=lambda s: s[0]):
            if when > cycle:
                break
            value = (locked, holdover)
        return value

    # Local time
    def time(self, cycle):
        base_epoch, base = self.segments[0]
        for epoch, value in self.segments:
            if epoch <= cycle:
                base_epoch, base = epoch, value
        return (base + cycle - base_epoch) & ((1 << self.timestamp_bits) - 1)

    def slot_count(self, cycle):
        return (self.time(cycle) >> 3) & SLOT_COUNT_MASK

    # Forced waits, announced before the samples they meet
    def timer_load(self, cycle, value):
        """Timer load pulse in cycle. The local time reads value in cycle + 1."""
        self.segments.append((cycle + 1, value))
        self.segments.sort()
        self.forced.append((cycle, None))
        for channel in range(self.channels):
            self.discards.append((channel, cycle - SHADOW_WINDOW - 1, cycle - STATE_READ))

    def disable(self, channel, first, last):
        """OUT_EN of channel clear in cycles first to last."""
        self.forced.append((first, channel))
        self.discards.append((channel, first - SHADOW_WINDOW - 1, last - STATE_READ))

    def _apply_forced(self, upto):
        pending = sorted(entry for entry in self.forced if entry[0] <= upto)
        self.forced = [entry for entry in self.forced if entry[0] > upto]
        for cycle, channel in pending:
            targets = range(self.channels) if channel is None else [channel]
            for target in targets:
                self.holdover_until(target, cycle)
                state = self.states[target]
                if state.locked and channel is None:
                    self.events.append(Event(cycle + 1, target, "unlock"))
                state.mode = MODE_WAIT
                state.locked = False
                state.last_active = None
                self._set_status(cycle + 1, target, False, False)

    def _discarded(self, channel, cycle):
        return any(entry == channel and first <= cycle <= last
                   for entry, first, last in self.discards)

    # Holdover scan
    def holdover_until(self, channel, cycle):
        """Apply every holdover of channel decided before cycle."""
        state = self.states[channel]
        if state.mode != MODE_TRACK or state.last_sample is None:
            return
        first = state.last_sample + STATE_WRITE - 1
        last = cycle - 2
        if last < first:
            return
        offset = (channel - self.time(first)) % self.channels
        limit = self.globals.holdover_slots & SLOT_COUNT_MASK
        for check in range(first + offset, last + 1, self.channels):
            if check + HOLDOVER_REQUEST in self.request_cycles:
                continue
            if ((self.slot_count(check) - state.last_slot) & SLOT_COUNT_MASK) >= limit:
                self._enter_holdover(channel, check + HOLDOVER_REQUEST)
                return

    def _enter_holdover(self, channel, cycle):
        state = self.states[channel]
        if state.locked:
            self.events.append(Event(cycle, channel, "unlock"))
        state.mode = MODE_HOLDOVER
        state.locked = False
        self._set_status(cycle, channel, False, True)
        self.request_cycles.add(cycle)
        self.events.append(Event(cycle, channel, "holdover"))
        self.events.append(Event(cycle, channel, "reacquire"))

    def advance(self, cycle):
        """Apply everything decided before cycle."""
        self._apply_forced(cycle - 1)
        for channel in range(self.channels):
            self.holdover_until(channel, cycle)

    # One sample
    def sample(self, cycle, channel, received, timestamp, acquire=False):
        """Accepted cell presented in cycle x. Returns a Result."""
        self._apply_forced(cycle)
        self.holdover_until(channel, cycle)
        state = self.states[channel]
        config = self.configs[channel]
        globals_ = self.globals

        state.last_slot = self.slot_count(cycle + LAST_SLOT_WRITE)
        state.last_sample = cycle
        if self._discarded(channel, cycle):
            return Result(cycle, channel, KIND_DISCARD, mode=state.mode)
        previous = state.last_active
        if not acquire and previous is not None and cycle - previous <= SHADOW_WINDOW:
            return Result(cycle, channel, KIND_SHADOW, mode=state.mode, locked=state.locked)
        if not acquire and state.mode != MODE_TRACK:
            return Result(cycle, channel, KIND_WAIT, mode=state.mode)
        state.last_active = cycle

        # Predictor
        rate = config.nominal if acquire else state.frequency
        now = self.time(cycle + PHASE_READ)
        span = signed(timestamp + (config.delay & DELAY_MASK) - now, self.timestamp_bits)
        product = (rate * span) & PHASE_MASK
        target = ((received & COUNT_MASK) << FRACTION_BITS) - product
        phase_now = state.phase_at(cycle + PHASE_READ)
        error = signed(target - phase_now, PHASE_BITS)
        magnitude = abs(error)
        write_cycle = cycle + PHASE_WRITE

        def threshold(value):
            return (value & THRESHOLD_MASK) << THRESHOLD_SHIFT

        # Acquisition
        if acquire:
            lost = state.locked
            state.write(write_cycle, target + (config.nominal << PHASE_AHEAD_SHIFT),
                        config.nominal << EXTENSION_BITS)
            state.mode = MODE_TRACK
            state.locked = False
            state.run = 0
            self._set_status(cycle + STATE_WRITE, channel, False, False)
            if lost:
                self.events.append(Event(cycle + STATE_WRITE, channel, "unlock"))
            return Result(cycle, channel, KIND_ACQUIRE, error, state.phase, state.frequency,
                          state.extension, state.mode, False, False, lost)

        # Reacquire request
        if magnitude > threshold(globals_.reacquire_threshold):
            lost = state.locked
            state.mode = MODE_WAIT
            state.locked = False
            self._set_status(cycle + STATE_WRITE, channel, False, False)
            self.request_cycles.add(cycle + STATE_WRITE)
            self.events.append(Event(cycle + STATE_WRITE, channel, "reacquire"))
            if lost:
                self.events.append(Event(cycle + STATE_WRITE, channel, "unlock"))
            return Result(cycle, channel, KIND_REACQUIRE, error, state.phase_at(write_cycle),
                          state.frequency, state.extension, state.mode, False, False, lost)

        # Loop filter
        phase_step = round_shift(error, config.kp)
        frequency_step = round_shift(error << EXTENSION_BITS, config.ki)
        frequency_step = min(max(frequency_step, -STEP_LIMIT), STEP_LIMIT)
        low, high = config.limits()
        integral = min(max(state.integral() + frequency_step, low << EXTENSION_BITS),
                       high << EXTENSION_BITS)
        phase = phase_now + (state.frequency << PHASE_AHEAD_SHIFT) + phase_step
        state.write(write_cycle, phase, integral)

        # Lock detector
        gained = lost = False
        below = magnitude < threshold(globals_.lock_threshold)
        state.run = min(state.run + 1, RUN_MAX) if below else 0
        if state.locked:
            if magnitude > threshold(globals_.unlock_threshold):
                state.locked = False
                lost = True
                self.events.append(Event(cycle + STATE_WRITE, channel, "unlock"))
        elif below and state.run >= (globals_.lock_cells & 0xFF):
            state.locked = True
            gained = True
        if gained or lost:
            self._set_status(cycle + STATE_WRITE, channel, state.locked, False)
        return Result(cycle, channel, KIND_TRACK, error, state.phase, state.frequency,
                      state.extension, state.mode, state.locked, gained, lost)


# ============================================================================
# Self-test
# ============================================================================

def _expect(name, condition, log):
    log.append((name, bool(condition)))


def _configured(channels=4, timestamp_bits=24, rate=0.1, kp=5, ki=20, delay=2000):
    dpll = Dpll(channels=channels, timestamp_bits=timestamp_bits)
    for config in dpll.configs:
        config.delay = delay
        config.nominal = rate_to_raw(rate)
        config.range = rate_to_raw(rate * 100e-6)
        config.set_shifts(kp, ki)
    return dpll


def selftest():
    log = []

    # Rounding
    _expect("round: 5 >> 1 is 3", round_shift(5, 1) == 3, log)
    _expect("round: -5 >> 1 is -2", round_shift(-5, 1) == -2, log)
    _expect("round: -6 >> 2 is -1", round_shift(-6, 2) == -1, log)
    _expect("round: shift 0 keeps the value", round_shift(-7, 0) == -7, log)

    # Acquisition puts P' on R
    dpll = _configured()
    result = dpll.sample(100, 1, received=500, timestamp=90, acquire=True)
    _expect("acquire: flagged sample acquires", result.kind == KIND_ACQUIRE, log)
    state = dpll.states[1]
    config = dpll.configs[1]
    later = 400
    predicted = (state.phase_at(later)
                 + config.nominal * signed(90 + config.delay - dpll.time(later), 24)) & PHASE_MASK
    _expect("acquire: prediction equals R", predicted == 500 << FRACTION_BITS, log)
    _expect("acquire: f_c is nominal", state.frequency == config.nominal, log)

    # A consistent second sample tracks with a small error
    words = 40
    timestamp = 90 + int(round(words / 0.1))
    result = dpll.sample(600, 1, received=500 + words, timestamp=timestamp)
    _expect("track: exact sample gives small error",
            result.kind == KIND_TRACK and abs(result.error) < rate_to_raw(0.01), log)

    # Shadow
    shadow = dpll.sample(600 + SHADOW_WINDOW, 1, received=540, timestamp=timestamp)
    _expect("shadow: sample within the window does not update", shadow.kind == KIND_SHADOW, log)
    after = dpll.sample(600 + 2 * SHADOW_WINDOW + 1, 1, received=540, timestamp=timestamp)
    _expect("shadow: sample after the window updates", after.kind == KIND_TRACK, log)
    again = dpll.sample(after.cycle + 1, 1, received=540, timestamp=timestamp, acquire=True)
    _expect("shadow: acquisition is never shadowed", again.kind == KIND_ACQUIRE, log)

    # Clamp
    dpll = _configured(ki=0)
    dpll.sample(100, 0, received=0, timestamp=90, acquire=True)
    result = dpll.sample(700, 0, received=3, timestamp=90)
    low, high = dpll.configs[0].limits()
    _expect("clamp: large step held at the upper limit", result.frequency == high, log)
    result = dpll.sample(1300, 0, received=0, timestamp=90)
    _expect("clamp: large negative step held at the lower limit", result.frequency == low, log)

    # Reacquire request on a large error
    dpll = _configured()
    dpll.sample(100, 2, received=0, timestamp=90, acquire=True)
    result = dpll.sample(700, 2, received=100, timestamp=150)
    requests = [event for event in dpll.events if event.kind == "reacquire"]
    _expect("reacquire: error above threshold requests",
            result.kind == KIND_REACQUIRE and requests and requests[0].cycle == 708, log)
    result = dpll.sample(800, 2, received=110, timestamp=250)
    _expect("reacquire: unflagged sample waits", result.kind == KIND_WAIT, log)

    # Holdover
    dpll = _configured()
    dpll.globals.holdover_slots = 10
    dpll.sample(100, 3, received=0, timestamp=90, acquire=True)
    dpll.advance(100 + 8 * 20)
    holdovers = [event for event in dpll.events if event.kind == "holdover"]
    _expect("holdover: entered after the limit", len(holdovers) == 1, log)
    if holdovers:
        check = holdovers[0].cycle - HOLDOVER_REQUEST
        slots = (dpll.slot_count(check) - dpll.slot_count(100)) & SLOT_COUNT_MASK
        before = (dpll.slot_count(check - dpll.channels) - dpll.slot_count(100)) & SLOT_COUNT_MASK
        _expect("holdover: decided at the first check past the limit",
                slots >= 10 and before < 10 and dpll.time(check) % dpll.channels == 3, log)
    _expect("holdover: mode", dpll.states[3].mode == MODE_HOLDOVER, log)

    # Lock
    dpll = _configured(rate=0.25, kp=3, ki=16)
    dpll.globals.lock_cells = 4
    gained = False
    for index in range(8):
        cycle = 100 + 64 * index
        result = dpll.sample(cycle, 0, received=16 * index, timestamp=cycle - 30,
                             acquire=index == 0)
        gained |= result.lock_gained
    _expect("lock: declared on a clean ramp", gained and dpll.states[0].locked, log)

    # Timestamp half range at proof size
    dpll = _configured(timestamp_bits=23)
    dpll.timer_load(-1, (1 << 23) - 50)
    dpll.sample(0, 0, received=0, timestamp=(1 << 23) - 60, acquire=True)
    result = dpll.sample(600, 0, received=60, timestamp=540)
    _expect("wrap: sample across the timer wrap tracks", result.kind == KIND_TRACK, log)

    # Timer load discards samples in flight
    dpll = _configured()
    dpll.sample(100, 0, received=0, timestamp=90, acquire=True)
    dpll.sample(700, 0, received=60, timestamp=690)
    dpll.timer_load(704, 5000)
    dpll.advance(705)
    _expect("load: channel waits", dpll.states[0].mode == MODE_WAIT, log)
    result = dpll.sample(705, 0, received=60, timestamp=690)
    _expect("load: sample in S0 at the load waits", result.kind == KIND_WAIT, log)

    failed = [name for name, passed in log if not passed]
    for name, passed in log:
        print(f"{'pass' if passed else 'FAIL'} {name}")
    print(f"selftest: {len(log) - len(failed)} passed, {len(failed)} failed")
    return 0 if not failed else 1


def main(argv=None):
    parser = argparse.ArgumentParser(description="Clock recovery model")
    parser.add_argument("--selftest", action="store_true", help="check the arithmetic")
    args = parser.parse_args(argv)
    if args.selftest:
        return selftest()
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
