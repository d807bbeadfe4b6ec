#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_schedule_model.py : schedule engine and slot spreader reference model
# ----------------------------------------------------------------------------

import argparse
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

# ============================================================================
# Sizes
# ============================================================================

PORTS = 32
FRAME_SLOTS = 1024
CONTROL_PERIOD = 64
CAPACITY = FRAME_SLOTS - FRAME_SLOTS // CONTROL_PERIOD
DEMAND_MAX = (1 << 10) - 1

# First entries of SPREAD as listed in the specification
SPREAD_HEAD = [1023, 511, 767, 255, 895, 383, 639, 127]

STATUS_OK = "ok"
STATUS_DEMAND_ERROR = "demand_error"
STATUS_INTERNAL_ERROR = "internal_error"

# Error index: bit 5 set names a column, clear names a row
ERROR_COLUMN_FLAG = 32


def permutation_bound(ports=PORTS, capacity=CAPACITY):
    """Most permutations a legal demand can produce.

    A level ends only when its support has no perfect matching, and by Hall's
    condition that needs a line sum left of at most k (N + 1 - k) (2^b - 1).
    """
    hall = max(k * (ports + 1 - k) for k in range(1, ports + 1))
    top = top_level(capacity)
    left = [min(capacity, hall * ((1 << level) - 1)) for level in range(top + 1)]
    left.append(capacity)
    # Sum of (left[b + 1] - left[b]) / 2^b, scaled by 2^top to stay exact
    scaled = sum((left[level + 1] - left[level]) << (top - level) for level in range(top + 1))
    return scaled >> top


# ============================================================================
# Results
# ============================================================================


@dataclass(frozen=True)
class DemandError:
    axis: str
    index: int
    total: int

    @property
    def code(self):
        return self.index + (ERROR_COLUMN_FLAG if self.axis == "column" else 0)


class InternalError(Exception):
    def __init__(self, row, perm_count):
        super().__init__(f"no augmenting path from row {row} "
                         f"in permutation {perm_count}")
        self.row = row
        self.perm_count = perm_count


@dataclass
class Calendar:
    select: np.ndarray
    reserved: np.ndarray

    def row_bytes(self):
        return (self.reserved.astype(np.uint8) << 7) | self.select.astype(np.uint8)


# ============================================================================
# Demand check
# ============================================================================


def check(demand, capacity=CAPACITY):
    demand = np.asarray(demand, dtype=np.int64)
    row_sums = demand.sum(axis=1)
    column_sums = demand.sum(axis=0)
    for axis, sums in (("row", row_sums), ("column", column_sums)):
        over = np.flatnonzero(sums > capacity)
        if over.size:
            index = int(over[0])
            return DemandError(axis, index, int(sums[index]))
    return None


# ============================================================================
# Stuffing
# ============================================================================


def stuff(demand, capacity=CAPACITY):
    demand = np.asarray(demand, dtype=np.int64)
    ports = demand.shape[0]
    row_deficit = (capacity - demand.sum(axis=1)).tolist()
    column_deficit = (capacity - demand.sum(axis=0)).tolist()
    if min(row_deficit) < 0 or min(column_deficit) < 0:
        raise ValueError("demand fails the check, cannot stuff")
    stuffed = demand.copy()
    for i in range(ports):
        for j in range(ports):
            fill = min(row_deficit[i], column_deficit[j])
            if fill:
                stuffed[i, j] += fill
                row_deficit[i] -= fill
                column_deficit[j] -= fill
    return stuffed


# ============================================================================
# Decomposition
# ============================================================================


def _bits(mask):
    while mask:
        low = mask & -mask
        yield low.bit_length() - 1
        mask ^= low


def top_level(capacity=CAPACITY):
    return capacity.bit_length() - 1


def block_level(real):
    """Level of the aligned block a pair asks for, floor(log2 R), or -1."""
    return int(real).bit_length() - 1


def tree_latency(ports=PORTS):
    """Pipeline stages of an N-input compare tree, two tree levels a cycle."""
    return ((ports - 1).bit_length() + 1) // 2


def pass_cycles(ports=PORTS):
    """Cycles of the demand check and stuffing passes together."""
    return 2 * ports * ports + 8


@dataclass
class Work:
    searches: int = 0
    search_layers: int = 0
    walk_steps: int = 0
    units: int = 0
    level_starts: int = 0
    found_layers: int = 0
    failed_layers: int = 0
    search_ends: int = 0
    first_unit: "Work" = None
    unit_ends: list = field(default_factory=list)

    def cycles(self, ports=PORTS):
        # Cycle costs assumed for the engine steps, as in the specification
        latency = tree_latency(ports)
        return (self.searches * (latency + 2) + self.search_layers * (latency + 2)
                + self.walk_steps + self.units * (latency + 7)
                + self.level_starts * (ports + 1))

    def steps(self, ports=PORTS):
        """Count and cycles of every step kind, at the RTL cost of each step."""
        latency = tree_latency(ports)
        return [
            ("level_start", self.level_starts, ports + 1),
            ("search_start", self.searches, 1),
            ("search_layer", self.found_layers, latency + 1),
            ("failed_layer", self.failed_layers, 1),
            ("search_end", self.search_ends, latency),
            ("walk_step", self.walk_steps, 1),
            ("permutation", self.units, 3),
        ]

    def exact_cycles(self, ports=PORTS):
        return sum(count * cost for _, count, cost in self.steps(ports))


