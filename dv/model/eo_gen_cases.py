#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_gen_cases.py : writes the stimulus and expectation of every case
# ----------------------------------------------------------------------------

import argparse
import importlib.util
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eo_ref_model as model  # noqa: E402
import eo_schedule_model as schedule  # noqa: E402

CASE_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"

# ============================================================================
# Access allowance
# ============================================================================
# Exact accesses that follow a long run of register writes are placed with
# these costs, setup to completion. A legal access may take 18 cycles, which
# would not fit a calendar load into a case. A slower slave makes the exact
# start fail in the testbench, and then these costs must be raised.
# SETUP_TO_EFFECT places a write for a given effect cycle with one wait state
# in its access phase. The counter monitor takes the real completion, so a
# slave with another latency moves the race but never the expected counts.

ESTIMATE_REGISTER   = 4
ESTIMATE_CAL_ACCESS = 6
SETUP_TO_EFFECT     = 3
WORST_ACCESS        = 2 + model.ACCESS_LIMIT
ARM_MARGIN_CYCLES   = 256
ARM_MARGIN_SHARE    = 8

BEST_EFFORT_COUNTERS = ("UNUSED_GRANT", "REQUEST_ERROR")

# ============================================================================
# Case builder
# ============================================================================


class Plan:
    """Where a switch happens, in epoch cycles and slot indices."""

    def __init__(self, frame, decision, commit_slot, first_slot):
        self.frame = frame
        self.decision = decision
        self.commit = commit_slot * model.SLOT_CYCLES
        self.first_slot = first_slot
        self.swap = (first_slot + model.XBAR_READ_BEHIND) * model.SLOT_CYCLES


