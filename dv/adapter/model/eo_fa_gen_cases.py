#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_fa_gen_cases.py : writes the case files of the adapter testbench
# ----------------------------------------------------------------------------
"""Stimulus and expectation of the adapter cases.

NAME.stim and NAME.exp are text with one record per line, fields separated by
spaces, numbers decimal unless written with 0x, and "#" starting a comment.
Cycles count from the first cycle after rst_n is sampled high, A is the
adapter instance (0, or 0 and 1 for two joined adapters) and P the plane.
Both files start with "config CHANNELS BEATS SLOTS CONTROL ADAPTERS", and
each epoch with "epoch RESET_CYCLES END_CYCLE": rst_n is held low for
RESET_CYCLES cycles, and the epoch ends with rst_n low again in END_CYCLE.

Stimulus records:

    link A P UP DOWN                  link delays in cycles
    fault A P KIND DIR FIRST LAST V   fabric fault on stamp indices FIRST..LAST
    renumber P DEPARTURE DELTA        element stamps moved by DELTA slots
    apb A CYCLE W ADDR DATA RESP NAME setup phase in CYCLE, RESP ok or err
    apb A CYCLE R ADDR VALUES MASK RESP NAME
                                      read; VALUES is one value, or 17 values
                                      for completion in CYCLE + 1 .. CYCLE + 17
    word A CYCLE CHANNEL INDEX        cl_rx word, data word_data(CHANNEL, INDEX)
    rx A P CYCLE LENGTH BEAT0 WORDS   cell at fab_rx with LENGTH beats
    rxbeat A P CYCLE BEAT HEX         beat BEAT of the rx cell at CYCLE (WORDS raw)
    rxidle A P CYCLE COUNT FRAME SLOT FLAGS CREDIT
                                      COUNT idle cells 8 cycles apart, stamped
                                      from (FRAME, SLOT) on, FS added in slot 0
    beanswer A P CYCLE RV PORT COUNT CV CREDIT OFFER TAG BEATS
                                      best-effort answer sampled in CYCLE, BEATS
                                      a comma list of hex beats, beat j sampled
                                      in CYCLE + 8 + j

WORDS is "-" or a comma list of CHANNEL:INDEX for beats 1 on, later beats
zero. word_data(c, k) is four splitmix64 lanes of c * 2^40 + 4k + lane, lane
0 in bits 255:192. The testbench drives fab_rx from the rx records; fault
and renumber records say how the fabric made them.

Expectation records, every one exact in its cycle:

    tx A P CYCLE LENGTH BEAT0 WORDS   cell at fab_tx (txbeat, txidle as rx, except
                                      that txidle adds no FS in slot 0, because
                                      the adapter never sends FS)
    out A CYCLE CHANNEL INDEX FILL    cl_tx word; INDEX "-" and FILL lost or
                                      underrun for a fill word, whose data is
                                      the FILL register of CYCLE - 1, else
                                      FILL 0
    outbeat A CYCLE CHANNEL HEX       cl_tx word given whole
    dpll A CYCLE CHANNEL FREQ PHASE KIND
                                      f_c and P_c holding from CYCLE
    announce A CYCLE FRAME SLOT RESERVED ACTIVE
                                      best-effort announce, plane bit masks
    irq A CYCLE LEVEL                 irq from CYCLE on, when a case enables it
    behdr A P CYCLE HEX               be_rx_header of a good header
    bebeat A P CYCLE BEAT HEX         be_rx_data of a best-effort cell
"""

import argparse
import importlib.util
import os
import re
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eo_fa_model as model  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
CASE_DIR = ROOT / "dv" / "adapter" / "tests" / "cases"
REGS_HEADER = ROOT / "sw" / "eo_fa_regs.h"

# ============================================================================
# Register header
# ============================================================================


class Registers:
    """Plain numeric defines of the register header, by name without prefix."""

    PREFIX = "EO_FA_"

    def __init__(self, path=REGS_HEADER):
        self.path = Path(path)
        if not self.path.exists():
            raise model.ModelError(f"register header {self.path} is missing")
        self.values = {}
        pattern = re.compile(r"^\s*#\s*define\s+(\w+)\s+\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\s*\)?\s*$")
        # A define that is neither a number, a macro nor the guard is refused,
        # so a name run into its value can never drop a field unnoticed
        plain = re.compile(r"^\s*#\s*define\s+(\w+)(\s+\S.*)?$")
        for line in self.path.read_text().splitlines():
            text = line.split("/*")[0].split("//")[0]
            match = pattern.match(text)
            if match:
                self.values[match.group(1)] = int(match.group(2), 0)
                continue
            other = plain.match(text)
            if other and other.group(2) is None and not other.group(1).endswith("_H"):
                raise model.ModelError(f"{self.path.name}: define {other.group(1)} has no "
                                       f"value")
            if other and other.group(2) is not None and not other.group(2).lstrip()[0] == "(":
                raise model.ModelError(f"{self.path.name}: cannot read {text.strip()}")

    def __getitem__(self, name):
        key = name if name.startswith(self.PREFIX) else self.PREFIX + name
        if key not in self.values:
            raise model.ModelError(f"{key} is not defined in {self.path.name}")
        return self.values[key]

    def field(self, register, name, value):
        shift = self[f"{register}_{name}_SHIFT"]
        mask = self[f"{register}_{name}_MASK"]
        if (value << shift) & ~mask:
            raise model.ModelError(f"{register}.{name} = {value} does not fit")
        return value << shift

    def address(self, name, index=None):
        """Address of a register by the interface specification's name."""
        channel_offsets = ("CH_CTRL", "CH_STATUS", "CH_IN_BUFFER", "CH_OUT_BUFFER",
                           "CH_CONN_TAG", "CH_EXPECT_TAG", "CH_DELAY", "CH_NOMINAL",
                           "CH_RANGE", "CH_LOOP", "CH_FREQ", "CH_LEVEL")
        if name in channel_offsets:
            return self["CHANNEL_BASE"] + self["CHANNEL_STRIDE"] * index + self[name]
        if name in ("PLANE_CTRL", "PLANE_STATUS", "PLANE_OFFSET"):
            return self[f"{name}_BASE"] + self["PLANE_STRIDE"] * index
        if name == "FILL":
            return self["FILL_BASE"] + 4 * index
        return self[name]

    def counter(self, kind, index, name):
        if kind == "plane":
            return (self["PLANE_COUNTER_BASE"] + self["COUNTER_BLOCK_STRIDE"] * index
                    + self["COUNTER_STRIDE"] * self[f"PLANE_CNT_{name}"])
        return (self["CHANNEL_COUNTER_BASE"] + self["COUNTER_BLOCK_STRIDE"] * index
                + self["COUNTER_STRIDE"] * self[f"CH_CNT_{name}"])

    def describe(self, address):
        """Register name of an address, for the comments of the case files."""
        if address >= self["CHANNEL_COUNTER_BASE"]:
            offset = address - self["CHANNEL_COUNTER_BASE"]
            return f"CHANNEL_COUNTER[{offset // 64}][{offset % 64 // 4}]"
        if address >= self["CHANNEL_BASE"]:
            offset = address - self["CHANNEL_BASE"]
            names = {self[k]: k for k in self.values_named("CH_") if k in (
                "CH_CTRL", "CH_STATUS", "CH_IN_BUFFER", "CH_OUT_BUFFER", "CH_CONN_TAG",
                "CH_EXPECT_TAG", "CH_DELAY", "CH_NOMINAL", "CH_RANGE", "CH_LOOP", "CH_FREQ",
                "CH_LEVEL")}
            return f"{names.get(offset % 64, hex(offset % 64))}[{offset // 64}]"
        if address >= self["PLANE_COUNTER_BASE"]:
            offset = address - self["PLANE_COUNTER_BASE"]
            return f"PLANE_COUNTER[{offset // 64}][{offset % 64 // 4}]"
        for base in ("PLANE_CTRL", "PLANE_STATUS", "PLANE_OFFSET"):
            first = self[f"{base}_BASE"]
            if first <= address < first + 8:
                return f"{base}[{(address - first) // 4}]"
        if self["FILL_BASE"] <= address < self["FILL_BASE"] + 32:
            return f"FILL{(address - self['FILL_BASE']) // 4}"
        for key, value in self.values.items():
            name = key[len(self.PREFIX):]
            if value == address and name in FIXED_REGISTERS:
                return name
        return f"{address:#06x}"

    def values_named(self, prefix):
        return [k[len(self.PREFIX):] for k in self.values
                if k.startswith(self.PREFIX + prefix)]