class _Matcher:
    def __init__(self, stuffed, demand=None, work=None):
        self.ports = len(stuffed)
        self.residual = [list(map(int, row)) for row in stuffed]
        if demand is None:
            demand = np.zeros_like(stuffed)
        self.demand = [list(map(int, row)) for row in demand]
        self.real_left = [list(map(int, row)) for row in demand]
        self.block = [[block_level(value) for value in row] for row in self.demand]
        self.settled = [0] * self.ports
        self.support = [0] * self.ports
        self.wanted = [0] * self.ports
        self.match_row = [-1] * self.ports
        self.match_column = [-1] * self.ports
        self.free_columns = (1 << self.ports) - 1
        self.level = 0
        self.work = work if work is not None else Work()
        self.trace = None

    def start_level(self, level):
        self.level = level
        self.work.level_starts += 1
        weight = 1 << level
        for i in range(self.ports):
            support = wanted = 0
            for j in range(self.ports):
                if self.residual[i][j] >= weight:
                    support |= 1 << j
                if self.block[i][j] >= level:
                    wanted |= 1 << j
            self.support[i] = support
            self.wanted[i] = wanted & ~self.settled[i]

    def augment(self, free_row):
        """Search from free_row and apply the cheapest path; False if none."""
        support = self.support
        wanted = self.wanted
        match_row = self.match_row
        self.work.searches += 1

        cost = {}
        parent = {}
        found = None
        frontier = [free_row]
        visited = 0
        while frontier:
            reached = 0
            for row in frontier:
                reached |= support[row]
            new_columns = reached & ~visited
            self.work.search_layers += 1
            if not new_columns:
                self.work.failed_layers += 1
                break
            self.work.found_layers += 1
            visited |= new_columns

            # Cost of freeing each frontier row from the column it holds
            offers = []
            for row in frontier:
                if row == free_row:
                    base = 0
                else:
                    held = match_row[row]
                    base = cost[held] + (wanted[row] >> held & 1)
                reach = support[row] & new_columns
                offers.append((base - 1, row, reach & wanted[row]))
                offers.append((base, row, reach & ~wanted[row]))

            # Each new column takes the cheapest offer, ties to the lower row
            open_columns = new_columns
            level_best = None
            for key, row, columns in sorted(offers):
                columns &= open_columns
                if not columns:
                    continue
                open_columns &= ~columns
                for column in _bits(columns):
                    cost[column] = key
                    parent[column] = row
                free = columns & self.free_columns
                if free and (level_best is None or key == level_best[0]):
                    low = (free & -free).bit_length() - 1
                    if level_best is None or low < level_best[1]:
                        level_best = (key, low)
            if level_best:
                found = level_best
                break

            frontier = [self.match_column[j] for j in _bits(new_columns & ~self.free_columns)]

        if found is None:
            if self.trace is not None:
                self.trace.append(f"level {self.level} row {free_row} fails")
            return False

        # Walk back with the matching as it stood when the search ended
        self.work.search_ends += 1
        path = []
        column = found[1]
        while True:
            row = parent[column]
            path.append((row, column))
            self.work.walk_steps += 1
            if row == free_row:
                break
            column = match_row[row]
        for row, column in path:
            match_row[row] = column
            self.match_column[column] = row
        self.free_columns &= ~(1 << found[1])
        if self.trace is not None:
            pairs = " ".join(f"{row}:{column}" for row, column in reversed(path))
            self.trace.append(f"level {self.level} row {free_row} end {found[1]} "
                              f"cost {found[0]} path {pairs}")
        return True