class CaseBuilder:
    def __init__(self, name, sizes, seed):
        self.name = name
        self.sizes = sizes
        self.rng = np.random.default_rng(seed)
        self.scenario = model.Scenario(name, sizes)
        self.epoch = None

    # ------------------------------------------------------------------------
    # Epochs
    # ------------------------------------------------------------------------

    def new_epoch(self, reset_cycles=8):
        sizes = self.sizes
        self.epoch = model.Epoch(reset_cycles)
        self.scenario.epochs.append(self.epoch)
        self.estimate = 0
        self.worst = 0
        self.anchor = 0
        self.link_free = [0] * sizes.ports
        self.offsets = [0] * sizes.ports
        self.frame_offset = 0
        self.grant_lead = model.GRANT_LEAD_RESET
        self.cal_mirror = [0] * sizes.data_words
        self.be_reset_ports = set()
        return self.epoch

    def set_link(self, port, offset, delay):
        if delay < 0:
            raise ValueError("link delay must not be negative")
        self.offsets[port] = offset
        self.epoch.links[port] = delay

    def random_links(self, low=0, high=model.SKEW_MAX):
        for port in range(self.sizes.ports):
            offset = int(self.rng.integers(low, high + 1))
            self.set_link(port, offset, int(self.rng.integers(0, offset + 1)))

    def finish(self, end_cycle=None):
        epoch = self.epoch
        if end_cycle is None:
            last = max([w[1] for w in epoch.windows] + [self.worst])
            end_cycle = last + 4 * model.SLOT_CYCLES
            end_cycle += -end_cycle % model.SLOT_CYCLES
        epoch.end_cycle = end_cycle
        epoch.cells = [c for c in epoch.cells if c.cycle < end_cycle]
        epoch.junk = [j for j in epoch.junk if j.cycle < end_cycle]
        return end_cycle

    # ------------------------------------------------------------------------
    # APB
    # ------------------------------------------------------------------------

    def access(self, write, addr, data=0, mask=0xFFFFFFFF, cycle=0, exact=False,
               expect=None, value=None, label=""):
        op = model.Access(cycle=cycle, write=write, addr=addr, data=data, mask=mask,
                          exact=exact, expect=expect, label=label, intended=value)
        self.epoch.ops.append(op)
        cost = ESTIMATE_CAL_ACCESS if addr == model.REG_CAL_ACCESS else ESTIMATE_REGISTER
        if exact:
            if cycle < self.estimate:
                raise ValueError(f"{self.name}: exact access at {cycle} before the "
                                 f"driver is expected to be idle ({self.estimate})")
            self.estimate = cycle + cost
            self.worst = cycle + WORST_ACCESS
            self.anchor = cycle
        else:
            self.estimate = max(cycle, self.estimate) + cost
            self.worst = max(cycle, self.worst) + WORST_ACCESS
        return op

    def write(self, addr, data, **options):
        word = (addr - model.REG_CAL_DATA) // 4
        if addr & 3 == 0 and 0 <= word < self.sizes.data_words:
            self.cal_mirror[word] = data & 0x9F9F9F9F
        return self.access(True, addr, data, **options)

    def read(self, addr, mask=0xFFFFFFFF, **options):
        return self.access(False, addr, mask=mask, **options)

    def write_effective(self, addr, data, effect, **options):
        """Exact write placed to take effect in cycle effect."""
        return self.write(addr, data, cycle=effect - SETUP_TO_EFFECT, exact=True, **options)

    def ring_busy(self, op):
        """The case needs a grant in the ring over the whole access.

        The model then takes RING_EMPTY as clear, and the best-effort
        scoreboard checks it from the grants at the pins.
        """
        op.ring_busy = True
        op.notes.append("ring holds a grant, checked by the scoreboard")

    def irqwait(self, limit, rise, label=""):
        self.epoch.ops.append(model.IrqWait(limit=limit, label=label))
        self.estimate = rise + 4
        self.worst = rise + 4
        self.anchor = rise

    def irq_after(self, delay, level, label=""):
        """irq level delay cycles after the access queued last."""
        self.epoch.ops.append(model.IrqLevel(level=level, delay=delay, label=label))

    def irq_at(self, cycle, level, label=""):
        self.epoch.ops.append(model.IrqLevel(level=level, cycle=cycle, label=label))

    def irqwait_engine(self, limit, label=""):
        """Wait for an engine interrupt that may come as late as limit."""
        self.irqwait(limit, limit, label=label)

    def load_demand(self, demand, label="demand"):
        for count, ((row, column), value) in enumerate(np.ndenumerate(demand)):
            self.write(model.REG_DEMAND + 4 * (32 * row + column), int(value),
                       label=label if not count else "")

    def start_engine(self, label="start the engine"):
        """Exact START after the slowest legal completion of the queued accesses.

        A DEMAND write can take longer than the register allowance, and the
        refusals and the abort that follow START are placed from its cycle.
        """
        cycle = self.worst + 1
        self.write(model.REG_ENGINE_CTRL, model.ENGINE_START, cycle=cycle, exact=True,
                   expect="ok", label=label)
        return cycle

    def race(self, op, role, offset):
        """Hand an access of an abort race to the race monitor.

        role is start, abort, or probe and echo for the ENGINE_STATUS reads
        just before and just after the abort. For the reads after the end it
        names the register (status, shadow, cycles, perms or interrupts).
        offset names the run in the monitor's messages.
        """
        op.race = (role, offset)
        return op

    def arm_after_engine(self, label="arm for the engine calendar"):
        """SWITCH_FRAME and an arm that holds for the latest engine end.

        F is the frame after the one that holds the scheduler position of the
        latest arm decision, so at least one frame of margin is left before
        the cut-off. Returns the plan and the margin in cycles.
        """
        sizes = self.sizes
        latest = self.worst + 2 * WORST_ACCESS
        frame = (self.sched_position(latest) // sizes.slots + 1) % model.FRAME_MODULUS
        cutoff = (self.cutoff_slot(frame, latest) + 1) * model.SLOT_CYCLES - 1
        margin = cutoff - latest
        self.write(model.REG_SWITCH_FRAME, frame)
        self.write(model.REG_SWITCH_CTRL, model.SWITCH_ARM, expect="ok",
                   label=f"{label}, latest decision {latest}, cut-off {cutoff}, "
                         f"margin {margin} cycles")
        return self.plan(frame, latest), margin

    def enable_all(self):
        self.write(model.REG_CTRL, model.CTRL_ENABLE, label="enable the element")
        for port in range(self.sizes.ports):
            self.write(model.REG_PORT_CTRL + 4 * port,
                       model.PORT_RX_EN | model.PORT_TX_EN)

    def traffic_start(self, spare_slots=2):
        """First slot index whose cells reach every port after the enables."""
        return -(-self.worst // model.SLOT_CYCLES) + spare_slots

    def check_engine_calendar(self):
        """Arm for the engine's calendar and check its first frame at the pins."""
        sizes = self.sizes
        plan, _margin = self.arm_after_engine()
        first = plan.first_slot
        last = first + sizes.slots + sizes.control
        self.traffic(first - 2 * sizes.control, last)
        self.check(first - sizes.control, last)

    def engine_epoch(self):
        """New epoch with ENGINE_DONE enabled and traffic over two control periods.

        Returns the first traffic slot.
        """
        self.new_epoch()
        self.random_links()
        self.write(model.REG_INT_ENABLE, model.INT_ENGINE_DONE)
        self.enable_all()
        sync = self.traffic_start()
        self.traffic(sync, sync + 2 * self.sizes.control)
        return sync

    # ------------------------------------------------------------------------
    # Frame positions
    # ------------------------------------------------------------------------

    def frame_number(self, slot_index):
        return (slot_index // self.sizes.slots + self.frame_offset) % model.FRAME_MODULUS

    def sched_position(self, cycle):
        sizes = self.sizes
        return (cycle // model.SLOT_CYCLES + self.frame_offset * sizes.slots
                + self.grant_lead + model.SCHED_AHEAD) % sizes.positions

    def cutoff_slot(self, frame, after_cycle):
        """Last timer slot, after after_cycle, in which an arm for frame is taken."""
        sizes = self.sizes
        limit = frame * sizes.slots + sizes.slots - 1
        distance = (limit - self.sched_position(after_cycle)) % sizes.positions
        return after_cycle // model.SLOT_CYCLES + distance

    def plan(self, frame, decision):
        sizes = self.sizes
        target = (frame + 1) % model.FRAME_MODULUS * sizes.slots
        distance = (target - self.sched_position(decision)) % sizes.positions
        commit_slot = decision // model.SLOT_CYCLES + distance
        return Plan(frame, decision, commit_slot,
                    commit_slot + self.grant_lead + model.SCHED_AHEAD)

    # ------------------------------------------------------------------------
    # Calendars
    # ------------------------------------------------------------------------

    def entries(self, count, reserve, weights):
        ports = self.sizes.ports
        reserved = self.rng.random(count) < reserve
        select = self.rng.choice(ports, size=count, p=weights)
        return np.where(reserved, 0x80 | select, 0).astype(np.int16)

    def random_calendar(self, reserve=0.6, weights=None):
        sizes = self.sizes
        calendar = np.zeros((sizes.slots, sizes.ports), dtype=np.int16)
        for row in sizes.data_rows():
            calendar[row] = self.entries(sizes.ports, reserve, weights)
        return calendar

    def walk_calendar(self, reserve=0.6, change=0.6, weights=None, fixed=None):
        """Random rows in which only one word of four outputs changes at a time.

        This keeps the load at about two register writes per row.
        """
        sizes = self.sizes
        calendar = np.zeros((sizes.slots, sizes.ports), dtype=np.int16)
        row_value = self.entries(sizes.ports, reserve, weights)
        for row in sizes.data_rows():
            if self.rng.random() < change:
                word = int(self.rng.integers(0, sizes.data_words))
                outputs = range(4 * word, min(4 * word + 4, sizes.ports))
                row_value = row_value.copy()
                row_value[list(outputs)] = self.entries(len(outputs), reserve, weights)
            calendar[row] = row_value
            for output, entry in (fixed or {}).items():
                calendar[row, output] = entry
        return calendar

    def word(self, row_bytes, index):
        value = 0
        for byte in range(4):
            output = 4 * index + byte
            if output < len(row_bytes):
                value |= (int(row_bytes[output]) & 0xFF) << 8 * byte
        return value

    def write_row(self, row, row_bytes, **options):
        for index in range(self.sizes.data_words):
            value = self.word(row_bytes, index)
            if self.cal_mirror[index] != value:
                self.write(model.REG_CAL_DATA + 4 * index, value)
        return self.write(model.REG_CAL_ACCESS, model.CAL_WRITE | row, **options)

    def read_row(self, row, row_bytes, active=False, **options):
        """CAL_ACCESS read of a row and a check of every CAL_DATA word."""
        command = row | (model.CAL_ACTIVE if active else 0)
        first = self.write(model.REG_CAL_ACCESS, command, **options)
        for index in range(self.sizes.data_words):
            value = self.word(row_bytes, index)
            self.read(model.REG_CAL_DATA + 4 * index, value=value)
            self.cal_mirror[index] = value
        return first

    def load_calendar(self, calendar, cycle=0, label="load the shadow calendar"):
        first = len(self.epoch.ops)
        if cycle:
            self.estimate = max(self.estimate, cycle)
            self.worst = max(self.worst, cycle)
        for row in self.sizes.data_rows():
            self.write_row(row, calendar[row])
        self.epoch.ops[first].cycle = cycle
        self.epoch.ops[first].label = label
        return self.epoch.ops[first]

    def ready(self, accesses=0):
        """Cycle for an exact access after the queued ones and the margin."""
        ready = self.estimate + accesses * ESTIMATE_REGISTER
        return ready + ARM_MARGIN_CYCLES + (ready - self.anchor) // ARM_MARGIN_SHARE

    def switch(self, frame=None, decision=None, label="arm"):
        """SWITCH_FRAME, COMMIT_VALID and an exact arm."""
        if decision is None:
            decision = self.ready(accesses=3)
        if frame is None:
            frame = self.sched_position(decision) // self.sizes.slots
        self.write(model.REG_SWITCH_FRAME, frame)
        self.write(model.REG_SWITCH_CTRL, model.SWITCH_COMMIT)
        return self.arm(frame, decision, label=label)

    def frame_of(self, cycle):
        return self.frame_number(cycle // model.SLOT_CYCLES)

    def last_slot_of_frame(self, cycle):
        """Index of the last slot of the frame that contains cycle."""
        slots = self.sizes.slots
        return (cycle // model.SLOT_CYCLES // slots) * slots + slots - 1

    def arm(self, frame, decision, expect="ok", label="arm"):
        self.write(model.REG_SWITCH_CTRL, model.SWITCH_ARM, cycle=decision - 1,
                   exact=True, expect=expect, label=label)
        return self.plan(frame, decision) if expect == "ok" else None

    # ------------------------------------------------------------------------
    # Line cards
    # ------------------------------------------------------------------------

    def place(self, port, slot_index, item):
        """Queue one cell or junk burst of a line card for a stamped slot."""
        sizes = self.sizes
        epoch = self.epoch
        delay = epoch.links.get(port, 0)
        base = slot_index * model.SLOT_CYCLES + model.WINDOW_OFFSET
        desired = base + self.offsets[port]
        arrival = max(desired, self.link_free[port])
        if "junk" in item:
            count = item["junk"]
            epoch.junk.append(model.Junk(port, arrival - delay, count,
                                         item.get("seed", slot_index)))
            self.link_free[port] = arrival + count
            return None
        err = item.get("err", "none")
        length = sizes.beats + model.gap_shape(err)[1]
        self.link_free[port] = arrival + length
        offset = arrival - base
        window = item.get("window", "in")
        inside = 0 <= offset <= model.SKEW_MAX
        if (window == "in") != inside or (window == "early" and offset >= 0) \
                or (window == "late" and offset <= model.SKEW_MAX):
            raise ValueError(f"{self.name}: port {port} slot {slot_index} arrives at "
                             f"offset {offset}, meant to be {window}")
        if arrival - delay < 0:
            raise ValueError(f"{self.name}: port {port} would send before cycle 0")
        tag = int(self.rng.integers(1, 1 << 24))
        slot = slot_index % sizes.slots + item.get("slot_high", 0) * sizes.slots
        cell = model.Cell(port=port, cycle=arrival - delay, type=item.get("type", 1),
                          flags=item.get("flags", 0), tag=tag,
                          frame=self.frame_number(slot_index), slot=slot,
                          rport=item.get("rport", 0), count=item.get("count", 0),
                          credit=item.get("credit", 0), err=err,
                          best_effort=item.get("best_effort", False))
        epoch.cells.append(cell)
        return cell

    def traffic(self, first, last, special=None, requests=False):
        """A TDM cell on every port for every data slot in first .. last."""
        sizes = self.sizes
        for slot_index in range(first, last + 1):
            for port in range(sizes.ports):
                items = special(port, slot_index) if special else None
                if items is None:
                    items = [] if sizes.is_control(slot_index % sizes.slots) else [{}]
                    if requests and items:
                        items = [self.request(port, slot_index)]
                for item in items:
                    self.place(port, slot_index, item)

    def request(self, port, slot_index):
        """Request fields of a TDM cell, a count that only grows per pair.

        Outputs are visited in a different order on every port, so the
        baselines of one refresh port come in at different times.
        """
        ports = self.sizes.ports
        output = (slot_index * (2 * port + 1) + port) % ports
        count = (port * 997 + output * 61 + slot_index // 16) & 0x7FFF
        return {"flags": model.FLAG_RV, "rport": output, "count": count}

    # ------------------------------------------------------------------------
    # Best-effort line cards
    # ------------------------------------------------------------------------

    def best_effort(self, credit_init):
        """Mark the epoch as closed loop, with the pool size of every output."""
        self.epoch.best_effort = True
        self.epoch.records.append("best_effort")
        for port, size in enumerate(credit_init):
            self.epoch.records.append(f"pool {port} {size}")

    def best_effort_start(self, calendar, pool, link_max=model.SKEW_MAX, arm_slack=0):
        """Pools, line cards, enables and a switch to calendar, before best effort.

        arm_slack delays the arm by that many cycles beyond the allowance.
        Returns the sync slot, the first slot of the calendar and the row
        function for be_traffic.
        """
        sizes = self.sizes
        self.new_epoch()
        self.random_links(high=link_max)
        for port in range(sizes.ports):
            self.write(model.REG_CREDIT_INIT + 4 * port, pool)
        self.best_effort([pool] * sizes.ports)
        self.enable_all()
        sync = self.traffic_start()
        self.load_calendar(calendar)
        first = self.switch(decision=self.ready(accesses=3) + arm_slack).first_slot

        def rows(slot_index):
            return calendar[slot_index % sizes.slots] if slot_index >= first else None
        return sync, first, rows

    def best_effort_stop(self, cycle, pool, label="best effort off", pools=None):
        """CTRL write that stops grants, a quiet point and pool reads after it.

        The quiet point leaves room for the ring to empty, the last cell to
        leave and its credit to come back in a header. Returns the cycle of the
        pool reads.
        """
        self.write(model.REG_CTRL, model.CTRL_ENABLE, cycle=cycle, label=label)
        ring = (self.grant_lead + 6 + 2) * model.SLOT_CYCLES
        quiet = self.worst + ring + model.TX_PIN_CYCLE + 8 * model.SLOT_CYCLES
        self.quiet(quiet)

        # After a best-effort reset under traffic the scoreboard gives the pool
        for port in range(self.sizes.ports):
            reset = port in self.be_reset_ports
            size = (pools or {}).get(port, pool)
            self.read(model.REG_CREDIT_POOL + 4 * port, value=None if reset else size,
                      mask=0 if reset else 0xFFFFFFFF, cycle=quiet if not port else 0,
                      label="pools back to CREDIT_INIT" if not port else "")
        for port in range(self.sizes.ports):
            reset = port in self.be_reset_ports
            self.read(model.REG_PORT_STATUS + 4 * port, mask=0 if reset else model.STATUS_CREDIT,
                      value=None if reset else 0,
                      label="no credit error" if not port else "")
        self.read_counters(BEST_EFFORT_COUNTERS, label="best-effort counters after the quiet point")
        return quiet

    def queue(self, port, output, cycle, count):
        self.epoch.records.append(f"voq {port} {output} {cycle} {count}")

    def tx_error(self, port, cycle):
        """The line card takes the next grant-carrying TX cell as corrupted."""
        self.epoch.records.append(f"txerr {port} {cycle}")

    def overrun(self, port, first, last):
        """The line card reports past the request limit between these cycles."""
        self.epoch.records.append(f"overrun {port} {first} {last}")

    def held(self, port, reset, release):
        """Port reset window, for the drops and grants the scoreboard allows."""
        self.epoch.records.append(f"held {port} {reset} {release}")

    def best_effort_reset(self, port, cycle):
        self.be_reset_ports.add(port)
        self.epoch.records.append(f"bereset {port} {cycle}")

    def quiet(self, cycle):
        self.epoch.quiet = cycle
        self.epoch.records.append(f"quiet {cycle}")

    def skip_grants(self, port, cycle, count):
        """The line card leaves its next count grants from cycle on unused."""
        self.epoch.records.append(f"skip {port} {cycle} {count}")

    def fault(self, port, cycle, kind):
        """The next good header of the line card from cycle on carries a faulty count.

        kind is back (request count 1,000 behind), lead (request count 40,000
        ahead of the known grant count), credit (credit count 1,000 behind) or
        both (back and credit in one header).
        """
        if kind not in ("back", "lead", "credit", "both"):
            raise ValueError(f"{self.name}: fault kind {kind}")
        self.epoch.records.append(f"fault {port} {cycle} {kind}")

    def tally(self, port, counter, count):
        """Events of one counter that the case makes, port None for the sum."""
        if counter not in model.COUNTER_NAMES:
            raise ValueError(f"{self.name}: counter {counter}")
        where = "all" if port is None else port
        self.epoch.records.append(f"tally {where} {counter} {count}")

    def read_counters(self, names, cycle=0, label=""):
        """One read of each named counter of every port, checked by the counter monitor."""
        first = True
        for port in range(self.sizes.ports):
            for name in names:
                index = model.COUNTER_NAMES.index(name)
                self.read(model.REG_COUNTER + 64 * port + 4 * index, mask=0,
                          cycle=cycle if first else 0, label=label if first else "")
                first = False

    def be_traffic(self, first, last, rows, errors=None, silent=None):
        """TDM cells in reserved input slots and best-effort slots elsewhere.

        rows(slot_index) gives the calendar row in force, or None. A best-effort
        slot is sent as a best-effort cell when the line card holds a grant for
        it and as an idle cell otherwise. silent maps a port to the first and
        last slot in which its line card sends nothing.
        """
        sizes = self.sizes
        silent = silent or {}
        for slot_index in range(first, last + 1):
            if sizes.is_control(slot_index % sizes.slots):
                continue
            row = rows(slot_index)
            busy = set() if row is None else {int(e) & 0x1F for e in row if int(e) & 0x80}
            for port in range(sizes.ports):
                if port in silent and silent[port][0] <= slot_index <= silent[port][1]:
                    if port in busy:
                        raise ValueError(f"{self.name}: silent port {port} is reserved")
                    continue
                if port in busy:
                    self.place(port, slot_index, {})
                    continue
                item = {"type": model.TYPE_IDLE, "best_effort": True}
                if errors and (port, slot_index) in errors:
                    item["err"] = errors[(port, slot_index)]
                self.place(port, slot_index, item)

    def measure(self, first_source, last_source, rows, label="target4"):
        """Best-effort fill over source slots, against the pairs a matching can fill.

        In every data slot at most min(free inputs, free outputs) free pairs
        can carry a cell, because each input and output takes one.
        """
        sizes = self.sizes
        capacity = 0
        for slot_index in range(first_source, last_source + 1):
            if sizes.is_control(slot_index % sizes.slots):
                continue
            row = rows(slot_index)
            if row is None:
                row = [0] * sizes.ports
            used = {int(e) & 0x1F for e in row if int(e) & 0x80}
            free_outputs = sum(1 for e in row if not int(e) & 0x80)
            capacity += min(sizes.ports - len(used), free_outputs)
        delay = model.XBAR_DELAY_SLOTS
        first = (first_source + delay) * model.SLOT_CYCLES
        last = (last_source + delay) * model.SLOT_CYCLES + model.SLOT_CYCLES - 1
        self.epoch.records.append(f"measure {label} {first} {last} {capacity}")
        return capacity

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    def check(self, first_source, last_source):
        """Window over the departures of source slots first .. last."""
        delay = model.XBAR_DELAY_SLOTS
        first = max(first_source + delay, 0) * model.SLOT_CYCLES
        last = (last_source + delay) * model.SLOT_CYCLES + model.SLOT_CYCLES - 1
        self.epoch.windows.append((first, last))

    def check_cycles(self, first, last):
        self.epoch.windows.append((first, last))

# ============================================================================
# Sanity checks on the written files
# ============================================================================


def _number(token):
    return int(token, 0)


def _read_stim(stim_path):
    epochs = []
    with open(stim_path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words:
                continue
            if words[0] == "config":
                sizes = model.Sizes(*map(int, words[1:]))
            elif words[0] == "epoch":
                epochs.append({"links": {}, "cells": {}, "beats": {}, "apb": []})
            elif words[0] == "link":
                epochs[-1]["links"][int(words[1])] = int(words[2])
            elif words[0] in ("cell", "junk", "becell"):
                epochs[-1].setdefault("lines", []).append(words)
            elif words[0] == "apb":
                epochs[-1]["apb"].append(words)
    return sizes, epochs


def _calendars(sizes, apb):
    """Switches rebuilt from the accepted register writes alone.

    An accepted START fills the shadow with the calendar that the schedule
    model computes from the accepted DEMAND writes, and an accepted ABORT of
    a started run leaves the shadow unknown.
    """
    cal_data = [0] * 32
    banks = [dict(), dict()]
    shadow = 0
    switch_frame = 0
    switches = []
    demand = np.zeros(32 * 32, dtype=np.int64)
    ports = sizes.ports
    started = False
    for words in apb:
        if words[2] != "W" or words[6] != "ok":
            continue
        address, data = _number(words[3]), _number(words[4])
        if model.REG_DEMAND <= address < model.REG_DEMAND + 4 * demand.size:
            demand[(address - model.REG_DEMAND) // 4] = data & 0x3FF
        elif address == model.REG_ENGINE_CTRL and data & model.ENGINE_START:
            result = schedule.run(demand.reshape(32, 32)[:ports, :ports], sizes.slots,
                                  sizes.control)
            if result.status == schedule.STATUS_OK:
                rows = result.calendar.row_bytes()
                for row in sizes.data_rows():
                    banks[shadow][row] = [int(v) for v in rows[row]]
                started = True
        elif address == model.REG_ENGINE_CTRL and data & model.ENGINE_ABORT and started:
            banks[shadow] = dict()
            started = False
        elif model.REG_CAL_DATA <= address < model.REG_CAL_DATA + 32:
            for byte in range(4):
                cal_data[address - model.REG_CAL_DATA + byte] = data >> 8 * byte & 0x9F
        elif address == model.REG_CAL_ACCESS and data & model.CAL_WRITE:
            banks[shadow][data & 0x3FF] = list(cal_data[:sizes.ports])
        elif address == model.REG_SWITCH_FRAME:
            switch_frame = data & 0xFFFF
        elif address == model.REG_SWITCH_CTRL and data == model.SWITCH_ARM:
            boundary = (switch_frame + 1) % model.FRAME_MODULUS * sizes.slots
            switches.append((boundary, dict(banks[shadow])))
            shadow = 1 - shadow
            started = False
    return switches


def audit(stim_path, exp_path):
    """Re-read both files and check the properties every case must have.

    Data records are also checked against the calendars rebuilt from the
    accepted APB writes, which is independent of the model's own state.
    """
    problems = []
    sizes, epochs = _read_stim(stim_path)
    positions = sizes.positions
    for epoch in epochs:
        for words in epoch.get("lines", []):
            port, cycle = int(words[1]), int(words[2])
            delay = epoch["links"].get(port, 0)
            used = epoch["beats"].setdefault(port, set())
            if words[0] == "junk":
                pins = list(range(cycle + delay, cycle + delay + int(words[3])))
            elif words[0] == "becell":
                gap, length = model.gap_shape(words[5])
                pins = [cycle + delay + b + (length if gap and b >= gap else 0)
                        for b in range(sizes.beats)]
            else:
                gap, length = model.gap_shape(words[11])
                pins = [cycle + delay + b + (length if gap and b >= gap else 0)
                        for b in range(sizes.beats)]
                key = (port, int(words[6]), int(words[7]), _number(words[5]))
                epoch["cells"].setdefault(key, []).append(pins[0])
            if used.intersection(pins):
                problems.append(f"overlapping beats on link {port} near {pins[0]}")
            used.update(pins)
        epoch["switches"] = _calendars(sizes, epoch["apb"])

    data = 0
    epoch_index = -1
    windows = []
    seen = {}

    def close_epoch():
        for first, last in windows:
            for start in range(first + (-first % 8), last + 1, 8):
                for port in range(sizes.ports):
                    if seen.get((port, start), 0) != 1:
                        problems.append(f"epoch {epoch_index}: slot {start} of port "
                                        f"{port} has {seen.get((port, start), 0)} records")

    with open(exp_path) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if not words or words[0] == "config":
                continue
            if words[0] == "epoch":
                if epoch_index >= 0:
                    close_epoch()
                epoch_index += 1
                windows = []
                seen = {}
                continue
            if words[0] == "window":
                windows.append((int(words[1]), int(words[2])))
                continue
            port, cycle = int(words[1]), int(words[2])
            if cycle % 8 or not any(a <= cycle <= b for a, b in windows):
                problems.append(f"record outside a window: {line.strip()}")
            seen[(port, cycle)] = seen.get((port, cycle), 0) + 1
            if words[0] != "tx":
                continue
            frame, slot = int(words[7]), int(words[8])
            if "/" in words[5]:
                flags, known = (_number(w) for w in words[5].split("/"))
                expected = model.FLAG_FS if slot == 0 else 0
                if flags != expected & known:
                    problems.append(f"flags: {line.strip()}")
            elif _number(words[5]) & ~model.FLAG_GR \
                    != model.FLAG_CV | (model.FLAG_FS if slot == 0 else 0):
                problems.append(f"flags: {line.strip()}")
            if words[3] != "data":
                continue
            data += 1
            epoch = epochs[epoch_index]
            source_port = int(words[13])
            key = (source_port, int(words[14]), int(words[15]), _number(words[16]))
            start = cycle - model.TX_PIN_CYCLE
            if not any(0 <= a - start - model.WINDOW_OFFSET <= model.SKEW_MAX
                       for a in epoch["cells"].get(key, [])):
                problems.append(f"no cell in the window behind {line.strip()}")
            source = (int(words[14]) * sizes.slots + (int(words[15]) & (sizes.slots - 1)))
            departure = (frame * sizes.slots + slot) % positions
            if (departure - source) % positions != model.XBAR_DELAY_SLOTS:
                problems.append(f"departure is not six slots on: {line.strip()}")
            if words[6] != words[16]:
                problems.append(f"tag not copied: {line.strip()}")
            calendar = None
            for boundary, rows in epoch["switches"]:
                if model.half_range(source - boundary, positions) >= 0:
                    calendar = rows
            row = source % sizes.slots
            entry = calendar.get(row, [None] * sizes.ports)[port] if calendar else None
            if entry != 0x80 | source_port:
                problems.append(f"calendar does not reserve this: {line.strip()}")
    close_epoch()
    return data, problems


# ============================================================================
# Driver
# ============================================================================


def case_names():
    return sorted(p.stem for p in CASE_DIR.glob("*.py") if not p.stem.startswith("_"))


def load_case(name):
    path = CASE_DIR / f"{name}.py"
    spec = importlib.util.spec_from_file_location(f"eo_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def check_intent(scenario):
    for index, epoch in enumerate(scenario.epochs):
        for op in epoch.ops:
            intended = op.intended if isinstance(op, model.Access) else None
            if intended is not None and (intended & op.mask) != op.value:
                raise model.ModelError(
                    f"epoch {index}: {op.label or hex(op.addr)} at {op.cycle} reads "
                    f"{op.value:#x}, the case means {intended & op.mask:#x}")


def generate(name, size, out):
    module = load_case(name)
    sizes = model.SIZES[size]
    builder = CaseBuilder(name, sizes, module.SEED)
    module.build(builder)
    scenario = builder.scenario
    results = model.run_scenario(scenario)
    check_intent(scenario)

    stim = os.path.join(out, f"{name}.stim")
    exp = os.path.join(out, f"{name}.exp")
    model.write_stim(stim, scenario)
    model.write_exp(exp, scenario, results)
    data, problems = audit(stim, exp)
    if data == 0:
        problems.append("no reserved data cell is checked")

    counts = {k: sum(r.counts[k] for r in results)
              for k in ("data", "idle", "off", "any", "be")}
    ops = [op for e in scenario.epochs for op in e.ops if isinstance(op, model.Access)]
    errors = sum(op.resp == "err" for op in ops)
    cycles = sum(e.end_cycle for e in scenario.epochs)
    print(f"{name} ({size}): {cycles} cycles, {len(ops)} accesses ({errors} err), "
          f"data {counts['data']} idle {counts['idle']} off {counts['off']} "
          f"any {counts['any']} be {counts['be']}")
    for result in results:
        for note in result.notes:
            print(f"  note: {note}")
    for problem in problems[:20]:
        print(f"  PROBLEM: {problem}")
    return not problems


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write NAME.stim and NAME.exp for "
                                                 "every test case.")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--case", action="append", help="case name (repeatable)")
    parser.add_argument("--size", choices=sorted(model.SIZES), default="full")
    args = parser.parse_args(argv)

    os.makedirs(args.out, exist_ok=True)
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
            if not generate(name, args.size, args.out):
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
