#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# eo_run_mutants.py : apply each mutant to a copy and run its test
# ----------------------------------------------------------------------------
"""Run the deliberate one-line test faults of mutants.tsv.

Each mutant is applied to its own copy of the sources under BUILD/mutants and
run against the test named in its row. A mutant is killed when that test
ends in FAIL, which includes an assertion stop and the testbench's cycle
watchdog. A build error or a wall-clock timeout is reported and counts as
not killed, and only a test whose own log in the main tree ends in PASS can
kill. With --find, a row whose test is '-' is run against the candidate
tests in order and the first test that kills it is written back. A row
whose test reads 'survivor' is a known survivor and is reported, not run.
"""

import argparse
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
COPIED = ("rtl", "dv", "syn", "Makefile")

TOP_CANDIDATES = ["proof:basic", "full:basic", "full:registers", "full:drain",
                  "full:switch_last_slot", "full:switch_wrap", "full:crc_delineation",
                  "full:gap", "full:skew_limit", "full:port_reset", "full:rst_n",
                  "full:full_port"]
ENGINE_CANDIDATES = ["engine:proof_seed1", "engine:seed1", "engine:single_perm",
                     "engine:row_over", "engine:column_over", "engine:seed3_abort",
                     "engine:zero", "engine:full_port"]
ENGINE_UNITS = ("engine", "spreader")


def read_table():
    lines = TABLE.read_text().splitlines()
    notes = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if line and not line.startswith("#")]
    header = body[0].split("\t")
    return notes, header, [dict(zip(header, line.split("\t"))) for line in body[1:]]


def write_table(notes, header, rows):
    text = notes + ["\t".join(header)] + ["\t".join(row[key] for key in header) for row in rows]
    TABLE.write_text("\n".join(text) + "\n")


def log_target(test):
    kind, name = test.split(":", 1)
    if kind in ("full", "proof"):
        return f"build/results/{kind}/{name}.log"
    return f"build/engine_results/{name}.log"


def prepare(row, build):
    work = build / "mutants" / row["id"]
    source = work / "src"
    if source.exists():
        shutil.rmtree(source)
    source.mkdir(parents=True)
    for name in COPIED:
        origin = ROOT / name
        if origin.is_dir():
            shutil.copytree(origin, source / name)
        else:
            shutil.copy2(origin, source / name)
    (source / "build").mkdir()
    (source / "build" / "cases").symlink_to((build / "cases").resolve())

    # Edits above the line may move it, so a line that has moved is found by
    # its text, and only a line that is gone or no longer unique drops out
    path = source / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old"]:
        matches = [index + 1 for index, text in enumerate(lines)
                   if text.split("//")[0].strip() == row["old"]]
        if len(matches) != 1:
            return None, f"the old text of line {number} of {row['file']} is gone"
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text.replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return source, None


def run_test(source, test, timeout):
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str((ROOT / "build" / "ccache").resolve()))
    target = log_target(test)
    try:
        result = subprocess.run(["make", "-C", str(source), target, "BUILD=build"],
                                capture_output=True, text=True, timeout=timeout,
                                env=environment, check=False)
    except subprocess.TimeoutExpired:
        return "timeout"
    log = source / target
    if not log.exists():
        return "build-error" if result.returncode else "no-log"
    verdict = log.read_text().strip().splitlines()[-1]
    # The logs mark a wall-clock stop, which is no kill
    if "timed out" in verdict or "status 124" in verdict:
        return "timeout"
    return "killed" if verdict.startswith("FAIL") else "survived"


def baseline_passes(test):
    log = ROOT / log_target(test)
    return log.exists() and log.read_text().strip().splitlines()[-1].startswith("PASS")


def run_row(row, build, find, timeout):
    source, problem = prepare(row, build)
    if problem:
        return row, "gone", problem
    if row["test"] == "survivor":
        return row, "survivor", "no test kills it, listed as a known issue"
    if row["test"] != "-":
        tests = [row["test"]]
    elif find:
        tests = (ENGINE_CANDIDATES + TOP_CANDIDATES) if row["unit"] in ENGINE_UNITS \
            else TOP_CANDIDATES
    else:
        return row, "untested", "no catching test recorded"
    outcome = "survived"
    for test in tests:
        # A kill counts only against a test that passes on the sources as they are
        if not baseline_passes(test):
            if not find:
                return row, "no-baseline", test
            continue
        outcome = run_test(source, test, timeout)
        if outcome == "killed":
            return row, "killed", test
        if outcome in ("build-error", "timeout", "no-log"):
            return row, outcome, test
    return row, outcome, ",".join(tests)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append")
    parser.add_argument("--id", action="append")
    parser.add_argument("--find", action="store_true")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    args = parser.parse_args()

    notes, header, rows = read_table()
    chosen = [row for row in rows if (not args.unit or row["unit"] in args.unit) and
              (not args.id or row["id"] in args.id)]
    subprocess.run(["make", "-C", str(ROOT), "build/cases/full/.generated",
                    "build/cases/proof/.generated"], check=True, capture_output=True)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, args.build, args.find, args.timeout),
                                chosen))

    killed = 0
    survivors = 0
    for row, outcome, detail in results:
        print(f"{row['id']} {row['unit']:9s} {outcome:11s} {detail}")
        if outcome == "killed":
            killed += 1
            if args.find and row["test"] == "-":
                row["test"] = detail
        elif outcome == "survivor":
            survivors += 1
    if args.find:
        write_table(notes, header, rows)
    failed = len(results) - killed - survivors
    print(f"known issue: {survivors} surviving mutants")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