def decompose(stuffed, demand, capacity=CAPACITY, work=None, trace=None):
    """Return the permutation stream as (perm, weight, reserved counts).

    perm[j] is the input matched to output j and counts[j] the slots that
    output j reserves among the weight rows of the permutation. A trace list
    receives one line per search and per permutation.
    """
    matcher = _Matcher(np.asarray(stuffed, dtype=np.int64),
                       np.asarray(demand, dtype=np.int64), work)
    matcher.trace = trace
    ports = matcher.ports
    residual = matcher.residual
    real_left = matcher.real_left
    bound = permutation_bound(ports, capacity)
    stream = []
    remaining = capacity
    matcher.start_level(top_level(capacity))
    while remaining > 0:
        if len(stream) >= bound:
            raise RuntimeError(f"more than {bound} permutations")

        # A failed search ends the level and is repeated one level down
        row = 0
        while row < ports:
            if matcher.match_row[row] < 0 and not matcher.augment(row):
                if matcher.level == 0:
                    raise InternalError(row, len(stream))
                matcher.start_level(matcher.level - 1)
                continue
            row += 1

        level = matcher.level
        weight = 1 << level
        perm = list(matcher.match_column)
        counts = [min(weight, real_left[perm[j]][j]) for j in range(ports)]

        for j in range(ports):
            i = perm[j]
            residual[i][j] -= weight
            real_left[i][j] -= counts[j]
            if matcher.block[i][j] <= level:
                matcher.settled[i] |= 1 << j
                matcher.wanted[i] &= ~(1 << j)
            if residual[i][j] < weight:
                matcher.support[i] &= ~(1 << j)
                matcher.match_row[i] = -1
                matcher.match_column[j] = -1
                matcher.free_columns |= 1 << j
        matcher.work.units += 1
        matcher.work.unit_ends.append(matcher.work.exact_cycles(ports))
        if matcher.work.units == 1:
            matcher.work.first_unit = replace(matcher.work, unit_ends=[])
        if trace is not None:
            trace.append(f"permutation {len(stream)} weight {weight}")
        stream.append((perm, weight, counts))
        remaining -= weight
    return stream


# ============================================================================
# Spread table and spreader
# ============================================================================


def data_slots(frame_slots=FRAME_SLOTS, control_period=CONTROL_PERIOD):
    slots = np.arange(frame_slots)
    return slots[slots % control_period != 0]


def spread_table(frame_slots=FRAME_SLOTS, control_period=CONTROL_PERIOD):
    """SPREAD[n] = frame_slots - 1 - (n with its index bits reversed)."""
    width = frame_slots.bit_length() - 1
    capacity = frame_slots - frame_slots // control_period
    table = np.zeros(capacity, dtype=np.int64)
    for n in range(capacity):
        reversed_n = int(format(n, f"0{width}b")[::-1], 2)
        table[n] = frame_slots - 1 - reversed_n
    return table


_SPREAD = spread_table()


def spread(stream, frame_slots=FRAME_SLOTS, control_period=CONTROL_PERIOD):
    table = (_SPREAD if (frame_slots, control_period) ==
             (FRAME_SLOTS, CONTROL_PERIOD)
             else spread_table(frame_slots, control_period))
    ports = len(stream[0][0])
    perms = np.array([perm for perm, _, _ in stream], dtype=np.int64)
    weights = np.array([weight for _, weight, _ in stream], dtype=np.int64)
    counts = np.array([c for _, _, c in stream], dtype=np.int64)
    if weights.sum() != table.size:
        raise ValueError(f"weights sum to {weights.sum()}, not {table.size}")

    owner = np.repeat(np.arange(len(stream)), weights)
    start = np.cumsum(weights) - weights
    offset = np.arange(table.size) - start[owner]

    select = np.zeros((frame_slots, ports), dtype=np.uint8)
    reserved = np.zeros((frame_slots, ports), dtype=bool)
    select[table] = perms[owner]
    reserved[table] = offset[:, None] < counts[owner]
    return Calendar(select, reserved)


# ============================================================================
# Whole run
# ============================================================================


@dataclass
class Result:
    demand: np.ndarray
    status: str
    error_index: int = 0
    stuffed: np.ndarray = None
    stream: list = None
    calendar: Calendar = None
    work: Work = None

    @property
    def perm_count(self):
        return len(self.stream) if self.stream else 0


def run(demand, frame_slots=FRAME_SLOTS, control_period=CONTROL_PERIOD):
    demand = np.asarray(demand, dtype=np.int64)
    capacity = frame_slots - frame_slots // control_period
    error = check(demand, capacity)
    if error:
        return Result(demand, STATUS_DEMAND_ERROR, error.code)
    stuffed = stuff(demand, capacity)
    work = Work()
    try:
        stream = decompose(stuffed, demand, capacity, work=work)
    except InternalError as fault:
        return Result(demand, STATUS_INTERNAL_ERROR, fault.row, stuffed)
    return Result(demand, STATUS_OK, 0, stuffed, stream,
                  spread(stream, frame_slots, control_period), work)


def cycle_bound(demand, frame_slots=FRAME_SLOTS, control_period=CONTROL_PERIOD):
    """Most cycles from the start to the last shadow write of a legal demand.

    The step estimate is never below the cycles the engine spends, and the
    check and stuffing passes take 2 N^2 + 8. Each shadow row adds its write
    and at most seven cycles of waiting for its bank.
    """
    demand = np.asarray(demand, dtype=np.int64)
    ports = len(demand)
    capacity = frame_slots - frame_slots // control_period
    work = Work()
    decompose(stuff(demand, capacity), demand, capacity, work=work)
    return 2 * ports * ports + 8 + work.cycles(ports) + 8 * capacity


