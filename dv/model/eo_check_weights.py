#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_check_weights.py : independent sum-back check of engine vectors
# ----------------------------------------------------------------------------

import argparse
import sys

import numpy as np

PORTS = 32
FRAME_SLOTS = 1024
CONTROL_PERIOD = 64
CAPACITY = FRAME_SLOTS - FRAME_SLOTS // CONTROL_PERIOD
PERMUTATION_BOUND = 592


# ============================================================================
# Readers
# ============================================================================


def read_lines(path):
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle if line.strip()]


def read_demand(path):
    values = np.array([int(line, 16) for line in read_lines(path)], dtype=np.int64)
    if values.size != PORTS * PORTS:
        raise ValueError(f"{path}: {values.size} entries")
    return values.reshape(PORTS, PORTS)


def read_stream(path):
    weights, selects, counts = [], [], []
    for number, line in enumerate(read_lines(path)):
        fields = line.split(" ")
        if len(fields) != 1 + 2 * PORTS:
            raise ValueError(f"{path}:{number + 1}: {len(fields)} fields")
        weights.append(int(fields[0], 16))
        # Output 31 comes first on the line
        selects.append([int(f, 16) for f in fields[1:1 + PORTS]][::-1])
        counts.append([int(f, 16) for f in fields[1 + PORTS:]][::-1])
    shape = (len(weights), PORTS)
    return (np.array(weights, dtype=np.int64),
            np.array(selects, dtype=np.int64).reshape(shape),
            np.array(counts, dtype=np.int64).reshape(shape))


def read_calendar(path):
    lines = read_lines(path)
    if len(lines) != FRAME_SLOTS or any(len(line) != 2 * PORTS for line in lines):
        raise ValueError(f"{path}: calendar must be {FRAME_SLOTS} lines of 64 digits")
    raw = np.frombuffer(bytes.fromhex("".join(lines)), dtype=np.uint8)
    return raw.reshape(FRAME_SLOTS, PORTS)[:, ::-1]


def read_summary(path):
    fields = dict(line.split(" ", 1) for line in read_lines(path))
    return int(fields["perm_count"]), fields["status"], int(fields["error_index"])


# ============================================================================
# Expected values
# ============================================================================


def north_west(demand):
    """North-west stuffing as overlaps of cumulative row and column deficits.

    Filling row-major with min(row deficit, column deficit) gives pair (i, j)
    the overlap of row i's deficit interval with column j's on one axis.
    """
    row_end = np.cumsum(CAPACITY - demand.sum(axis=1))
    column_end = np.cumsum(CAPACITY - demand.sum(axis=0))
    row_start = row_end - (CAPACITY - demand.sum(axis=1))
    column_start = column_end - (CAPACITY - demand.sum(axis=0))
    low = np.maximum(row_start[:, None], column_start[None, :])
    high = np.minimum(row_end[:, None], column_end[None, :])
    return demand + np.maximum(high - low, 0)


def first_over(demand):
    over_rows = np.flatnonzero(demand.sum(axis=1) > CAPACITY)
    if over_rows.size:
        return int(over_rows[0])
    over_columns = np.flatnonzero(demand.sum(axis=0) > CAPACITY)
    if over_columns.size:
        return 32 + int(over_columns[0])
    return None


# ============================================================================
# Check of one vector set
# ============================================================================


def check_prefix(prefix):
    faults = []
    demand = read_demand(prefix + ".demand.hex")
    perm_count, status, error_index = read_summary(prefix + ".sum.txt")
    weights, selects, counts = read_stream(prefix + ".perm.hex")
    expected_error = first_over(demand)

    if expected_error is not None:
        if status != "demand_error" or error_index != expected_error:
            faults.append(f"expected demand_error {expected_error}, "
                          f"summary says {status} {error_index}")
        if weights.size or perm_count:
            faults.append("permutations listed for a rejected demand")
        return faults
    if status != "ok":
        return [f"legal demand ended in {status}"]

    if perm_count != weights.size:
        faults.append(f"perm_count {perm_count}, stream has {weights.size} lines")
    if perm_count > PERMUTATION_BOUND:
        faults.append(f"{perm_count} permutations exceed the bound")
    if weights.sum() != CAPACITY:
        faults.append(f"weights sum to {weights.sum()}")
    if (weights <= 0).any():
        faults.append("a weight is zero")
    elif (weights & (weights - 1)).any():
        faults.append("a weight is not a power of two")
    if (np.diff(weights) > 0).any():
        faults.append("a weight exceeds the one before it")
    if (counts < 0).any() or (counts > weights[:, None]).any():
        faults.append("a reserved count exceeds its weight")
    if not (np.sort(selects, axis=1) == np.arange(PORTS)).all():
        faults.append("a select list is not a permutation")
        return faults

    # Sum back: D = sum of w P, R = sum of reserved counts
    outputs = np.broadcast_to(np.arange(PORTS), selects.shape)
    total = np.zeros((PORTS, PORTS), dtype=np.int64)
    real = np.zeros((PORTS, PORTS), dtype=np.int64)
    np.add.at(total, (selects, outputs), np.broadcast_to(weights[:, None], selects.shape))
    np.add.at(real, (selects, outputs), counts)
    stuffed = north_west(demand)
    for name, got, want in (("weights", total, stuffed), ("counts", real, demand)):
        wrong = np.argwhere(got != want)
        if wrong.size:
            i, j = wrong[0]
            faults.append(f"{name} sum to {got[i, j]} at ({i}, {j}), "
                          f"expected {want[i, j]}, {len(wrong)} pairs wrong")

    # Calendar: control rows empty, data rows permutations, reservations = R
    calendar = read_calendar(prefix + ".cal.hex")
    control = np.arange(FRAME_SLOTS) % CONTROL_PERIOD == 0
    if calendar[control].any():
        faults.append("a control row is not zero")
    if (calendar & 0x60).any():
        faults.append("bits 6:5 are set")
    calendar_selects = (calendar & 0x1F).astype(np.int64)
    if not (np.sort(calendar_selects[~control], axis=1) == np.arange(PORTS)).all():
        faults.append("a data row is not a permutation")
    reserved = (calendar & 0x80) != 0
    booked = np.zeros((PORTS, PORTS), dtype=np.int64)
    slot_index, output_index = np.nonzero(reserved)
    np.add.at(booked, (calendar_selects[slot_index, output_index], output_index), 1)
    if not np.array_equal(booked, demand):
        faults.append(f"calendar reserves {int(np.abs(booked - demand).sum())} "
                      "slots off the demand")
    return faults


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Check that permutation weights sum back to the stuffed "
                    "matrix and reserved counts to the demand.")
    parser.add_argument("prefixes", nargs="+",
                        help="vector prefix: PREFIX.demand.hex, .perm.hex, "
                             ".sum.txt and .cal.hex")
    args = parser.parse_args(argv)

    failed = 0
    for prefix in args.prefixes:
        try:
            faults = check_prefix(prefix)
        except (OSError, ValueError, KeyError) as error:
            faults = [f"unreadable: {error}"]
        print(f"{'PASS' if not faults else 'FAIL'}  {prefix}")
        for fault in faults:
            print(f"      {fault}")
        failed += bool(faults)
    print(f"{len(args.prefixes) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