FIXED_REGISTERS = ("ID", "CONFIG", "CTRL", "ALIGN", "TX_OFFSET", "LOCK_STATUS", "TIMER",
                   "TX_TIMER", "SWITCH_FRAME", "SWITCH_CTRL", "MAP_STATUS", "MAP_ACCESS",
                   "MAP_DATA", "DPLL_LOCK_THRESHOLD", "DPLL_UNLOCK_THRESHOLD",
                   "DPLL_REACQUIRE_THRESHOLD", "DPLL_LOCK_CELLS", "DPLL_HOLDOVER_SLOTS",
                   "INT_STATUS", "INT_ENABLE")

# ============================================================================
# Scenario
# ============================================================================
# An access starts its setup phase in its cycle s, so its access phase
# starts in a = s + 1. A register write completes in a + 1 and holds from
# a + 2, a TX_OFFSET write loads the transmit timer in a + 2, and an arm is
# decided in a. SWITCH_FRAME and SWITCH_CTRL complete in a + 2. MAP_ACCESS
# and counter reads complete later, up to the limit of 16 access cycles, so
# a read whose value moves carries the value of each completion cycle up to
# s + 17, and the next access waits until s + 18.

ACCESS_CYCLES  = 3
ACCESS_DECIDE  = 1
ACCESS_SPACING = 4
READ_CHOICES   = 17
SLOW_SPACING   = READ_CHOICES + 1
COUNTER_BEHIND = 3


class Access:
    def __init__(self, adapter, cycle, write, address, data=0, mask=0xFFFFFFFF,
                 label=""):
        self.adapter = adapter
        self.cycle = cycle
        self.write = write
        self.address = address
        self.data = data
        self.mask = mask
        self.label = label
        self.response = "ok"
        self.values = None
        self.reader = None

    @property
    def effect(self):
        return self.cycle + ACCESS_CYCLES


class AdapterPlan:
    """One adapter of an epoch: settings, maps, sources and accesses."""

    def __init__(self, sizes, port):
        self.port = port
        self.settings = model.AdapterSettings(sizes)
        self.ingress_map = model.SlotMap(sizes)
        self.egress_map = model.SlotMap(sizes)
        self.sources = []
        self.traces = []
        self.accesses = []
        self.answers = {}
        self.shadow = {"in": {}, "out": {}}
        self.written = {"in": {}, "out": {}}
        self.map_data = None
        self.switch = {"valid": False, "frame": 0, "armed": None, "draining": None,
                       "swaps": [], "missed": [], "done": []}
        self.clears = []
        self.adapter = None
        self.ingress = None
        self.egress = None


class EpochPlan:
    def __init__(self, sizes, adapters, reset_cycles, start_frame, origin):
        self.sizes = sizes
        self.reset_cycles = reset_cycles
        self.adapters = [AdapterPlan(sizes, port) for port in range(adapters)]
        self.start_frame = start_frame
        self.origin = origin
        self.fabric = model.Fabric(sizes, None, ports=adapters, origin=(origin, origin),
                                   start_frame=start_frame)
        self.pairs = []
        self.end = 0
        self.notes = []
        self.sizing = []
        self.delivered = None

    def run(self):
        fabric = self.fabric
        fabric.calendar = model.Calendar.from_maps(
            self.sizes, [(self.adapters[s].ingress_map, s, d) for s, d in self.pairs])
        for plan in self.adapters:
            plan.settings.check_regions()
            plan.adapter = model.Adapter(plan.settings, plan.ingress_map, plan.egress_map,
                                         port=plan.port)
            plan.adapter.answers = plan.answers
        first = fabric.deliver({}, self.end)
        for plan in self.adapters:
            plan.adapter.lock(first)
            resolve_switches(plan, self.end)
        sent = {}
        for plan in self.adapters:
            traces = list(plan.traces)
            if plan.sources:
                traces.append(model.merge_sources(plan.sources, self.end))
            empty = np.zeros(0, dtype=np.int64)
            plan.trace = model.join_traces(traces) if traces else \
                model.ClientTrace(empty, empty, empty)
            plan.ingress = plan.adapter.transmit(plan.trace, self.end)
            sent[plan.port] = plan.ingress.cells
        self.delivered = fabric.deliver(sent, self.end)
        for plan in self.adapters:
            plan.egress = plan.adapter.receive(self.delivered, self.end)
        return self


def resolve_switches(plan, end):
    """Swap cycles of every accepted arm on the adapter's own timers.

    A switch that meets a timer load is disarmed or swaps its second map
    early, as the switchover rules give. A load in the cycle of the first
    swap swaps both maps in that cycle.

    A load of the local timer also loads the transmit timer, and a TX_OFFSET
    write loads the transmit timer alone. Either counts as a load.
    """
    adapter = plan.adapter
    timer = adapter.timer
    loads = sorted([segment.first - 1 for segment in timer.segments[1:]]
                   + [edge for edge, _ in plan.settings.tx_offset.edges()])
    transmit = adapter.tx_segments(end)
    for switch in plan.switch["swaps"]:
        decide = switch["decide"]
        boundary = switch["boundary"]
        tx_offset = next(offset for first, offset, following in transmit
                         if first <= decide < following)
        swaps = {"in": model.SLOT_CYCLES * (boundary - 5) - tx_offset,
                 "out": model.SLOT_CYCLES * (boundary + 10) - timer.segment(decide).offset}
        if (swaps["in"], swaps["out"]) != (switch["in"], switch["out"]):
            raise model.ModelError(f"switch armed in {decide}: the timers swap the maps in "
                                   f"{swaps['in']} and {swaps['out']}, the case expects "
                                   f"{switch['in']} and {switch['out']}")
        first, second = sorted(swaps.values())
        load = next((cycle for cycle in loads if cycle >= decide), None)
        plan.switch["done"].remove(second)
        if load is not None and load < first:
            switch["disarmed"] = load
            plan.switch["missed"].append(load)
            plan.ingress_map.cancel(boundary)
            plan.egress_map.cancel(boundary)
            continue
        if load is not None and load < second:
            late = "in" if swaps["in"] == second else "out"
            swaps[late] = second = load
        switch.update(swaps)
        plan.switch["done"].append(second)
        plan.ingress_map.set_swap(boundary, swaps["in"])
        plan.egress_map.set_swap(boundary, swaps["out"])

# ============================================================================
# Case builder
# ============================================================================