# ============================================================================
# Demand sources
# ============================================================================


def random_full_demand(seed, ports=PORTS, capacity=CAPACITY):
    """Random full demand: every pair at least 1, every line at most capacity."""
    rng = np.random.default_rng(seed)
    share = capacity - ports
    weights = rng.integers(1, 1024, size=(ports, ports), dtype=np.int64)
    rows = weights * share // weights.sum(axis=1, keepdims=True)
    columns = np.maximum(rows.sum(axis=0), share)
    return 1 + rows * share // columns


def _sparse(seed, count, ports=PORTS, high=20):
    rng = np.random.default_rng(seed)
    demand = np.zeros((ports, ports), dtype=np.int64)
    flat = rng.choice(ports * ports, size=count, replace=False)
    demand.flat[flat] = rng.integers(1, high, size=count)
    return demand


def directed_case(name):
    ports = PORTS
    if name == "zero":
        return np.zeros((ports, ports), dtype=np.int64)
    if name == "single_perm":
        demand = np.zeros((ports, ports), dtype=np.int64)
        demand[np.arange(ports), (np.arange(ports) * 7 + 3) % ports] = CAPACITY
        return demand
    if name == "full_port":
        demand = _sparse(11, 60)
        demand[5, :] = 0
        demand[:, 9] = 0
        demand[5, 9] = CAPACITY
        return demand
    if name == "row_over":
        demand = _sparse(12, 80)
        demand[17, :] = 31
        demand[17, 4] = 1009 - 31 * 31
        return demand
    if name == "column_over":
        demand = _sparse(13, 80)
        demand[:, 22] = 31
        demand[6, 22] = 1009 - 31 * 31
        return demand
    raise KeyError(name)


DIRECTED_CASES = ("zero", "single_perm", "full_port", "row_over",
                  "column_over")


# ============================================================================
# Files
# ============================================================================


def read_demand(path, ports=PORTS):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    if len(lines) != ports * ports:
        raise ValueError(f"{path}: {len(lines)} lines, expected {ports * ports}")
    values = [int(line, 16) for line in lines]
    if any(len(line) != 3 for line in lines) or max(values) > DEMAND_MAX:
        raise ValueError(f"{path}: entries must be 3 hex digits up to 3FF")
    return np.array(values, dtype=np.int64).reshape(ports, ports)


def write_demand(path, demand):
    with open(path, "w") as handle:
        handle.writelines(f"{int(v):03X}\n" for v in np.ravel(demand))


def write_calendar(path, calendar):
    codes = calendar.row_bytes()[:, ::-1]
    with open(path, "w") as handle:
        for row in codes:
            handle.write(row.tobytes().hex().upper() + "\n")


def write_stream(path, stream):
    with open(path, "w") as handle:
        for perm, weight, counts in stream:
            fields = [f"{weight:03X}"]
            fields += [f"{perm[j]:02X}" for j in reversed(range(len(perm)))]
            fields += [f"{counts[j]:03X}" for j in reversed(range(len(perm)))]
            handle.write(" ".join(fields) + "\n")


def write_summary(path, result):
    with open(path, "w") as handle:
        handle.write(f"perm_count {result.perm_count}\n")
        handle.write(f"status {result.status}\n")
        handle.write(f"error_index {result.error_index}\n")


def write_steps(path, work, ports=PORTS, capacity=CAPACITY):
    """Step counts and cycles of a completed run, counted from the cycle of START.

    A step line holds the name, the count up to the first shadow row, the
    count in the run and the cycles of one step. first_row is the cycle in
    which the first row is presented to the shadow, and every end line the
    cycle in which a permutation step ends, in stream order.
    """
    passes = pass_cycles(ports)
    steps = [("passes", 1, 1, passes)]
    steps += [(name, first_count, count, cost)
              for (name, count, cost), (_, first_count, _)
              in zip(work.steps(ports), work.first_unit.steps(ports))]
    steps.append(("spread_row", 1, capacity, 1))
    with open(path, "w") as handle:
        for name, first_count, count, cost in steps:
            handle.write(f"{name} {first_count} {count} {cost}\n")
        handle.write(f"first_row {sum(count * cost for _, count, _, cost in steps)}\n")
        handle.writelines(f"end {passes + end}\n" for end in work.unit_ends)


def write_case(prefix, result, ports=None, capacity=CAPACITY):
    directory = os.path.dirname(prefix)
    if directory:
        os.makedirs(directory, exist_ok=True)
    calendar_path = prefix + ".cal.hex"
    steps_path = prefix + ".steps.txt"
    write_demand(prefix + ".demand.hex", result.demand)
    write_stream(prefix + ".perm.hex", result.stream or [])
    write_summary(prefix + ".sum.txt", result)
    # The shadow is left untouched on an error, so no calendar is expected
    if result.calendar is not None:
        write_calendar(calendar_path, result.calendar)
    elif os.path.exists(calendar_path):
        os.remove(calendar_path)
    if result.work is not None:
        write_steps(steps_path, result.work, ports or len(result.demand), capacity)
    elif os.path.exists(steps_path):
        os.remove(steps_path)


