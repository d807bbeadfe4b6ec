#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_draw_mutants.py : draw mutant lines and faults for a unit
# ----------------------------------------------------------------------------
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
lines and half from data lines of the unit's files, and each line's fault is
picked from the fixed operator list below. New rows are appended to the
table; existing rows are never changed.

With --share, one draw covers several units, and --count is split among
them in proportion to their lines of logic (code lines other than comments
and blank lines), largest remainder first.
"""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
NOTE = ("# Deliberate test bugs. Each row is a one-line RTL fault applied to a copy of the "
        "sources, never to the product.")

# Fixed operator list, in order: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=[\w\)\]]) < (?=[\w\(])", " <= "),
    ("gt-to-ge", r"(?<=[\w\)\]]) > (?=[\w\(])", " >= "),
    ("ge-to-gt", r"(?<=[\w\)\]]) >= (?=[\w\(])", " > "),
    ("plus-to-minus", r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    ("minus-to-plus", r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"'0\b", "'1"),
    ("drop-not", r"!(?=[\w\(])", ""),
    ("cond-invert", r"\bif \((.*)\)(?=(\s*begin)?\s*$)", r"if (!(\1))"),
]

# Elaboration-time lines and loops change the build, not the behaviour
ELABORATION = re.compile(r"begin\s*:|\$error|\$fatal|genvar|\bfor \(|assert|localparam")
CONTROL_HINT = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||\bstate\b|_state\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"typedef|assert|assume|cover|function|endfunction|end\b|begin\b|\)|\()")


def logic_lines(path):
    count = 0
    in_block_comment = False
    for text in path.read_text().splitlines():
        stripped = text.strip()
        if "/*" in stripped:
            in_block_comment = True
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped and not stripped.startswith("//"):
            count += 1
    return count


def split_count(count, sizes):
    """Shares of count in proportion to sizes, by largest remainder."""
    total = sum(sizes.values())
    exact = {unit: count * size / total for unit, size in sizes.items()}
    shares = {unit: int(value) for unit, value in exact.items()}
    order = sorted(exact, key=lambda unit: (shares[unit] - exact[unit], unit))
    for unit in order[:count - sum(shares.values())]:
        shares[unit] += 1
    return shares


def candidates(path):
    control, data = [], []
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if "/*" in stripped:
            in_block_comment = True
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if not stripped or SKIP.match(stripped) or ELABORATION.search(stripped):
            continue
        code = text.split("//")[0]
        if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            continue
        (control if CONTROL_HINT.search(code) else data).append(number)
    return control, data


def shuf_lines(items, seed):
    source = Path("/tmp") / f"eo_mutant_random_{seed}"
    source.write_bytes(hashlib.sha256(seed.encode()).digest() * 65536)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(str(item) for item in items).encode(),
        capture_output=True,
        check=True,
    )
    source.unlink()
    return [int(line) for line in result.stdout.decode().split()]


def pick_operator(code, seed):
    applicable = [op for op in OPERATORS if re.search(op[1], code)]
    digest = int(hashlib.sha256(seed.encode()).hexdigest(), 16)
    name, pattern, replacement = applicable[digest % len(applicable)]
    return name, re.sub(pattern, replacement, code, count=1)


def draw(unit, count, files, seed):
    """(path, line) pairs of one unit, half of them control lines."""
    control, data = [], []
    for path in files:
        file_control, file_data = candidates(path)
        control += [(path, line) for line in file_control]
        data += [(path, line) for line in file_data]

    wanted_control = (count + 1) // 2
    wanted_data = count - wanted_control
    chosen = []
    for pool, wanted, kind in ((control, wanted_control, "control"), (data, wanted_data, "data")):
        order = shuf_lines(range(len(pool)), f"{seed}-{unit}-{kind}")
        chosen += [pool[index] for index in order[:wanted]]
    return chosen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="euphonia-otn")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--prefix", default="M", help="row identifier prefix")
    parser.add_argument("--share", action="append", default=[], metavar="UNIT=FILE,...",
                        help="a unit and its files, drawn in proportion to its lines of logic")
    parser.add_argument("files", nargs="*", type=Path)
    args = parser.parse_args()

    if args.share:
        if args.unit or args.files:
            parser.error("--share takes the place of --unit and the files")
        units = {}
        for share in args.share:
            unit, _, names = share.partition("=")
            units[unit] = [Path(name) for name in names.split(",") if name]
        sizes = {unit: sum(logic_lines(path) for path in files) for unit, files in units.items()}
        shares = split_count(args.count, sizes)
        for unit in units:
            print(f"{unit}: {sizes[unit]} lines of logic, {shares[unit]} rows")
        plan = [(unit, shares[unit], units[unit]) for unit in units]
    elif args.unit and args.files:
        plan = [(args.unit, args.count, args.files)]
    else:
        parser.error("give --unit and the files, or --share")

    rows = args.table.read_text().splitlines() if args.table.exists() else []
    if not rows:
        rows = [NOTE, "id\tunit\tfile\tline\toperator\told\tnew\ttest"]
    identity = re.compile(rf"^{re.escape(args.prefix)}(\d+)\t")
    next_id = max([int(match.group(1)) for match in map(identity.match, rows) if match] + [0])

    for unit, count, files in plan:
        for path, line in draw(unit, count, files, args.seed):
            text = path.read_text().splitlines()[line - 1]
            code = text.split("//")[0].rstrip()
            operator, mutated = pick_operator(code, f"{args.seed}-{path}-{line}")
            rows.append("\t".join([f"{args.prefix}{next_id + 1:02d}", unit, str(path), str(line),
                                   operator, code.strip(), mutated.strip(), "-"]))
            next_id += 1

    args.table.parent.mkdir(parents=True, exist_ok=True)
    args.table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