class CaseBuilder:
    def __init__(self, name, size, seed, registers):
        self.name = name
        self.size = size
        self.sizes = model.SIZES[size]
        self.rng = np.random.default_rng(seed)
        self.regs = registers
        self.epochs = []
        self.epoch = None
        self.free = {}

    # ------------------------------------------------------------------------
    # Epochs, links and fabric
    # ------------------------------------------------------------------------

    def new_epoch(self, adapters=1, reset_cycles=8, start_frame=0, origin=-2000,
                  down=(7, 7), up=(5, 5)):
        """A run from rst_n. Links are (plane 0, plane 1) delays of every adapter."""
        self.epoch = EpochPlan(self.sizes, adapters, reset_cycles, start_frame, origin)
        self.epochs.append(self.epoch)
        self.free = {port: 0 for port in range(adapters)}
        self.busy = {port: 0 for port in range(adapters)}
        for port in range(adapters):
            for plane in range(model.PLANES):
                self.epoch.fabric.set_link(port, plane, up=up[plane], down=down[plane])
            self.align(port)
        if adapters == 1:
            self.epoch.pairs = [(0, 0)]
        else:
            self.epoch.pairs = [(0, 1), (1, 0)]
        return self.epoch

    def plan(self, adapter=0):
        return self.epoch.adapters[adapter]

    def settings(self, adapter=0):
        return self.plan(adapter).settings

    def link(self, adapter, plane, up=None, down=None):
        self.epoch.fabric.set_link(adapter, plane, up=up, down=down)

    def align(self, adapter=0, reference=0, rx_align=None, tx_offset=None):
        """RX_ALIGN and TX_OFFSET that put both planes mid-window, as software would."""
        fabric = self.epoch.fabric
        settings = self.settings(adapter)
        down = [fabric.down[(adapter, p)] for p in range(model.PLANES)]
        up = [fabric.up[(adapter, p)] for p in range(model.PLANES)]
        if rx_align is None:
            low = max(model.RX_WINDOW_LOW, model.RX_WINDOW_LOW - (down[1 - reference]
                                                                  - down[reference]))
            high = min(model.RX_WINDOW_HIGH, model.RX_WINDOW_HIGH - (down[1 - reference]
                                                                     - down[reference]))
            rx_align = (low + high) // 2 if low <= high else model.RX_WINDOW_LOW + 12
        if tx_offset is None:
            bases = [down[reference] + u - rx_align - model.WINDOW_OFFSET for u in up]
            tx_offset = (model.SKEW_MAX - max(bases) - min(bases)) // 2
        settings.reference = reference
        settings.rx_align = rx_align
        settings.tx_offset_target = tx_offset
        return rx_align, tx_offset

    def fault(self, kind, plane, first, last=None, value=0, adapter=0, direction="down"):
        self.epoch.fabric.fault(kind, adapter, plane, first, last, value, direction)

    def local_offset(self, adapter=0):
        """Local time less the cycle once the timer is loaded."""
        fabric = self.epoch.fabric
        settings = self.settings(adapter)
        down = fabric.down[(adapter, settings.reference)]
        return (model.SLOT_CYCLES * fabric.base - fabric.origin[settings.reference] - down
                + settings.rx_align)

    def local_index(self, cycle, adapter=0):
        return (cycle + self.local_offset(adapter)) // model.SLOT_CYCLES

    def tx_index(self, cycle, adapter=0):
        tx = self.settings(adapter).tx_offset.at(cycle)
        return (cycle + self.local_offset(adapter) - tx) // model.SLOT_CYCLES

    def local_cycle(self, index, adapter=0, offset=0):
        """Cycle in which local slot index starts, plus offset cycles."""
        return model.SLOT_CYCLES * index - self.local_offset(adapter) + offset

    def tx_cycle(self, index, adapter=0, offset=0):
        tx = self.settings(adapter).tx_offset_target
        return model.SLOT_CYCLES * index - self.local_offset(adapter) + tx + offset

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------

    def access(self, write, address, data=0, mask=0xFFFFFFFF, cycle=None, adapter=0,
               label=""):
        start = self.free[adapter] if cycle is None else cycle
        earliest = self.free[adapter] if cycle is None else self.busy[adapter]
        if start < earliest:
            raise ValueError(f"{self.name}: access at {start} before the bus is free "
                             f"({earliest})")
        op = Access(adapter, start, write, address, data, mask, label)
        self.plan(adapter).accesses.append(op)
        self.free[adapter] = max(self.free[adapter], start + self.spacing(write, address))
        self.busy[adapter] = max(self.busy[adapter], start + self.bus_cycles(write, address))
        return op

    def spacing(self, write, address):
        return max(self.bus_cycles(write, address), ACCESS_SPACING)

    def bus_cycles(self, write, address):
        """Cycles from the setup of an access to the first setup after it."""
        regs = self.regs
        counter = regs["PLANE_COUNTER_BASE"] <= address < regs["CHANNEL_BASE"] \
            or address >= regs["CHANNEL_COUNTER_BASE"]
        if address == regs["MAP_ACCESS"] or (counter and not write):
            return SLOW_SPACING
        if address in (regs["SWITCH_FRAME"], regs["SWITCH_CTRL"]):
            return ACCESS_CYCLES + 1
        return ACCESS_CYCLES

    def write(self, name, value, index=None, cycle=None, adapter=0, label="",
              response="ok"):
        address = self.regs.address(name, index) if isinstance(name, str) else name
        op = self.access(True, address, value, cycle=cycle, adapter=adapter, label=label)
        op.response = response
        if response == "ok":
            self.apply(op, name if isinstance(name, str) else "", index)
        return op

    def read(self, name, index=None, cycle=None, adapter=0, mask=0xFFFFFFFF, label="",
             reader=None):
        """A read checked against the model, or against reader(cycle) when given."""
        address = self.regs.address(name, index) if isinstance(name, str) else name
        op = self.access(False, address, mask=mask, cycle=cycle, adapter=adapter,
                         label=label)
        op.reader = reader
        return op

    def read_counter(self, kind, index, name, cycle=None, adapter=0, label=""):
        op = self.access(False, self.regs.counter(kind, index, name), cycle=cycle,
                         adapter=adapter, label=label)
        op.reader = ("counter", name, index)
        return op

    def read_counters(self, adapter=0, channels=(), planes=(0, 1), cycle=None, label=""):
        first = True
        for plane in planes:
            for name in model.PLANE_COUNTERS:
                self.read_counter("plane", plane, name, cycle=cycle if first else None,
                                  adapter=adapter, label=label if first else "")
                first = False
        for channel in channels:
            for name in model.CHANNEL_COUNTERS:
                self.read_counter("channel", channel, name, cycle=cycle if first else None,
                                  adapter=adapter, label=label if first else "")
                first = False

    def wait(self, cycle, adapter=0):
        self.free[adapter] = max(self.free[adapter], cycle)

    def bus_free(self, adapter=0):
        return self.free[adapter]

    def be_answer(self, plane, index, request=None, credit=None, tag=None, beats=None,
                  adapter=0):
        """The best-effort port's answer for a plane and transmit slot index."""
        if tag is not None and beats is None:
            beats = [int(self.rng.integers(0, 1 << 62)) << 194
                     | int(self.rng.integers(0, 1 << 62)) for _ in range(self.sizes.beats)]
        self.plan(adapter).answers[(plane, index)] = model.BestEffortAnswer(
            request=request, credit=credit, tag=tag, beats=tuple(beats) if beats else None)

    def apply(self, op, name, index):
        """Settings that a write changes, from the cycle it holds."""
        settings = self.settings(op.adapter)
        regs = self.regs
        value = op.data
        effect = op.effect
        if name == "CTRL":
            settings.lock_enable.set(effect, bool(value & regs["CTRL_LOCK_ENABLE_MASK"]))
        elif name == "TX_OFFSET":
            raw = value & regs["TX_OFFSET_OFFSET_MASK"]
            settings.tx_offset.set(effect, raw - 1024 if raw & 512 else raw)
        elif name == "PLANE_CTRL":
            settings.rx_enable[index].set(effect, bool(value & regs["PLANE_CTRL_RX_EN_MASK"]))
            settings.tx_enable[index].set(effect, bool(value & regs["PLANE_CTRL_TX_EN_MASK"]))
        elif name == "CH_CTRL":
            settings.in_enable[index].set(effect, bool(value & regs["CH_CTRL_IN_EN_MASK"]))
            settings.out_enable[index].set(effect, bool(value & regs["CH_CTRL_OUT_EN_MASK"]))
        elif name == "FILL":
            shift = 224 - 32 * index
            settings.fill = settings.fill & ~(0xFFFFFFFF << shift) | value << shift
            settings.fill_changes.append((effect, settings.fill))
        elif name in ("PLANE_STATUS", "CH_STATUS", "INT_STATUS"):
            self.plan(op.adapter).clears.append((effect, name, index, value))

    # ------------------------------------------------------------------------
    # Channels
    # ------------------------------------------------------------------------

    def channel(self, channel, rate, ppm=0.0, planes=None, slots=None, source=0,
                destination=None, in_size=None, out_size=None, delay=None, kp=None,
                ki=None, steps=(), start=None, stop=None, tag=None, margin=1, client=True,
                breaks_sizing=None):
        """A channel from the source adapter to the destination adapter.

        planes maps each plane to its slot count, or slots maps each plane to
        its slot list. breaks_sizing names the egress sizing rule that the
        case breaks on purpose, and is None for every other channel, which
        must meet the rule. Returns the channel's slots per plane.
        """
        sizes = self.sizes
        destination = source if destination is None and len(self.epoch.adapters) == 1 \
            else (1 - source if destination is None else destination)
        rate_words = model.words_per_cycle(rate, model.PPM_LIMIT)
        if slots is None:
            if planes is None:
                planes = {0: model.slots_needed(sizes, rate_words, margin)}
            slots = {}
            for plane, count in planes.items():
                taken = set(self.plan(source).shadow["in"].get(plane, {}))
                slots[plane] = model.spread_slots(sizes, count, taken=taken,
                                                  plane_offset=channel)
        for plane, rows in slots.items():
            for row in rows:
                self.plan(source).shadow["in"].setdefault(plane, {})[row] = channel
                self.plan(destination).shadow["out"].setdefault(plane, {})[row] = channel
        tag = tag if tag is not None else int(self.rng.integers(1, 1 << 24))
        sender = self.settings(source).channels[channel]
        receiver = self.settings(destination).channels[channel]
        sender.conn_tag = tag
        receiver.expect_tag = tag
        receiver.delay = delay if delay is not None else self.default_delay(slots, rate_words)
        waiting_in = rate_words * self.longest_gap(slots) + 2 * sizes.words_per_cell
        transit = self.transit(slots, source)
        load = rate_words + sum(
            self.settings(destination).channels[e["channel"]].nominal
            / (1 << model.FREQ_FRACTION) * (1 + model.PPM_LIMIT * 1e-6)
            for e in self.epoch.sizing if e["destination"] == destination
            and e["channel"] != channel)
        waiting_out = self.region_words(rate_words, receiver.delay, transit[0],
                                        min(load, SIZING_LOAD_MAX))
        limit = min(sizes.region_max, sizes.buffer_words // 4)
        for waiting, given in ((waiting_in, in_size), (waiting_out, out_size)):
            if given is None and waiting > limit:
                raise ValueError(f"{self.name}: channel {channel} at {rate} needs "
                                 f"{waiting:.0f} words of region, more than {limit}")
        sender.in_size = in_size if in_size is not None else self.default_size(waiting_in)
        receiver.out_size = out_size if out_size is not None else \
            self.default_size(waiting_out)
        receiver.nominal = model.nominal_word(rate)
        receiver.range = max(1, receiver.nominal * 100 // 1_000_000)
        loop = RATE_LOOP.get(rate, RATE_LOOP["ODU2"])
        receiver.kp = kp if kp is not None else loop[0]
        receiver.ki = ki if ki is not None else loop[1]
        if client:
            self.plan(source).sources.append(model.Source(
                channel, rate, ppm, start=start if start is not None else 0, stop=stop,
                steps=list(steps), phase=float(self.rng.random() * 8)))
        self.plan(source).channel_rates = getattr(self.plan(source), "channel_rates", {})
        self.plan(source).channel_rates[channel] = rate_words
        self.epoch.sizing.append({"source": source, "destination": destination,
                                  "channel": channel, "slots": [slots],
                                  "breaks": breaks_sizing})
        return slots

    def move(self, channel, slots, source=0, destination=None):
        """New shadow rows of a channel: slots maps each plane to its rows."""
        destination = source if destination is None else destination
        for side, adapter in (("in", source), ("out", destination)):
            for table in self.plan(adapter).shadow[side].values():
                for row in [r for r, c in table.items() if c == channel]:
                    del table[row]
            for plane, rows in slots.items():
                for row in rows:
                    self.plan(adapter).shadow[side].setdefault(plane, {})[row] = channel
        for entry in self.epoch.sizing:
            if entry["channel"] == channel and entry["source"] == source:
                entry["slots"].append(slots)

    def stamps(self, channel, plane, after, count, adapter=0):
        """Departure stamps of the next count cells of a channel after a cycle.

        These are the stamps the egress sees, six slots past the calendar slot.
        """
        rows = sorted(r for r, c in self.plan(adapter).shadow["in"].get(plane, {}).items()
                      if c == channel)
        found = []
        index = self.local_index(after, adapter)
        while len(found) < count:
            if index % self.sizes.slots in rows:
                found.append(index + model.XBAR_DELAY_SLOTS)
            index += 1
        return found

    def default_size(self, words):
        """Smallest region for the given words in waiting, within the limit."""
        sizes = self.sizes
        limit = min(sizes.region_max, sizes.buffer_words // 4)
        size = 0
        while 8 << size < words and 8 << (size + 1) <= limit:
            size += 1
        return size

    def longest_gap(self, slots):
        sizes = self.sizes
        rows = sorted(r for plane_rows in slots.values() for r in plane_rows)
        if len(rows) < 2:
            return sizes.frame_cycles
        gaps = [(b - a) % sizes.slots for a, b in zip(rows, rows[1:] + rows[:1])]
        return max(gaps) * model.SLOT_CYCLES

    def default_delay(self, slots, rate_words):
        """Playout delay: longest slot gap, transit, two word periods and margin.

        The margin covers words that wait in the ingress FIFO for later cells
        when a channel's slots carry little more than its rate.
        """
        delay = int(self.longest_gap(slots) + TRANSIT_MARGIN[self.size] + 2 / rate_words)
        return max(delay, DELAY_MIN[self.size])

    def transit(self, slots, source):
        """Least and greatest transit A of a channel's words, in cycles.

        The last word a take counts is at the far pins in T - 11 of the
        transmit slot, which starts TX_OFFSET cycles after the local slot,
        and its cell is checked here in T + 48 of the local slot six slots
        on, or T + 49 on plane 1. A word that just misses a take waits for
        the next reserved slot.
        """
        offset = self.settings(source).tx_offset_target
        least = model.XBAR_DELAY_SLOTS * model.SLOT_CYCLES + model.RX_CHECK[0] \
            - model.TX_TAKE_WORD_LIMIT - offset
        return least, least + self.longest_gap(slots)

    def region_words(self, rate_words, delay, least, load):
        """Words the egress region must hold by the region sizing rule."""
        sizes = self.sizes
        return rate_words * (delay - least + sizes.channels / (1 - load)) + sizes.beats

    def check_sizing(self):
        """Refuse a channel that breaks the region sizing rule, unless it says so."""
        sizes = self.sizes
        load = {}
        for entry in self.epoch.sizing:
            config = self.settings(entry["destination"]).channels[entry["channel"]]
            load[entry["destination"]] = load.get(entry["destination"], 0.0) \
                + (config.nominal + config.range) / (1 << model.FREQ_FRACTION)
        for entry in self.epoch.sizing:
            destination = entry["destination"]
            channel = entry["channel"]
            config = self.settings(destination).channels[channel]
            rate = (config.nominal + config.range) / (1 << model.FREQ_FRACTION)
            least = min(self.transit(slots, entry["source"])[0] for slots in entry["slots"])
            most = max(self.transit(slots, entry["source"])[1] for slots in entry["slots"])
            faults = []
            if load[destination] >= 1:
                faults.append(f"egress load F = {load[destination]:.3f} is not below 1")
            elif config.delay <= most:
                faults.append(f"L_c {config.delay} is not above A_max {most}")
            else:
                words = self.region_words(rate, config.delay, least, load[destination])
                if config.out_depth < words:
                    faults.append(f"region of {config.out_depth} words is below "
                                  f"{words:.1f}")
            if faults and entry["breaks"] is None:
                raise ValueError(f"{self.name}: channel {channel} breaks the region sizing "
                                 f"rule: {'; '.join(faults)}")
            if not faults and entry["breaks"] is not None:
                raise ValueError(f"{self.name}: channel {channel} should break the region "
                                 f"sizing rule ({entry['breaks']}) but meets it")
            if faults:
                self.epoch.notes.append(f"channel {channel} breaks the region sizing rule "
                                        f"on purpose ({entry['breaks']}): {faults[0]}")

    # ------------------------------------------------------------------------
    # Register program
    # ------------------------------------------------------------------------

    def program(self, adapter=0, channels=None, enable=True, arm=True, planes=(0, 1)):
        """Registers, maps and the first switch of one adapter, from reset.

        Returns the cycle from which the ingress map is in force, or None.
        """
        regs = self.regs
        settings = self.settings(adapter)
        plan = self.plan(adapter)
        channels = sorted(set(c for table in plan.shadow["in"].values() for c in table.values())
                          | set(c for table in plan.shadow["out"].values()
                                for c in table.values())) if channels is None else channels
        align = regs.field("ALIGN", "REF_PLANE", settings.reference) \
            | regs.field("ALIGN", "RX_ALIGN", settings.rx_align)
        self.write("ALIGN", align, adapter=adapter, label="reference plane and RX_ALIGN")
        self.write("TX_OFFSET", settings.tx_offset_target & 0x3FF, adapter=adapter)
        for index in range(8):
            self.write("FILL", FILL_WORDS[index], index=index, adapter=adapter,
                       label="fill word" if not index else "")
        for name, value in sorted(settings.dpll.items()):
            self.write(DPLL_REGISTERS[name], value, adapter=adapter)
        for channel in channels:
            config = settings.channels[channel]
            self.write("CH_IN_BUFFER", regs.field("CH_BUFFER", "BASE", config.in_base)
                       | regs.field("CH_BUFFER", "SIZE", config.in_size), index=channel,
                       adapter=adapter, label=f"channel {channel}")
            self.write("CH_OUT_BUFFER", regs.field("CH_BUFFER", "BASE", config.out_base)
                       | regs.field("CH_BUFFER", "SIZE", config.out_size), index=channel,
                       adapter=adapter)
            self.write("CH_CONN_TAG", config.conn_tag, index=channel, adapter=adapter)
            self.write("CH_EXPECT_TAG", config.expect_tag, index=channel, adapter=adapter)
            self.write("CH_DELAY", config.delay, index=channel, adapter=adapter)
            self.write("CH_NOMINAL", config.nominal, index=channel, adapter=adapter)
            self.write("CH_RANGE", config.range, index=channel, adapter=adapter)
            self.write("CH_LOOP", regs.field("CH_LOOP", "KP", config.kp)
                       | regs.field("CH_LOOP", "KI", config.ki), index=channel,
                       adapter=adapter)
        for plane in planes:
            self.write("PLANE_CTRL", regs["PLANE_CTRL_RX_EN_MASK"]
                       | regs["PLANE_CTRL_TX_EN_MASK"], index=plane, adapter=adapter)
        self.write("CTRL", regs["CTRL_LOCK_ENABLE_MASK"], adapter=adapter,
                   label="lock enable")
        if enable:
            sending = {c for table in plan.shadow["in"].values() for c in table.values()}
            receiving = {c for table in plan.shadow["out"].values() for c in table.values()}
            for channel in channels:
                value = (regs["CH_CTRL_IN_EN_MASK"] if channel in sending else 0) \
                    | (regs["CH_CTRL_OUT_EN_MASK"] if channel in receiving else 0)
                self.write("CH_CTRL", value, index=channel, adapter=adapter,
                           label="channel enables" if channel == channels[0] else "")
        self.load_maps(adapter)
        if not arm:
            return None
        return self.arm(adapter=adapter)

    def assign_regions(self, adapter=0):
        """Regions one after another in each buffer, largest first."""
        settings = self.settings(adapter)
        rows = self.sizes.buffer_words // 8
        for side in ("in", "out"):
            channels = [c for c in range(self.sizes.channels)
                        if getattr(settings.channels[c], "conn_tag" if side == "in"
                                   else "expect_tag")]
            channels.sort(key=lambda c: -getattr(settings.channels[c], f"{side}_size"))
            base = 0
            for channel in channels:
                size = 1 << getattr(settings.channels[channel], f"{side}_size")
                if base + size > rows:
                    raise model.ModelError(f"{side} regions need more than {rows} rows")
                setattr(settings.channels[channel], f"{side}_base", base)
                base += size

    def map_bank(self, adapter, side):
        sizes = self.sizes
        bank = np.full((model.PLANES, sizes.slots), -1, dtype=np.int64)
        for plane, table in self.plan(adapter).shadow[side].items():
            for row, channel in table.items():
                bank[plane, row] = channel
        return bank

    def load_maps(self, adapter=0, label="load both shadow maps"):
        """MAP_DATA and MAP_ACCESS for every data row of both shadows."""
        regs = self.regs
        plan = self.plan(adapter)
        first = True
        for side, egress in (("in", 0), ("out", regs["MAP_ACCESS_EGRESS_MASK"])):
            bank = self.map_bank(adapter, side)
            for row in self.sizes.data_slots():
                value = 0
                for plane in range(model.PLANES):
                    if bank[plane, row] >= 0:
                        value |= (0x80 | int(bank[plane, row])) << (8 * plane)
                if value != plan.map_data:
                    self.write("MAP_DATA", value, adapter=adapter, label=label if first else "")
                    plan.map_data = value
                    first = False
                self.write("MAP_ACCESS", row | regs["MAP_ACCESS_WRITE_MASK"] | egress,
                           adapter=adapter, label=label if first else "")
                first = False
            plan.written[side] = bank
        plan.switch["valid"] = False

    def arm(self, adapter=0, frame=None, cycle=None, label="arm the first switch",
            expect=None):
        """SWITCH_CTRL.COMMIT_VALID, SWITCH_FRAME and ARM.

        The arm is decided one cycle after its setup. frame defaults to the
        first frame whose last slot both read positions have not passed.
        Returns the cycle from which the new ingress map is in force.
        """
        regs = self.regs
        plan = self.plan(adapter)
        sizes = self.sizes
        self.write("SWITCH_CTRL", regs["SWITCH_CTRL_COMMIT_VALID_MASK"], adapter=adapter)
        plan.switch["valid"] = True
        if cycle is None:
            cycle = self.free[adapter] + ACCESS_SPACING
        decide = cycle + ACCESS_DECIDE
        ingress = self.tx_index(decide, adapter) + 5
        egress = self.local_index(decide, adapter) - 10
        if frame is None:
            frame = (max(ingress, egress) // sizes.slots + 1) % model.FRAME_MODULUS
        self.write("SWITCH_FRAME", frame, adapter=adapter)
        base = max(ingress, egress)
        boundary = model.unwrap_index(sizes, frame, 0, base) + sizes.slots
        last = boundary - 1
        accepted = ingress <= last and egress <= last and plan.switch["armed"] is None
        if accepted and plan.switch["draining"] is not None \
                and plan.switch["draining"] > decide:
            accepted = False
        if expect is not None and (expect == "ok") != accepted:
            raise ValueError(f"{self.name}: arm at {cycle} would be "
                             f"{'accepted' if accepted else 'refused'}")
        op = self.write("SWITCH_CTRL", regs["SWITCH_CTRL_ARM_MASK"], cycle=cycle,
                        adapter=adapter, label=label, response="ok" if accepted else "err")
        if not accepted:
            if ingress > last or egress > last:
                plan.switch["missed"].append(decide)
            return None
        ingress_swap = self.tx_cycle(boundary - 5, adapter)
        egress_swap = self.local_cycle(boundary + 10, adapter)
        plan.switch["swaps"].append({"decide": decide, "boundary": boundary,
                                     "in": ingress_swap, "out": egress_swap,
                                     "disarmed": None})
        plan.switch["armed"] = None
        plan.switch["draining"] = max(ingress_swap, egress_swap)
        plan.switch["done"].append(max(ingress_swap, egress_swap))
        plan.ingress_map.switch(boundary, self.map_bank(adapter, "in"))
        plan.egress_map.switch(boundary, self.map_bank(adapter, "out"))
        plan.switch["valid"] = False
        self.wait(max(ingress_swap, egress_swap) + 1, adapter)
        op.boundary = boundary
        return ingress_swap

    def traffic(self, start, adapter=0, stop=None):
        """Client words of every source without a start of its own, from start.

        Cells taken before a channel's first word carry TS_VALID clear and
        never acquire, so the sources need no lead on the first take.
        """
        plan = self.plan(adapter)
        for source in plan.sources:
            if not source.start:
                source.start = start
            if stop is not None and source.stop is None:
                source.stop = stop

    # ------------------------------------------------------------------------
    # Common runs
    # ------------------------------------------------------------------------

    def frames(self, count):
        return count * self.sizes.frame_cycles

    def standard(self, channels, frames=6, adapter=0):
        """Channels given as (channel, rate, ppm, planes), programmed and run.

        Returns the cycle from which client words flow.
        """
        for channel, rate, ppm, planes in channels:
            self.channel(channel, rate, ppm, planes=planes, source=adapter)
        self.assign_regions(adapter)
        start = self.program(adapter)
        self.traffic(start, adapter)
        return start

    def read_all(self, cycle, channels, adapter=0, label="every counter and status"):
        """Counters, status and frequency words, read from cycle on."""
        self.read_counters(adapter, channels=channels, cycle=cycle, label=label)
        for plane in range(model.PLANES):
            self.read("PLANE_STATUS", index=plane, adapter=adapter)
        for channel in channels:
            self.read("CH_STATUS", index=channel, adapter=adapter,
                      mask=self.regs["CH_STATUS_ALARM_MASK"])
            self.read("CH_FREQ", index=channel, adapter=adapter)
        self.read("INT_STATUS", adapter=adapter)

    # ------------------------------------------------------------------------
    # End
    # ------------------------------------------------------------------------

    def finish(self, end):
        end += -end % model.SLOT_CYCLES
        for plan in self.epoch.adapters:
            self.fit_reads(plan, end)
        self.epoch.end = end
        self.check_sizing()
        for plan in self.epoch.adapters:
            for op in plan.accesses:
                if op.cycle + self.bus_cycles(op.write, op.address) > end:
                    raise ValueError(f"{self.name}: access at {op.cycle} too close to the "
                                     f"end {end}")
        return end

    def fit_reads(self, plan, end):
        """Moves the closing run of reads earlier when it would outlast the epoch.

        A run of counter reads holds the bus for the full completion limit of
        each read, which can take longer than the room a case leaves before
        its end. Reads change nothing, so the back-to-back run keeps its order
        and moves as a whole, as long as it stays clear of the access before
        it.
        """
        accesses = sorted(plan.accesses, key=lambda a: a.cycle)
        if not accesses:
            return
        last = accesses[-1]
        overflow = last.cycle + self.bus_cycles(last.write, last.address) - end
        if overflow <= 0:
            return
        first = len(accesses) - 1
        while first > 0 and not accesses[first - 1].write and accesses[first - 1].cycle \
                + self.spacing(False, accesses[first - 1].address) == accesses[first].cycle:
            first -= 1
        before = accesses[first - 1] if first > 0 else None
        floor = before.cycle + self.bus_cycles(before.write, before.address) if before else 0
        if any(a.write for a in accesses[first:]) or accesses[first].cycle - overflow < floor:
            return
        for op in accesses[first:]:
            op.cycle -= overflow


# Loop shifts of the clock recovery's rate table. The playout delay is set
# from the channel's slot gaps instead of that table's 2,048 cycles, because
# an ODU3 channel holds about 800 words in 2,048 cycles and its region holds
# at most 256.
RATE_LOOP = {"ODU0": (6, 23), "ODU1": (7, 24), "ODUflex": (8, 25), "ODU2": (9, 26),
             "ODU2e": (9, 26), "ODU3": (11, 28)}
TRANSIT_MARGIN = {"full": 200, "proof": 150}
SIZING_LOAD_MAX = 0.9
DELAY_MIN      = {"full": 600, "proof": 0}
DPLL_REGISTERS = {"lock_threshold": "DPLL_LOCK_THRESHOLD",
                  "unlock_threshold": "DPLL_UNLOCK_THRESHOLD",
                  "reacquire_threshold": "DPLL_REACQUIRE_THRESHOLD",
                  "lock_cells": "DPLL_LOCK_CELLS",
                  "holdover_slots": "DPLL_HOLDOVER_SLOTS"}
FILL_WORDS = (0xF111F111, 0x0FFF0FFF, 0x5A5A5A5A, 0xA5A5A5A5,
              0x12345678, 0x9ABCDEF0, 0x0F0F0F0F, 0xF0F0F0F0)

# ============================================================================
# Register values
# ============================================================================

PLANE_ALARM_EVENTS = (("DELINEATION_LOSS", "DELINEATION_LOSS"), ("SKEW_EARLY", "SKEW_EARLY"),
                      ("SKEW_LATE", "SKEW_LATE"), ("UNRESERVED", "UNRESERVED"))
CHANNEL_ALARM_EVENTS = (("IN_OVERFLOW", "IN_OVERFLOW"), ("TAG", "DROP_TAG"),
                        ("ADAPT", "DROP_ADAPT"), ("OUT_OVERFLOW", "OUT_OVERFLOW"),
                        ("LATE", "LATE"), ("LOST", "FILL_LOST"),
                        ("UNDERRUN", "FILL_UNDERRUN"), ("UNLOCK", "UNLOCK"))


class RegisterReader:
    """Values of the registers a case reads, from the model's records."""

    def __init__(self, builder, plan):
        self.builder = builder
        self.regs = builder.regs
        self.plan = plan
        self.record = plan.adapter.record
        self.sizes = builder.sizes

    def last_clear(self, name, index, bit, cycle):
        last = None
        for effect, register, number, value in self.plan.clears:
            if register == name and number == index and value & bit and effect <= cycle:
                last = effect - 1
        return last

    def sticky(self, register, index, bit, events, cycle):
        since = self.last_clear(register, index, bit, cycle)
        for event in events:
            if self.record.count(event, index, cycle - 1, since):
                return bit
        return 0

    def plane_status(self, plane, cycle):
        regs = self.regs
        value = 0
        for field, event in PLANE_ALARM_EVENTS:
            value |= self.sticky("PLANE_STATUS", plane, regs[f"PLANE_STATUS_{field}_MASK"],
                                 [event], cycle)
        return value

    def channel_status(self, channel, cycle):
        regs = self.regs
        value = 0
        for field, event in CHANNEL_ALARM_EVENTS:
            value |= self.sticky("CH_STATUS", channel, regs[f"CH_STATUS_{field}_MASK"],
                                 [event], cycle)
        return value

    def channel_state(self, channel, cycle):
        """ACQUIRED, LOCKED and HOLDOVER as they stand in cycle."""
        regs = self.regs
        locked, holdover = self.plan.adapter.dpll.status_at(channel, cycle)
        value = regs["CH_STATUS_ACQUIRED_MASK"] if self.plan.egress.acquired[channel].at(cycle) \
            else 0
        value |= regs["CH_STATUS_LOCKED_MASK"] if locked else 0
        value |= regs["CH_STATUS_HOLDOVER_MASK"] if holdover else 0
        return value

    def map_status(self, cycle):
        """MAP_STATUS as it stands in cycle.

        A swap in cycle w changes the active bank from w + 1, an arm decided in
        a reads ARMED from a + 1, and a MAP_ACCESS write clears SHADOW_VALID
        from the cycle after it completes.

        Bank 0 of each map is the shadow after rst_n, so a map's active bank
        reads 1 until its first swap, also while no map is active.
        """
        regs = self.regs
        switches = self.plan.switch["swaps"]
        swaps = {side: sorted(s[side] for s in switches if s["disarmed"] is None
                              and s[side] < cycle) for side in ("in", "out")}
        value = 0
        if swaps["in"] or swaps["out"]:
            value |= regs["MAP_STATUS_ACTIVE_VALID_MASK"]
        if len(swaps["in"]) % 2 == 0:
            value |= regs["MAP_STATUS_ACTIVE_BANK_MASK"]
        if len(swaps["out"]) % 2 == 0:
            value |= regs["MAP_STATUS_EGRESS_ACTIVE_BANK_MASK"]
        for switch in switches:
            first, second = sorted((switch["in"], switch["out"]))
            if switch["disarmed"] is not None:
                first = second = switch["disarmed"]
            if switch["decide"] < cycle <= first:
                value |= regs["MAP_STATUS_ARMED_MASK"]
            elif first < cycle <= second:
                value |= regs["MAP_STATUS_DRAINING_MASK"]

        # SHADOW_VALID from COMMIT_VALID, cleared by shadow writes and the second swap
        changes = []
        for op in self.plan.accesses:
            if not op.write or op.response != "ok":
                continue
            if op.address == regs["SWITCH_CTRL"] \
                    and op.data == regs["SWITCH_CTRL_COMMIT_VALID_MASK"]:
                changes.append((op.cycle + ACCESS_DECIDE + 1, True))
            elif op.address == regs["MAP_ACCESS"] and op.data & regs["MAP_ACCESS_WRITE_MASK"]:
                changes.append((op.effect, False))
        for switch in switches:
            if switch["disarmed"] is None:
                changes.append((max(switch["in"], switch["out"]) + 1, False))
        valid = False
        for when, state in sorted(changes, key=lambda change: change[0]):
            if when <= cycle:
                valid = state
        if valid:
            value |= regs["MAP_STATUS_SHADOW_VALID_MASK"]
        return value

    def int_status(self, cycle):
        regs = self.regs
        value = 0
        if any(self.plane_status(p, cycle) for p in range(model.PLANES)):
            value |= regs["INT_PLANE_ALARM_MASK"]
        if any(self.channel_status(c, cycle) for c in range(self.sizes.channels)):
            value |= regs["INT_CHANNEL_ALARM_MASK"]
        for bit, cycles in (("LOCK_LOSS", [c for c, _ in self.plan.adapter.interrupts]),
                            ("SWITCH_DONE", self.plan.switch["done"]),
                            ("SWITCH_MISSED", self.plan.switch["missed"])):
            mask = regs[f"INT_{bit}_MASK"]
            since = self.last_clear("INT_STATUS", None, mask, cycle)
            if any(c < cycle and (since is None or c > since) for c in cycles):
                value |= mask
        return value

    def irq_changes(self, end):
        """Cycles in which irq changes, when the case enables interrupts.

        irq in cycle c is INT_STATUS of cycle c - 1 masked by INT_ENABLE.
        """
        regs = self.regs
        enables = [(op.effect, op.data) for op in self.plan.accesses
                   if op.write and op.response == "ok" and op.address == regs["INT_ENABLE"]]
        if not enables:
            return []
        candidates = {e + 1 for e, _ in enables}
        candidates.update(effect + 1 for effect, _, _, _ in self.plan.clears)
        for cycle in [c for c, _ in self.plan.adapter.interrupts] + self.plan.switch["done"] \
                + self.plan.switch["missed"]:
            candidates.update((cycle + 1, cycle + 2))
        names = [event for _, event in PLANE_ALARM_EVENTS + CHANNEL_ALARM_EVENTS]
        for (name, index), items in self.record.lists.items():
            if name in names:
                for cycle, _ in items:
                    candidates.update((cycle + 1, cycle + 2))
        changes = []
        level = 0
        for cycle in sorted(c for c in candidates if 0 < c < end):
            enable = 0
            for effect, value in enables:
                if effect <= cycle - 1:
                    enable = value
            new = int(bool(self.int_status(cycle - 1) & enable))
            if new != level:
                changes.append((cycle, new))
                level = new
        return changes

    def value(self, op, completion):
        reader = op.reader
        if callable(reader):
            return reader(completion)
        if isinstance(reader, tuple) and reader[0] == "counter":
            _, name, index = reader
            return self.record.count(name, index, completion - COUNTER_BEHIND) & 0xFFFFFFFF
        name = self.regs.describe(op.address)
        base = name.split("[")[0]
        index = int(name.split("[")[1].rstrip("]")) if "[" in name else None
        settings = self.plan.settings
        if base == "ID":
            return self.regs["ID_VALUE"]
        if base == "CONFIG":
            return self.sizes.channels | self.sizes.beats << 8 | self.sizes.slots << 16
        if base == "PLANE_STATUS":
            sync = self.regs["PLANE_STATUS_SYNC_MASK"] if self.in_sync(index, completion) else 0
            return sync | self.plane_status(index, completion)
        if base == "CH_STATUS":
            return self.channel_status(index, completion) \
                | self.channel_state(index, completion - 1)
        if base == "INT_STATUS":
            return self.int_status(completion)
        if base == "LOCK_STATUS":
            timer = self.plan.adapter.timer
            return int(timer.lock.at(completion - 1)) \
                | self.regs.field("LOCK_STATUS", "MISMATCHES",
                                  timer.mismatches.at(completion - 1))
        if base == "MAP_STATUS":
            return self.map_status(completion - 1)
        if base == "CH_FREQ":
            freq = 0
            for record in self.plan.egress.dpll:
                if record.channel == index and record.cycle < completion:
                    freq = record.freq
            return freq
        if base == "CH_CTRL":
            return int(settings.in_enable[index].at(completion)) \
                | int(settings.out_enable[index].at(completion)) << 1
        if base == "PLANE_CTRL":
            return int(settings.rx_enable[index].at(completion)) \
                | int(settings.tx_enable[index].at(completion)) << 1
        if base == "CTRL":
            return int(settings.lock_enable.at(completion))
        raise model.ModelError(f"{self.builder.name}: no model value for {name}")

    def in_sync(self, plane, cycle):
        if not self.plan.settings.rx_enable[plane].at(cycle):
            return False
        state = False
        for when, value in self.plan.adapter.sync_changes[plane]:
            if when + model.HEADER_EVENT < cycle:
                state = value
        return state

    def fill(self, op):
        choices = [self.value(op, op.cycle + 1 + i) & op.mask for i in range(READ_CHOICES)]
        op.values = choices

# ============================================================================
# Case files
# ============================================================================


def _words_text(words):
    if not words:
        return "-"
    return ",".join(f"{c}:{k}" for c, k in words)


def _cell_lines(kind, port, cell, sizes, end):
    length = min(cell.length or sizes.beats, end - cell.cycle)
    if length <= 0:
        return []
    beat0 = int.from_bytes(cell.raw_header() + cell.payload, "big")
    lines = []
    if cell.beats is not None:
        lines.append(f"{kind} {port} {cell.plane} {cell.cycle} {length} {beat0:064x} raw")
        for beat, value in enumerate(cell.beat_values(sizes)[1:length], start=1):
            lines.append(f"{kind}beat {port} {cell.plane} {cell.cycle} {beat} {value:064x}")
    else:
        words = cell.words[:max(0, length - 1)]
        lines.append(f"{kind} {port} {cell.plane} {cell.cycle} {length} {beat0:064x} "
                     f"{_words_text(words)}")
    return lines


def _plain_idle(cell, sizes, end):
    """Flags and credit of an idle cell that a run record can stand for, or None."""
    head = cell.header
    if cell.header_raw is not None or head.type != model.TYPE_IDLE or cell.beats is not None \
            or any(cell.payload) or head.tag or head.port or head.count or head.lead \
            or (cell.length or sizes.beats) != sizes.beats \
            or cell.cycle + sizes.beats > end:
        return None
    return head.flags & ~model.FLAG_FS, head.credit


def _stream_lines(kind, port, cells, sizes, end):
    """Cell records of one link, runs of plain idle cells as one idle record.

    An idle record "KINDidle A PLANE CYCLE COUNT FRAME SLOT FLAGS CREDIT"
    stands for COUNT idle cells eight cycles apart from CYCLE, stamped from
    (FRAME, SLOT) on, each with FLAGS and CREDIT. FS is added in slot 0 of an
    rxidle run, where the element sets it, and never in a txidle run.
    """
    lines = []
    run = []

    def close():
        if run:
            first = run[0]
            flags, credit = _plain_idle(first, sizes, end)
            lines.append(f"{kind}idle {port} {first.plane} {first.cycle} {len(run)} "
                         f"{first.header.frame} {first.header.slot} {flags} {credit}")
            run.clear()

    for cell in cells:
        plain = _plain_idle(cell, sizes, end)
        if plain is not None and run and plain == _plain_idle(run[-1], sizes, end) \
                and cell.cycle == run[-1].cycle + model.SLOT_CYCLES \
                and cell.index == run[-1].index + 1:
            run.append(cell)
            continue
        close()
        if plain is not None:
            run.append(cell)
        else:
            lines.extend(_cell_lines(kind, port, cell, sizes, end))
    close()
    return lines


def _source_text(source):
    if source is None:
        return "-"
    if source[0] == "beat":
        return f"0x{source[1]:064x}"
    return f"{source[0]}:{source[1]}"


def write_files(builder, stim_path, exp_path):
    sizes = builder.sizes
    regs = builder.regs
    head = (f"config {sizes.channels} {sizes.beats} {sizes.slots} {sizes.control} "
            f"{len(builder.epochs[0].adapters)}")
    stim = [head]
    exp = [head]
    for epoch in builder.epochs:
        end = epoch.end
        stim.append(f"epoch {epoch.reset_cycles} {end}")
        exp.append(f"epoch {epoch.reset_cycles} {end}")
        fabric = epoch.fabric
        for plan in epoch.adapters:
            port = plan.port
            for plane in range(model.PLANES):
                stim.append(f"link {port} {plane} {fabric.up[(port, plane)]} "
                            f"{fabric.down[(port, plane)]}")
        for fault in fabric.faults:
            stim.append(f"fault {fault.port} {fault.plane} {fault.kind} {fault.direction} "
                        f"{fault.first} {fault.last} {fault.value}")
        for plane in range(model.PLANES):
            for departure, delta in fabric.renumbers[plane]:
                stim.append(f"renumber {plane} {departure} {delta}")
        for note in epoch.notes:
            stim.append(f"# {note}")
        for plan in epoch.adapters:
            port = plan.port
            for op in sorted(plan.accesses, key=lambda a: a.cycle):
                if op.label:
                    stim.append(f"# {op.label}")
                name = regs.describe(op.address)
                if op.write:
                    stim.append(f"apb {port} {op.cycle} W {op.address:#06x} {op.data:#010x} "
                                f"{op.response} {name}")
                else:
                    values = op.values
                    text = f"{values[0]:#010x}" if len(set(values)) == 1 else \
                        ",".join(f"{v:#x}" for v in values)
                    stim.append(f"apb {port} {op.cycle} R {op.address:#06x} {text} "
                                f"{op.mask:#010x} {op.response} {name}")
            trace = plan.trace
            keep = trace.cycles < end
            for cycle, channel, index in zip(trace.cycles[keep], trace.channels[keep],
                                             trace.indices[keep]):
                stim.append(f"word {port} {cycle} {channel} {index}")
            for (plane, index), answer in sorted(plan.answers.items()):
                stim.append(answer_line(port, plane, index, answer, builder, plan))
            for plane in range(model.PLANES):
                cells = [c for c in epoch.delivered.get((port, plane), []) if c.cycle < end]
                stim.extend(_stream_lines("rx", port, cells, sizes, end))

            # Expectation
            for plane in range(model.PLANES):
                cells = [c for c in plan.ingress.cells if c.plane == plane and c.cycle < end]
                exp.extend(_stream_lines("tx", port, cells, sizes, end))
            for word in plan.egress.words:
                if word.source is not None and word.source[0] == "beat":
                    exp.append(f"outbeat {port} {word.cycle} {word.channel} "
                               f"{word.source[1]:064x}")
                else:
                    index = "-" if word.source is None else word.source[1]
                    exp.append(f"out {port} {word.cycle} {word.channel} {index} "
                               f"{word.fill or 0}")
            for cycle, level in plan.irq:
                exp.append(f"irq {port} {cycle} {level}")
            for record in plan.egress.dpll:
                if record.cycle < end:
                    exp.append(f"dpll {port} {record.cycle} {record.channel} "
                               f"{record.freq:#010x} {record.phase:#014x} {record.kind}")
            for cycle, frame, slot, reserved, active in plan.ingress.announces:
                if 0 <= cycle < end:
                    exp.append(f"announce {port} {cycle} {frame} {slot} "
                               f"{reserved[0] | reserved[1] << 1} {active[0] | active[1] << 1}")
            for plane in range(model.PLANES):
                for item in plan.adapter.headers[plane]:
                    cycle = item.arrival + model.HEADER_EVENT
                    if cycle >= end:
                        continue
                    exp.append(f"behdr {port} {plane} {cycle} "
                               f"{item.cell.raw_header().hex()}")
                    if item.cell.header.type == model.TYPE_BE:
                        beats = item.cell.beat_values(sizes)
                        length = item.cell.length or sizes.beats
                        for beat in range(min(length, end - cycle)):
                            exp.append(f"bebeat {port} {plane} {cycle + beat} {beat} "
                                       f"{beats[beat]:064x}")
    with open(stim_path, "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(exp_path, "w") as handle:
        handle.write("\n".join(exp) + "\n")


def answer_line(port, plane, index, answer, builder, plan):
    start = builder.tx_cycle(index, port)
    request = answer.request or (0, 0)
    return (f"beanswer {port} {plane} {start + model.BE_ANSWER} "
            f"{int(answer.request is not None)} {request[0]} {request[1]} "
            f"{int(answer.credit is not None)} {answer.credit or 0} "
            f"{int(answer.tag is not None)} {answer.tag or 0} "
            + ",".join(f"{b:x}" for b in (answer.beats or ())))

# ============================================================================
# Audit of the written files
# ============================================================================


def audit(stim_path, exp_path):
    """Re-read both files and check what every case must satisfy.

    Header and adaptation CRCs are recomputed bit by bit, and word order is
    checked against the client words of the stimulus, apart from the model.
    """
    problems = []
    sent = {}
    beats_per_cell = None
    with open(stim_path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            if words[0] == "config":
                beats_per_cell = int(words[2])
            elif words[0] == "epoch":
                sent = {}
            elif words[0] == "word":
                key = (int(words[1]), int(words[3]))
                sent.setdefault(key, []).append(int(words[4]))
    counts = {"tx": 0, "tdm": 0, "out": 0, "fill": 0}
    taken = {}
    played = {}
    with open(exp_path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            if words[0] == "epoch":
                taken, played = {}, {}
                continue
            if words[0] == "txidle":
                counts["tx"] += int(words[4])
                continue
            if words[0] == "tx":
                counts["tx"] += 1
                raw = bytes.fromhex(words[5])
                moment = (int(words[3]), int(words[2]))
                if model.crc16_bitwise(raw[:14]) != int.from_bytes(raw[14:16], "big"):
                    problems.append(f"header CRC: {line.strip()}")
                if raw[0] >> 4 != model.TYPE_TDM:
                    continue
                counts["tdm"] += 1
                if model.crc16_bitwise(raw[16:30]) != int.from_bytes(raw[30:32], "big"):
                    problems.append(f"adaptation CRC: {line.strip()}")
                count = raw[16] & 0xF
                if count > beats_per_cell - 1:
                    problems.append(f"word count {count}: {line.strip()}")
                if words[6] not in ("-", "raw"):
                    cells = [tuple(map(int, w.split(":"))) for w in words[6].split(",")]
                    if len(cells) != min(count, int(words[4]) - 1):
                        problems.append(f"word list and count differ: {line.strip()}")
                    for channel, index in cells:
                        taken.setdefault((int(words[1]), channel), []).append((moment, index))
            elif words[0] == "out":
                counts["out"] += 1
                if words[4] == "-":
                    counts["fill"] += 1
                    continue
                played.setdefault((int(words[1]), int(words[3])), []).append(int(words[4]))
    for key, items in list(taken.items()):
        indices = [index for _, index in sorted(items)]
        if indices != sorted(indices) or len(set(indices)) != len(indices):
            problems.append(f"adapter {key[0]} channel {key[1]}: cell words out of order")
        if not set(indices) <= set(sent.get(key, [])):
            problems.append(f"adapter {key[0]} channel {key[1]}: a sent word never came in")
    for key, indices in played.items():
        if any(b <= a for a, b in zip(indices, indices[1:])):
            problems.append(f"adapter {key[0]} channel {key[1]}: words played out of order")
    if counts["tx"] == 0:
        problems.append("no transmit cell is expected")
    return counts, problems

# ============================================================================
# Driver
# ============================================================================


def case_names():
    return sorted(p.stem for p in CASE_DIR.glob("*.py") if not p.stem.startswith("_"))


def load_case(name):
    path = CASE_DIR / f"{name}.py"
    spec = importlib.util.spec_from_file_location(f"eo_fa_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    sys.path.insert(0, str(CASE_DIR))
    try:
        spec.loader.exec_module(module)
    finally:
        sys.path.pop(0)
    return module


def generate(name, size, out, registers):
    started = time.time()
    module = load_case(name)
    builder = CaseBuilder(name, size, module.SEED, registers)
    module.build(builder)
    for epoch in builder.epochs:
        if not epoch.end:
            raise ValueError(f"{name}: an epoch has no end")
        epoch.run()
        for plan in epoch.adapters:
            reader = RegisterReader(builder, plan)
            for op in plan.accesses:
                if not op.write:
                    reader.fill(op)
            plan.irq = reader.irq_changes(epoch.end)
    checks = getattr(module, "check", None)
    problems = []
    if checks is not None:
        problems.extend(checks(builder) or [])
    stim = os.path.join(out, f"{name}.stim")
    exp = os.path.join(out, f"{name}.exp")
    write_files(builder, stim, exp)
    counts, audit_problems = audit(stim, exp)
    problems.extend(audit_problems)
    seconds = time.time() - started
    cycles = sum(e.end for e in builder.epochs)
    unwritten = sum(p.egress.unwritten for e in builder.epochs for p in e.adapters)
    print(f"{name} ({size}): {cycles} cycles in {seconds:.1f} s, {counts['tx']} cells "
          f"({counts['tdm']} TDM), {counts['out']} words out ({counts['fill']} fill, "
          f"{unwritten} read from never-written entries)")
    for problem in problems[:20]:
        print(f"  PROBLEM: {problem}")
    return not problems


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write NAME.stim and NAME.exp of the "
                                                 "adapter cases.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--case", action="append", help="case name (repeatable)")
    parser.add_argument("--size", choices=sorted(model.SIZES), default="full")
    parser.add_argument("--regs", default=str(REGS_HEADER), help="register header")
    args = parser.parse_args(argv)

    os.makedirs(args.out, exist_ok=True)
    try:
        registers = Registers(args.regs)
    except model.ModelError as error:
        print(f"FAILED: {error}")
        return 1
    names = args.case or case_names()
    failed = []
    for name in names:
        module = load_case(name)
        if args.size not in module.SIZES:
            if args.case:
                print(f"{name}: no {args.size} build of this case")
                failed.append(name)
            continue
        try:
            if not generate(name, args.size, args.out, registers):
                failed.append(name)
        except (model.ModelError, ValueError) as error:
            print(f"{name} ({args.size}): FAILED: {error}")
            failed.append(name)
    if failed:
        print(f"failed: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