# ============================================================================
# Self-test
# ============================================================================
# Every invariant check returns a list of faults. The self-test runs each one
# on a good result and on a deliberately broken copy, so a check that cannot
# fail is itself reported.


def fault_line_sums(stuffed, capacity=CAPACITY):
    faults = []
    for axis, sums in (("row", stuffed.sum(axis=1)), ("column", stuffed.sum(axis=0))):
        for index in np.flatnonzero(sums != capacity):
            faults.append(f"{axis} {index} of D sums to {sums[index]}")
    return faults


def fault_stuff_covers(stuffed, demand):
    return [f"D < R at {tuple(map(int, p))}"
            for p in np.argwhere(stuffed < demand)]


def fault_permutations(stream, stuffed, demand):
    # Replays D' and R' to check each permutation, weight and count rule
    faults = []
    ports = stuffed.shape[0]
    outputs = np.arange(ports)
    residual = np.array(stuffed, dtype=np.int64)
    real_left = np.array(demand, dtype=np.int64)
    for k, (perm, weight, counts) in enumerate(stream):
        if sorted(perm) != list(range(ports)):
            faults.append(f"permutation {k} is not a permutation")
            continue
        left = residual[perm, outputs]
        if (left <= 0).any():
            faults.append(f"permutation {k} uses a pair outside the support")
        if weight > left.min():
            faults.append(f"permutation {k} has weight {weight} above D' {left.min()}")
        expect = np.minimum(weight, real_left[perm, outputs])
        if not np.array_equal(np.array(counts), expect):
            faults.append(f"permutation {k} reserved counts differ from min(w, R')")
        residual[perm, outputs] -= weight
        real_left[perm, outputs] -= np.array(counts)
    return faults


def fault_weights(stream, capacity=CAPACITY):
    faults = []
    weights = [weight for _, weight, _ in stream]
    for k, weight in enumerate(weights):
        if weight <= 0 or weight & (weight - 1):
            faults.append(f"permutation {k} has weight {weight}, not a power of two")
        elif k and weight > weights[k - 1]:
            faults.append(f"permutation {k} has weight {weight} after {weights[k - 1]}")
    if sum(weights) != capacity:
        faults.append(f"weights sum to {sum(weights)}")
    return faults


def fault_sum_back(stream, stuffed, demand):
    ports = stuffed.shape[0]
    total = np.zeros_like(stuffed)
    real = np.zeros_like(demand)
    for perm, weight, counts in stream:
        total[perm, np.arange(ports)] += weight
        real[perm, np.arange(ports)] += counts
    faults = [f"weights give {total[tuple(p)]} at {tuple(map(int, p))}"
              for p in np.argwhere(total != stuffed)]
    faults += [f"counts give {real[tuple(p)]} at {tuple(map(int, p))}"
               for p in np.argwhere(real != demand)]
    return faults


def fault_calendar(calendar, demand, control_period=CONTROL_PERIOD):
    faults = []
    frame_slots, ports = calendar.select.shape
    control = np.arange(frame_slots) % control_period == 0
    if calendar.select[control].any() or calendar.reserved[control].any():
        faults.append("a control row is written")
    for slot in np.flatnonzero(~control):
        if sorted(calendar.select[slot].tolist()) != list(range(ports)):
            faults.append(f"row {slot} selects are not a permutation")
    got = np.zeros_like(demand)
    rows, outputs = np.nonzero(calendar.reserved)
    np.add.at(got, (calendar.select[rows, outputs].astype(np.int64), outputs), 1)
    faults += [f"calendar reserves {got[tuple(p)]} for {tuple(map(int, p))}"
               for p in np.argwhere(got != demand)]
    return faults


def fault_spread(stream, calendar, table=None):
    # Replays the spreader one row at a time
    table = spread_table() if table is None else table
    faults = []
    index = 0
    for k, (perm, weight, counts) in enumerate(stream):
        for offset in range(weight):
            slot = table[index + offset]
            reserved = [offset < count for count in counts]
            if (calendar.select[slot].tolist() != list(perm)
                    or calendar.reserved[slot].tolist() != reserved):
                faults.append(f"row {slot} differs from permutation {k}")
        index += weight
    return faults


