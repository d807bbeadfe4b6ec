#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_engine_proof_vectors.py : proof-size engine vectors from the model
# ----------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import eo_schedule_model as model  # noqa: E402

PORTS = 4
SLOTS = 16
CONTROL = 8
CAPACITY = SLOTS - SLOTS // CONTROL

# The files keep the production layout, so the matrices are padded to 32
FILE_PORTS = model.PORTS


def directed(name):
    demand = np.zeros((PORTS, PORTS), dtype=np.int64)
    line = [4, 4, 4, CAPACITY + 1 - 12]
    if name == "row_over":
        demand[2, :] = line
    elif name == "column_over":
        demand[:, 3] = line
    elif name == "late_abort":
        demand[:, :] = [[1, 2, 7, 1], [2, 3, 3, 3], [3, 3, 1, 3], [2, 5, 1, 4]]
    else:
        raise KeyError(name)
    return demand


def run(demand):
    error = model.check(demand, CAPACITY)
    if error:
        return model.Result(demand, model.STATUS_DEMAND_ERROR, error.code)
    stuffed = model.stuff(demand, CAPACITY)
    work = model.Work()
    try:
        stream = model.decompose(stuffed, demand, CAPACITY, work=work)
    except model.InternalError as fault:
        return model.Result(demand, model.STATUS_INTERNAL_ERROR, fault.row, stuffed)
    calendar = model.spread(stream, SLOTS, CONTROL)
    return model.Result(demand, model.STATUS_OK, 0, stuffed, stream, calendar, work)


def padded(result):
    extra = FILE_PORTS - PORTS
    demand = np.pad(result.demand, ((0, extra), (0, extra)))
    stream = None
    calendar = None
    if result.stream:
        stream = [(list(perm) + [0] * extra, weight, list(counts) + [0] * extra)
                  for perm, weight, counts in result.stream]
    if result.calendar is not None:
        calendar = model.Calendar(np.pad(result.calendar.select, ((0, 0), (0, extra))),
                                  np.pad(result.calendar.reserved, ((0, 0), (0, extra))))
    return model.Result(demand, result.status, result.error_index, None, stream, calendar,
                        result.work)


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Writes engine vector files at 4 ports, 16 slots and a control "
                    "slot every 8, in the production file layout.")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--seed", type=int, help="random full demand of this seed")
    source.add_argument("--case", choices=("row_over", "column_over", "late_abort"), help="directed demand")
    parser.add_argument("--out", required=True, help="output prefix")
    args = parser.parse_args(argv)

    if args.seed is not None:
        demand = model.random_full_demand(args.seed, PORTS, CAPACITY)
    else:
        demand = directed(args.case)
    result = run(demand)
    model.write_case(args.out, padded(result), PORTS, CAPACITY)
    print(f"{args.out}: status {result.status}, perm_count {result.perm_count}, "
          f"error_index {result.error_index}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
