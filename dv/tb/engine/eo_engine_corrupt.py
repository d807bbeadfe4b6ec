#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_engine_corrupt.py : one deliberate fault in a copy of engine vectors
# ----------------------------------------------------------------------------

import argparse
import os
import shutil
import sys

SUFFIXES = (".demand.hex", ".cal.hex", ".perm.hex", ".sum.txt", ".steps.txt")

# Row 633 is spread index 1, so the fault sits in the first permutation
FAULT_ROW = 633


def read_lines(path):
    with open(path) as handle:
        return handle.read().splitlines()


def write_lines(path, lines):
    with open(path, "w") as handle:
        handle.writelines(line + "\n" for line in lines)


def flip_digit(line, position, mask):
    value = int(line[position], 16) ^ mask
    return line[:position] + f"{value:X}" + line[position + 1:]


def corrupt(prefix, fault):
    if fault in ("reserved_bit", "select_bit"):
        path = prefix + ".cal.hex"
        lines = read_lines(path)
        row = FAULT_ROW if len(lines) > FAULT_ROW else 1
        # Output 0 is the last byte of the line
        if fault == "reserved_bit":
            lines[row] = flip_digit(lines[row], len(lines[row]) - 2, 0x8)
        else:
            lines[row] = flip_digit(lines[row], len(lines[row]) - 1, 0x1)
        write_lines(path, lines)
    elif fault == "perm_count":
        # The stream gains a copy of its last line so the files stay consistent
        stream = read_lines(prefix + ".perm.hex")
        write_lines(prefix + ".perm.hex", stream + stream[-1:])
        summary = read_lines(prefix + ".sum.txt")
        summary[0] = f"perm_count {int(summary[0].split()[1]) + 1}"
        write_lines(prefix + ".sum.txt", summary)
        steps = read_lines(prefix + ".steps.txt")
        write_lines(prefix + ".steps.txt", steps + steps[-1:])
    elif fault == "step_cycles":
        # One cycle less up to the first row and every permutation step end
        lines = []
        for line in read_lines(prefix + ".steps.txt"):
            name, *values = line.split()
            if name in ("first_row", "end"):
                line = f"{name} {int(values[0]) - 1}"
            lines.append(line)
        write_lines(prefix + ".steps.txt", lines)
    elif fault == "error_index":
        summary = read_lines(prefix + ".sum.txt")
        summary[2] = f"error_index {int(summary[2].split()[1]) + 1}"
        write_lines(prefix + ".sum.txt", summary)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Copies a vector set and plants one fault.")
    parser.add_argument("--source", required=True, help="prefix of the good vector set")
    parser.add_argument("--out", required=True, help="prefix of the corrupted copy")
    parser.add_argument("--fault", required=True,
                        choices=("reserved_bit", "select_bit", "perm_count", "step_cycles",
                                 "error_index"))
    args = parser.parse_args(argv)

    directory = os.path.dirname(args.out)
    if directory:
        os.makedirs(directory, exist_ok=True)
    for suffix in SUFFIXES:
        if os.path.exists(args.source + suffix):
            shutil.copyfile(args.source + suffix, args.out + suffix)
    corrupt(args.out, args.fault)
    print(f"{args.out}: {args.fault} planted in a copy of {args.source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