def fault_block_spacing(stream, calendar, demand, control_period=CONTROL_PERIOD):
    # A pair first placed at its block level or above, with at most 126
    # slots, must have no gap above 2 x C / k
    faults = []
    frame_slots, ports = calendar.select.shape
    capacity = frame_slots - frame_slots // control_period
    first_weight = {}
    for perm, weight, counts in stream:
        for j, i in enumerate(perm):
            if counts[j]:
                first_weight.setdefault((i, j), weight)
    for (i, j), weight in first_weight.items():
        k = int(demand[i][j])
        if k > 126 or weight < 1 << block_level(k):
            continue
        slots = np.flatnonzero(calendar.reserved[:, j] & (calendar.select[:, j] == i))
        gaps = np.diff(np.append(slots, slots[0] + frame_slots))
        if gaps.max() * k > 2 * capacity:
            faults.append(f"pair ({i}, {j}) with {k} slots has a gap of {gaps.max()}")
    return faults


def fault_table(table, frame_slots=FRAME_SLOTS, control_period=CONTROL_PERIOD):
    expect = data_slots(frame_slots, control_period)
    faults = []
    if not np.array_equal(np.sort(table), expect):
        faults.append("SPREAD is not a bijection onto the data slots")
    if frame_slots == FRAME_SLOTS and list(table[:8]) != SPREAD_HEAD:
        faults.append("SPREAD does not start as the specification lists")
    return faults


def _expect(name, condition, log):
    log.append((name, bool(condition)))


