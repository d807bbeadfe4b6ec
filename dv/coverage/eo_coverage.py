#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_coverage.py : merged RTL line, branch and cover point figures
# ----------------------------------------------------------------------------
"""Merge the coverage files of the runs and report the RTL figures.

Every run log must have its coverage file next to it (LOG with .dat for
.log). The files are merged with verilator_coverage, and the merged file is
read here because the simulator's own get_coverage() returns 0.

Lines are the source lines of the line and branch points of rtl/, bound
checkers excepted. A line is hit when any point on it is hit. Branches are
every point but a plain block: if, else and else-if arms, case items and
both arms of a conditional operator. Cover points are the cover properties,
which sit in the checkers and are reported apart.
"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

SEPARATOR = re.compile("\x01")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path):
    """(fields, count) of every point of a verilator_coverage data file."""
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = POINT.match(text)
        if not match:
            raise SystemExit(f"coverage: unparsed line {number} of {path}: {text[:80]}")
        fields = {}
        for item in SEPARATOR.split(match.group(1)):
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def source_lines(text):
    """Line numbers of an S field such as 4,7 or 12-15."""
    lines = set()
    for item in text.split(","):
        if "-" in item:
            low, high = item.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif item:
            lines.add(int(item))
    return lines


def in_scope(name):
    path = Path(name)
    return path.parts[:1] == ("rtl",) and not path.stem.endswith("_checker")


def code_of(text):
    return " ".join(text.split("//")[0].split())


# ============================================================================
# Exclusions
# ============================================================================
# Each row names a file, the kind of point (if, else, elsif, case,
# cond_then, cond_else, block or all), the code of the line the point starts
# on, and the reason. The code finds the line, so an exclusion follows its
# line when the file is edited. An excluded point takes its branch and the
# lines only it covers out of the figures.

KINDS = ("if", "else", "elsif", "case", "cond_then", "cond_else", "block", "all")


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "file":
            continue
        if len(fields) != 4 or fields[1] not in KINDS or not fields[3].strip():
            raise SystemExit(f"coverage: {path} line {number} needs a file, a point kind "
                             f"({', '.join(KINDS)}), the code and a reason")
        exclusions.append({"file": fields[0], "kind": fields[1], "code": code_of(fields[2]),
                           "reason": fields[3], "used": 0})
    return exclusions


def excluded(fields, exclusions, sources):
    """True when an exclusion matches the point, which is then marked used."""
    name = fields.get("f", "")
    for exclusion in exclusions:
        if exclusion["file"] != name or exclusion["kind"] not in ("all", fields.get("o")):
            continue
        if name not in sources:
            sources[name] = Path(name).read_text().splitlines() if Path(name).exists() else []
        lines = sources[name]
        line = int(fields["l"])
        if line <= len(lines) and code_of(lines[line - 1]) == exclusion["code"]:
            exclusion["used"] += 1
            return True
    return False


# ============================================================================
# Figures
# ============================================================================


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("logs", nargs="+", type=Path)
    args = parser.parse_args()

    # Data files of every run
    missing = [log for log in args.logs if not log.with_suffix(".dat").exists()]
    for log in missing:
        print(f"FAIL coverage: no coverage file for {log}")
    data = [log.with_suffix(".dat") for log in args.logs if log not in missing]
    if not data:
        print("0 passed, 2 failed")
        return 1

    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                   check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    points = parse_points(merged)

    # Line and branch points of the RTL. Points of the same line and column
    # come once per parameter set and are added up.
    exclusions = read_exclusions(args.exclusions)
    sources = {}
    lines = defaultdict(int)
    branches = defaultdict(int)
    cover_count = defaultdict(int)
    skipped = set()
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user":
            cover_count[(name, int(fields["l"]), fields.get("o", ""))] += count
            continue
        if not in_scope(name) or kind not in ("line", "branch"):
            continue
        if excluded(fields, exclusions, sources):
            skipped.add((name, int(fields["l"]), fields.get("o")))
            continue
        for line in source_lines(fields.get("S", fields["l"])):
            lines[(name, line)] = max(lines[(name, line)], count)
        if fields.get("o") != "block":
            key = (name, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[key] += count
    stale = [e for e in exclusions if not e["used"]]

    # Per file table
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _line), count in lines.items():
        per_file[name][0] += count > 0
        per_file[name][1] += 1
    for (name, *_rest), count in branches.items():
        per_file[name][2] += count > 0
        per_file[name][3] += 1

    report = ["file                              lines           branches"]
    for name in sorted(per_file):
        hit, total, branch_hit, branch_total = per_file[name]
        report.append(f"{name:33s} {hit:5d}/{total:<5d} {percent(hit, total):5.1f} %  "
                      f"{branch_hit:5d}/{branch_total:<5d} {percent(branch_hit, branch_total):5.1f} %")
    missed = [f"{name}:{line} line" for (name, line), count in sorted(lines.items()) if not count]
    missed += [f"{name}:{line} {kind} (column {column})"
               for (name, line, column, kind), count in sorted(branches.items()) if not count]
    covers = [f"{name}:{line} {'hit' if count else 'missed'}"
              for (name, line, _kind), count in sorted(cover_count.items())]

    (args.out / "summary.txt").write_text("\n".join(report) + "\n")
    (args.out / "missed.txt").write_text("\n".join(missed) + "\n")
    (args.out / "covers.txt").write_text("\n".join(covers) + "\n")
    print("\n".join(report))

    # Verdict
    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    cover_hit = sum(count > 0 for count in cover_count.values())
    line_share = percent(line_hit, len(lines))
    branch_share = percent(branch_hit, len(branches))
    for exclusion in stale:
        print(f"FAIL coverage: exclusion matches no line: {exclusion['file']} "
              f"'{exclusion['code']}'")
    print(f"cover points: {cover_hit} of {len(cover_count)} hit, misses in {args.out}/covers.txt")
    print(f"missed lines and branches in {args.out}/missed.txt, "
          f"annotated sources in {args.out}/annotated")
    print(f"coverage: lines {line_share:.1f} % ({line_hit} of {len(lines)}), branches "
          f"{branch_share:.1f} % ({branch_hit} of {len(branches)}), target {args.target:g} %, "
          f"{len(skipped)} points excluded, {len(data)} runs")
    passed = [line_share >= args.target, branch_share >= args.target]
    failed = passed.count(False) + (1 if missing or stale else 0)
    print(f"{passed.count(True)} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
