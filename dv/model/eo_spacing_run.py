#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_spacing_run.py : slot spacing and permutation count over random demands
# ----------------------------------------------------------------------------

import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eo_schedule_model as model  # noqa: E402

SPACING_TARGET = 95.0
PERM_COUNT_TARGET = 994


def largest_gaps(calendar, ports=model.PORTS, frame_slots=model.FRAME_SLOTS):
    """Largest cyclic gap, in frame slots, of every reserved (input, output)."""
    slots, outputs = np.nonzero(calendar.reserved)
    inputs = calendar.select[slots, outputs].astype(np.int64)
    pair = inputs * ports + outputs
    order = np.lexsort((slots, pair))
    pair = pair[order]
    slots = slots[order]

    first = np.ones(pair.size, dtype=bool)
    first[1:] = pair[1:] != pair[:-1]
    last = np.roll(first, -1)

    # Gap to the previous slot of the same pair, and wrap into the next frame
    gap = np.empty(pair.size, dtype=np.int64)
    gap[1:] = slots[1:] - slots[:-1]
    gap[first] = slots[first] + frame_slots - slots[last]

    largest = np.zeros(ports * ports, dtype=np.int64)
    np.maximum.at(largest, pair, gap)
    return largest.reshape(ports, ports)


def measure(seed):
    demand = model.random_full_demand(seed)
    work = model.Work()
    stuffed = model.stuff(demand)
    stream = model.decompose(stuffed, demand, work=work)
    calendar = model.spread(stream)
    if model.fault_calendar(calendar, demand):
        raise RuntimeError(f"seed {seed}: calendar does not reserve the demand")
    largest = largest_gaps(calendar)
    # Miss when gap > 2 x 1,008 / k, compared in integers
    miss = largest * demand > 2 * model.CAPACITY
    return demand, largest, miss, len(stream), work.cycles()


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Target 3 (slot spacing) and target 2 (permutation count) "
                    "over random full demand matrices.")
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--last-seed", type=int, default=200)
    parser.add_argument("--jobs", type=int, default=4, help="worker processes")
    args = parser.parse_args(argv)

    ports = model.PORTS
    seeds = range(args.first_seed, args.last_seed + 1)
    misses = []
    misses_per_input = np.zeros(ports, dtype=np.int64)
    perm_counts = []
    connections = 0
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        results = pool.map(measure, seeds)
    for seed, (demand, largest, miss, perm_count, cycles) in zip(seeds, results):
        connections += int(np.count_nonzero(demand))
        misses_per_input += miss.sum(axis=1)
        perm_counts.append((seed, perm_count, int(miss.sum()), cycles))
        for i, j in np.argwhere(miss):
            k = int(demand[i, j])
            misses.append((seed, int(i), int(j), k, int(largest[i, j]),
                           2 * model.CAPACITY / k))

    print("Misses (gap above 2 x 1,008 / k)")
    print(f"{'seed':>6} {'input':>6} {'output':>6} {'k':>4} {'gap':>5} {'limit':>8}")
    for seed, i, j, k, gap, limit in misses:
        print(f"{seed:>6} {i:>6} {j:>6} {k:>4} {gap:>5} {limit:>8.2f}")
    if not misses:
        print("  none")

    print("\nMisses per input")
    for start in range(0, ports, 8):
        print("  " + "  ".join(f"{i:>2}: {misses_per_input[i]:>4}"
                               for i in range(start, start + 8)))

    print("\nPermutations per matrix")
    print(f"{'seed':>6} {'perms':>6} {'misses':>7} {'cycles':>8}")
    for seed, perm_count, miss_count, cycles in perm_counts:
        print(f"{seed:>6} {perm_count:>6} {miss_count:>7} {cycles:>8}")
    counts = [count for _, count, _, _ in perm_counts]
    cycles = [cycle for _, _, _, cycle in perm_counts]
    print(f"perm_count min {min(counts)} mean {np.mean(counts):.1f} "
          f"max {max(counts)} (target at most {PERM_COUNT_TARGET})")
    print(f"decomposition cycle estimate min {min(cycles)} max {max(cycles)}")

    clean = connections - len(misses)
    percent = 100.0 * clean / connections
    print(f"\nslot spacing: {clean} of {connections} connections over "
          f"{len(seeds)} matrices have no miss: {percent:.3f} % "
          f"(target at least {SPACING_TARGET:.0f} %)")

    checks = (percent >= SPACING_TARGET, max(counts) <= PERM_COUNT_TARGET)
    passed = sum(checks)
    print(f"targets 3 and 2 on the model: {passed} passed, {len(checks) - passed} failed")
    return 0 if all(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