def selftest():
    log = []

    # Spread table
    table = spread_table()
    _expect("table: bijection onto data slots", not fault_table(table), log)
    broken = table.copy()
    broken[[5, 6]] = broken[[6, 5]]
    _expect("table: check fails on swapped entries", fault_table(broken), log)
    broken = table.copy()
    broken[900] = broken[901]
    _expect("table: check fails on a repeated slot", fault_table(broken), log)
    small = spread_table(16, 8)
    _expect("table: proof size bijection", not fault_table(small, 16, 8), log)

    # Demand check
    row_over = directed_case("row_over")
    error = check(row_over)
    _expect("check: row 17 over 1,008 is reported as index 17",
            error and error.axis == "row" and error.index == 17 and error.code == 17,
            log)
    column_over = directed_case("column_over")
    error = check(column_over)
    _expect("check: column 22 over 1,008 is reported as index 54",
            error and error.axis == "column" and error.code == 54, log)
    both = row_over.copy()
    both[:, 22] = 31
    both[6, 22] = 1009 - 31 * 31
    error = check(both)
    _expect("check: rows are checked before columns",
            error and error.axis == "row" and error.index == 17, log)
    _expect("check: a legal demand passes", check(random_full_demand(3)) is None, log)
    _expect("check: run stops on the demand error",
            run(row_over).status == STATUS_DEMAND_ERROR and run(row_over).stream is None,
            log)

    # Whole runs
    cases = {name: directed_case(name) for name in ("zero", "single_perm", "full_port")}
    cases["random_full"] = random_full_demand(1)
    cases["sparse"] = _sparse(21, 200)
    for name, demand in cases.items():
        result = run(demand)
        _expect(f"{name}: status ok", result.status == STATUS_OK, log)
        _expect(f"{name}: D lines sum to 1,008", not fault_line_sums(result.stuffed), log)
        _expect(f"{name}: D covers R", not fault_stuff_covers(result.stuffed, demand), log)
        _expect(f"{name}: permutations within the support",
                not fault_permutations(result.stream, result.stuffed, demand), log)
        _expect(f"{name}: weights and counts sum back",
                not fault_sum_back(result.stream, result.stuffed, demand), log)
        _expect(f"{name}: weights are falling powers of two",
                not fault_weights(result.stream), log)
        _expect(f"{name}: at most 592 permutations",
                result.perm_count <= permutation_bound(), log)
        _expect(f"{name}: calendar reserves exactly R",
                not fault_calendar(result.calendar, demand), log)
        _expect(f"{name}: calendar rows follow the spread rule",
                not fault_spread(result.stream, result.calendar), log)
        _expect(f"{name}: settled pairs keep their gap limit",
                not fault_block_spacing(result.stream, result.calendar, demand), log)

    # Single permutation of weight 1,008
    demand = cases["single_perm"]
    result = run(demand)
    _expect("single_perm: one permutation in weights 512 down to 16, every output full",
            [weight for _, weight, _ in result.stream] == [512, 256, 128, 64, 32, 16]
            and all(perm == result.stream[0][0] and counts == [weight] * PORTS
                    for perm, weight, counts in result.stream), log)

    # Port reserved to all 1,008 slots beside sparse ones
    demand = cases["full_port"]
    result = run(demand)
    data = np.arange(FRAME_SLOTS) % CONTROL_PERIOD != 0
    _expect("full_port: output 9 takes input 5 in every data slot",
            (result.calendar.select[data, 9] == 5).all()
            and result.calendar.reserved[data, 9].all(), log)

    # Stuffing order on a hand case
    demand = np.zeros((3, 3), dtype=np.int64)
    demand[0, 0] = 4
    demand[1, 2] = 5
    stuffed = stuff(demand, capacity=10)
    expect = np.array([[10, 0, 0], [0, 5, 5], [0, 5, 5]])
    _expect("stuff: north-west order on a 3 x 3 case",
            np.array_equal(stuffed, expect), log)

    # Decomposition rules on hand cases
    _expect("decompose: permutation bound is 592, 10 at proof size",
            permutation_bound() == 592 and permutation_bound(4, 14) == 10, log)
    _expect("decompose: parent frees the pair that is not wanted",
            _parent_case(), log)
    _expect("decompose: end column by cost, then index, at the first free layer",
            _end_column_case(), log)
    _expect("decompose: level order and wanted pairs on a 2 x 2 case",
            _level_case(), log)
    _expect("work: step counts and cycles of the 2 x 2 case", _step_case(), log)

    # Every check fails on a broken result
    result = run(random_full_demand(2))
    demand = result.demand
    bad_stuffed = result.stuffed.copy()
    bad_stuffed[0, 0] += 1
    _expect("broken: line sum check fails", fault_line_sums(bad_stuffed), log)
    bad_stuffed = result.stuffed.copy()
    bad_stuffed[3, 4] = demand[3, 4] - 1
    _expect("broken: cover check fails", fault_stuff_covers(bad_stuffed, demand), log)
    bad_stream = [(list(p), w, list(c)) for p, w, c in result.stream]
    bad_stream[7][0][1] = bad_stream[7][0][0]
    _expect("broken: permutation check fails",
            fault_permutations(bad_stream, result.stuffed, demand), log)
    off_support = result.stuffed.copy()
    perm0 = result.stream[0][0]
    off_support[perm0[0], 0] = 0
    _expect("broken: support check fails",
            fault_permutations(result.stream, off_support, demand), log)
    bad_stream = [(list(p), w, list(c)) for p, w, c in result.stream]
    bad_stream[3] = (bad_stream[3][0], bad_stream[3][1] + 1, bad_stream[3][2])
    _expect("broken: weight sum-back check fails",
            fault_sum_back(bad_stream, result.stuffed, demand), log)
    bad_stream = [(list(p), w, list(c)) for p, w, c in result.stream]
    bad_stream[3][2][5] ^= 1
    _expect("broken: count sum-back check fails",
            fault_sum_back(bad_stream, result.stuffed, demand), log)
    bad_stream = [(list(p), w, list(c)) for p, w, c in result.stream]
    bad_stream[0], bad_stream[-1] = bad_stream[-1], bad_stream[0]
    _expect("broken: weight order check fails", fault_weights(bad_stream), log)
    bad_calendar = Calendar(result.calendar.select.copy(), result.calendar.reserved.copy())
    bad_calendar.reserved[1, 0] = not bad_calendar.reserved[1, 0]
    _expect("broken: calendar count check fails", fault_calendar(bad_calendar, demand), log)
    _expect("broken: spread rule check fails",
            fault_spread(result.stream, bad_calendar), log)
    shuffled = spread_table()[::-1].copy()
    shuffled[:504] = np.sort(shuffled[:504])
    bad_calendar = Calendar(result.calendar.select.copy(), result.calendar.reserved.copy())
    bad_calendar.select[shuffled] = result.calendar.select[spread_table()]
    bad_calendar.reserved[shuffled] = result.calendar.reserved[spread_table()]
    _expect("broken: block spacing check fails on another table",
            fault_block_spacing(result.stream, bad_calendar, demand), log)
    bad_calendar = Calendar(result.calendar.select.copy(), result.calendar.reserved.copy())
    bad_calendar.select[64, 3] = 1
    _expect("broken: control row check fails", fault_calendar(bad_calendar, demand), log)
    _expect("decompose: internal error without an augmenting path",
            _internal_error_case(), log)

    failed = [name for name, passed in log if not passed]
    for name, passed in log:
        print(f"{'PASS' if passed else 'FAIL'}  {name}")
    print(f"selftest: {len(log) - len(failed)} passed, {len(failed)} failed")
    return 0 if not failed else 1


def _augment_case(stuffed, matching, free_row, demand, level=0):
    matcher = _Matcher(np.array(stuffed), np.array(demand))
    matcher.start_level(level)
    for row, column in matching:
        matcher.match_row[row] = column
        matcher.match_column[column] = row
        matcher.free_columns &= ~(1 << column)
    matcher.augment(free_row)
    return matcher.match_row


def _parent_case():
    # Rows 0 and 1 can both hand column 3 to free row 3. The one whose own
    # pair is not wanted moves.
    stuffed = [[5, 0, 0, 5],
               [0, 5, 0, 5],
               [0, 0, 10, 0],
               [5, 5, 0, 0]]
    matching = ((0, 0), (1, 1), (2, 2))
    row0_wanted = [[1, 0, 0, 0], [0, 0, 0, 0], [0] * 4, [0] * 4]
    row1_wanted = [[0, 0, 0, 0], [0, 1, 0, 0], [0] * 4, [0] * 4]
    gain = [[0] * 4, [0] * 4, [0] * 4, [1, 0, 0, 0]]
    return (_augment_case(stuffed, matching, 3, row0_wanted) == [0, 3, 2, 1]
            and _augment_case(stuffed, matching, 3, row1_wanted) == [3, 1, 2, 0]
            and _augment_case(stuffed, matching, 3, gain) == [3, 1, 2, 0])


def _end_column_case():
    # Free row 3 reaches free columns 2 and 3 at once and takes the one that
    # gains a wanted pair. Column 0 would gain one through row 0 a layer
    # later, but the search ends at the first layer with a free column.
    stuffed = [[10, 0, 0, 0],
               [0, 10, 0, 0],
               [0, 0, 5, 5],
               [0, 0, 5, 5]]
    matching = ((0, 0), (1, 1))
    plain = [[0] * 4] * 4
    gain = [[0] * 4, [0] * 4, [0] * 4, [0, 0, 0, 1]]
    later = [[5, 0, 5, 0],
             [0, 10, 0, 0],
             [0, 0, 5, 5],
             [5, 0, 0, 5]]
    later_gain = [[0] * 4, [0] * 4, [0] * 4, [1, 0, 0, 0]]
    return (_augment_case(stuffed, matching, 3, plain) == [0, 1, -1, 2]
            and _augment_case(stuffed, matching, 3, gain) == [0, 1, -1, 3]
            and _augment_case(later, matching, 3, later_gain) == [0, 1, -1, 3])


def _level_case():
    # Level 2 takes the diagonal once. At level 0 the wanted off-diagonal
    # pairs go first although column 0 is the lower free column for row 0.
    demand = np.array([[5, 1], [1, 5]])
    stream = decompose(demand, demand, capacity=6)
    return stream == [([0, 1], 4, [4, 4]), ([1, 0], 1, [1, 1]), ([0, 1], 1, [1, 1])]


def _step_case():
    # Level 2 matches the diagonal in two one-layer searches. Row 0 then
    # fails at levels 2 and 1, and levels 1 and 0 start. Level 0 takes two
    # one-layer searches for each of the last two permutations. With N = 2
    # a layer costs 2 cycles and a search end 1.
    work = Work()
    demand = np.array([[5, 1], [1, 5]])
    decompose(demand, demand, capacity=6, work=work)
    counts = {name: count for name, count, _ in work.steps(2)}
    first = {name: count for name, count, _ in work.first_unit.steps(2)}
    return (counts == {"level_start": 3, "search_start": 8, "search_layer": 6,
                       "failed_layer": 2, "search_end": 6, "walk_step": 6,
                       "permutation": 3}
            and first == {"level_start": 1, "search_start": 2, "search_layer": 2,
                          "failed_layer": 0, "search_end": 2, "walk_step": 2,
                          "permutation": 1}
            and work.unit_ends == [16, 39, 52] and work.exact_cycles(2) == 52)


def _internal_error_case():
    stuffed = np.array([[5, 5, 0], [5, 5, 0], [5, 5, 0]])
    try:
        decompose(stuffed, np.zeros_like(stuffed), capacity=10)
    except InternalError:
        return True
    return False


# ============================================================================
# Command line
# ============================================================================


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Schedule engine reference model: writes the demand, "
                    "calendar, permutation stream and summary files.")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--seed", type=int, help="random full demand of this seed")
    source.add_argument("--demand", help="demand file (*.demand.hex)")
    source.add_argument("--case", choices=DIRECTED_CASES, help="directed demand")
    source.add_argument("--selftest", action="store_true", help="check invariants")
    parser.add_argument("--out", help="output prefix, e.g. build/seed7")
    parser.add_argument("--trace", action="store_true",
                        help="also write every search to PREFIX.trace.txt")
    args = parser.parse_args(argv)

    if args.selftest:
        return selftest()
    if not args.out:
        parser.error("--out is required")
    if args.seed is not None:
        demand = random_full_demand(args.seed)
    elif args.case:
        demand = directed_case(args.case)
    else:
        try:
            demand = read_demand(args.demand)
        except (OSError, ValueError) as error:
            print(f"error: {error}", file=sys.stderr)
            return 2
    result = run(demand)
    write_case(args.out, result)
    if args.trace and result.status != STATUS_DEMAND_ERROR:
        lines = []
        try:
            decompose(result.stuffed, demand, trace=lines)
        except InternalError:
            pass
        with open(args.out + ".trace.txt", "w") as handle:
            handle.writelines(line + "\n" for line in lines)
    print(f"{args.out}: status {result.status}, perm_count {result.perm_count}, "
          f"error_index {result.error_index}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
